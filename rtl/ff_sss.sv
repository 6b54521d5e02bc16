module ff_sss #(
    parameter ff_pkg::ff_cfg_t Cfg = ff_pkg::FfCfgBuild,
    parameter type demod_res_t = ff_pkg::ff_demod_res_t,
    parameter type sss_res_t = ff_pkg::ff_sss_res_t,
    parameter type rebuf_req_t = ff_pkg::ff_rebuf_req_t
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  ff_pkg::ff_job_par_t          job_i,
    input  ff_pkg::ff_thresholds_t       thr_i,
    input  logic                         in_valid_i,
    output logic                         in_ready_o,
    input  demod_res_t                   in_i,
    output logic                         rebuf_valid_o,
    output rebuf_req_t                   rebuf_req_o,
    input  ff_pkg::ff_iq16_t       [7:0] rebuf_rdata_i,
    output logic                         res_valid_o,
    input  logic                         res_ready_i,
    output sss_res_t                     res_o,
    output ff_pkg::ff_end_t              end_o,
    output logic                   [2:0] rebuf_free_o,
    input  ff_pkg::ff_slot_mask_t        kill_i,
    output logic                         idle_o
);

  localparam bit Rx2 = ff_pkg::cfg_rx2(Cfg);
  localparam int unsigned ReadsPerSweep = 64;
  localparam int unsigned ReadW = 6;
  localparam int unsigned ReadLatency = 2;
  localparam int unsigned SweepGap = 2;
  localparam int unsigned ZW = 34;
  localparam int unsigned QW = 16;
  localparam int unsigned EnergyW = 40;
  localparam int unsigned PowerW = 33;
  localparam int unsigned SecondPowerW = 36;
  localparam int unsigned RatioNumW = 56;
  localparam int unsigned RatioDenW = 48;
  localparam int unsigned PowerScale = 10;
  localparam int unsigned AntOffset = 128;
  localparam int unsigned SssWord = 39;
  localparam int unsigned PssWord = 96;
  localparam int unsigned NumBufs = ff_pkg::NumReBufs;
  localparam int unsigned LagW = 8;
  localparam int unsigned PairsPerGroup = 4;
  localparam int unsigned InFlightW = 3;

  typedef enum logic [2:0] {
    StIdle,
    StScan,
    StGap,
    StStore,
    StCorr,
    StRatio,
    StDecide
  } state_e;

  typedef logic [PowerW-1:0] power_t;

  state_e state_q;
  state_e state_d;
  logic res_valid_d;
  demod_res_t cand_q;
  logic [ReadW-1:0] read_q;
  logic [SweepGap-1:0] gap_q;

  // read data tags, two cycles behind the request
  logic [ReadLatency-1:0] rd_valid_q;
  logic [ReadLatency-1:0] rd_store_q;
  logic [ReadLatency-1:0][ReadW-1:0] rd_index_q;

  logic word_valid;
  logic [1:0] word_kind;
  logic word_last;
  ff_pkg::ff_iq16_t [7:0] word;

  logic pair_valid;
  logic pair_live;
  logic [1:0] pair_index;
  logic pair_store;
  logic group_in;
  logic [InFlightW-1:0] prod_pairs_q;
  logic [InFlightW-1:0] prod_pairs_d;
  logic [InFlightW-1:0] stale_pairs_q;
  logic signed [1:0][ZW-1:0] pair_re;
  logic signed [1:0][ZW-1:0] pair_im;

  logic r_valid;
  logic [1:0][QW-1:0] r_re;
  logic [1:0][QW-1:0] r_im;
  logic [EnergyW-1:0] energy;

  logic corr_done;
  power_t best_power;
  power_t second_power;
  power_t known_power;
  logic [8:0] best_nid1;
  logic [8:0] second_nid1;

  // second metric on the stored products with the best N_ID1 cancelled
  logic search_first;
  logic post_start;
  logic post_flush;
  logic post_busy;
  logic post_done;
  logic [ff_pkg::SlotW-1:0] post_slot_q;
  logic [SecondPowerW-1:0] post_power;
  logic [EnergyW-1:0] post_energy;
  logic post_replay_valid;
  logic [1:0][QW-1:0] post_replay_re;
  logic [1:0][QW-1:0] post_replay_im;
  logic post_ratio_q;
  logic post_ready_q;
  logic [15:0] post_metric_q;
  logic second_hold_q;
  logic second_hold_d;
  logic kill_second;
  logic second_wait;
  logic post_metric_valid;
  logic post_now;
  logic [15:0] post_metric;
  logic [9:0] excluded_nid;

  logic ratio_in_valid;
  logic [RatioNumW-1:0] ratio_num;
  logic ratio_out_valid;
  logic [15:0] ratio;
  logic [1:0] ratio_issue_q;
  logic [1:0] ratio_take_q;
  logic [15:0] metric_q[3];

  logic kill_cand;
  logic kill_res;
  logic accept;
  logic tracking;
  logic fail;
  logic [9:0] nid;
  logic [15:0] metric;
  logic [8:0] second_id;
  logic [15:0] second_metric;
  logic res_valid_q;
  sss_res_t res_q;
  ff_pkg::ff_end_t end_q;
  logic [NumBufs-1:0] free_q;
  logic idle_q;
  logic start;
  logic unused_job;

  // cell timing of a measured candidate
  logic retry;
  logic second_valid;
  logic measured;
  logic time_start;
  logic res_free;
  logic hand_off;
  logic hold_q;
  logic hold_d;
  logic held;
  logic kill_hold;
  logic corr_reading;
  logic time_busy;
  logic time_done;
  logic time_rebuf_valid;
  logic [7:0] time_rebuf_addr;
  logic signed [LagW-1:0] time_lag;

  assign unused_job = ^{job_i, thr_i.pss_quality_min, thr_i.dmrs_metric_min, thr_i.fft_advance,
      thr_i.fine_half_range, thr_i.exp_headroom};
  assign tracking = cand_q.sync.cand.nid_known;
  assign kill_cand = state_q != StIdle && kill_i[cand_q.sync.cand.slot];
  assign kill_res = res_valid_q && kill_i[res_q.demod.sync.cand.slot];
  assign kill_hold = hold_q && kill_i[res_q.demod.sync.cand.slot];
  assign accept = in_valid_i && in_ready_o;
  assign start = accept;
  assign retry = !tracking && cand_q.sync.cand.exclude_valid;
  assign search_first = !tracking && !cand_q.sync.cand.exclude_valid;
  assign kill_second = second_hold_q && kill_i[res_q.demod.sync.cand.slot];
  assign res_free = (!res_valid_q || res_ready_i) && !hold_q && !second_hold_q;
  assign hand_off = state_q == StDecide && !kill_cand && !fail && res_free;

  // control
  always_comb begin
    state_d = state_q;
    if (kill_cand) begin
      state_d = StIdle;
    end else begin
      unique case (state_q)
        StIdle: begin
          if (accept) begin
            state_d = StScan;
          end
        end
        StScan: begin
          if (read_q == ReadW'(ReadsPerSweep - 1)) begin
            state_d = StGap;
          end
        end
        StGap: begin
          if (gap_q == SweepGap'(SweepGap - 1)) begin
            state_d = StStore;
          end
        end
        StStore: begin
          if (read_q == ReadW'(ReadsPerSweep - 1)) begin
            state_d = StCorr;
          end
        end
        StCorr: begin
          if (corr_done) begin
            state_d = StRatio;
          end
        end
        StRatio: begin
          if (ratio_out_valid && ratio_take_q == 2'd2) begin
            state_d = StDecide;
          end
        end
        StDecide: begin
          if (fail || res_free) begin
            state_d = StIdle;
          end
        end
        default: state_d = StIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= StIdle;
      read_q        <= '0;
      gap_q         <= '0;
      ratio_issue_q <= '0;
      ratio_take_q  <= '0;
    end else begin
      state_q <= state_d;
      if (kill_cand) begin
        read_q <= '0;
        gap_q  <= '0;
      end else begin
        if (state_q == StScan || state_q == StStore) begin
          read_q <= read_q + ReadW'(1);
        end
        if (state_q == StGap) begin
          gap_q <= gap_q + SweepGap'(1);
        end
      end
      if (state_q != StRatio) begin
        ratio_issue_q <= '0;
        ratio_take_q  <= '0;
      end else begin
        if (ratio_issue_q != 2'd3) begin
          ratio_issue_q <= ratio_issue_q + 2'd1;
        end
        if (ratio_out_valid) begin
          ratio_take_q <= ratio_take_q + 2'd1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      cand_q <= in_i;
    end
  end

  // RE buffer reads: Y and H of antenna 0, then of antenna 1, per group of 8 subcarriers
  assign corr_reading = state_q == StScan || state_q == StStore;

  always_comb begin
    rebuf_req_o = '0;
    if (corr_reading) begin
      rebuf_req_o.buffer = cand_q.rebuf;
      unique case (read_q[1:0])
        2'd0: rebuf_req_o.addr = 8'(SssWord) + 8'(read_q[ReadW-1:2]);
        2'd1: rebuf_req_o.addr = 8'(PssWord) + 8'(read_q[ReadW-1:2]);
        2'd2: rebuf_req_o.addr = 8'(AntOffset + SssWord) + 8'(read_q[ReadW-1:2]);
        default: rebuf_req_o.addr = 8'(AntOffset + PssWord) + 8'(read_q[ReadW-1:2]);
      endcase
    end else begin
      rebuf_req_o.buffer = res_q.demod.rebuf;
      rebuf_req_o.addr   = time_rebuf_addr;
    end
  end

  assign rebuf_valid_o = (corr_reading && !kill_cand && (Rx2 || !read_q[1])) || time_rebuf_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= '0;
    end else if (kill_cand) begin
      rd_valid_q <= '0;
    end else begin
      rd_valid_q <= {rd_valid_q[0], state_q == StScan || state_q == StStore};
    end
  end

  always_ff @(posedge clk_i) begin
    rd_store_q <= {rd_store_q[0], state_q == StStore};
    rd_index_q <= {rd_index_q[0], read_q};
  end

  assign word_valid = rd_valid_q[ReadLatency-1];
  assign word_kind  = rd_index_q[ReadLatency-1][1:0];
  assign word_last  = rd_index_q[ReadLatency-1][ReadW-1:2] == '1;
  assign word       = (Rx2 || !word_kind[1]) ? rebuf_rdata_i : '0;

  ff_sss_prod #(
      .TagW(1)
  ) u_prod (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .word_valid_i(word_valid),
      .word_kind_i (word_kind),
      .word_last_i (word_last),
      .word_tag_i  (rd_store_q[ReadLatency-1]),
      .word_i      (word),
      .pair_valid_o(pair_valid),
      .pair_index_o(pair_index),
      .pair_tag_o  (pair_store),
      .pair_re_o   (pair_re),
      .pair_im_o   (pair_im)
  );

  // count the pairs that a kill leaves in the product pipeline and drop them as they leave,
  // because it has no flush and with the unit clock gated they can leave after the next start
  assign group_in = word_valid && word_kind == 2'(PairsPerGroup - 1);
  assign prod_pairs_d = prod_pairs_q + (group_in ? InFlightW'(PairsPerGroup) : '0)
      - InFlightW'(pair_valid);
  assign pair_live = pair_valid && stale_pairs_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prod_pairs_q  <= '0;
      stale_pairs_q <= '0;
    end else begin
      prod_pairs_q <= prod_pairs_d;
      if (kill_cand) begin
        stale_pairs_q <= prod_pairs_d;
      end else if (pair_valid && stale_pairs_q != '0) begin
        stale_pairs_q <= stale_pairs_q - InFlightW'(1);
      end
    end
  end

  // cancellation of the excluded cell, and the replay for the second metric
  assign excluded_nid = {cand_q.sync.cand.exclude_nid1, 1'b0} + 10'(cand_q.sync.cand.exclude_nid1)
      + 10'(cand_q.sync.cand.nid2);
  assign post_start = corr_done && search_first && !kill_cand;
  assign post_flush = post_busy && (kill_i[post_slot_q]
      || (state_q == StDecide && fail && search_first));

  ff_sss_resid u_resid (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .main_flush_i     (kill_cand),
      .main_start_i     (start),
      .main_load_i      (state_q == StGap && gap_q == '0),
      .main_enable_i    (retry),
      .main_nid_i       (excluded_nid),
      .main_spare_i     (retry),
      .pair_valid_i     (pair_live),
      .pair_index_i     (pair_index),
      .pair_store_i     (pair_store),
      .pair_re_i        (pair_re),
      .pair_im_i        (pair_im),
      .post_flush_i     (post_flush),
      .post_start_i     (post_start),
      .post_cancel_nid_i({best_nid1, 1'b0} + 10'(best_nid1) + 10'(cand_q.sync.cand.nid2)),
      .post_second_nid_i({second_nid1, 1'b0} + 10'(second_nid1) + 10'(cand_q.sync.cand.nid2)),
      .post_valid_i     (post_replay_valid),
      .post_re_i        (post_replay_re),
      .post_im_i        (post_replay_im),
      .out_valid_o      (r_valid),
      .out_re_o         (r_re),
      .out_im_o         (r_im),
      .energy_o         (energy),
      .post_busy_o      (post_busy),
      .post_done_o      (post_done),
      .post_power_o     (post_power),
      .post_energy_o    (post_energy)
  );

  always_ff @(posedge clk_i) begin
    if (post_start) begin
      post_slot_q <= cand_q.sync.cand.slot;
    end
  end

  ff_sss_corr u_corr (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (kill_cand),
      .start_i        (start),
      .nid2_i         (start ? in_i.sync.cand.nid2 : cand_q.sync.cand.nid2),
      .exclude_valid_i(cand_q.sync.cand.exclude_valid),
      .exclude_nid1_i (cand_q.sync.cand.exclude_nid1),
      .known_valid_i  (tracking),
      .known_nid_i    (cand_q.sync.cand.nid),
      .in_valid_i     (r_valid),
      .in_re_i        (r_re),
      .in_im_i        (r_im),
      .post_flush_i   (post_flush),
      .post_start_i   (post_start),
      .post_valid_o   (post_replay_valid),
      .post_re_o      (post_replay_re),
      .post_im_o      (post_replay_im),
      .done_o         (corr_done),
      .best_power_o   (best_power),
      .best_nid1_o    (best_nid1),
      .second_power_o (second_power),
      .second_nid1_o  (second_nid1),
      .known_power_o  (known_power)
  );

  // metrics of the best, the second and the known N_ID1 in turn
  always_comb begin
    unique case (ratio_issue_q)
      2'd0: ratio_num = RatioNumW'(best_power) << PowerScale;
      2'd1: ratio_num = RatioNumW'(second_power) << PowerScale;
      default: ratio_num = RatioNumW'(known_power) << PowerScale;
    endcase
  end

  // the replay ends long after the decision and long before the next one, so the two never
  // share a cycle of the ratio unit (a_ratio_shared)
  assign ratio_in_valid = (state_q == StRatio && ratio_issue_q != 2'd3 && !kill_cand)
      || (post_done && !post_flush);

  ff_sss_ratio #(
      .NumW(RatioNumW),
      .DenW(RatioDenW)
  ) u_ratio (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ratio_in_valid),
      .num_i      (post_done ? RatioNumW'(post_power) << PowerScale : ratio_num),
      .den_i      (post_done ? RatioDenW'(post_energy) : RatioDenW'(energy)),
      .out_valid_o(ratio_out_valid),
      .ratio_o    (ratio)
  );

  always_ff @(posedge clk_i) begin
    if (state_q == StRatio && ratio_out_valid) begin
      metric_q[ratio_take_q] <= ratio;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      post_ratio_q  <= 1'b0;
      post_ready_q  <= 1'b0;
      post_metric_q <= '0;
    end else if (post_flush || post_start) begin
      post_ratio_q  <= 1'b0;
      post_ready_q  <= 1'b0;
      post_metric_q <= '0;
    end else begin
      if (post_done) begin
        post_ratio_q <= 1'b1;
      end else if (post_ratio_q && ratio_out_valid) begin
        post_ratio_q  <= 1'b0;
        post_ready_q  <= 1'b1;
        post_metric_q <= ratio;
      end
    end
  end

  assign post_metric_valid = post_ratio_q && ratio_out_valid;
  assign post_now = post_ready_q || post_metric_valid;
  assign post_metric = post_metric_valid ? ratio : post_metric_q;
  assign second_wait = search_first && !post_now;

  // decision
  assign metric = tracking ? metric_q[2] : metric_q[0];
  assign fail = metric < thr_i.sss_metric_min;
  assign second_id = tracking ? best_nid1 : second_nid1;
  assign second_metric = tracking ? metric_q[0] : search_first ? post_metric : metric_q[1];
  assign nid           = tracking ? cand_q.sync.cand.nid
      : {best_nid1, 1'b0} + 10'(best_nid1) + 10'(cand_q.sync.cand.nid2);
  assign second_valid = second_metric >= thr_i.sss_metric_min;

  // every passing search candidate starts its timing stage at the decision, before its m_2
  assign measured = !tracking;
  assign time_start = hand_off && measured;

  ff_sss_time #(
      .Cfg(Cfg)
  ) u_time (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (kill_hold),
      .start_i      (time_start),
      .nid_i        (nid),
      .fraction_i   (thr_i.fine_peak_fraction),
      .block_i      (corr_reading),
      .rebuf_valid_o(time_rebuf_valid),
      .rebuf_addr_o (time_rebuf_addr),
      .rebuf_rdata_i(rebuf_rdata_i),
      .busy_o       (time_busy),
      .done_o       (time_done),
      .lag_o        (time_lag)
  );

  // a measured candidate waits in the result register for its cell timing, and a search
  // candidate without an exclusion also for its second metric
  always_ff @(posedge clk_i) begin
    if (hand_off) begin
      res_q.demod         <= cand_q;
      res_q.nid           <= nid;
      res_q.sss_metric    <= metric;
      res_q.second_nid1   <= second_id;
      res_q.second_metric <= second_metric;
      res_q.second_valid  <= second_valid;
    end else begin
      if (hold_q && time_done) begin
        res_q.demod.sync.fine_timing <= res_q.demod.sync.fine_timing + ff_pkg::ff_sidx_t'(time_lag);
      end
      if (second_hold_q && post_metric_valid) begin
        res_q.second_metric <= ratio;
        res_q.second_valid  <= ratio >= thr_i.sss_metric_min;
      end
    end
  end

  assign held = hold_q || second_hold_q;

  always_comb begin
    res_valid_d   = res_valid_q;
    hold_d        = hold_q;
    second_hold_d = second_hold_q;
    if (kill_res || (res_valid_q && res_ready_i)) begin
      res_valid_d = 1'b0;
    end
    if (kill_hold || (hold_q && time_done)) begin
      hold_d = 1'b0;
    end
    if (kill_second || (second_hold_q && post_metric_valid)) begin
      second_hold_d = 1'b0;
    end
    if (held && !kill_hold && !kill_second && !hold_d && !second_hold_d) begin
      res_valid_d = 1'b1;
    end
    if (hand_off) begin
      res_valid_d   = !measured;
      hold_d        = measured;
      second_hold_d = second_wait;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      second_hold_q <= 1'b0;
    end else begin
      second_hold_q <= second_hold_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_valid_q <= 1'b0;
      hold_q      <= 1'b0;
      end_q       <= '0;
      free_q      <= '0;
      idle_q      <= 1'b1;
    end else begin
      res_valid_q <= res_valid_d;
      hold_q      <= hold_d;
      end_q       <= '0;
      free_q      <= '0;
      if (state_q == StDecide && !kill_cand && fail) begin
        end_q.valid <= 1'b1;
        end_q.slot  <= cand_q.sync.cand.slot;
        end_q.code  <= ff_pkg::EndIdentityFail;
        free_q      <= NumBufs'(1) << cand_q.rebuf;
      end
      idle_q <= state_d == StIdle && !res_valid_d && !hold_d && !second_hold_d && !post_busy
          && !post_ratio_q;
    end
  end

  assign in_ready_o   = state_q == StIdle;
  assign res_valid_o  = res_valid_q;
  assign res_o        = res_q;
  assign end_o        = end_q;
  assign rebuf_free_o = free_q;
  assign idle_o       = idle_q;

  // assertions
  a_free_with_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (free_q != '0) == (end_q.valid && end_q.code == ff_pkg::EndIdentityFail))
  else $error("RE buffer free without an identity-failure end");

  a_free_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (free_q & (free_q - NumBufs'(1))) == '0)
  else $error("more than one RE buffer freed");

  a_no_read_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(rebuf_valid_o && state_q == StIdle && !hold_q))
  else $error("RE buffer read without a candidate");

  a_pair_in_sweep :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !pair_live || (pair_store ? (
      state_q == StStore || state_q == StCorr) : (
      state_q == StScan || state_q == StGap || state_q == StStore)))
  else $error("product pair outside the sweep of its candidate");

  a_pairs_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!pair_valid || prod_pairs_q != '0) && stale_pairs_q <= prod_pairs_q)
  else $error("product pipeline count lost a pair");

  a_one_reader :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(time_rebuf_valid && corr_reading))
  else $error("correlator and timing stage read in the same cycle");

  a_ratio_shared :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(state_q == StRatio && (post_done || post_ratio_q)))
  else $error("second metric and decision in the ratio unit together");

  // Icarus 13 cannot parse an implication and checks no concurrent assertion
`ifndef __ICARUS__
  a_res_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      res_valid_q && !res_ready_i && !kill_res |=> res_valid_q && $stable(
      res_q
  ))
  else $error("SSS result changed before it was taken");

  a_ready_only_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_ready_o |-> state_q == StIdle)
  else $error("input ready while a candidate is held");

  a_second_not_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      second_hold_q |-> !res_valid_q && (post_busy || post_ratio_q))
  else $error("result offered before its second metric");

  a_hold_not_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hold_q |-> !res_valid_q && (time_busy || time_done))
  else $error("result offered before its cell timing");

  a_done_while_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) time_done |-> hold_q)
  else $error("cell timing without a held candidate");

  a_time_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) time_start |-> !time_busy && !hold_q)
  else $error("timing stage started while busy");

  a_second_before_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) second_hold_q |-> hold_q)
  else $error("second metric later than the cell timing");

  a_busy_while_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) time_busy |-> hold_q)
  else $error("timing stage running without a held candidate");
`endif

endmodule
