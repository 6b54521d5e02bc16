module ff_cand_lag #(
    parameter type beat_t = ff_pss_pkg::ff_pss_out_t
) (
    input  logic                                                        clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertions sample the reset, no flop takes it as data
    input  logic                                                        rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                                                        clear_i,
    input  logic                                                        run_i,
    input  ff_pkg::ff_sidx_t                                            period_i,
    input  logic                        [                         15:0] cfar_i,
    input  logic                                                        pss_valid_i,
    output logic                                                        pss_ready_o,
    input  beat_t                                                       pss_i,
    output logic                                                        bin_write_o,
    output logic                                                        bin_buf_o,
    output logic                        [       ff_cand_pkg::Nid2W-1:0] bin_nid2_o,
    output logic                        [        ff_cand_pkg::BinW-1:0] bin_index_o,
    output ff_cand_pkg::ff_cand_peak_t                                  bin_peak_o,
    output logic                                                        region_write_o,
    output logic                                                        region_buf_o,
    output logic                        [       ff_cand_pkg::Nid2W-1:0] region_nid2_o,
    output ff_cand_pkg::ff_cand_level_t                                 region_level_o,
    output logic                                                        block_write_o,
    output logic                                                        block_buf_o,
    output ff_pkg::ff_sidx_t                                            block_index_o,
    output ff_cand_pkg::ff_cand_phase_t                                 block_phase_o,
    output logic                                                        event_valid_o,
    input  logic                                                        event_ready_i,
    output logic                                                        event_flush_o,
    output logic                                                        event_eval_o,
    output logic                                                        event_buf_o,
    output ff_pkg::ff_sidx_t                                            event_index_o,
    output ff_cand_pkg::ff_cand_level_t [ff_cand_pkg::BinsPerBlock-1:0] event_bins_o,
    input  logic                                                        mask_busy_i,
    output logic                                                        busy_o
);

  import ff_cand_pkg::*;

  localparam int unsigned BlockBeats = NumNid2 * (NumLags / LagsPerBeat);
  localparam int unsigned PositionW = 6;
  localparam int unsigned StepW = PhaseW + 1;
  localparam int unsigned BlockCountW = ff_pkg::SampleIndexW - LagW;
  localparam logic [LaneW-1:0] LastLane = '1;
  localparam logic [GroupW-1:0] LastGroup = '1;
  localparam logic [BinLagW-1:0] LastBinLag = '1;
  localparam logic [Nid2W-1:0] LastNid2 = Nid2W'(NumNid2 - 1);
  localparam logic [LagW-1:0] LastLag = '1;

  typedef enum logic [3:0] {
    StIdle,
    StFlushTail,
    StFlushEvent,
    StFlushWait,
    StPhase,
    StThrRequest,
    StThrWait,
    StLag,
    StDrain,
    StBlockEvent,
    StBlockWait
  } state_e;

  // last lag of a region stream, decided when its successor arrives
  typedef struct packed {
    logic valid;
    ff_cand_key_t key;
    ff_cand_level_t raised;
    logic candidate;
    logic [LagW-1:0] lag;
    logic [HypW-1:0] hyp;
    logic buffer;
  } tail_t;

  // strongest peak so far of the bin being filled
  typedef struct packed {
    logic valid;
    ff_cand_key_t key;
    ff_cand_level_t raised;
    logic [LagW-1:0] lag;
    logic [HypW-1:0] hyp;
  } best_t;

  typedef struct packed {
    logic first;
    logic last;
    logic [Nid2W-1:0] nid2;
    logic [LagW-1:0] lag;
    logic [HypW-1:0] hyp;
    logic buffer;
    ff_cand_exp_t exponent;
  } lag_info_t;

  state_e state_q;
  beat_t beat_q;
  logic [LaneW-1:0] lane_q;
  logic keep_q;
  logic in_block_q;
  logic chain_q;
  logic resume_q;
  logic have_phase_q;
  logic buffer_q;
  ff_pkg::ff_sidx_t last_index_q;
  ff_pkg::ff_sidx_t block_index_q;
  ff_cand_phase_t phase_q;
  logic [BlockCountW-1:0] remaining_q;
  logic [Nid2W-1:0] flush_nid2_q;
  logic [PositionW-1:0] position_q;

  // region thresholds
  logic thr_request;
  logic thr_valid;
  logic thr_enable;
  ff_cand_power_t thr_cfar;
  ff_cand_power_t thr_clip;
  ff_cand_level_t thr_level;
  logic pass_enable_q;
  ff_cand_power_t cfar_q;
  ff_cand_power_t clip_q;
  logic floor_busy;

  // lag pipeline
  logic s1_valid_q;
  lag_info_t s1_info_q;
  ff_cand_power_t s1_power_q;
  ff_cand_power_t s1_clipped_q;
  logic s1_pass_q;
  ff_cand_kept_t s1_kept_q;
  logic s2_valid_q;
  lag_info_t s2_info_q;
  ff_cand_key_t s2_key_q;
  logic s2_pass_q;
  ff_cand_raise_t s2_raise_q;
  logic [SumW-1:0] sum_q;
  logic s3_valid_q;
  lag_info_t s3_info_q;
  ff_cand_key_t s3_key_q;
  logic s3_pass_q;
  ff_cand_level_t s3_raised_q;

  tail_t tail_q[NumNid2];
  best_t best_q[NumNid2];
  ff_cand_level_t [BinsPerBlock-1:0] bins_q;

  // beat intake
  logic beat_take;
  logic block_start;
  logic region_start;
  logic contiguous;
  logic flush_due;
  logic lane_last;
  logic region_end;
  logic chain_ready;

  assign block_start  = (pss_i.nid2 == '0) && (pss_i.group == '0);
  assign region_start = pss_i.group == '0;
  assign contiguous   = pss_i.index == last_index_q + ff_pkg::ff_sidx_t'(NumLags);
  assign flush_due    = !run_i && chain_q && !in_block_q;
  assign lane_last    = lane_q == LastLane;
  assign region_end   = beat_q.group == LastGroup;

  // the next beat of a region follows the last lane of the previous one directly
  assign chain_ready  = (state_q == StLag) && lane_last && !region_end;
  assign pss_ready_o  = rst_ni && !clear_i && ((state_q == StIdle && !flush_due) || chain_ready);
  assign beat_take    = pss_valid_i && pss_ready_o;

  // phase catch-up step
  logic [BlockCountW-1:0] step;
  logic [StepW-1:0] phase_sum;
  logic [StepW-1:0] phase_next;

  assign step = (remaining_q > BlockCountW'(PhaseStepBlocks)) ? BlockCountW'(PhaseStepBlocks) :
      remaining_q;
  assign phase_sum = StepW'(phase_q) + (StepW'(step) << ff_pkg::BlockLenW);
  assign phase_next = (phase_sum >= StepW'(period_i)) ? phase_sum - StepW'(period_i) : phase_sum;

  ff_cand_floor u_floor (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_i          (clear_i),
      .cfar_i           (cfar_i),
      .thr_req_i        (thr_request),
      .thr_nid2_i       (beat_q.nid2),
      .thr_exp_i        (beat_q.exp),
      .thr_valid_o      (thr_valid),
      .thr_pass_enable_o(thr_enable),
      .thr_cfar_o       (thr_cfar),
      .thr_clip_o       (thr_clip),
      .thr_level_o      (thr_level),
      .update_i         (s2_valid_q && s2_info_q.last),
      .update_nid2_i    (s2_info_q.nid2),
      .update_exp_i     (s2_info_q.exponent),
      .update_mean_i    (ff_cand_power_t'(sum_q >> LagW)),
      .busy_o           (floor_busy)
  );

  assign thr_request = state_q == StThrRequest;

  // control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= StIdle;
      beat_q        <= '0;
      lane_q        <= '0;
      keep_q        <= 1'b0;
      in_block_q    <= 1'b0;
      chain_q       <= 1'b0;
      resume_q      <= 1'b0;
      have_phase_q  <= 1'b0;
      buffer_q      <= 1'b0;
      last_index_q  <= '0;
      block_index_q <= '0;
      phase_q       <= '0;
      remaining_q   <= '0;
      flush_nid2_q  <= '0;
      position_q    <= '0;
      pass_enable_q <= 1'b0;
      cfar_q        <= '0;
      clip_q        <= '0;
    end else if (clear_i) begin
      state_q      <= StIdle;
      lane_q       <= '0;
      keep_q       <= 1'b0;
      in_block_q   <= 1'b0;
      chain_q      <= 1'b0;
      resume_q     <= 1'b0;
      have_phase_q <= 1'b0;
      position_q   <= '0;
    end else begin
      if (beat_take) begin
        beat_q     <= pss_i;
        lane_q     <= '0;
        position_q <= (position_q == PositionW'(BlockBeats - 1)) ? '0 : position_q + 1'b1;
        if (pss_i.nid2 == LastNid2 && pss_i.group == LastGroup) begin
          in_block_q <= 1'b0;
        end else if (block_start) begin
          in_block_q <= 1'b1;
        end
      end

      unique case (state_q)
        StIdle: begin
          if (flush_due) begin
            state_q      <= StFlushTail;
            flush_nid2_q <= '0;
            resume_q     <= 1'b0;
          end else if (beat_take) begin
            if (block_start) begin
              keep_q <= run_i;
              if (run_i) begin
                block_index_q <= pss_i.index;
                remaining_q   <= BlockCountW'((pss_i.index - last_index_q) >> LagW);
                if (chain_q && !contiguous) begin
                  state_q      <= StFlushTail;
                  flush_nid2_q <= '0;
                  resume_q     <= 1'b1;
                end else begin
                  state_q <= StPhase;
                end
              end
            end else if (keep_q) begin
              state_q <= state_e'(region_start ? StThrRequest : StLag);
            end
          end
        end

        StFlushTail: begin
          flush_nid2_q <= flush_nid2_q + 1'b1;
          if (flush_nid2_q == LastNid2) begin
            state_q <= StFlushEvent;
          end
        end

        StFlushEvent: begin
          if (event_ready_i) begin
            state_q <= StFlushWait;
          end
        end

        StFlushWait: begin
          if (!mask_busy_i) begin
            chain_q <= 1'b0;
            state_q <= state_e'(resume_q ? StPhase : StIdle);
          end
        end

        // the first block after start or clear sets the phase reference
        StPhase: begin
          if (!have_phase_q) begin
            phase_q      <= '0;
            have_phase_q <= 1'b1;
            remaining_q  <= '0;
          end else if (remaining_q != '0) begin
            phase_q     <= ff_cand_phase_t'(phase_next);
            remaining_q <= remaining_q - step;
          end else begin
            state_q <= StThrRequest;
          end
        end

        StThrRequest: begin
          state_q <= StThrWait;
        end

        StThrWait: begin
          if (thr_valid) begin
            pass_enable_q <= thr_enable;
            cfar_q        <= thr_cfar;
            clip_q        <= thr_clip;
            state_q       <= StLag;
          end
        end

        StLag: begin
          lane_q <= lane_q + 1'b1;
          if (lane_last) begin
            if (region_end) begin
              state_q <= StDrain;
            end else if (!beat_take) begin
              state_q <= StIdle;
            end
          end
        end

        StDrain: begin
          if (!s1_valid_q && !s2_valid_q && !s3_valid_q) begin
            state_q <= state_e'((beat_q.nid2 == LastNid2) ? StBlockEvent : StIdle);
          end
        end

        StBlockEvent: begin
          if (event_ready_i) begin
            state_q <= StBlockWait;
          end
        end

        StBlockWait: begin
          if (!mask_busy_i) begin
            chain_q      <= 1'b1;
            buffer_q     <= !buffer_q;
            last_index_q <= block_index_q;
            state_q      <= StIdle;
          end
        end

        default: state_q <= StIdle;
      endcase
    end
  end

  // block and region records for the mask
  assign block_write_o  = (state_q == StPhase) && have_phase_q && (remaining_q == '0);
  assign block_buf_o    = buffer_q;
  assign block_index_o  = block_index_q;
  assign block_phase_o  = phase_q;
  assign region_write_o = (state_q == StThrWait) && thr_valid;
  assign region_buf_o   = buffer_q;
  assign region_nid2_o  = beat_q.nid2;
  assign region_level_o = thr_level;

  // events: the pending block sits in the other buffer
  assign event_valid_o = (state_q == StFlushEvent) || (state_q == StBlockEvent);
  assign event_flush_o = state_q == StFlushEvent;
  assign event_eval_o  = chain_q;
  assign event_buf_o   = !buffer_q;
  assign event_index_o = block_index_q;
  assign event_bins_o  = (state_q == StFlushEvent) ? '0 : bins_q;

  // stage 1: lane select, CFAR test, clip and kept amplitude
  ff_cand_power_t lane_power;
  logic [HypW-1:0] lane_hyp;
  ff_cand_clip_loss_t lane_clip_loss;
  ff_cand_power_t [LagsPerBeat-1:0] beat_power;
  logic [LagsPerBeat-1:0][HypW-1:0] beat_hyp;
  ff_cand_clip_loss_t [LagsPerBeat-1:0] beat_clip_loss;
  lag_info_t lane_info;

  assign beat_power     = beat_q.power;
  assign beat_hyp       = beat_q.hyp;
  assign beat_clip_loss = beat_q.clip_loss;
  assign lane_power     = beat_power[lane_q];
  assign lane_hyp       = beat_hyp[lane_q];
  assign lane_clip_loss = beat_clip_loss[lane_q];

  always_comb begin
    lane_info.first    = (beat_q.group == '0) && (lane_q == '0);
    lane_info.last     = region_end && lane_last;
    lane_info.nid2     = beat_q.nid2;
    lane_info.lag      = {beat_q.group, lane_q};
    lane_info.hyp      = lane_hyp;
    lane_info.buffer   = buffer_q;
    lane_info.exponent = beat_q.exp;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q   <= 1'b0;
      s1_info_q    <= '0;
      s1_power_q   <= '0;
      s1_clipped_q <= '0;
      s1_pass_q    <= 1'b0;
      s1_kept_q    <= '0;
      s2_valid_q   <= 1'b0;
      s2_info_q    <= '0;
      s2_key_q     <= '0;
      s2_pass_q    <= 1'b0;
      s2_raise_q   <= '0;
      sum_q        <= '0;
      s3_valid_q   <= 1'b0;
      s3_info_q    <= '0;
      s3_key_q     <= '0;
      s3_pass_q    <= 1'b0;
      s3_raised_q  <= '0;
    end else if (clear_i) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= state_q == StLag;
      if (state_q == StLag) begin
        s1_info_q    <= lane_info;
        s1_power_q   <= lane_power;
        s1_clipped_q <= (lane_power < clip_q) ? lane_power : clip_q;
        s1_pass_q    <= pass_enable_q && (lane_power > cfar_q);
        s1_kept_q    <= KeptW'(ClipFull) - KeptW'(lane_clip_loss);
      end

      // stage 2: key, region sum and raise
      s2_valid_q <= s1_valid_q;
      if (s1_valid_q) begin
        s2_info_q  <= s1_info_q;
        s2_key_q   <= power_key(s1_power_q, s1_info_q.exponent);
        s2_pass_q  <= s1_pass_q;
        s2_raise_q <= clip_raise(s1_kept_q);
        sum_q      <= (s1_info_q.first ? '0 : sum_q) + SumW'(s1_clipped_q);
      end

      // stage 3: raised level
      s3_valid_q <= s2_valid_q;
      if (s2_valid_q) begin
        s3_info_q   <= s2_info_q;
        s3_key_q    <= s2_key_q;
        s3_pass_q   <= s2_pass_q;
        s3_raised_q <= raise_level(key_level(s2_key_q), s2_raise_q);
      end
    end
  end

  // stage 4: local maximum, bin selection and bin maxima
  logic [Nid2W-1:0] tail_nid2;
  tail_t tail_sel;
  best_t best_sel;
  logic tail_decide;
  logic tail_close;
  logic current_greater;
  best_t best_offered;
  logic flush_step;

  // flat copies, Icarus selects no bits of a struct member
  logic [LagW-1:0] tail_lag;
  logic [LagW-1:0] current_lag;
  logic [BinW-1:0] current_bin;
  ff_pkg::ff_sidx_t take_index;
  ff_cand_clip_loss_t [LagsPerBeat-1:0] take_clip_loss;

  assign tail_lag       = tail_sel.lag;
  assign current_lag    = s3_info_q.lag;
  assign current_bin    = current_lag[LagW-1-:BinW];
  assign take_index     = pss_i.index;
  assign take_clip_loss = pss_i.clip_loss;
  assign flush_step     = state_q == StFlushTail;
  assign tail_nid2      = flush_step ? flush_nid2_q : s3_info_q.nid2;
  assign tail_sel       = tail_q[tail_nid2];
  assign best_sel       = best_q[tail_nid2];

  // a missing right neighbour at a flush counts as smaller
  always_comb begin
    tail_decide     = 1'b0;
    tail_close      = 1'b0;
    current_greater = 1'b1;
    if (tail_sel.valid) begin
      if (flush_step) begin
        tail_decide = tail_sel.candidate;
        tail_close  = 1'b1;
      end else begin
        tail_decide     = tail_sel.candidate && (tail_sel.key >= s3_key_q);
        tail_close      = tail_lag[BinLagW-1:0] == LastBinLag;
        current_greater = s3_key_q > tail_sel.key;
      end
    end
    best_offered = best_sel;
    if (tail_decide && (!best_sel.valid || tail_sel.key > best_sel.key)) begin
      best_offered.valid  = 1'b1;
      best_offered.key    = tail_sel.key;
      best_offered.raised = tail_sel.raised;
      best_offered.lag    = tail_sel.lag;
      best_offered.hyp    = tail_sel.hyp;
    end
  end

  // whole-entry updates of the per-N_ID2 registers
  tail_t tail_new;
  best_t best_new;

  always_comb begin
    tail_new           = '0;
    tail_new.valid     = 1'b1;
    tail_new.key       = s3_key_q;
    tail_new.raised    = s3_raised_q;
    tail_new.candidate = s3_pass_q && current_greater;
    tail_new.lag       = current_lag;
    tail_new.hyp       = s3_info_q.hyp;
    tail_new.buffer    = s3_info_q.buffer;
    best_new           = best_offered;
    if (current_lag[BinLagW-1:0] == '0) begin
      best_new = '0;
    end
  end

  assign bin_write_o = (s3_valid_q || flush_step) && tail_sel.valid && tail_close;
  assign bin_buf_o = tail_sel.buffer;
  assign bin_nid2_o = tail_nid2;
  assign bin_index_o = tail_lag[LagW-1-:BinW];
  assign bin_peak_o.valid = best_offered.valid;
  assign bin_peak_o.lag = best_offered.lag;
  assign bin_peak_o.hyp = best_offered.hyp;
  assign bin_peak_o.level = key_level(best_offered.key);
  assign bin_peak_o.raised = best_offered.raised;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bins_q <= '0;
      for (int unsigned n = 0; n < NumNid2; n++) begin
        tail_q[n] <= '0;
        best_q[n] <= '0;
      end
    end else if (clear_i) begin
      for (int unsigned n = 0; n < NumNid2; n++) begin
        tail_q[n] <= '0;
        best_q[n] <= '0;
      end
    end else begin
      if (flush_step) begin
        tail_q[tail_nid2] <= '0;
        best_q[tail_nid2] <= '0;
      end else if (s3_valid_q) begin
        tail_q[tail_nid2] <= tail_new;
        best_q[tail_nid2] <= best_new;
      end

      // bin maxima over all three regions of the block
      if (state_q == StPhase) begin
        bins_q <= '0;
      end else if (s3_valid_q && s3_raised_q > bins_q[current_bin]) begin
        bins_q[current_bin] <= s3_raised_q;
      end
    end
  end

  assign busy_o = (state_q != StIdle) || flush_due || s1_valid_q || s2_valid_q || s3_valid_q ||
      floor_busy;

  logic unused;

  assign unused = ^{beat_q.last, s2_info_q.first, s3_info_q.first, s3_info_q.last,
      s3_info_q.exponent, phase_next[PhaseW],
      take_index[ff_pkg::SampleIndexW-1:LagW]};

  // assertions
  ff_cand_level_t s3_level;

  assign s3_level = key_level(s3_key_q);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !beat_take || ({pss_i.nid2, pss_i.group} == position_q))
  else $error("lag beats out of N_ID2 and group order");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(beat_take && block_start) || (take_index[LagW-1:0] == '0))
  else $error("block index not a multiple of 128");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(beat_take && !block_start) || (pss_i.index == beat_q.index))
  else $error("index changed inside a block");

  for (genvar i = 0; i < LagsPerBeat; i++) begin : gen_clip_loss
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !beat_take || (take_clip_loss[i] <= ClipLossW'(ClipLossMax)))
    else $error("clip loss above 127 per sample of a lag window");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !s2_valid_q || (s2_raise_q <= RaiseW'(RaiseMax)))
  else $error("lag raise above 42 dB");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !s3_valid_q || ((s3_raised_q >= s3_level) && (s3_raised_q - s3_level <= LevelW'(RaiseMax))))
  else $error("raised level not within 42 dB over the level");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !flush_step || !tail_sel.valid || (tail_sel.lag == LastLag))
  else $error("flush of a region that did not end");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(s3_valid_q && tail_sel.valid && tail_close) || (current_lag[BinLagW-1:0] == '0))
  else $error("bin closed by a lag that does not open the next bin");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !run_i || ((period_i >= ff_pkg::ff_sidx_t'(PhaseStepBlocks * ff_pkg::BlockLen)) &&
      (period_i < (ff_pkg::ff_sidx_t'(1) << PhaseW))))
  else $error("burst period outside 16,384 to 2^24 - 1");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(state_q == StLag && lane_last &&
      region_end && beat_take))
  else $error("beat taken at a region end");

endmodule
