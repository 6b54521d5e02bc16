package ff_fft_pkg;

  localparam int unsigned FftBeatW = 5;
  localparam int unsigned FftLaneW = 3;
  localparam int unsigned FftShiftW = 4;
  localparam int unsigned FftRanks = 8;
  localparam int unsigned FftMaxShift = 9;
  localparam int unsigned FftClientW = 3;
  localparam int unsigned FftSlotBeatW = FftBeatW + 1;
  localparam int unsigned FftWideW = ff_pkg::FftSampleW + 2;
  localparam int unsigned FftProductW = 2 * ff_pkg::FftSampleW;
  localparam int unsigned FftTwiddleFrac = 14;
  localparam int unsigned FftPeakW = ff_pkg::FftSampleW - 1;
  localparam int unsigned FftTwiddleDelay = 3;
  localparam int unsigned FftLevelW = 4;
  localparam int unsigned FftNormW = 4;
  localparam int unsigned FftNormLevel = 10;
  localparam int unsigned FftLevelOffset = 5;

  typedef logic signed [ff_pkg::FftSampleW-1:0] ff_fft_word_t;
  typedef logic signed [FftWideW-1:0] ff_fft_wide_t;
  typedef logic signed [FftProductW-1:0] ff_fft_product_t;
  typedef logic [FftBeatW-1:0] ff_fft_beat_index_t;
  typedef logic [FftShiftW-1:0] ff_fft_shift_t;
  typedef logic [FftPeakW-1:0] ff_fft_peak_t;
  typedef logic [FftLevelW-1:0] ff_fft_level_t;
  typedef logic [FftNormW-1:0] ff_fft_norm_t;
  typedef ff_pkg::ff_iq16_t [ff_pkg::FftLanes-1:0] ff_fft_lanes_t;

  // travels with every beat through the pipeline
  typedef struct packed {
    ff_fft_beat_index_t beat;
    ff_fft_shift_t shift;
    logic inverse;
  } ff_fft_ctrl_t;

  // right shifts in the ranks and left shift ahead of them
  typedef struct packed {
    ff_fft_shift_t shift;
    ff_fft_norm_t  norm;
  } ff_fft_scale_t;

  // one entry per frame from launch to the output buffer
  typedef struct packed {
    logic [ff_pkg::FftTagW-1:0] tag;
    logic [FftClientW-1:0] client;
    ff_pkg::ff_fexp_t exp;
    logic inverse;
  } ff_fft_info_t;

  function automatic ff_fft_word_t sat_word(input ff_fft_wide_t value);
    if (value > ff_fft_wide_t'(32767)) begin
      return ff_fft_word_t'(32767);
    end
    if (value < ff_fft_wide_t'(-32768)) begin
      return ff_fft_word_t'(-32768);
    end
    return value[ff_pkg::FftSampleW-1:0];
  endfunction

  function automatic logic fits_word(input ff_fft_wide_t value);
    return (value <= ff_fft_wide_t'(32767)) && (value >= ff_fft_wide_t'(-32768));
  endfunction

  // shift right by 0, 1 or 2 with rounding half to even
  function automatic ff_fft_wide_t round_even(input ff_fft_wide_t value, input logic [1:0] shift);
    ff_fft_wide_t quotient;
    logic round_bit;
    logic sticky;
    logic carry;
    case (shift)
      2'd1: begin
        quotient = value >>> 1;
        round_bit = value[0];
        sticky = 1'b0;
      end
      2'd2: begin
        quotient = value >>> 2;
        round_bit = value[1];
        sticky = value[0];
      end
      default: begin
        quotient = value;
        round_bit = 1'b0;
        sticky = 1'b0;
      end
    endcase
    carry = round_bit & (sticky | quotient[0]);
    return quotient + ff_fft_wide_t'(carry);
  endfunction

  // shift of one rank (1 to 8) for a frame shift count of 0 to 9
  function automatic logic [1:0] rank_shift(input ff_fft_shift_t total, input int unsigned rank);
    if (total == ff_fft_shift_t'(FftMaxShift)) begin
      return (rank == 1) ? 2'd2 : 2'd1;
    end
    return (rank + int'(total) > FftRanks) ? 2'd1 : 2'd0;
  endfunction

  // frame scale from the OR of the ones-complement magnitudes and the input exponent
  function automatic ff_fft_scale_t frame_scale(input ff_fft_peak_t peak,
                                                input ff_pkg::ff_fexp_t exp);
    ff_fft_scale_t scale;
    ff_fft_level_t level;
    logic [ff_pkg::FrameExpW:0] headroom;
    level = '0;
    for (int unsigned bit_index = 1; bit_index < FftPeakW; bit_index++) begin
      if (peak[bit_index]) begin
        level = ff_fft_level_t'(bit_index);
      end
    end
    headroom = (ff_pkg::FrameExpW + 1)'(exp) + (ff_pkg::FrameExpW + 1)'(level);
    scale.shift = '0;
    scale.norm = '0;
    if (peak == '0) begin
      scale.shift = '0;
    end else if (level >= ff_fft_level_t'(FftNormLevel)) begin
      scale.shift = ff_fft_shift_t'(level - ff_fft_level_t'(FftLevelOffset));
    end else if (headroom >= (ff_pkg::FrameExpW + 1)'(FftLevelOffset)) begin
      scale.shift = ff_fft_shift_t'(FftNormLevel - FftLevelOffset);
      scale.norm  = ff_fft_norm_t'(ff_fft_level_t'(FftNormLevel) - level);
    end else begin
      // a frame whose exponent cannot absorb the whole shift is raised only to exponent 0
      scale.norm = ff_fft_norm_t'(exp);
    end
    return scale;
  endfunction

  // left shift by the frame normalization, exact for a frame that follows frame_scale
  function automatic ff_pkg::ff_iq16_t scale_up(input ff_pkg::ff_iq16_t value,
                                                input ff_fft_norm_t norm);
    ff_pkg::ff_iq16_t scaled;
    scaled.re = value.re <<< norm;
    scaled.im = value.im <<< norm;
    return scaled;
  endfunction

  function automatic ff_fft_peak_t magnitude(input ff_fft_word_t value);
    return ff_fft_peak_t'(value ^ {ff_pkg::FftSampleW{value[ff_pkg::FftSampleW-1]}});
  endfunction

  function automatic ff_pkg::ff_iq16_t swap_iq(input ff_pkg::ff_iq16_t value, input logic enable);
    ff_pkg::ff_iq16_t swapped;
    swapped.re = value.im;
    swapped.im = value.re;
    return enable ? swapped : value;
  endfunction

endpackage
