module ff_sss_cancel #(
    parameter  int unsigned W     = 16,
    parameter  int unsigned NumCh = 1,
    parameter  int unsigned TagW  = 1,
    localparam int unsigned ChW   = (NumCh > 1) ? $clog2(NumCh) : 1,
    localparam int unsigned OutW  = W + 1
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           flush_i,
    input  logic                           in_valid_i,
    input  logic [ ChW-1:0]                in_ch_i,
    input  logic                           in_first_i,
    input  logic                           in_enable_i,
    input  logic [     7:0]                in_negate_i,
    input  logic [TagW-1:0]                in_tag_i,
    input  logic [     7:0][1:0][   W-1:0] in_word_i,
    output logic                           out_valid_o,
    output logic [ ChW-1:0]                out_ch_o,
    output logic [TagW-1:0]                out_tag_o,
    output logic [     7:0][1:0][OutW-1:0] out_word_o
);

  localparam int unsigned WordRes = 8;
  localparam int unsigned Ext = 16;
  localparam int unsigned Side = 4;
  localparam int unsigned Stages = 6;
  localparam int unsigned MeanStage = 3;
  localparam int unsigned ValueStages = 5;
  localparam int unsigned PairW = W + 1;
  localparam int unsigned QuadW = W + 2;
  localparam int unsigned SevenW = W + 3;
  localparam int unsigned TotalW = W + 5;
  localparam int unsigned RoundShift = 4;

  typedef logic signed [W-1:0] val_t;
  typedef logic signed [PairW-1:0] pair_t;
  typedef logic signed [QuadW-1:0] quad_t;
  typedef logic signed [SevenW-1:0] seven_t;
  typedef logic signed [TotalW-1:0] total_t;
  typedef logic signed [OutW-1:0] out_t;
  typedef logic [1:0][W-1:0] cval_t;

  // word waiting for the next word of its channel
  cval_t held_v_q[NumCh][WordRes];
  logic [WordRes-1:0] held_negate_q[NumCh];
  logic held_enable_q[NumCh];
  logic [TagW-1:0] held_tag_q[NumCh];
  val_t prev_x_q[NumCh][2][Side];
  logic held_full_q[NumCh];

  // d x v of the arriving word
  val_t in_x[2][WordRes];

  for (genvar e = 0; e < WordRes; e++) begin : g_in_x
    for (genvar q = 0; q < 2; q++) begin : g_part
      assign in_x[q][e] = in_negate_i[e] ? -$signed(in_word_i[e][q]) : $signed(in_word_i[e][q]);
    end
  end

  // extended window of the held word: four values before it, its eight, four after it
  val_t ext[2][Ext];
  logic trigger;

  assign trigger = in_valid_i && !in_first_i && held_full_q[in_ch_i];

  always_comb begin
    for (int q = 0; q < 2; q++) begin
      for (int k = 0; k < Side; k++) begin
        ext[q][k] = prev_x_q[in_ch_i][q][k];
        ext[q][Side+WordRes+k] = in_x[q][k];
      end
      for (int e = 0; e < WordRes; e++) begin
        ext[q][Side+e] = held_negate_q[in_ch_i][e] ? -$signed(held_v_q[in_ch_i][e][q]) :
            $signed(held_v_q[in_ch_i][e][q]);
      end
    end
  end

  // history per channel
  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      for (int q = 0; q < 2; q++) begin
        for (int k = 0; k < Side; k++) begin
          prev_x_q[in_ch_i][q][k] <= in_first_i ? '0 : ext[q][WordRes+k];
        end
      end
      for (int e = 0; e < WordRes; e++) begin
        held_v_q[in_ch_i][e] <= in_word_i[e];
      end
      held_negate_q[in_ch_i] <= in_negate_i;
      held_enable_q[in_ch_i] <= in_enable_i;
      held_tag_q[in_ch_i]    <= in_tag_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NumCh; c++) begin
        held_full_q[c] <= 1'b0;
      end
    end else if (flush_i) begin
      for (int c = 0; c < NumCh; c++) begin
        held_full_q[c] <= 1'b0;
      end
    end else if (in_valid_i) begin
      held_full_q[in_ch_i] <= 1'b1;
    end
  end

  // word tags along the pipeline
  logic [Stages-1:0] valid_q;
  logic [ChW-1:0] ch_q[Stages];
  logic [TagW-1:0] tag_q[Stages];
  logic enable_q[MeanStage+1];
  logic [WordRes-1:0] negate_q[ValueStages];
  cval_t v_q[ValueStages][WordRes];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (flush_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], trigger};
    end
  end

  always_ff @(posedge clk_i) begin
    ch_q[0]     <= in_ch_i;
    tag_q[0]    <= held_tag_q[in_ch_i];
    enable_q[0] <= held_enable_q[in_ch_i];
    negate_q[0] <= held_negate_q[in_ch_i];
    for (int e = 0; e < WordRes; e++) begin
      v_q[0][e] <= held_v_q[in_ch_i][e];
    end
    for (int s = 1; s < Stages; s++) begin
      ch_q[s]  <= ch_q[s-1];
      tag_q[s] <= tag_q[s-1];
    end
    for (int s = 1; s <= MeanStage; s++) begin
      enable_q[s] <= enable_q[s-1];
    end
    for (int s = 1; s < ValueStages; s++) begin
      negate_q[s] <= negate_q[s-1];
      for (int e = 0; e < WordRes; e++) begin
        v_q[s][e] <= v_q[s-1][e];
      end
    end
  end

  // T = x(n - 4) + 2 (x(n - 3) + ... + x(n + 3)) + x(n + 4), one addition per stage
  pair_t  pair_q [2][  Ext-1];
  pair_t  ends_q [2][WordRes];
  val_t   last_q [2][WordRes];
  quad_t  inner_q[2][WordRes];
  quad_t  outer_q[2][WordRes];
  pair_t  ends2_q[2][WordRes];
  seven_t seven_q[2][WordRes];
  pair_t  ends3_q[2][WordRes];
  total_t total_q[2][WordRes];
  val_t   mean_q [2][WordRes];
  out_t   out_q  [2][WordRes];

  always_ff @(posedge clk_i) begin
    for (int q = 0; q < 2; q++) begin
      for (int k = 0; k < Ext - 1; k++) begin
        pair_q[q][k] <= PairW'(ext[q][k]) + PairW'(ext[q][k+1]);
      end
      for (int e = 0; e < WordRes; e++) begin
        ends_q[q][e] <= PairW'(ext[q][e]) + PairW'(ext[q][e+2*Side]);
        last_q[q][e] <= ext[q][e+7];
      end

      for (int e = 0; e < WordRes; e++) begin
        inner_q[q][e] <= QuadW'(pair_q[q][e+1]) + QuadW'(pair_q[q][e+3]);
        outer_q[q][e] <= QuadW'(pair_q[q][e+5]) + QuadW'(last_q[q][e]);
        ends2_q[q][e] <= ends_q[q][e];
      end

      for (int e = 0; e < WordRes; e++) begin
        seven_q[q][e] <= SevenW'(inner_q[q][e]) + SevenW'(outer_q[q][e]);
        ends3_q[q][e] <= ends2_q[q][e];
      end

      for (int e = 0; e < WordRes; e++) begin
        total_q[q][e] <= (TotalW'(seven_q[q][e]) <<< 1) + TotalW'(ends3_q[q][e]);
      end

      for (int e = 0; e < WordRes; e++) begin
        mean_q[q][e] <= enable_q[MeanStage] ? mean_of(total_q[q][e]) : '0;
      end

      for (int e = 0; e < WordRes; e++) begin
        if (negate_q[ValueStages-1][e]) begin
          out_q[q][e] <= OutW'($signed(v_q[ValueStages-1][e][q])) + OutW'(mean_q[q][e]);
        end else begin
          out_q[q][e] <= OutW'($signed(v_q[ValueStages-1][e][q])) - OutW'(mean_q[q][e]);
        end
      end
    end
  end

  // the mean of values within W bits stays within W bits, so the upper bits are sign copies
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic val_t mean_of(total_t total);
    total_t rounded;
    rounded = (total + TotalW'(1 << (RoundShift - 1))) >>> RoundShift;
    return val_t'(rounded);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar e = 0; e < WordRes; e++) begin : g_out
    assign out_word_o[e] = {out_q[1][e], out_q[0][e]};
  end

  assign out_valid_o = valid_q[Stages-1];
  assign out_ch_o    = ch_q[Stages-1];
  assign out_tag_o   = tag_q[Stages-1];

  // assertions
  a_channel_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !in_valid_i || 32'(in_ch_i) < NumCh)
  else $error("cancellation word of a channel that does not exist");

endmodule
