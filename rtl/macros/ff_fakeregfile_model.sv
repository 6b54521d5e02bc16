module ff_fakeregfile_model #(
    parameter  int unsigned Depth = 64,
    parameter  int unsigned Width = 64,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             wclk_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [Width-1:0] wdata_i,
    input  logic [Width-1:0] wmask_i,
    input  logic             rclk_i,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [Width-1:0] rdata_o
);

  logic [Width-1:0] mem_q[Depth];

  always_ff @(posedge wclk_i) begin
    if (we_i) begin
      mem_q[waddr_i] <= (mem_q[waddr_i] & ~wmask_i) | (wdata_i & wmask_i);
    end
  end

  // A read in the cycle of a write to the same address returns the old word.
  // The output is unknown after every cycle without a read.
  always_ff @(posedge rclk_i) begin
    if (re_i) begin
      rdata_o <= mem_q[raddr_i];
    end else begin
      rdata_o <= 'x;
    end
  end

endmodule
