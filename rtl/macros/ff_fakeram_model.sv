module ff_fakeram_model #(
    parameter  int unsigned Depth = 256,
    parameter  int unsigned Width = 32,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk_i,
    input  logic             ce_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

  logic [Width-1:0] mem_q[Depth];

  always_ff @(posedge clk_i) begin
    if (ce_i && we_i) begin
      mem_q[addr_i] <= wdata_i;
    end
  end

  // The output is unknown after every cycle without a read, as in the
  // platform's own model, so a wrapper that relies on it holding fails.
  always_ff @(posedge clk_i) begin
    if (ce_i && !we_i) begin
      rdata_o <= mem_q[addr_i];
    end else begin
      rdata_o <= 'x;
    end
  end

endmodule
