module ff_exponent_align #(
    parameter  int unsigned NumAnt = 2,
    localparam int unsigned Lanes  = ff_pkg::WordSamples
) (
    input  logic                                     clk_i,
    input  ff_pkg::ff_bexp_t                         exp_max_i,
    input  ff_pkg::ff_bexp_t [ Lanes-1:0]            exp_i,
    input  ff_pkg::ff_iq10_t [NumAnt-1:0][Lanes-1:0] sample_i,
    output ff_pkg::ff_iq10_t [NumAnt-1:0][Lanes-1:0] sample_o
);

  import ff_pkg::*;

  localparam int unsigned AlignW = RingSampleW + 16;

  // round half up, then shift to the window exponent
  function automatic logic signed [RingSampleW-1:0] align(logic signed [RingSampleW-1:0] value,
                                                          logic [BlockExpW-1:0] shift);
    logic signed [AlignW-1:0] wide;
    wide = AlignW'(value);
    if (shift != '0) begin
      wide = wide + (AlignW'(1) << (shift - 1));
    end
    return RingSampleW'(wide >>> shift);
  endfunction

  ff_iq10_t [NumAnt-1:0][Lanes-1:0] sample_q;

  for (genvar a = 0; a < NumAnt; a++) begin : g_ant
    for (genvar i = 0; i < Lanes; i++) begin : g_lane
      logic [BlockExpW-1:0] shift;

      assign shift = exp_max_i - exp_i[i];

      always_ff @(posedge clk_i) begin
        sample_q[a][i].re <= align(sample_i[a][i].re, shift);
        sample_q[a][i].im <= align(sample_i[a][i].im, shift);
      end
    end
  end

  assign sample_o = sample_q;

endmodule
