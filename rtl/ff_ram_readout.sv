module ff_ram_readout #(
    parameter  int unsigned Width    = 32,
    parameter  int unsigned Rows     = 1,
    parameter  int unsigned PadWidth = 32,
    localparam int unsigned RowW     = (Rows > 1) ? $clog2(Rows) : 1
) (
    input  logic                           clk_i,
    input  logic                           read_i,
    input  logic [ RowW-1:0]               row_i,
    input  logic [ Rows-1:0][PadWidth-1:0] row_rdata_i,
    output logic [Width-1:0]               rdata_o
);

  logic                read_q;
  logic [    RowW-1:0] read_row_q;
  logic [   Width-1:0] hold_q;
  logic [PadWidth-1:0] rdata_pad;
  logic                unused_pad;

  // No reset, like the RAM wrappers. read_q and read_row_q only steer read
  // data, which is undefined until the first read loads them.
  always_ff @(posedge clk_i) begin
    read_q <= read_i;
    if (read_i) begin
      read_row_q <= row_i;
    end
  end

  // macro output is not held, so keep a copy
  always_ff @(posedge clk_i) begin
    hold_q <= rdata_o;
  end

  assign rdata_pad  = row_rdata_i[read_row_q];
  assign rdata_o    = read_q ? rdata_pad[Width-1:0] : hold_q;
  assign unused_pad = ^rdata_pad;

endmodule
