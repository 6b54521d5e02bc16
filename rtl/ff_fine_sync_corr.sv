module ff_fine_sync_corr #(
    parameter int unsigned NumAnt = 2,
    localparam int unsigned Lanes = ff_pkg::WordSamples,
    localparam int unsigned Lags = 8,
    localparam int unsigned SampleW = 12,
    localparam int unsigned AccW = 20,
    localparam int unsigned WordW = 6
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  logic                                              valid_i,
    input  logic                                              first_i,
    input  logic                                              last_i,
    input  logic        [ WordW-1:0]                          word_i,
    input  logic        [       2:0]                          shift_i,
    input  logic        [       1:0]                          nid2_i,
    input  logic signed [NumAnt-1:0][ Lanes-1:0][SampleW-1:0] re_i,
    input  logic signed [NumAnt-1:0][ Lanes-1:0][SampleW-1:0] im_i,
    output logic                                              done_o,
    output logic signed [  Lags-1:0][NumAnt-1:0][   AccW-1:0] c1_re_o,
    output logic signed [  Lags-1:0][NumAnt-1:0][   AccW-1:0] c1_im_o,
    output logic signed [  Lags-1:0][NumAnt-1:0][   AccW-1:0] c2_re_o,
    output logic signed [  Lags-1:0][NumAnt-1:0][   AccW-1:0] c2_im_o
);

  localparam int unsigned WindowWords = 3;
  localparam int unsigned WindowTaps = WindowWords * Lanes;
  localparam int unsigned ReplicaWords = ff_fine_sync_tables_pkg::ReplicaWords;
  localparam int unsigned HalfWord = ReplicaWords / 2;
  localparam int unsigned TermW = SampleW + 1;
  localparam int unsigned PartW = TermW + 3;

  typedef logic signed [TermW-1:0] term_t;
  typedef logic signed [PartW-1:0] part_t;

  // replica window of words t-2, t-1 and t
  logic [WindowTaps-1:0] neg_re;
  logic [WindowTaps-1:0] neg_im;
  logic [WindowTaps-1:0] tap_valid;
  logic [WindowTaps-1:0] tap_upper;

  always_comb begin
    for (int w = 0; w < WindowWords; w++) begin
      logic signed [WordW:0] word;
      logic [15:0] signs;
      logic in_range;
      word = $signed({1'b0, word_i}) - (WordW + 1)'(WindowWords - 1 - w);
      in_range = word >= 0 && word < (WordW + 1)'(ReplicaWords);
      signs = ff_fine_sync_tables_pkg::replica_word(nid2_i, word[4:0]);
      for (int i = 0; i < Lanes; i++) begin
        neg_re[w*Lanes+i]    = signs[2*i];
        neg_im[w*Lanes+i]    = signs[2*i+1];
        tap_valid[w*Lanes+i] = in_range;
        tap_upper[w*Lanes+i] = word >= (WordW + 1)'(HalfWord);
      end
    end
  end

  // stage 1, samples and window
  logic valid_q;
  logic first_q;
  logic last_q;
  logic signed [SampleW-1:0] re_q[NumAnt][Lanes];
  logic signed [SampleW-1:0] im_q[NumAnt][Lanes];
  logic signed [SampleW-1:0] in_re[NumAnt][Lanes];
  logic signed [SampleW-1:0] in_im[NumAnt][Lanes];

  for (genvar a = 0; a < NumAnt; a++) begin : g_in_ant
    for (genvar i = 0; i < Lanes; i++) begin : g_in_lane
      assign in_re[a][i] = re_i[a][i];
      assign in_im[a][i] = im_i[a][i];
    end
  end
  logic [WindowTaps-1:0] neg_re_q;
  logic [WindowTaps-1:0] neg_im_q;
  logic [WindowTaps-1:0] tap_valid_q;
  logic [WindowTaps-1:0] tap_upper_q;

  always_ff @(posedge clk_i) begin
    for (int a = 0; a < NumAnt; a++) begin
      for (int i = 0; i < Lanes; i++) begin
        re_q[a][i] <= in_re[a][i];
        im_q[a][i] <= in_im[a][i];
      end
    end
    first_q     <= first_i;
    last_q      <= last_i;
    neg_re_q    <= neg_re;
    neg_im_q    <= neg_im;
    tap_valid_q <= tap_valid;
    tap_upper_q <= tap_upper;
  end

  // stage 2, lane sums per lag, antenna and half
  logic part_valid_q;
  logic part_first_q;
  logic part_last_q;
  part_t part1_re_q[Lags][NumAnt];
  part_t part1_im_q[Lags][NumAnt];
  part_t part2_re_q[Lags][NumAnt];
  part_t part2_im_q[Lags][NumAnt];

  always_ff @(posedge clk_i) begin
    part_first_q <= first_q;
    part_last_q  <= last_q;
    for (int j = 0; j < Lags; j++) begin
      for (int a = 0; a < NumAnt; a++) begin
        part_t sum1_re;
        part_t sum1_im;
        part_t sum2_re;
        part_t sum2_im;
        sum1_re = '0;
        sum1_im = '0;
        sum2_re = '0;
        sum2_im = '0;
        for (int i = 0; i < Lanes; i++) begin
          logic [4:0] position;
          term_t sample_re;
          term_t sample_im;
          term_t term_re;
          term_t term_im;
          position = 5'(2 * Lanes + i - (int'(shift_i) + j));
          sample_re = TermW'(re_q[a][i]);
          sample_im = TermW'(im_q[a][i]);
          term_re   = (neg_re_q[position] ? -sample_re : sample_re)
                    + (neg_im_q[position] ? -sample_im : sample_im);
          term_im   = (neg_re_q[position] ? -sample_im : sample_im)
                    - (neg_im_q[position] ? -sample_re : sample_re);
          if (tap_valid_q[position]) begin
            if (tap_upper_q[position]) begin
              sum2_re = sum2_re + PartW'(term_re);
              sum2_im = sum2_im + PartW'(term_im);
            end else begin
              sum1_re = sum1_re + PartW'(term_re);
              sum1_im = sum1_im + PartW'(term_im);
            end
          end
        end
        part1_re_q[j][a] <= sum1_re;
        part1_im_q[j][a] <= sum1_im;
        part2_re_q[j][a] <= sum2_re;
        part2_im_q[j][a] <= sum2_im;
      end
    end
  end

  // stage 3, accumulation over the pass
  logic signed [AccW-1:0] acc1_re_q[Lags][NumAnt];
  logic signed [AccW-1:0] acc1_im_q[Lags][NumAnt];
  logic signed [AccW-1:0] acc2_re_q[Lags][NumAnt];
  logic signed [AccW-1:0] acc2_im_q[Lags][NumAnt];
  logic done_q;

  always_ff @(posedge clk_i) begin
    if (part_valid_q) begin
      for (int j = 0; j < Lags; j++) begin
        for (int a = 0; a < NumAnt; a++) begin
          acc1_re_q[j][a] <= (part_first_q ? '0 : acc1_re_q[j][a]) + AccW'(part1_re_q[j][a]);
          acc1_im_q[j][a] <= (part_first_q ? '0 : acc1_im_q[j][a]) + AccW'(part1_im_q[j][a]);
          acc2_re_q[j][a] <= (part_first_q ? '0 : acc2_re_q[j][a]) + AccW'(part2_re_q[j][a]);
          acc2_im_q[j][a] <= (part_first_q ? '0 : acc2_im_q[j][a]) + AccW'(part2_im_q[j][a]);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q      <= 1'b0;
      part_valid_q <= 1'b0;
      done_q       <= 1'b0;
    end else begin
      valid_q      <= valid_i;
      part_valid_q <= valid_q;
      done_q       <= part_valid_q && part_last_q;
    end
  end

  assign done_o = done_q;
  for (genvar j = 0; j < Lags; j++) begin : g_out_lag
    for (genvar a = 0; a < NumAnt; a++) begin : g_out_ant
      assign c1_re_o[j][a] = acc1_re_q[j][a];
      assign c1_im_o[j][a] = acc1_im_q[j][a];
      assign c2_re_o[j][a] = acc2_re_q[j][a];
      assign c2_im_o[j][a] = acc2_im_q[j][a];
    end
  end

  // assertions
`ifndef __ICARUS__
  logic in_pass;

  assign in_pass = valid_i && !first_i;

  a_pass_starts_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i && first_i |-> word_i == '0)
  else $error("pass does not start at word 0");

  a_shift_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_pass |-> $stable({shift_i, nid2_i}))
  else $error("lag shift or N_ID2 changed inside a pass");
`endif

endmodule
