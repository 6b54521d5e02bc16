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
  localparam int unsigned QMagBits = 14;
  localparam int unsigned ShiftW = 5;
  localparam int unsigned SquareW = 29;
  localparam int unsigned EnergyW = 36;
  localparam int unsigned PowerW = 33;
  localparam int unsigned RatioNumW = 56;
  localparam int unsigned RatioDenW = 48;
  localparam int unsigned PowerScale = 10;
  localparam int unsigned AntOffset = 128;
  localparam int unsigned SssWord = 39;
  localparam int unsigned PssWord = 96;
  localparam int unsigned NumBufs = ff_pkg::NumReBufs;
  localparam int unsigned LagW = 8;

  typedef enum logic [2:0] {
    StIdle,
    StScan,
    StGap,
    StStore,
    StCorr,
    StRatio,
    StDecide
  } state_e;

  typedef logic signed [ZW-1:0] z_t;
  typedef logic signed [QW-1:0] q_t;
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
  logic [1:0] pair_index;
  logic pair_store;
  logic signed [1:0][ZW-1:0] pair_re;
  logic signed [1:0][ZW-1:0] pair_im;

  logic [ZW-2:0] magnitude_q;
  logic [ShiftW-1:0] shift;
  logic q_valid_q;
  logic [1:0][QW-1:0] q_re_q;
  logic [1:0][QW-1:0] q_im_q;
  logic square_valid_q;
  logic [SquareW-1:0] square_q[4];
  logic sum_valid_q;
  logic [SquareW:0] sum_q[2];
  logic [EnergyW-1:0] energy_q;

  logic corr_done;
  power_t best_power;
  power_t second_power;
  power_t known_power;
  logic [8:0] best_nid1;
  logic [8:0] second_nid1;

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

  // cell timing of the retry with an excluded N_ID1
  logic measured;
  logic res_free;
  logic hand_off;
  logic hold_q;
  logic hold_d;
  logic kill_hold;
  logic corr_reading;
  logic time_busy;
  logic time_done;
  logic time_rebuf_valid;
  logic [7:0] time_rebuf_addr;
  logic signed [LagW-1:0] time_lag;

  assign unused_job = ^{job_i, thr_i.pss_quality_min, thr_i.dmrs_metric_min, thr_i.fine_half_range,
      thr_i.fft_advance, thr_i.exp_headroom, pair_index};
  assign tracking = cand_q.sync.cand.nid_known;
  assign kill_cand = state_q != StIdle && kill_i[cand_q.sync.cand.slot];
  assign kill_res = res_valid_q && kill_i[res_q.demod.sync.cand.slot];
  assign kill_hold = hold_q && kill_i[res_q.demod.sync.cand.slot];
  assign accept = in_valid_i && in_ready_o;
  assign start = accept;
  assign measured = !tracking && cand_q.sync.cand.exclude_valid;
  assign res_free = (!res_valid_q || res_ready_i) && !hold_q;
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
      if (state_q == StScan || state_q == StStore) begin
        read_q <= read_q + ReadW'(1);
      end
      if (state_q == StGap) begin
        gap_q <= gap_q + SweepGap'(1);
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

  // product shift from the scan sweep
  function automatic logic [ZW-2:0] magnitude(z_t value);
    return value[ZW-2:0] ^ {(ZW - 1) {value[ZW-1]}};
  endfunction

  function automatic logic [ShiftW-1:0] shift_of(logic [ZW-2:0] bits);
    logic [ShiftW-1:0] len;
    len = '0;
    for (int unsigned b = 0; b < ZW - 1; b++) begin
      if (bits[b]) begin
        len = ShiftW'(b + 1);
      end
    end
    return (len > ShiftW'(QMagBits)) ? len - ShiftW'(QMagBits) : '0;
  endfunction

  // the shift leaves every value within 15 bits, so the upper bits are sign copies
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic q_t narrow(z_t value, logic [ShiftW-1:0] sh);
    z_t rounded;
    if (sh == '0) begin
      rounded = value;
    end else begin
      rounded = (value + (z_t'(1) <<< (sh - ShiftW'(1)))) >>> sh;
    end
    return q_t'(rounded);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      magnitude_q <= '0;
    end else if (start) begin
      magnitude_q <= '0;
    end else if (pair_valid && !pair_store) begin
      magnitude_q <= magnitude_q | magnitude(pair_re[0]) | magnitude(pair_re[1]) |
          magnitude(pair_im[0]) | magnitude(pair_im[1]);
    end
  end

  assign shift = shift_of(magnitude_q);

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < 2; s++) begin
      q_re_q[s] <= narrow(pair_re[s], shift);
      q_im_q[s] <= narrow(pair_im[s], shift);
    end
  end

  // product energy
  always_ff @(posedge clk_i) begin
    for (int s = 0; s < 2; s++) begin
      square_q[2*s]   <= SquareW'($signed(q_re_q[s]) * $signed(q_re_q[s]));
      square_q[2*s+1] <= SquareW'($signed(q_im_q[s]) * $signed(q_im_q[s]));
      sum_q[s]        <= (SquareW + 1)'(square_q[2*s]) + (SquareW + 1)'(square_q[2*s+1]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      q_valid_q      <= 1'b0;
      square_valid_q <= 1'b0;
      sum_valid_q    <= 1'b0;
      energy_q       <= '0;
    end else if (start || kill_cand) begin
      q_valid_q      <= 1'b0;
      square_valid_q <= 1'b0;
      sum_valid_q    <= 1'b0;
      energy_q       <= '0;
    end else begin
      q_valid_q      <= pair_valid && pair_store;
      square_valid_q <= q_valid_q;
      sum_valid_q    <= square_valid_q;
      if (sum_valid_q) begin
        energy_q <= energy_q + EnergyW'(sum_q[0]) + EnergyW'(sum_q[1]);
      end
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
      .in_valid_i     (q_valid_q),
      .in_re_i        (q_re_q),
      .in_im_i        (q_im_q),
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

  assign ratio_in_valid = state_q == StRatio && ratio_issue_q != 2'd3 && !kill_cand;

  ff_sss_ratio #(
      .NumW(RatioNumW),
      .DenW(RatioDenW)
  ) u_ratio (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ratio_in_valid),
      .num_i      (ratio_num),
      .den_i      (RatioDenW'(energy_q)),
      .out_valid_o(ratio_out_valid),
      .ratio_o    (ratio)
  );

  always_ff @(posedge clk_i) begin
    if (state_q == StRatio && ratio_out_valid) begin
      metric_q[ratio_take_q] <= ratio;
    end
  end

  // decision
  assign metric = tracking ? metric_q[2] : metric_q[0];
  assign fail = metric < thr_i.sss_metric_min;
  assign second_id = tracking ? best_nid1 : second_nid1;
  assign second_metric = tracking ? metric_q[0] : metric_q[1];
  assign nid           = tracking ? cand_q.sync.cand.nid
      : {best_nid1, 1'b0} + 10'(best_nid1) + 10'(cand_q.sync.cand.nid2);

  ff_sss_time #(
      .Cfg(Cfg)
  ) u_time (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (kill_hold),
      .start_i      (hand_off && measured),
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

  // a measured candidate waits in the result register for its cell timing
  always_ff @(posedge clk_i) begin
    if (hand_off) begin
      res_q.demod         <= cand_q;
      res_q.nid           <= nid;
      res_q.sss_metric    <= metric;
      res_q.second_nid1   <= second_id;
      res_q.second_metric <= second_metric;
      res_q.second_valid  <= second_metric >= thr_i.sss_metric_min;
    end else if (hold_q && time_done) begin
      res_q.demod.sync.fine_timing <= res_q.demod.sync.fine_timing + ff_pkg::ff_sidx_t'(time_lag);
    end
  end

  always_comb begin
    res_valid_d = res_valid_q;
    hold_d      = hold_q;
    if (kill_res || (res_valid_q && res_ready_i)) begin
      res_valid_d = 1'b0;
    end
    if (kill_hold) begin
      hold_d = 1'b0;
    end else if (hold_q && time_done) begin
      hold_d      = 1'b0;
      res_valid_d = 1'b1;
    end
    if (hand_off) begin
      res_valid_d = !measured;
      hold_d      = measured;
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
      idle_q <= state_d == StIdle && !res_valid_d && !hold_d;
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

  a_one_reader :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(time_rebuf_valid && corr_reading))
  else $error("correlator and timing stage read in the same cycle");

  a_q_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !q_valid_q || ($signed(
      q_re_q[0]
  ) <= q_t'(1 << QMagBits) && $signed(
      q_re_q[0]
  ) >= -q_t'(1 << QMagBits)))
  else $error("product shift left a value outside 15 bits");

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

  a_hold_not_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hold_q |-> !res_valid_q && (time_busy || time_done))
  else $error("result offered before its cell timing");

  a_done_while_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) time_done |-> hold_q)
  else $error("cell timing without a held candidate");
`endif

endmodule
