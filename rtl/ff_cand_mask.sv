module ff_cand_mask (
    input  logic                                                        clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertions sample the reset, no flop takes it as data
    input  logic                                                        rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                                                        clear_i,
    input  logic                        [                          7:0] dominance_i,
    input  ff_pkg::ff_sidx_t                                            period_i,
    input  logic                                                        bin_write_i,
    input  logic                                                        bin_buf_i,
    input  logic                        [       ff_cand_pkg::Nid2W-1:0] bin_nid2_i,
    input  logic                        [        ff_cand_pkg::BinW-1:0] bin_index_i,
    input  ff_cand_pkg::ff_cand_peak_t                                  bin_peak_i,
    input  logic                                                        region_write_i,
    input  logic                                                        region_buf_i,
    input  logic                        [       ff_cand_pkg::Nid2W-1:0] region_nid2_i,
    input  ff_cand_pkg::ff_cand_level_t                                 region_level_i,
    input  logic                                                        block_write_i,
    input  logic                                                        block_buf_i,
    input  ff_pkg::ff_sidx_t                                            block_index_i,
    input  ff_cand_pkg::ff_cand_phase_t                                 block_phase_i,
    input  logic                                                        event_valid_i,
    output logic                                                        event_ready_o,
    input  logic                                                        event_flush_i,
    input  logic                                                        event_eval_i,
    input  logic                                                        event_buf_i,
    input  ff_pkg::ff_sidx_t                                            event_index_i,
    input  ff_cand_pkg::ff_cand_level_t [ff_cand_pkg::BinsPerBlock-1:0] event_bins_i,
    output logic                                                        busy_o,
    output logic                                                        op_valid_o,
    input  logic                                                        op_ready_i,
    output ff_cand_pkg::ff_cand_op_t                                    op_o
);

  import ff_cand_pkg::*;

  localparam int unsigned Buffers = 2;
  localparam int unsigned PeakW = $clog2(BlockPeaks);
  localparam int unsigned MaximaBins = 2 * BinsPerBlock;
  localparam int unsigned PartCount = 4;
  localparam int unsigned MuW = LevelW + 2;
  localparam int unsigned FractionW = 8;
  localparam int unsigned StepW = MuW - 1 - FractionW;
  localparam int unsigned ExactSteps = MantissaW - 1;
  localparam int unsigned ExpandW = MantissaW + FractionW;
  localparam int unsigned RawPhaseW = PhaseW + 2;
  localparam int unsigned ShadowMargin = 3 * DbToLevel;
  localparam logic [BinW-1:0] LastBin = BinW'(BinsPerBlock - 1);

  typedef enum logic [2:0] {
    MaskIdle,
    MaskTree,
    MaskWindow,
    MaskJudge,
    MaskSurvive,
    MaskPeak,
    MaskPush,
    MaskScan
  } state_e;

  typedef logic signed [MuW-1:0] mu_t;
  typedef logic signed [RawPhaseW-1:0] raw_phase_t;

  function automatic ff_cand_level_t level_max(ff_cand_level_t a, ff_cand_level_t b);
    return (a > b) ? a : b;
  endfunction

  function automatic ff_cand_level_t level_max4(ff_cand_level_t a, ff_cand_level_t b,
                                                ff_cand_level_t c, ff_cand_level_t d);
    return level_max(level_max(a, b), level_max(c, d));
  endfunction

  function automatic logic [PeakW-1:0] slot(logic [Nid2W-1:0] nid2, logic [BinW-1:0] bin);
    return PeakW'(nid2) * PeakW'(BinsPerBlock) + PeakW'(bin);
  endfunction

  // block buffers
  ff_cand_peak_t peak_q[Buffers][NumNid2][BinsPerBlock];
  ff_cand_level_t floor_level_q[Buffers][NumNid2];
  ff_pkg::ff_sidx_t index_q[Buffers];
  ff_cand_phase_t phase_q[Buffers];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned b = 0; b < Buffers; b++) begin
        index_q[b] <= '0;
        phase_q[b] <= '0;
        for (int unsigned n = 0; n < NumNid2; n++) begin
          floor_level_q[b][n] <= '0;
          for (int unsigned j = 0; j < BinsPerBlock; j++) begin
            peak_q[b][n][j] <= '0;
          end
        end
      end
    end else begin
      if (bin_write_i) begin
        peak_q[bin_buf_i][bin_nid2_i][bin_index_i] <= bin_peak_i;
      end
      if (region_write_i) begin
        floor_level_q[region_buf_i][region_nid2_i] <= region_level_i;
      end
      if (block_write_i) begin
        index_q[block_buf_i] <= block_index_i;
        phase_q[block_buf_i] <= block_phase_i;
      end
    end
  end

  // evaluation control
  state_e state_q;
  logic flush_q;
  logic buf_q;
  ff_pkg::ff_sidx_t scan_index_q;
  logic [BinW-1:0] bin_q;
  logic [LevelW:0] dominance_level_q;

  // dominance history
  ff_cand_level_t [MaximaBins-1:0] maxima_q;
  ff_cand_level_t [WindowBefore-1:0] survivors_q;
  ff_cand_level_t [BinsPerBlock-2:0] block_survivors_q;
  ff_cand_level_t [PartCount-1:0] part_q;
  ff_cand_level_t [BinsPerBlock-1:0] edge_q;
  ff_cand_level_t [BinsPerBlock-1:0] window_q;
  ff_cand_level_t [BinsPerBlock-1:0] behind_q;

  // dominance test
  logic [BlockPeaks-1:0] survive_q;
  ff_cand_level_t [NumNid2-1:0] kept_level_q;

  // peak under operation, first stage
  logic [Nid2W-1:0] select_nid2_q;
  logic [BinW-1:0] select_bin_q;
  logic [Nid2W-1:0] op_nid2_q;
  mu_t mu_q;
  raw_phase_t raw_phase_q;
  ff_pkg::ff_sidx_t occurrence_q;
  logic [HypW-1:0] hyp_q;

  logic op_push;
  logic op_ready;
  ff_cand_op_t op_in;
  logic op_fifo_valid;
  logic [$clog2(OpDepth+1)-1:0] op_count;

  assign event_ready_o = state_q == MaskIdle;

  // the maxima hold the newest bin first, so bin j of the block under test sits
  // at position 7 - j and bin j of the next block at 3 - j
  ff_cand_level_t [MaximaBins-1:0] maxima_next;
  assign maxima_next = {
    maxima_q[BinsPerBlock-1:0], event_bins_i[0], event_bins_i[1], event_bins_i[2], event_bins_i[3]
  };

  // survivors_q[0] is the bin just before the block under test
  ff_cand_level_t [WindowBefore-1:0] survivors_next;
  ff_cand_level_t block_survivor;

  assign block_survivor = level_max(level_max(kept_level_q[0], kept_level_q[1]), kept_level_q[2]);
  assign survivors_next = {
    survivors_q[WindowBefore-1-BinsPerBlock:0],
    block_survivors_q[0],
    block_survivors_q[1],
    block_survivors_q[2],
    block_survivor
  };

  // window of bin j: maxima 3 - j to 7 - j and survivors 0 to 16 - j, of which
  // survivors 0 to 13 are common to all four bins
  localparam int unsigned FarFirst = WindowBefore - BinsPerBlock + 1;
  localparam int unsigned FarCount = BinsPerBlock - 1;

  ff_cand_level_t [PartCount-1:0] part_next;
  ff_cand_level_t [BinsPerBlock-1:0] edge_next;
  ff_cand_level_t [BinsPerBlock-1:0] behind_edge;
  ff_cand_level_t common;

  always_comb begin
    part_next[0] = level_max4(survivors_q[0], survivors_q[1], survivors_q[2], survivors_q[3]);
    part_next[1] = level_max4(survivors_q[4], survivors_q[5], survivors_q[6], survivors_q[7]);
    part_next[2] = level_max4(survivors_q[8], survivors_q[9], survivors_q[10], survivors_q[11]);
    part_next[3] = level_max(survivors_q[12], survivors_q[13]);
  end

  for (genvar j = 0; j < BinsPerBlock; j++) begin : gen_edge
    ff_cand_level_t [FarCount-1:0] far;
    ff_cand_level_t near;
    ff_cand_level_t outer;

    for (genvar k = 0; k < FarCount; k++) begin : gen_far
      if (j + k < FarCount) begin : gen_used
        assign far[k] = survivors_q[FarFirst+k];
      end else begin : gen_unused
        assign far[k] = '0;
      end
    end

    assign near = level_max4(maxima_q[3-j], maxima_q[4-j], maxima_q[5-j], maxima_q[6-j]);
    assign outer = level_max4(maxima_q[7-j], far[0], far[1], far[2]);
    assign edge_next[j] = level_max(near, outer);
    assign behind_edge[j] = level_max(level_max(far[0], far[1]), far[2]);
  end

  assign common = level_max4(part_q[0], part_q[1], part_q[2], part_q[3]);

  // the peaks of one bin are judged together at their raised levels, against the
  // window and the survivor maxima of the block's earlier bins, which are still 0
  // from bin_q on
  ff_cand_peak_t [NumNid2-1:0] judged;
  logic [NumNid2-1:0] judged_keep;
  logic [NumNid2-1:0] judged_shadow;

  always_comb begin
    for (int unsigned n = 0; n < NumNid2; n++) begin
      logic [LevelW:0] sum;
      logic [LevelW:0] lifted;
      judged[n] = peak_q[buf_q][n][bin_q];
      sum = (LevelW + 1)'(judged[n].raised) + dominance_level_q;
      lifted = (LevelW + 1)'(judged[n].raised) + (LevelW + 1)'(ShadowMargin);
      judged_keep[n] = judged[n].valid && (sum >= (LevelW + 1)'(window_q[bin_q]));
      judged_shadow[n] = lifted >= (LevelW + 1)'(behind_q[bin_q]);
      for (int unsigned j = 0; j < BinsPerBlock - 1; j++) begin
        judged_keep[n]   = judged_keep[n] && (sum >= (LevelW + 1)'(block_survivors_q[j]));
        judged_shadow[n] = judged_shadow[n] && (lifted >= (LevelW + 1)'(block_survivors_q[j]));
      end
    end
  end

  // the survivors leave in the order of N_ID2, then bin
  logic next_valid;
  logic [Nid2W-1:0] next_nid2;
  logic [BinW-1:0] next_bin;

  always_comb begin
    next_valid = 1'b0;
    next_nid2  = '0;
    next_bin   = '0;
    for (int n = NumNid2 - 1; n >= 0; n--) begin
      for (int j = BinsPerBlock - 1; j >= 0; j--) begin
        if (survive_q[BinsPerBlock*n+j]) begin
          next_valid = 1'b1;
          next_nid2  = Nid2W'(n);
          next_bin   = BinW'(j);
        end
      end
    end
  end

  // peak under operation
  ff_cand_peak_t  peak;
  ff_cand_level_t peak_floor;

  assign peak       = peak_q[buf_q][select_nid2_q][select_bin_q];
  assign peak_floor = floor_level_q[buf_q][select_nid2_q];

  // second stage: metric, phase wrap and the operation
  ff_cand_metric_t metric;
  logic [StepW-1:0] mu_step;
  logic [FractionW:0] mu_scale;
  logic [ExpandW-1:0] expanded;
  raw_phase_t phase_wrapped;
  raw_phase_t period_raw;

  assign period_raw = raw_phase_t'(period_i[PhaseW-1:0]);
  assign mu_step    = mu_q[MuW-2:FractionW];
  assign mu_scale   = {1'b1, mu_q[FractionW-1:0]};
  assign expanded   = ExpandW'(mu_scale) << mu_step[MantissaShiftW-1:0];

  // exact Q8.8 below 2^16, then the nine bits of 2^(mu / 256) at the top of the mantissa
  always_comb begin
    metric = '0;
    if (mu_q < 0) begin
      metric = '0;
    end else if (mu_step < StepW'(ExactSteps)) begin
      metric.mantissa = expanded[ExpandW-1:FractionW];
    end else begin
      metric.exponent = MetricExpW'(mu_step - StepW'(ExactSteps));
      metric.mantissa = {mu_scale, (MantissaW - FractionW - 1)'(0)};
    end
    if (raw_phase_q < 0) begin
      phase_wrapped = raw_phase_q + period_raw;
    end else if (raw_phase_q >= period_raw) begin
      phase_wrapped = raw_phase_q - period_raw;
    end else begin
      phase_wrapped = raw_phase_q;
    end
  end

  always_comb begin
    op_in = '0;
    if (state_q == MaskScan) begin
      op_in.scan   = 1'b1;
      op_in.flush  = flush_q;
      op_in.timing = 2 * (scan_index_q + ff_pkg::ff_sidx_t'(NumLags));
    end else begin
      op_in.nid2   = op_nid2_q;
      op_in.metric = metric;
      op_in.phase  = ff_cand_phase_t'(phase_wrapped);
      op_in.timing = occurrence_q;
      op_in.hyp    = hyp_q;
    end
  end

  assign op_push = (state_q == MaskPush) || (state_q == MaskScan);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q           <= MaskIdle;
      flush_q           <= 1'b0;
      buf_q             <= 1'b0;
      scan_index_q      <= '0;
      bin_q             <= '0;
      dominance_level_q <= '0;
      maxima_q          <= '0;
      survivors_q       <= '0;
      block_survivors_q <= '0;
      part_q            <= '0;
      edge_q            <= '0;
      window_q          <= '0;
      behind_q          <= '0;
      survive_q         <= '0;
      kept_level_q      <= '0;
      select_nid2_q     <= '0;
      select_bin_q      <= '0;
      op_nid2_q         <= '0;
      mu_q              <= '0;
      raw_phase_q       <= '0;
      occurrence_q      <= '0;
      hyp_q             <= '0;
    end else if (clear_i) begin
      state_q           <= MaskIdle;
      maxima_q          <= '0;
      survivors_q       <= '0;
      block_survivors_q <= '0;
      survive_q         <= '0;
    end else begin
      dominance_level_q <= (LevelW + 1)'(dominance_i) * (LevelW + 1)'(DbToLevel);

      unique case (state_q)
        MaskIdle: begin
          if (event_valid_i) begin
            flush_q      <= event_flush_i;
            buf_q        <= event_buf_i;
            scan_index_q <= event_index_i;
            maxima_q     <= maxima_next;
            bin_q        <= '0;
            if (event_eval_i) begin
              state_q <= MaskTree;
            end else begin
              state_q <= state_e'(event_flush_i ? MaskIdle : MaskScan);
            end
          end
        end

        MaskTree: begin
          part_q  <= part_next;
          edge_q  <= edge_next;
          state_q <= MaskWindow;
        end

        MaskWindow: begin
          for (int unsigned j = 0; j < BinsPerBlock; j++) begin
            window_q[j] <= level_max(common, edge_q[j]);
            behind_q[j] <= level_max(common, behind_edge[j]);
          end
          state_q <= MaskJudge;
        end

        // a survivor more than 3 dB under the survivor maxima before it is
        // listed but leaves the shadow as it is
        MaskJudge: begin
          for (int unsigned n = 0; n < NumNid2; n++) begin
            survive_q[slot(Nid2W'(n), bin_q)] <= judged_keep[n];
            kept_level_q[n] <= (judged_keep[n] && judged_shadow[n]) ? judged[n].raised : '0;
          end
          state_q <= MaskSurvive;
        end

        MaskSurvive: begin
          bin_q <= bin_q + 1'b1;
          if (bin_q != LastBin) begin
            block_survivors_q[bin_q] <= block_survivor;
            state_q <= MaskJudge;
          end else begin
            block_survivors_q <= '0;
            if (flush_q) begin
              maxima_q    <= '0;
              survivors_q <= '0;
            end else begin
              survivors_q <= survivors_next;
            end
            if (next_valid) begin
              select_nid2_q <= next_nid2;
              select_bin_q <= next_bin;
              survive_q[slot(next_nid2, next_bin)] <= 1'b0;
              state_q <= MaskPeak;
            end else begin
              state_q <= MaskScan;
            end
          end
        end

        MaskPeak: begin
          op_nid2_q <= select_nid2_q;
          mu_q <= mu_t'(peak.level) - mu_t'(peak_floor) + mu_t'(MetricOffset);
          raw_phase_q  <= raw_phase_t'(phase_q[buf_q]) + raw_phase_t'(2 * peak.lag) -
              raw_phase_t'(PssDelay);
          occurrence_q <= 2 * (index_q[buf_q] + ff_pkg::ff_sidx_t'(peak.lag)) -
              ff_pkg::ff_sidx_t'(PssDelay);
          hyp_q <= peak.hyp;
          state_q <= MaskPush;
        end

        MaskPush: begin
          if (op_ready) begin
            if (next_valid) begin
              select_nid2_q <= next_nid2;
              select_bin_q <= next_bin;
              survive_q[slot(next_nid2, next_bin)] <= 1'b0;
              state_q <= MaskPeak;
            end else begin
              state_q <= MaskScan;
            end
          end
        end

        MaskScan: begin
          if (op_ready) begin
            state_q <= MaskIdle;
          end
        end

        default: state_q <= MaskIdle;
      endcase
    end
  end

  ff_fifo #(
      .T    (ff_cand_op_t),
      .Depth(OpDepth)
  ) u_ops (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear_i),
      .in_valid_i (op_push),
      .in_ready_o (op_ready),
      .in_data_i  (op_in),
      .out_valid_o(op_fifo_valid),
      .out_ready_i(op_ready_i),
      .out_data_o (op_o),
      .count_o    (op_count)
  );

  assign op_valid_o = op_fifo_valid;
  assign busy_o     = (state_q != MaskIdle) || op_fifo_valid;

  logic unused;

  assign unused = ^{period_i[ff_pkg::SampleIndexW-1:PhaseW], op_count, expanded[FractionW-1:0], phase_wrapped[RawPhaseW-1:PhaseW], peak.raised};

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) !event_valid_i || !event_flush_i ||
      event_eval_i)
  else $error("flush without a block to evaluate");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(state_q != MaskIdle && (bin_write_i && bin_buf_i == buf_q)))
  else $error("bin written into the buffer under evaluation");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(state_q != MaskIdle && (region_write_i || block_write_i)))
  else $error("block record written during an evaluation");

  logic state_before_judge;
  assign state_before_judge = (state_q == MaskIdle) || (state_q == MaskTree) ||
      (state_q == MaskWindow);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(state_before_judge || state_q == MaskScan) || (survive_q == '0))
  else $error("survivor left over from an evaluation");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !state_before_judge || (block_survivors_q == '0))
  else $error("survivor maxima of the block not cleared");

  for (genvar j = 0; j < BinsPerBlock - 1; j++) begin : gen_block_survivor
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(state_q == MaskJudge && BinW'(j) >= bin_q) || (block_survivors_q[j] == '0))
    else $error("survivor maximum of a bin set before its test");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(state_q == MaskPeak) || (peak.valid && !survive_q[slot(
      select_nid2_q, select_bin_q
  )]))
  else $error("operation of a peak that did not survive");

  // survivor maxima before the bin in its second cycle
  ff_cand_level_t behind_stored;
  ff_cand_level_t behind_block;
  ff_cand_level_t behind;

  assign behind_stored = level_max(behind_q[bin_q], block_survivors_q[0]);
  assign behind_block  = level_max(block_survivors_q[1], block_survivors_q[2]);
  assign behind        = level_max(behind_stored, behind_block);

  for (genvar n = 0; n < NumNid2; n++) begin : gen_shadow
    ff_cand_level_t raised_level;
    logic shadow_survived;
    logic [LevelW:0] shadow_lifted;

    assign raised_level    = judged[n].raised;
    assign shadow_survived = survive_q[slot(Nid2W'(n), bin_q)];
    assign shadow_lifted   = (LevelW + 1)'(raised_level) + (LevelW + 1)'(ShadowMargin);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(state_q == MaskSurvive && kept_level_q[n] != '0) ||
        (shadow_survived && kept_level_q[n] == raised_level))
    else $error("shadow from a peak that did not survive or not at its raised level");

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(state_q == MaskSurvive && kept_level_q[n] != '0) ||
        (shadow_lifted >= (LevelW + 1)'(behind)))
    else $error("shadow from a survivor more than 3 dB under the survivor maxima before it");

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(state_q == MaskSurvive && shadow_survived && raised_level >= behind) ||
        (kept_level_q[n] == raised_level))
    else $error("survivor above the survivor maxima before it left out of the shadow");
  end

  // a stored peak lies at most 42 dB under its raised level
  ff_cand_level_t written_level;
  ff_cand_level_t written_raised;

  assign written_level  = bin_peak_i.level;
  assign written_raised = bin_peak_i.raised;

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(bin_write_i && bin_peak_i.valid) ||
      ((written_raised >= written_level) && (written_raised - written_level <= LevelW'(RaiseMax))))
  else $error("peak written with a raise above 42 dB");

  for (genvar n = 0; n < NumNid2; n++) begin : gen_survive_valid
    for (genvar j = 0; j < BinsPerBlock; j++) begin : gen_bin
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !survive_q[BinsPerBlock*n+j] || peak_q[buf_q][n][j].valid)
      else $error("survivor without a peak");
    end
  end

endmodule
