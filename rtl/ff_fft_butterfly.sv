module ff_fft_butterfly #(
    parameter int unsigned Rank = 1,
    parameter int unsigned LaneBit = 2,
    parameter bit Rotate = 1'b0,
    parameter int unsigned RotateBit = 0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic valid_i,
    input ff_fft_pkg::ff_fft_lanes_t data_i,
    input ff_fft_pkg::ff_fft_ctrl_t ctrl_i,
    output ff_fft_pkg::ff_fft_lanes_t data_o,
    output ff_fft_pkg::ff_fft_ctrl_t ctrl_o
);

  import ff_fft_pkg::*;

  localparam int unsigned Pairs = ff_pkg::FftLanes / 2;
  localparam int unsigned LowMask = (1 << LaneBit) - 1;

  logic [1:0] shift;
  ff_fft_lanes_t result;
  logic [Pairs-1:0] overflow;

  assign shift = rank_shift(ctrl_i.shift, Rank);

  for (genvar pair = 0; pair < Pairs; pair++) begin : g_pair
    localparam int unsigned Upper = ((pair >> LaneBit) << (LaneBit + 1)) | (pair & LowMask);
    localparam int unsigned Lower = Upper | (1 << LaneBit);
    localparam bit RotatePair = Rotate && ((Upper >> RotateBit) & 1) == 1;

    ff_fft_wide_t upper_re;
    ff_fft_wide_t upper_im;
    ff_fft_wide_t lower_re;
    ff_fft_wide_t lower_im;
    ff_fft_wide_t sum_re;
    ff_fft_wide_t sum_im;
    ff_fft_wide_t diff_re;
    ff_fft_wide_t diff_im;

    // the -j rotation is folded into the sum
    always_comb begin
      upper_re = ff_fft_wide_t'(data_i[Upper].re);
      upper_im = ff_fft_wide_t'(data_i[Upper].im);
      if (RotatePair) begin
        lower_re = ff_fft_wide_t'(data_i[Lower].im);
        lower_im = -ff_fft_wide_t'(data_i[Lower].re);
      end else begin
        lower_re = ff_fft_wide_t'(data_i[Lower].re);
        lower_im = ff_fft_wide_t'(data_i[Lower].im);
      end
    end

    assign sum_re = round_even(upper_re + lower_re, shift);
    assign sum_im = round_even(upper_im + lower_im, shift);
    assign diff_re = round_even(upper_re - lower_re, shift);
    assign diff_im = round_even(upper_im - lower_im, shift);

    assign result[Upper].re = sat_word(sum_re);
    assign result[Upper].im = sat_word(sum_im);
    assign result[Lower].re = sat_word(diff_re);
    assign result[Lower].im = sat_word(diff_im);

    assign overflow[pair] = !fits_word(
        sum_re
    ) || !fits_word(
        sum_im
    ) || !fits_word(
        diff_re
    ) || !fits_word(
        diff_im
    );
  end

  always_ff @(posedge clk_i) begin
    data_o <= result;
    ctrl_o <= ctrl_i;
  end

  // assertions
  // the frame shift rule leaves headroom, so saturation is a design error
`ifndef __ICARUS__
  a_no_saturation :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> overflow == '0);

  a_shift_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i |-> ctrl_i.shift <= ff_fft_shift_t'(FftMaxShift));
`endif

endmodule
