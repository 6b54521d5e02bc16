module ff_dmrs #(
    parameter ff_pkg::ff_cfg_t Cfg = ff_pkg::FfCfgBuild,
    parameter type sss_res_t = ff_pkg::ff_sss_res_t,
    parameter type dmrs_res_t = ff_pkg::ff_dmrs_res_t,
    parameter type rebuf_req_t = ff_pkg::ff_rebuf_req_t,
    parameter type soft_beat_t = ff_pkg::ff_soft_beat_t
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  ff_pkg::ff_job_par_t          job_i,
    input  ff_pkg::ff_thresholds_t       thr_i,
    input  logic                         in_valid_i,
    output logic                         in_ready_o,
    input  sss_res_t                     in_i,
    output logic                         rebuf_valid_o,
    output rebuf_req_t                   rebuf_req_o,
    input  ff_pkg::ff_iq16_t       [7:0] rebuf_rdata_i,
    output logic                         res_valid_o,
    input  logic                         res_ready_i,
    output dmrs_res_t                    res_o,
    output logic                         soft_valid_o,
    input  logic                         soft_ready_i,
    output soft_beat_t                   soft_o,
    output ff_pkg::ff_end_t              end_o,
    output logic                   [2:0] rebuf_free_o,
    input  ff_pkg::ff_slot_mask_t        kill_i,
    output logic                         idle_o
);

  localparam bit Rx2 = ff_pkg::cfg_rx2(Cfg);
  localparam int unsigned NumAnt = ff_pkg::cfg_num_ant(Cfg);
  localparam int unsigned NumHyp = 8;
  localparam int unsigned NumBufs = ff_pkg::NumReBufs;
  localparam int unsigned ValW = 16;
  localparam int unsigned CorrW = 26;
  localparam int unsigned EnergyW = 44;
  localparam int unsigned PowerW = 44;
  localparam int unsigned RotW = 19;
  localparam int unsigned CordicInW = 18;
  localparam int unsigned GoldW = 31;
  localparam int unsigned SlotCntW = 8;
  localparam int unsigned PilotSlots = 208;
  localparam int unsigned ChanLastPos = 29;
  localparam int unsigned EdgeLow = 6;
  localparam int unsigned EdgeHigh = 24;
  localparam int unsigned DenseLast = 22;
  localparam int unsigned SumW = 20;
  localparam int unsigned EqPositions = 72;
  localparam int unsigned EqPeriod = 8;
  localparam int unsigned DrainCycles = 16;
  localparam int unsigned KW = 17;
  localparam int unsigned HypPowerW = 2 * KW;
  localparam int unsigned RatioNumW = 56;
  localparam int unsigned RatioDenW = 48;
  localparam int unsigned SoftW = ff_pkg::SoftBitW;
  localparam int unsigned ValuesPerPosition = 12;
  localparam int unsigned CfoMult = 7654;
  localparam int unsigned CfoShift = 18;
  localparam int unsigned PowerExpBias = 32;
  localparam int unsigned FieldW = 32;
  localparam int unsigned RotUnit = 16384;

  typedef enum logic [3:0] {
    StIdle,
    StSetup,
    StScan,
    StScanDrain,
    StPilot,
    StPilotDrain,
    StDetect,
    StRatio,
    StVector,
    StRotate,
    StChan,
    StChanDrain,
    StEqual,
    StEqDrain
  } state_e;

  localparam logic [1:0] SweepScan = 2'd0;
  localparam logic [1:0] SweepPilot = 2'd1;
  localparam logic [1:0] SweepChan = 2'd2;
  localparam logic [1:0] SweepEqual = 2'd3;

  typedef logic [7:0][1:0][ValW-1:0] nword_t;
  typedef logic signed [CorrW-1:0] corr_t;

  function automatic logic [5:0] bitlen_value(logic [PowerW-1:0] value);
    logic [5:0] len;
    len = '0;
    for (int unsigned b = 0; b < PowerW; b++) begin
      if (value[b]) begin
        len = 6'(b + 1);
      end
    end
    return len;
  endfunction

  function automatic logic [CorrW-2:0] magnitude_bits(corr_t value);
    return value[CorrW-2:0] ^ {(CorrW - 1) {value[CorrW-1]}};
  endfunction

  function automatic logic [4:0] bitlen_magnitude(logic [CorrW-2:0] bits);
    logic [4:0] len;
    len = '0;
    for (int unsigned b = 0; b < CorrW - 1; b++) begin
      if (bits[b]) begin
        len = 5'(b + 1);
      end
    end
    return len;
  endfunction


  state_e state_q;
  state_e state_d;
  sss_res_t cand_q;
  logic [SlotCntW-1:0] slot_q;
  logic [6:0] pos_q;
  logic [2:0] phase_q;
  logic [4:0] wait_q;
  logic [3:0] hyp_q;
  logic [2:0] best_hyp_q;
  logic kill_cand;
  logic kill_now;
  logic accept;
  logic [1:0] v;
  logic unused;

  assign accept    = in_valid_i && in_ready_o;
  assign v         = cand_q.nid[1:0];
  assign kill_cand = state_q != StIdle && kill_i[cand_q.demod.sync.cand.slot];
  assign kill_now  = kill_cand;

  // reads, scan and normalization
  logic [1:0] rd_sweep;
  logic rd_running;
  logic rd_active;
  logic [7:0] rd_addr;
  logic credit_ok;
  logic signed [4:0] norm_shift;
  logic nw_valid_q;
  logic [1:0] nw_sweep_q;
  logic [1:0] nw_part_q;
  logic [1:0] nw_slot_q;
  logic [4:0] nw_pos_q;
  logic nw_ant_q;
  logic [1:0] nw_sym_q;
  logic nw_last_q;
  nword_t nw_word_q;

  always_comb begin
    rd_running = 1'b1;
    unique case (state_q)
      StScan:  rd_sweep = SweepScan;
      StPilot: rd_sweep = SweepPilot;
      StChan:  rd_sweep = SweepChan;
      StEqual: rd_sweep = SweepEqual;
      default: begin
        rd_sweep   = SweepScan;
        rd_running = 1'b0;
      end
    endcase
  end

  ff_dmrs_read #(
      .Rx2(Rx2)
  ) u_read (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (kill_cand),
      .clear_i      (accept),
      .active_i     (rd_running),
      .sweep_i      (rd_sweep),
      .slot_i       (slot_q),
      .pos_i        (pos_q),
      .phase_i      (phase_q),
      .credit_ok_i  (credit_ok),
      .rd_active_o  (rd_active),
      .rebuf_valid_o(rebuf_valid_o),
      .rebuf_addr_o (rd_addr),
      .rebuf_rdata_i(rebuf_rdata_i),
      .norm_shift_o (norm_shift),
      .out_valid_o  (nw_valid_q),
      .out_sweep_o  (nw_sweep_q),
      .out_part_o   (nw_part_q),
      .out_slot_o   (nw_slot_q),
      .out_pos_o    (nw_pos_q),
      .out_ant_o    (nw_ant_q),
      .out_sym_o    (nw_sym_q),
      .out_last_o   (nw_last_q),
      .out_word_o   (nw_word_q)
  );

  always_comb begin
    rebuf_req_o        = '0;
    rebuf_req_o.buffer = cand_q.demod.rebuf;
    rebuf_req_o.addr   = rd_addr;
  end

  // sequences of the eight hypotheses
  logic [GoldW-1:0] jump_sym1;
  logic [GoldW-1:0] jump_sym2;
  logic [GoldW-1:0] jump_sym3;
  logic [2:0] jump_hyp;
  logic [GoldW-1:0] x2_sym1_q[NumHyp];
  logic [GoldW-1:0] x2_sym3_q[NumHyp];
  logic gen_load;
  logic gen_step_sym1;
  logic gen_step_sym2;
  logic gen_step_sym3;
  logic [GoldW-1:0] gen_x2_sym1[NumHyp];
  logic [GoldW-1:0] gen_x2_sym3[NumHyp];
  logic [NumHyp-1:0][3:0] gen_sym1;
  logic [NumHyp-1:0][3:0] gen_sym3;
  logic [3:0] gen_sym2;

  // the symbol-2 generator of the channel sweep starts from the selected hypothesis
  assign jump_hyp = (state_q == StSetup) ? hyp_q[2:0] : best_hyp_q;

  ff_dmrs_jump u_jump (
      .nid_i    (cand_q.nid),
      .issb_i   (jump_hyp),
      .sym1_x2_o(jump_sym1),
      .sym2_x2_o(jump_sym2),
      .sym3_x2_o(jump_sym3)
  );

  always_ff @(posedge clk_i) begin
    if (state_q == StSetup) begin
      x2_sym1_q[hyp_q[2:0]] <= jump_sym1;
      x2_sym3_q[hyp_q[2:0]] <= jump_sym3;
    end
  end

  assign gen_load = (state_q == StScanDrain && wait_q == '0)
      || (state_q == StRotate && state_d == StChan);
  assign gen_step_sym1 = nw_valid_q && !gen_load && ((nw_sweep_q == SweepPilot
      && ((nw_part_q == 2'd0 && nw_slot_q == 2'd3) || (nw_part_q == 2'd1 && nw_slot_q == 2'd1)))
      || (nw_sweep_q == SweepChan && nw_part_q == 2'd0 && nw_slot_q == 2'd3));
  assign gen_step_sym3 = nw_valid_q && !gen_load && (nw_sweep_q == SweepPilot
      || nw_sweep_q == SweepChan) && nw_part_q == 2'd0 && nw_slot_q == 2'd3;
  assign gen_step_sym2 = nw_valid_q && !gen_load && nw_sweep_q == SweepChan && nw_part_q == 2'd1
      && nw_slot_q == 2'd1;

  // the channel sweep runs the selected hypothesis on generator 0, so no
  // hypothesis mux sits between the generators and u_chan
  always_comb begin
    for (int h = 0; h < NumHyp; h++) begin
      gen_x2_sym1[h] = x2_sym1_q[h];
      gen_x2_sym3[h] = x2_sym3_q[h];
    end
    if (state_q == StRotate) begin
      gen_x2_sym1[0] = x2_sym1_q[best_hyp_q];
      gen_x2_sym3[0] = x2_sym3_q[best_hyp_q];
    end
  end

  for (genvar h = 0; h < NumHyp; h++) begin : g_gen
    ff_dmrs_gold u_sym1 (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .load_i(gen_load),
        .x1_i  (ff_dmrs_gold_pkg::GoldX1At1600),
        .x2_i  (gen_x2_sym1[h]),
        .step_i(gen_step_sym1),
        .bits_o(gen_sym1[h])
    );

    ff_dmrs_gold u_sym3 (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .load_i(gen_load),
        .x1_i  (ff_dmrs_gold_pkg::GoldX1At1768),
        .x2_i  (gen_x2_sym3[h]),
        .step_i(gen_step_sym3),
        .bits_o(gen_sym3[h])
    );
  end

  ff_dmrs_gold u_sym2 (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .load_i(gen_load),
      .x1_i  (ff_dmrs_gold_pkg::GoldX1At1720),
      .x2_i  (jump_sym2),
      .step_i(gen_step_sym2),
      .bits_o(gen_sym2)
  );

  // hypothesis test and phase drift terms
  logic [NumHyp-1:0][1:0][CorrW-1:0] corr;
  logic [NumHyp-1:0][1:0][CorrW-1:0] drift;
  logic [1:0][CorrW-1:0] sss_drift;
  logic [EnergyW-1:0] pair_energy;

  ff_dmrs_pilot u_pilot (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (state_q == StScanDrain),
      .nid_i      (cand_q.nid),
      .in_valid_i (nw_valid_q && nw_sweep_q == SweepPilot),
      .in_part_i  (nw_part_q),
      .in_slot_i  (nw_slot_q),
      .in_pos_i   (nw_pos_q),
      .in_word_i  (nw_word_q),
      .gen_sym1_i (gen_sym1),
      .gen_sym3_i (gen_sym3),
      .corr_o     (corr),
      .drift_o    (drift),
      .sss_drift_o(sss_drift),
      .energy_o   (pair_energy)
  );

  // detection, one hypothesis per cycle
  logic [4:0] corr_width;
  logic [CorrW-2:0] hyp_bits[NumHyp];
  logic [CorrW-2:0] corr_bits;
  logic [CorrW-2:0] corr_bits_q;
  logic [4:0] corr_shift_q;
  logic pilot_drain_last;
  logic det_valid_q;
  logic [2:0] det_hyp_q;
  logic signed [KW-1:0] det_re_q;
  logic signed [KW-1:0] det_im_q;
  logic sq_valid_q;
  logic [2:0] sq_hyp_q;
  logic [HypPowerW-1:0] sq_re_q;
  logic [HypPowerW-1:0] sq_im_q;
  logic [HypPowerW:0] best_power_q;
  logic best_valid_q;
  logic [NumHyp-1:0] allowed;
  logic [HypPowerW:0] sq_power;
  logic [1:0][CorrW-1:0] sel_corr;
  logic [1:0][CorrW-1:0] best_drift;
  corr_t sel_re;
  corr_t sel_im;

  // widest correlation, merged magnitudes then leading one
  for (genvar h = 0; h < NumHyp; h++) begin : g_width
    logic [1:0][CorrW-1:0] value;

    assign value       = corr[h];
    assign hyp_bits[h] = magnitude_bits($signed(value[0])) | magnitude_bits($signed(value[1]));
  end

  always_comb begin
    corr_bits = '0;
    for (int h = 0; h < NumHyp; h++) begin
      corr_bits = corr_bits | hyp_bits[h];
    end
  end

  // the shift lags the correlations by a cycle, which holds because they settle
  // several cycles before the last drain cycle (a_corr_settled)
  always_ff @(posedge clk_i) begin
    corr_bits_q <= corr_bits;
  end

  assign corr_width = bitlen_magnitude(corr_bits_q);
  assign pilot_drain_last = state_q == StPilotDrain && wait_q == 5'(DrainCycles - 1);

  always_comb begin
    allowed = '1;
    if (cand_q.demod.sync.cand.ssb_index_known) begin
      allowed = '0;
      if (job_i.lmax == ff_pkg::Lmax4) begin
        allowed[{1'b0, cand_q.demod.sync.cand.ssb_index[1:0]}] = 1'b1;
        allowed[{1'b1, cand_q.demod.sync.cand.ssb_index[1:0]}] = 1'b1;
      end else begin
        allowed[cand_q.demod.sync.cand.ssb_index[2:0]] = 1'b1;
      end
    end
  end

  assign sel_corr = corr[hyp_q[2:0]];
  assign sel_re   = $signed(sel_corr[0]);
  assign sel_im   = $signed(sel_corr[1]);
  assign sq_power = (HypPowerW + 1)'(sq_re_q) + (HypPowerW + 1)'(sq_im_q);

  always_ff @(posedge clk_i) begin
    if (pilot_drain_last) begin
      corr_shift_q <= (corr_width > 5'd16) ? corr_width - 5'd16 : '0;
    end
    det_re_q  <= KW'(sel_re >>> corr_shift_q);
    det_im_q  <= KW'(sel_im >>> corr_shift_q);
    det_hyp_q <= hyp_q[2:0];
    sq_re_q   <= HypPowerW'(det_re_q * det_re_q);
    sq_im_q   <= HypPowerW'(det_im_q * det_im_q);
    sq_hyp_q  <= det_hyp_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      det_valid_q  <= 1'b0;
      sq_valid_q   <= 1'b0;
      best_valid_q <= 1'b0;
      best_power_q <= '0;
      best_hyp_q   <= '0;
    end else begin
      det_valid_q <= state_q == StDetect && !hyp_q[3] && !kill_cand;
      sq_valid_q  <= det_valid_q && !kill_cand;
      if (state_q == StPilotDrain) begin
        best_valid_q <= 1'b0;
      end else if (sq_valid_q && allowed[sq_hyp_q]
                   && (!best_valid_q || sq_power > best_power_q)) begin
        best_valid_q <= 1'b1;
        best_power_q <= sq_power;
        best_hyp_q   <= sq_hyp_q;
      end
    end
  end

  // DMRS metric
  logic ratio_valid;
  logic [15:0] ratio;
  logic [15:0] metric_q;
  logic fail;

  ff_sss_ratio #(
      .NumW(RatioNumW),
      .DenW(RatioDenW)
  ) u_ratio (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (state_q == StRatio && wait_q == '0 && !kill_cand),
      .num_i      (RatioNumW'(best_power_q) << {corr_shift_q, 1'b0}),
      .den_i      (RatioDenW'(pair_energy)),
      .out_valid_o(ratio_valid),
      .ratio_o    (ratio)
  );

  always_ff @(posedge clk_i) begin
    if (ratio_valid) begin
      metric_q <= ratio;
    end
  end

  assign fail = ratio < thr_i.dmrs_metric_min;

  // phase drift angle and the half-drift rotator
  logic signed [CorrW:0] drift_re;
  logic signed [CorrW:0] drift_im;
  logic [4:0] drift_width;
  logic [4:0] drift_shift;
  logic cordic_valid;
  logic cordic_vector;
  logic signed [CordicInW-1:0] vector_x;
  logic signed [CordicInW-1:0] vector_y;
  logic signed [CordicInW-1:0] vector_x_q;
  logic signed [CordicInW-1:0] vector_y_q;
  logic signed [CordicInW-1:0] cordic_x;
  logic signed [CordicInW-1:0] cordic_y;
  ff_pkg::ff_phase_t cordic_phase;
  logic cordic_out_valid;
  logic signed [RotW-1:0] cordic_out_x;
  logic signed [RotW-1:0] cordic_out_y;
  ff_pkg::ff_phase_t cordic_out_phase;
  logic cordic_tag;
  logic cordic_tag_in;
  ff_pkg::ff_phase_t angle_q;
  logic [1:0][RotW-1:0] rot_q;
  logic [1:0][RotW-1:0] rot0_q;
  logic signed [FieldW-1:0] cfo_product;
  ff_pkg::ff_cfo_t cfo_q;

  assign best_drift = drift[best_hyp_q];
  assign drift_re   = (CorrW + 1)'($signed(best_drift[0])) + (CorrW + 1)'($signed(sss_drift[0]));
  assign drift_im   = (CorrW + 1)'($signed(best_drift[1])) + (CorrW + 1)'($signed(sss_drift[1]));

  always_comb begin
    logic [CorrW-1:0] bits_re;
    logic [CorrW-1:0] bits_im;
    bits_re = drift_re[CorrW-1:0] ^ {CorrW{drift_re[CorrW]}};
    bits_im = drift_im[CorrW-1:0] ^ {CorrW{drift_im[CorrW]}};
    drift_width = '0;
    for (int unsigned b = 0; b < CorrW; b++) begin
      if (bits_re[b] || bits_im[b]) begin
        drift_width = 5'(b + 1);
      end
    end
  end

  assign drift_shift = (drift_width > 5'(CordicInW - 1)) ? drift_width - 5'(CordicInW - 1) : '0;
  // the rotation state issues w (tag 0) and then w0 (tag 1)
  assign cordic_valid = ((state_q == StVector && wait_q == '0)
      || (state_q == StRotate && wait_q < 5'd2)) && !kill_cand;
  assign cordic_tag_in = wait_q[0];
  assign cordic_vector = state_q == StVector;
  assign vector_x = CordicInW'(drift_re >>> drift_shift);
  assign vector_y = CordicInW'(drift_im >>> drift_shift);

  // The drift and the best hypothesis settle before the ratio state, which
  // always precedes the vector state, so the vector input is registered a cycle
  // early to take the hypothesis mux and the width search off the CORDIC path.
  always_ff @(posedge clk_i) begin
    vector_x_q <= vector_x;
    vector_y_q <= vector_y;
  end

  assign cordic_x = (state_q == StVector) ? vector_x_q : CordicInW'(RotUnit);
  assign cordic_y = (state_q == StVector) ? vector_y_q : '0;
  assign cordic_phase = (wait_q == '0) ? ff_pkg::ff_phase_t'($signed(angle_q) >>> 1) : angle_q;

  ff_cordic #(
      .InW (CordicInW),
      .OutW(RotW),
      .TagW(1)
  ) u_cordic (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (cordic_valid),
      .in_vector_i(cordic_vector),
      .in_x_i     (cordic_x),
      .in_y_i     (cordic_y),
      .in_phase_i (cordic_phase),
      .in_tag_i   (cordic_tag_in),
      .out_valid_o(cordic_out_valid),
      .out_x_o    (cordic_out_x),
      .out_y_o    (cordic_out_y),
      .out_phase_o(cordic_out_phase),
      .out_tag_o  (cordic_tag)
  );

  assign cfo_product = FieldW'($signed(
      angle_q
  )) * $signed(
      FieldW'(CfoMult)
  ) + FieldW'(1 << (CfoShift - 1));

  always_ff @(posedge clk_i) begin
    if (state_q == StVector && cordic_out_valid) begin
      angle_q <= cordic_out_phase;
    end
    if (state_q == StRotate && cordic_out_valid && !cordic_tag) begin
      rot_q <= {cordic_out_y, cordic_out_x};
      cfo_q <= ff_pkg::ff_cfo_t'(cfo_product >>> CfoShift);
    end
    if (state_q == StRotate && cordic_out_valid && cordic_tag) begin
      rot0_q <= {cordic_out_y, cordic_out_x};
    end
  end

  // channel estimate and powers
  logic [1:0][59:0][1:0][ValW-1:0] h_est;
  logic [PowerW-1:0] signal_sum;
  logic [PowerW-1:0] noise_sum;
  logic chan_start;
  logic group_valid;
  logic [4:0] group_pos;
  logic [1:0][1:0][1:0][SumW-1:0] group_sum;
  logic chan_done;

  assign chan_start = gen_load && state_q == StRotate;

  ff_dmrs_chan u_chan (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (kill_cand),
      .clear_i     (chan_start),
      .v_i         (v),
      .nid_i       (cand_q.nid),
      .rot_i       (rot_q),
      .rot0_i      (rot0_q),
      .in_valid_i  (nw_valid_q && nw_sweep_q == SweepChan),
      .in_part_i   (nw_part_q),
      .in_slot_i   (nw_slot_q),
      .in_pos_i    (nw_pos_q),
      .in_last_i   (nw_last_q),
      .in_word_i   (nw_word_q),
      .gen_sym1_i  (gen_sym1[0]),
      .gen_sym2_i  (gen_sym2),
      .gen_sym3_i  (gen_sym3[0]),
      .sum_valid_o (group_valid),
      .sum_pos_o   (group_pos),
      .sum_o       (group_sum),
      .signal_sum_o(signal_sum),
      .noise_sum_o (noise_sum)
  );

  ff_dmrs_smooth u_smooth (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .flush_i   (kill_cand || chan_start),
      .v_i       (v),
      .in_valid_i(group_valid),
      .in_pos_i  (group_pos),
      .in_sum_i  (group_sum),
      .h_o       (h_est),
      .done_o    (chan_done)
  );

  logic [5:0] power_len;
  logic [5:0] noise_len;
  logic [5:0] kappa;
  logic [PowerW-1:0] power_max;
  logic [PowerW-1:0] signal_excess;
  logic [PowerW-1:0] noise_safe;
  logic [6:0] recip_index;
  logic signed [6:0] scale_shift_q;
  logic [15:0] scale_recip_q;

  assign power_max     = (signal_sum > noise_sum) ? signal_sum : noise_sum;
  assign power_len     = bitlen_value(power_max);
  assign kappa         = (power_len > 6'(FieldW)) ? power_len - 6'(FieldW) : '0;
  assign signal_excess = (signal_sum > noise_sum) ? signal_sum - noise_sum : '0;
  assign noise_safe    = (noise_sum == '0) ? PowerW'(1) : noise_sum;
  assign noise_len     = bitlen_value(noise_safe);
  assign recip_index   = 7'((noise_safe << (PowerW - 32'(noise_len))) >> (PowerW - 8));

  // results
  logic res_valid_q;
  logic res_valid_d;
  logic res_taken_q;
  dmrs_res_t res_q;
  ff_pkg::ff_end_t end_q;
  logic [NumBufs-1:0] free_q;
  logic idle_q;
  logic set_result;

  assign set_result = state_q == StChanDrain && chan_done && !kill_cand;

  always_ff @(posedge clk_i) begin
    if (set_result) begin
      res_q.sss <= cand_q;
      res_q.issb <= best_hyp_q;
      res_q.residual_cfo <= cfo_q;
      res_q.dmrs_metric <= metric_q;
      res_q.signal_power <= FieldW'(signal_excess >> (kappa + 6'd1));
      res_q.noise_power <= FieldW'(noise_sum >> kappa);
      res_q.power_exp <= ff_pkg::ff_fexp_t'(6'(kappa) - 6'({norm_shift, 1'b0}) + 6'(PowerExpBias));
      scale_shift_q <= 7'(30 + NumAnt) - 7'(noise_len);
      scale_recip_q <= ff_sss_recip_pkg::recip(recip_index);
    end
  end

  // equalization and soft bits
  logic eq_out_valid;
  logic [1:0][SoftW-1:0] eq_out_soft;
  logic issue_position;
  logic pack_done;

  assign issue_position = state_q == StEqual && phase_q == 3'd0 && credit_ok && !kill_cand;

  ff_dmrs_eq u_eq (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (kill_cand),
      .v_i          (v),
      .rot_i        (rot_q),
      .scale_shift_i(scale_shift_q),
      .scale_recip_i(scale_recip_q),
      .h_i          (h_est),
      .in_valid_i   (nw_valid_q && nw_sweep_q == SweepEqual),
      .in_sym_i     (nw_sym_q),
      .in_ant_i     (nw_ant_q),
      .in_pos_i     (nw_pos_q),
      .in_word_i    (nw_word_q),
      .out_valid_o  (eq_out_valid),
      .out_soft_o   (eq_out_soft)
  );

  ff_dmrs_pack #(
      .beat_t           (soft_beat_t),
      .ValuesPerPosition(ValuesPerPosition)
  ) u_pack (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (accept || kill_cand),
      .issue_i     (issue_position),
      .in_valid_i  (eq_out_valid),
      .in_soft_i   (eq_out_soft),
      .out_enable_i(res_taken_q),
      .out_valid_o (soft_valid_o),
      .out_ready_i (soft_ready_i),
      .out_o       (soft_o),
      .credit_ok_o (credit_ok),
      .done_o      (pack_done)
  );

  // last slot of each channel sweep group
  logic [2:0] chan_group_last;

  always_comb begin
    if (pos_q < 7'(EdgeLow) || pos_q >= 7'(EdgeHigh)) begin
      chan_group_last = 3'd5;
    end else if (pos_q <= 7'(DenseLast)) begin
      chan_group_last = 3'd7;
    end else begin
      chan_group_last = 3'd3;
    end
  end

  // control
  always_comb begin
    state_d = state_q;
    if (kill_cand) begin
      state_d = StIdle;
    end else begin
      unique case (state_q)
        StIdle: if (accept) state_d = StSetup;
        StSetup: if (hyp_q == 4'(NumHyp - 1)) state_d = StScan;
        StScan: if (slot_q == SlotCntW'(PilotSlots - 1)) state_d = StScanDrain;
        StScanDrain: if (wait_q == 5'd3) state_d = StPilot;
        StPilot: if (slot_q == SlotCntW'(PilotSlots - 1)) state_d = StPilotDrain;
        StPilotDrain: if (wait_q == 5'(DrainCycles - 1)) state_d = StDetect;
        StDetect: if (hyp_q == 4'(NumHyp + 2)) state_d = StRatio;
        StRatio: begin
          if (ratio_valid && fail) begin
            state_d = StIdle;
          end else if (ratio_valid) begin
            state_d = StVector;
          end
        end
        StVector: if (cordic_out_valid) state_d = StRotate;
        StRotate: if (cordic_out_valid && cordic_tag) state_d = StChan;
        StChan: if (pos_q == 7'(ChanLastPos) && phase_q == chan_group_last) state_d = StChanDrain;
        StChanDrain: if (chan_done) state_d = StEqual;
        StEqual: begin
          if (pos_q == 7'(EqPositions - 1) && phase_q == 3'(EqPeriod - 1)) begin
            state_d = StEqDrain;
          end
        end
        StEqDrain: begin
          if (pack_done && !res_valid_q) begin
            state_d = StIdle;
          end
        end
        default: state_d = StIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      slot_q  <= '0;
      pos_q   <= '0;
      phase_q <= '0;
      wait_q  <= '0;
      hyp_q   <= '0;
    end else begin
      state_q <= state_d;
      if (state_d != state_q) begin
        slot_q  <= '0;
        pos_q   <= '0;
        phase_q <= '0;
        wait_q  <= '0;
        hyp_q   <= '0;
      end else begin
        if (rd_active && state_q != StEqual) begin
          slot_q <= slot_q + SlotCntW'(1);
        end
        if (state_q == StChan) begin
          phase_q <= (phase_q == chan_group_last) ? '0 : phase_q + 3'd1;
          if (phase_q == chan_group_last) begin
            pos_q <= pos_q + 7'd1;
          end
        end
        if (state_q == StEqual && (phase_q != 3'd0 || credit_ok)) begin
          phase_q <= phase_q + 3'd1;
          if (phase_q == 3'(EqPeriod - 1)) begin
            pos_q <= pos_q + 7'd1;
          end
        end
        if (state_q == StSetup || state_q == StDetect) begin
          hyp_q <= hyp_q + 4'd1;
        end
        if (wait_q != 5'h1f) begin
          wait_q <= wait_q + 5'd1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      cand_q <= in_i;
    end
  end

  always_comb begin
    res_valid_d = res_valid_q;
    if (kill_cand || (res_valid_q && res_ready_i)) begin
      res_valid_d = 1'b0;
    end
    if (set_result) begin
      res_valid_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_valid_q <= 1'b0;
      res_taken_q <= 1'b0;
      end_q       <= '0;
      free_q      <= '0;
      idle_q      <= 1'b1;
    end else begin
      res_valid_q <= res_valid_d;
      end_q       <= '0;
      free_q      <= '0;
      if (accept || kill_cand) begin
        res_taken_q <= 1'b0;
      end else if (res_valid_q && res_ready_i) begin
        res_taken_q <= 1'b1;
      end
      if (state_q == StRatio && ratio_valid && fail && !kill_cand) begin
        end_q.valid <= 1'b1;
        end_q.slot  <= cand_q.demod.sync.cand.slot;
        end_q.code  <= ff_pkg::EndDmrsFail;
        free_q      <= NumBufs'(1) << cand_q.demod.rebuf;
      end
      if (state_q == StEqual && state_d == StEqDrain) begin
        free_q <= NumBufs'(1) << cand_q.demod.rebuf;
      end
      idle_q <= state_d == StIdle && !res_valid_d;
    end
  end

  assign in_ready_o = state_q == StIdle;
  assign res_valid_o = res_valid_q;
  assign res_o = res_q;
  assign end_o = end_q;
  assign rebuf_free_o = free_q;
  assign idle_o = idle_q;
  assign unused = ^{thr_i, job_i, kill_now, drift_width};

  // assertions
  a_res_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(
      res_valid_q && !res_ready_i && !kill_cand
  ) || (res_valid_q && res_q == $past(
      res_q
  )))
  else $error("DMRS result changed before it was taken");

  a_soft_after_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !soft_valid_o || res_taken_q)
  else $error("soft bits offered before the result was taken");

  a_free_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (free_q & (free_q - NumBufs'(1))) == '0)
  else $error("more than one RE buffer freed");

  a_chan_drain_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q != StChanDrain || wait_q != 5'h1f)
  else $error("channel estimate not finished within 31 cycles of the last read");

  a_ready_only_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !in_ready_o || state_q == StIdle)
  else $error("input ready while a candidate is held");

  a_corr_settled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !pilot_drain_last || corr == $past(corr))
  else $error("pilot correlations changed in the last drain cycle");

  a_vector_input_settled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(cordic_valid && cordic_vector)
                   || (vector_x_q == vector_x && vector_y_q == vector_y))
  else $error("vector input of the CORDIC changed after the ratio state");

endmodule
