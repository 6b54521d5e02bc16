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

  import ff_dmrs_pkg::*;

  localparam bit Rx2 = ff_pkg::cfg_rx2(Cfg);
  localparam int unsigned NumAnt = ff_pkg::cfg_num_ant(Cfg);
  localparam int unsigned NumBufs = ff_pkg::NumReBufs;
  localparam int unsigned ValW = 16;
  localparam int unsigned CorrW = 26;
  localparam int unsigned EnergyW = 44;
  localparam int unsigned PowerW = 44;
  localparam int unsigned RotW = 19;
  localparam int unsigned SlotCntW = 8;
  localparam int unsigned PosW = 7;
  localparam int unsigned PhaseW = 3;
  localparam int unsigned HypW = 4;
  localparam int unsigned SumW = 20;
  localparam int unsigned SoftW = ff_pkg::SoftBitW;
  localparam int unsigned ValuesPerPosition = 12;
  localparam int unsigned PowerExpBias = 32;
  localparam int unsigned FieldW = 32;

  localparam logic [2:0] SweepScan = 3'd0;
  localparam logic [2:0] SweepPilot = 3'd1;
  localparam logic [2:0] SweepChan = 3'd2;
  localparam logic [2:0] SweepEqual = 3'd3;
  localparam logic [2:0] SweepOwn = 3'd4;
  localparam int unsigned CellW = 18;
  localparam int unsigned BandPos = 16;
  localparam int unsigned OwnEnergyW = 48;

  typedef logic [7:0][1:0][ValW-1:0] nword_t;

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

  state_e state_q;
  state_e state_d;
  sss_res_t cand_q;
  logic [SlotCntW-1:0] slot_q;
  logic [PosW-1:0] pos_q;
  logic [PhaseW-1:0] phase_q;
  logic [WaitW-1:0] wait_q;
  logic [HypW-1:0] hyp_q;
  logic [2:0] best_hyp;
  logic kill_cand;
  logic kill_now;
  logic accept;
  logic [1:0] v;
  logic measured;
  logic [9:0] excluded_nid;
  logic unused;

  // The decodes that feed submodule ports are wired by name, because Icarus evaluates
  // a comparison with a package enum value inside a port connection as X.
  logic setup;
  logic scan_drain;
  logic pilot_drain;
  logic vector;
  logic rotate;

  assign setup       = state_q == StSetup;
  assign scan_drain  = state_q == StScanDrain;
  assign pilot_drain = state_q == StPilotDrain;
  assign vector      = state_q == StVector;
  assign rotate      = state_q == StRotate;

  assign accept      = in_valid_i && in_ready_o;
  assign v           = cand_q.nid[1:0];
  assign kill_cand   = state_q != StIdle && kill_i[cand_q.demod.sync.cand.slot];
  assign kill_now    = kill_cand;

  // reads, scan and normalization
  logic [2:0] rd_sweep;
  logic rd_running;
  logic rd_active;
  logic [7:0] rd_addr;
  logic credit_ok;
  logic signed [4:0] norm_shift;
  logic nw_valid_q;
  logic [2:0] nw_sweep_q;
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
      StOwn:   rd_sweep = SweepOwn;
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
  logic gen_load;
  logic pilot_valid;
  logic chan_valid;
  logic own_valid;
  logic own_skip;
  logic [NumHyp-1:0][3:0] gen_sym1;
  logic [NumHyp-1:0][3:0] gen_sym3;
  logic [3:0] gen_sym2;

  assign gen_load = (state_q == StScanDrain && wait_q == '0)
      || (state_q == StRotate && state_d == StChan) || (state_q == StOwn && wait_q == '0);
  assign pilot_valid = nw_valid_q && nw_sweep_q == SweepPilot;
  assign chan_valid = nw_valid_q && nw_sweep_q == SweepChan;
  assign own_valid = nw_valid_q && nw_sweep_q == SweepOwn;
  assign own_skip = state_q == StOwn && wait_q != '0 && wait_q <= WaitW'(OwnSkip);

  ff_dmrs_sequences u_sequences (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .nid_i        (cand_q.nid),
      .setup_i      (setup),
      .rotate_i     (rotate),
      .hyp_i        (hyp_q[2:0]),
      .best_hyp_i   (best_hyp),
      .load_i       (gen_load),
      .pilot_valid_i(pilot_valid),
      .chan_valid_i (chan_valid),
      .own_valid_i  (own_valid),
      .skip_i       (own_skip),
      .part_i       (nw_part_q),
      .slot_i       (nw_slot_q),
      .sym1_o       (gen_sym1),
      .sym3_o       (gen_sym3),
      .sym2_o       (gen_sym2)
  );

  // hypothesis test and phase drift terms
  logic [NumHyp-1:0][1:0][CorrW-1:0] corr;
  logic [NumHyp-1:0][1:0][CorrW-1:0] drift;
  logic [1:0][CorrW-1:0] sss_drift;
  logic [EnergyW-1:0] pair_energy;

  ff_dmrs_pilot u_pilot (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (scan_drain),
      .nid_i      (cand_q.nid),
      .in_valid_i (pilot_valid),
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

  // coherent test of a measured candidate against its own SSS
  logic own_start;
  logic [NumHyp-1:0][1:0][1:0][CorrW-1:0] own_corr;
  logic [OwnEnergyW-1:0] own_energy;
  logic [1:0][BandPos-1:0][1:0][1:0][CellW-1:0] own_cell;

  // the retry with an excluded N_ID1 shares its PSS with the excluded cell
  assign measured = !cand_q.demod.sync.cand.nid_known && cand_q.demod.sync.cand.exclude_valid;
  assign excluded_nid = {cand_q.demod.sync.cand.exclude_nid1, 1'b0}
      + 10'(cand_q.demod.sync.cand.exclude_nid1) + 10'(cand_q.demod.sync.cand.nid2);
  assign own_start = state_q == StOwn && wait_q == '0;

  ff_dmrs_own u_own (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (kill_cand),
      .clear_i       (own_start),
      .nid_i         (cand_q.nid),
      .excluded_nid_i(excluded_nid),
      .v_i           (v),
      .in_valid_i    (own_valid),
      .in_part_i     (nw_part_q),
      .in_slot_i     (nw_slot_q),
      .in_pos_i      (nw_pos_q),
      .in_word_i     (nw_word_q),
      .gen_sym1_i    (gen_sym1),
      .gen_sym3_i    (gen_sym3),
      .corr_o        (own_corr),
      .energy_o      (own_energy),
      .cell_o        (own_cell)
  );

  // detection and DMRS metric
  logic pilot_drain_last;
  logic detect;
  logic lmax4;
  logic ratio_start;
  logic ratio_valid;
  logic [15:0] ratio;
  logic [15:0] metric;
  logic fail;

  assign pilot_drain_last = measured ? state_q == StOwnDrain && wait_q == 5'(OwnDrainCycles - 1)
      : state_q == StPilotDrain && wait_q == 5'(DrainCycles - 1);
  assign detect = state_q == StDetect && !hyp_q[3];
  assign lmax4 = job_i.lmax == ff_pkg::Lmax4;
  assign ratio_start = state_q == StRatio && (measured ? wait_q < 5'(2 * NumHyp) : wait_q == '0)
      && !kill_cand;

  ff_dmrs_detect u_detect (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .kill_i       (kill_cand),
      .measured_i   (measured),
      .drain_i      (pilot_drain || state_q == StOwnDrain),
      .drain_last_i (pilot_drain_last),
      .detect_i     (detect),
      .hyp_i        (hyp_q[2:0]),
      .index_known_i(cand_q.demod.sync.cand.ssb_index_known),
      .ssb_index_i  (cand_q.demod.sync.cand.ssb_index[2:0]),
      .lmax4_i      (lmax4),
      .corr_i       (corr),
      .own_i        (own_corr),
      .ratio_start_i(ratio_start),
      .ratio_step_i (wait_q),
      .energy_i     (pair_energy),
      .own_energy_i (own_energy),
      .best_hyp_o   (best_hyp),
      .ratio_valid_o(ratio_valid),
      .ratio_o      (ratio),
      .metric_o     (metric)
  );

  assign fail = ratio < thr_i.dmrs_metric_min;

  // phase drift angle and the rotators
  logic cordic_out_valid;
  logic cordic_tag;
  logic [1:0][RotW-1:0] rot;
  logic [1:0][RotW-1:0] rot0;
  ff_pkg::ff_cfo_t cfo;

  ff_dmrs_drift u_drift (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .kill_i     (kill_cand),
      .vector_i   (vector),
      .rotate_i   (rotate),
      .wait_i     (wait_q),
      .best_hyp_i (best_hyp),
      .drift_i    (drift),
      .sss_drift_i(sss_drift),
      .out_valid_o(cordic_out_valid),
      .out_tag_o  (cordic_tag),
      .rot_o      (rot),
      .rot0_o     (rot0),
      .cfo_o      (cfo)
  );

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
      .measured_i  (measured),
      .cell_i      (own_cell),
      .rot_i       (rot),
      .rot0_i      (rot0),
      .in_valid_i  (chan_valid),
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
      res_q.issb <= best_hyp;
      res_q.residual_cfo <= cfo;
      res_q.dmrs_metric <= metric;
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
      .rot_i        (rot),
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

  // control
  ff_dmrs_ctrl u_ctrl (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .accept_i      (accept),
      .kill_i        (kill_cand),
      .measured_i    (measured),
      .rd_active_i   (rd_active),
      .credit_ok_i   (credit_ok),
      .ratio_valid_i (ratio_valid),
      .fail_i        (fail),
      .cordic_valid_i(cordic_out_valid),
      .cordic_tag_i  (cordic_tag),
      .chan_done_i   (chan_done),
      .pack_done_i   (pack_done),
      .res_valid_i   (res_valid_q),
      .state_o       (state_q),
      .next_o        (state_d),
      .slot_o        (slot_q),
      .pos_o         (pos_q),
      .phase_o       (phase_q),
      .wait_o        (wait_q),
      .hyp_o         (hyp_q)
  );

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
  assign unused = ^{thr_i, job_i, kill_now};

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

  a_ready_only_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !in_ready_o || state_q == StIdle)
  else $error("input ready while a candidate is held");

endmodule
