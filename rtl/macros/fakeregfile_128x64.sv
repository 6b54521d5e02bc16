module fakeregfile_128x64 (
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out
);

  ff_fakeregfile_model #(
      .Depth(128),
      .Width(64)
  ) u_model (
      .wclk_i (wclk),
      .we_i   (wen_in),
      .waddr_i(waddr_in),
      .wdata_i(wdata_in),
      .wmask_i(wmask_in),
      .rclk_i (rclk),
      .re_i   (ren_in),
      .raddr_i(raddr_in),
      .rdata_o(rdata_out)
  );

endmodule
