module ff_demod_align #(
    parameter  int unsigned NumAnt  = 2,
    localparam int unsigned Lanes   = ff_pkg::WordSamples,
    localparam int unsigned Symbols = 4,
    localparam int unsigned WordsW  = 8,
    localparam int unsigned BeatW   = 5,
    localparam int unsigned RssiW   = 32
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      clear_i,
    input  logic                                      flush_i,
    input  logic                                      run_i,
    input  logic                                      valid_i,
    input  logic                                      frame_i,
    input  logic             [        1:0]            symbol_i,
    input  logic                                      ant_i,
    input  logic             [ WordsW-1:0]            word_i,
    input  ff_pkg::ff_bexp_t                          exp_max_i,
    input  ff_pkg::ff_bexp_t [  Lanes-1:0]            exp_i,
    input  ff_pkg::ff_iq10_t [ NumAnt-1:0][Lanes-1:0] sample_i,
    input  ff_pkg::ff_sidx_t [Symbols-1:0]            symbol_start_i,
    input  logic             [Symbols-1:0][      2:0] symbol_offset_i,
    output logic                                      valid_o,
    output logic                                      frame_o,
    output logic             [        1:0]            symbol_o,
    output logic                                      ant_o,
    output logic             [  BeatW-1:0]            beat_o,
    output logic                                      last_o,
    output ff_pkg::ff_sidx_t                          index_o,
    output ff_pkg::ff_iq10_t [ NumAnt-1:0][Lanes-1:0] sample_o,
    output logic                                      dropped_o,
    output logic             [  RssiW-1:0]            rssi_o
);

  import ff_pkg::*;

  localparam int unsigned SquareW = 2 * RingSampleW;

  // exponent alignment
  logic align_valid_q;
  logic align_frame_q;
  logic [1:0] align_symbol_q;
  logic align_ant_q;
  logic [WordsW-1:0] align_word_q;
  ff_iq10_t [NumAnt-1:0][Lanes-1:0] align_sample;

  ff_exponent_align #(
      .NumAnt(NumAnt)
  ) u_align (
      .clk_i    (clk_i),
      .exp_max_i(exp_max_i),
      .exp_i    (exp_i),
      .sample_i (sample_i),
      .sample_o (align_sample)
  );

  always_ff @(posedge clk_i) begin
    align_frame_q  <= frame_i;
    align_symbol_q <= symbol_i;
    align_ant_q    <= ant_i;
    align_word_q   <= word_i;
  end

  // realignment to 32 beats starting at the window start of the symbol
  logic [2:0] align_offset;
  logic realign_emit;
  ff_iq10_t [NumAnt-1:0][Lanes-1:0] prev_sample_q;
  logic realign_valid_q;
  logic realign_frame_q;
  logic [1:0] realign_symbol_q;
  logic realign_ant_q;
  logic [BeatW-1:0] realign_beat_q;
  logic realign_last_q;
  ff_sidx_t realign_index_q;
  ff_iq10_t [NumAnt-1:0][Lanes-1:0] realign_sample_q;
  logic [BeatW-1:0] realign_beat;

  assign align_offset = symbol_offset_i[align_symbol_q];
  assign realign_emit = align_valid_q && (align_offset == '0 || align_word_q != '0);
  assign realign_beat = (align_offset == '0) ? BeatW'(align_word_q)
                                             : BeatW'(align_word_q - WordsW'(1));

  always_ff @(posedge clk_i) begin
    if (align_valid_q) begin
      prev_sample_q <= align_sample;
    end
    realign_frame_q  <= align_frame_q;
    realign_symbol_q <= align_symbol_q;
    realign_ant_q    <= align_ant_q;
    realign_beat_q   <= realign_beat;
    realign_last_q   <= realign_beat == 5'd31;
    realign_index_q  <= symbol_start_i[align_symbol_q] + SampleIndexW'({realign_beat, 3'b000});
  end

  // lane i takes sample i + offset of the previous and current words
  for (genvar a = 0; a < NumAnt; a++) begin : g_realign_ant
    for (genvar i = 0; i < Lanes; i++) begin : g_realign_lane
      logic [3:0] pick;

      assign pick = (align_offset == '0) ? 4'(i + Lanes) : 4'(i) + 4'(align_offset);

      always_ff @(posedge clk_i) begin
        realign_sample_q[a][i] <= pick[3] ? align_sample[a][pick[2:0]] : prev_sample_q[a][pick[2:0]];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      align_valid_q   <= 1'b0;
      realign_valid_q <= 1'b0;
    end else begin
      align_valid_q   <= valid_i;
      realign_valid_q <= realign_emit && run_i && !flush_i;
    end
  end

  // RSSI energy over the frame reads
  logic [SquareW:0] square_q[Lanes];
  logic square_valid_q;
  logic [RssiW-1:0] rssi_q;
  logic [RssiW-1:0] rssi_beat;

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < Lanes; i++) begin
      logic signed [RingSampleW-1:0] sample_re;
      logic signed [RingSampleW-1:0] sample_im;
      sample_re = realign_ant_q ? realign_sample_q[NumAnt-1][i].re : realign_sample_q[0][i].re;
      sample_im = realign_ant_q ? realign_sample_q[NumAnt-1][i].im : realign_sample_q[0][i].im;
      square_q[i] <= (SquareW + 1)'(unsigned'(SquareW'(sample_re) * SquareW'(sample_re)))
                   + (SquareW + 1)'(unsigned'(SquareW'(sample_im) * SquareW'(sample_im)));
    end
  end

  always_comb begin
    rssi_beat = '0;
    for (int i = 0; i < Lanes; i++) begin
      rssi_beat = rssi_beat + RssiW'(square_q[i]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      square_valid_q <= 1'b0;
      rssi_q         <= '0;
    end else begin
      square_valid_q <= realign_valid_q && realign_frame_q;
      if (clear_i) begin
        rssi_q <= '0;
      end else if (square_valid_q) begin
        rssi_q <= rssi_q + rssi_beat;
      end
    end
  end

  assign valid_o   = realign_valid_q;
  assign frame_o   = realign_frame_q;
  assign symbol_o  = realign_symbol_q;
  assign ant_o     = realign_ant_q;
  assign beat_o    = realign_beat_q;
  assign last_o    = realign_last_q;
  assign index_o   = realign_index_q;
  assign sample_o  = realign_sample_q;
  assign dropped_o = align_valid_q && align_frame_q && !realign_emit;
  assign rssi_o    = rssi_q;

  // assertions
`ifndef __ICARUS__
  a_exponent_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i |-> exp_i[0] <= exp_max_i && exp_i[Lanes-1] <= exp_max_i)
  else $error("ring beat exponent above the window maximum");
`endif

endmodule
