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
  localparam int unsigned CommonFirst = 3;
  localparam int unsigned CommonLast = 21;
  localparam int unsigned PartCount = 4;
  localparam int unsigned PartLen = 5;
  localparam int unsigned MuW = LevelW + 2;
  localparam int unsigned RawPhaseW = PhaseW + 2;
  localparam int unsigned ExpandW = 2 * MetricW;
  localparam logic [PeakW-1:0] LastPeak = PeakW'(BlockPeaks - 1);
  localparam ff_cand_metric_t MetricMax = '1;

  typedef enum logic [2:0] {
    MaskIdle,
    MaskTree,
    MaskCommon,
    MaskWindow,
    MaskPeak,
    MaskPush,
    MaskScan
  } state_e;

  typedef logic signed [MuW-1:0] mu_t;
  typedef logic signed [RawPhaseW-1:0] raw_phase_t;

  function automatic ff_cand_level_t level_max(ff_cand_level_t a, ff_cand_level_t b);
    return (a > b) ? a : b;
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
  logic [PeakW-1:0] peak_index_q;
  ff_cand_level_t [HistoryBins-1:0] history_q;
  ff_cand_level_t [PartCount-1:0] part_q;
  ff_cand_level_t common_q;
  ff_cand_level_t [BinsPerBlock-1:0] window_q;
  logic [LevelW:0] dominance_level_q;

  // peak under test, first stage
  logic keep_q;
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

  // the history holds the newest bin first
  ff_cand_level_t [HistoryBins-1:0] history_next;
  assign history_next = {
    history_q[HistoryBins-1-BinsPerBlock:0],
    event_bins_i[0],
    event_bins_i[1],
    event_bins_i[2],
    event_bins_i[3]
  };

  // window maxima, bin j of the block under test sits at history position 7 - j
  ff_cand_level_t [PartCount-1:0] part_next;
  ff_cand_level_t [BinsPerBlock-1:0] window_next;

  always_comb begin
    for (int unsigned p = 0; p < PartCount; p++) begin
      part_next[p] = '0;
      for (int unsigned i = 0; i < PartLen; i++) begin
        if (CommonFirst + PartLen * p + i <= CommonLast) begin
          part_next[p] = level_max(part_next[p], history_q[CommonFirst+PartLen*p+i]);
        end
      end
    end
    window_next[0] =
        level_max(level_max(common_q, history_q[22]), level_max(history_q[23], history_q[24]));
    window_next[1] =
        level_max(level_max(common_q, history_q[2]), level_max(history_q[22], history_q[23]));
    window_next[2] =
        level_max(level_max(common_q, history_q[1]), level_max(history_q[2], history_q[22]));
    window_next[3] =
        level_max(level_max(common_q, history_q[0]), level_max(history_q[1], history_q[2]));
  end

  // peak under test
  logic [Nid2W-1:0] peak_nid2;
  logic [BinW-1:0] peak_bin;
  ff_cand_peak_t peak;
  ff_cand_level_t peak_floor;
  logic [LevelW:0] peak_sum;

  assign peak_nid2  = Nid2W'(peak_index_q / BinsPerBlock);
  assign peak_bin   = BinW'(peak_index_q % BinsPerBlock);
  assign peak       = peak_q[buf_q][peak_nid2][peak_bin];
  assign peak_floor = floor_level_q[buf_q][peak_nid2];
  assign peak_sum   = (LevelW + 1)'(peak.level) + dominance_level_q;

  // second stage: metric, phase wrap and the operation
  ff_cand_metric_t metric;
  logic [ExpandW-1:0] expanded;
  raw_phase_t phase_wrapped;
  raw_phase_t period_raw;

  assign period_raw = raw_phase_t'(period_i[PhaseW-1:0]);
  assign expanded   = ExpandW'(MetricW'(256) + MetricW'(mu_q[7:0])) << mu_q[11:8];

  always_comb begin
    if (mu_q < 0) begin
      metric = '0;
    end else if (mu_q >= mu_t'(4096)) begin
      metric = MetricMax;
    end else begin
      metric = expanded[MetricW+7:8];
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
      op_in.timing = 2 * (scan_index_q + ff_pkg::ff_sidx_t'(NumLags));
    end else begin
      op_in.nid2   = op_nid2_q;
      op_in.metric = metric;
      op_in.phase  = ff_cand_phase_t'(phase_wrapped);
      op_in.timing = occurrence_q;
      op_in.hyp    = hyp_q;
    end
  end

  assign op_push = ((state_q == MaskPush) && keep_q) || (state_q == MaskScan);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q           <= MaskIdle;
      flush_q           <= 1'b0;
      buf_q             <= 1'b0;
      scan_index_q      <= '0;
      peak_index_q      <= '0;
      history_q         <= '0;
      part_q            <= '0;
      common_q          <= '0;
      window_q          <= '0;
      dominance_level_q <= '0;
      keep_q            <= 1'b0;
      op_nid2_q         <= '0;
      mu_q              <= '0;
      raw_phase_q       <= '0;
      occurrence_q      <= '0;
      hyp_q             <= '0;
    end else if (clear_i) begin
      state_q   <= MaskIdle;
      history_q <= '0;
    end else begin
      dominance_level_q <= (LevelW + 1)'(dominance_i) * (LevelW + 1)'(DbToLevel);

      unique case (state_q)
        MaskIdle: begin
          if (event_valid_i) begin
            flush_q      <= event_flush_i;
            buf_q        <= event_buf_i;
            scan_index_q <= event_index_i;
            history_q    <= history_next;
            peak_index_q <= '0;
            if (event_eval_i) begin
              state_q <= MaskTree;
            end else begin
              state_q <= state_e'(event_flush_i ? MaskIdle : MaskScan);
            end
          end
        end

        MaskTree: begin
          part_q  <= part_next;
          state_q <= MaskCommon;
        end

        MaskCommon: begin
          common_q <= level_max(level_max(part_q[0], part_q[1]), level_max(part_q[2], part_q[3]));
          state_q  <= MaskWindow;
        end

        MaskWindow: begin
          window_q <= window_next;
          state_q  <= MaskPeak;
        end

        MaskPeak: begin
          keep_q <= peak.valid && (peak_sum >= (LevelW + 1)'(window_q[peak_bin]));
          op_nid2_q <= peak_nid2;
          mu_q <= mu_t'(peak.level) - mu_t'(peak_floor) + mu_t'(MetricOffset);
          raw_phase_q  <= raw_phase_t'(phase_q[buf_q]) + raw_phase_t'(2 * peak.lag) -
              raw_phase_t'(PssDelay);
          occurrence_q <= 2 * (index_q[buf_q] + ff_pkg::ff_sidx_t'(peak.lag)) -
              ff_pkg::ff_sidx_t'(PssDelay);
          hyp_q <= peak.hyp;
          state_q <= MaskPush;
        end

        MaskPush: begin
          if (!keep_q || op_ready) begin
            peak_index_q <= peak_index_q + 1'b1;
            if (peak_index_q != LastPeak) begin
              state_q <= MaskPeak;
            end else if (flush_q) begin
              history_q <= '0;
              state_q   <= MaskIdle;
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

  assign unused = ^{period_i[ff_pkg::SampleIndexW-1:PhaseW], op_count, expanded[ExpandW-1:MetricW+8],
      expanded[7:0], phase_wrapped[RawPhaseW-1:PhaseW]};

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

endmodule
