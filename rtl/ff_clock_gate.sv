module ff_clock_gate (
    input  logic clk_i,
    input  logic en_i,
    input  logic test_mode_i,
    output logic clk_o
);

`ifdef FF_ASAP7

  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk_i),
      .ENA (en_i),
      .SE  (test_mode_i),
      .GCLK(clk_o)
  );

`else

  logic enable_latched;

  // enable latch, transparent while the clock is low
  always_latch begin
    if (!clk_i) begin
      enable_latched = en_i || test_mode_i;
    end
  end

  // The gated clock must stay a continuous assignment. Its edge then falls in
  // the same active region as the free clock edge, ahead of every
  // nonblocking update, so flops on either clock sample the same values.
  assign clk_o = clk_i && enable_latched;

`endif

endmodule
