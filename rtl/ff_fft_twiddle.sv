module ff_fft_twiddle #(
    parameter int unsigned Stage = 0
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

  localparam int unsigned Lanes = ff_pkg::FftLanes;
  localparam int unsigned IndexW = 8;
  localparam int unsigned SumW = FftProductW + 1;

  typedef logic signed [SumW-1:0] sum_t;

  localparam sum_t RoundHalf = sum_t'(1 << (FftTwiddleFrac - 1));
  localparam sum_t WordMax = sum_t'(32767);
  localparam sum_t WordMin = -sum_t'(32768);

  ff_fft_lanes_t data_q;
  ff_fft_ctrl_t ctrl_q;
  ff_fft_ctrl_t ctrl_p;
  ff_fft_lanes_t result;
  logic [Lanes-1:0] overflow;

  // stage 0 multiplies by lane (l2 + 2 l1), stage 1 by (l0 + 2 l2), stage 2 by (l1 + 2 l0)
  function automatic int unsigned lane_factor(input int unsigned lane);
    int unsigned l0;
    int unsigned l1;
    int unsigned l2;
    l0 = lane & 1;
    l1 = (lane >> 1) & 1;
    l2 = (lane >> 2) & 1;
    case (Stage)
      0: return l2 + 2 * l1;
      1: return l0 + 2 * l2;
      default: return l1 + 2 * l0;
    endcase
  endfunction

  // index bits below the rank pair, as they sit in lane and beat
  function automatic logic [IndexW-1:0] low_index(input logic lane_low,
                                                  input ff_fft_beat_index_t beat);
    case (Stage)
      0: return {2'b00, lane_low, beat[0], beat[1], beat[2], beat[3], beat[4]};
      1: return {4'b0000, beat[1], beat[2], beat[3], beat[4]};
      default: return {6'b000000, beat[3], beat[4]};
    endcase
  endfunction

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    localparam int unsigned Factor = lane_factor(lane);
    localparam logic LaneLow = (lane & 1) == 1;

    if (Factor == 0) begin : g_pass
      ff_pkg::ff_iq16_t pass_q;

      always_ff @(posedge clk_i) begin
        pass_q <= data_q[lane];
      end

      assign result[lane]   = pass_q;
      assign overflow[lane] = 1'b0;
    end else begin : g_mult
      logic [IndexW-1:0] index;
      ff_pkg::ff_iq16_t twiddle_q;
      ff_fft_product_t rr_q;
      ff_fft_product_t ii_q;
      ff_fft_product_t ri_q;
      ff_fft_product_t ir_q;
      sum_t sum_re;
      sum_t sum_im;
      sum_t scaled_re;
      sum_t scaled_im;

      // twiddle lookup
      assign index = IndexW'((low_index(LaneLow, ctrl_i.beat) * IndexW'(Factor)) << (2 * Stage));

      always_ff @(posedge clk_i) begin
        twiddle_q <= ff_fft_twiddle_pkg::twiddle(index);
      end

      // products
      always_ff @(posedge clk_i) begin
        rr_q <= data_q[lane].re * twiddle_q.re;
        ii_q <= data_q[lane].im * twiddle_q.im;
        ri_q <= data_q[lane].re * twiddle_q.im;
        ir_q <= data_q[lane].im * twiddle_q.re;
      end

      // sums with rounding half up
      assign sum_re = sum_t'(rr_q) - sum_t'(ii_q) + RoundHalf;
      assign sum_im = sum_t'(ri_q) + sum_t'(ir_q) + RoundHalf;
      assign scaled_re = sum_re >>> FftTwiddleFrac;
      assign scaled_im = sum_im >>> FftTwiddleFrac;

      assign result[lane].re = (scaled_re > WordMax) ? WordMax[ff_pkg::FftSampleW-1:0]
          : (scaled_re < WordMin) ? WordMin[ff_pkg::FftSampleW-1:0]
          : scaled_re[ff_pkg::FftSampleW-1:0];
      assign result[lane].im = (scaled_im > WordMax) ? WordMax[ff_pkg::FftSampleW-1:0]
          : (scaled_im < WordMin) ? WordMin[ff_pkg::FftSampleW-1:0]
          : scaled_im[ff_pkg::FftSampleW-1:0];
      assign overflow[lane] = (scaled_re > WordMax) || (scaled_re < WordMin)
          || (scaled_im > WordMax) || (scaled_im < WordMin);
    end
  end

  always_ff @(posedge clk_i) begin
    data_q <= data_i;
    ctrl_q <= ctrl_i;
    ctrl_p <= ctrl_q;
    ctrl_o <= ctrl_p;
    data_o <= result;
  end

  // assertions
`ifndef __ICARUS__
  a_no_saturation :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> overflow == '0);
`endif

endmodule
