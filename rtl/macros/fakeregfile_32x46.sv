module fakeregfile_32x46 (
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 4:0] waddr_in,
    input  logic [45:0] wdata_in,
    input  logic [45:0] wmask_in,
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 4:0] raddr_in,
    output logic [45:0] rdata_out
);

  ff_fakeregfile_model #(
      .Depth(32),
      .Width(46)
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
