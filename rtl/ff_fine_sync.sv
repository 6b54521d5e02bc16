module ff_fine_sync #(
    parameter ff_pkg::ff_cfg_t Cfg = ff_pkg::FfCfgBuild,
    parameter type cand_t = ff_pkg::ff_cand_t,
    parameter type sync_res_t = ff_pkg::ff_sync_res_t,
    parameter type rd_req_t = ff_pkg::ff_ring_rd_req_t,
    parameter type rd_beat_t = ff_pkg::ff_ring_rd_beat_t
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  ff_pkg::ff_job_par_t    job_i,
    input  ff_pkg::ff_thresholds_t thr_i,
    input  logic                   cand_valid_i,
    output logic                   cand_ready_o,
    input  cand_t                  cand_i,
    output logic                   res_valid_o,
    input  logic                   res_ready_i,
    output sync_res_t              res_o,
    output ff_pkg::ff_end_t        end_o,
    input  ff_pkg::ff_slot_mask_t  kill_i,
    output logic                   rd_req_valid_o,
    input  logic                   rd_req_ready_i,
    output rd_req_t                rd_req_o,
    input  logic                   rd_valid_i,
    output logic                   rd_ready_o,
    input  rd_beat_t               rd_beat_i,
    output logic                   idle_o
);

  import ff_pkg::*;

  localparam int unsigned NumAnt = cfg_num_ant(Cfg);
  localparam int unsigned Lanes = WordSamples;
  localparam int unsigned SampleW = 12;
  localparam int unsigned AccW = 20;
  localparam int unsigned PowerW = 32;
  localparam int unsigned ZW = 34;
  localparam int unsigned CpSumW = 32;
  localparam int unsigned LagIndexW = 8;
  localparam int unsigned SpanIndexW = 7;
  localparam int unsigned AheadLags = 3;
  localparam int unsigned PassW = 5;
  localparam int unsigned RelW = 12;
  localparam int unsigned WordW = 6;
  localparam int unsigned CordicW = 18;
  localparam int unsigned QualityW = 16;
  localparam int unsigned AngleW = 22;
  localparam int unsigned PassWords = 34;
  localparam int unsigned CpLen = 18;
  localparam int unsigned SsbLen = 1096;
  localparam int unsigned FlushCycles = 31;
  localparam int unsigned ProbeW = 4;
  localparam int unsigned AlignW = RingSampleW + 16;
  localparam int unsigned FlushW = 5;

  typedef struct packed {
    logic cp;
    logic energy;
    logic first;
    logic last;
    logic [WordW-1:0] word;
    logic signed [RelW-1:0] rel;
  } beat_meta_t;

  typedef enum logic [2:0] {
    FsIdle,
    FsSearch,
    FsCp,
    FsFinish,
    FsOutput,
    FsFlush
  } fs_state_e;

  typedef enum logic [2:0] {
    ReqIdle,
    ReqProbe,
    ReqPass,
    ReqWaitCp,
    ReqCp,
    ReqDone
  } req_state_e;

  typedef enum logic [1:0] {
    RxProbe,
    RxPass,
    RxCp,
    RxDone
  } rx_state_e;

  fs_state_e state_q;
  req_state_e req_state_q;
  rx_state_e rx_state_q;
  cand_t cand_q;
  logic [5:0] half_q;
  logic [7:0] fraction_q;
  logic [QualityW-1:0] quality_min_q;
  logic held_killed;

  // candidate geometry
  ff_sidx_t lag_origin;
  ff_sidx_t pass_origin;
  logic [6:0] pass_lead;
  logic [2:0] pass_offset;
  logic [LagIndexW-1:0] num_lags;
  logic [PassW-1:0] num_passes;
  logic [PassW-1:0] energy_pass;
  logic [23:0] first_block;
  logic [23:0] last_block;
  logic [ProbeW-1:0] num_probes;

  assign lag_origin  = cand_q.coarse_timing - ff_sidx_t'(half_q);
  assign pass_lead   = 7'(half_q) + 7'(AheadLags);
  assign pass_origin = cand_q.coarse_timing - ff_sidx_t'(pass_lead);
  assign pass_offset = pass_origin[2:0];
  assign num_lags    = {1'b0, half_q, 1'b0} + LagIndexW'(AheadLags + 1);
  assign num_passes  = PassW'((num_lags + LagIndexW'(7)) >> 3);
  assign energy_pass = PassW'(pass_lead >> 3);
  assign first_block = cand_q.window_first[SampleIndexW-1:BlockLenW];
  assign last_block  = cand_q.window_last[SampleIndexW-1:BlockLenW];
  assign num_probes  = ProbeW'(last_block - first_block + 24'd1);

  assign held_killed = state_q != FsIdle && state_q != FsFlush && kill_i[cand_q.slot];

  // fine lag, and the CP read at the peak lag
  logic power_done;
  logic [PowerW-1:0] peak;
  logic [SpanIndexW-1:0] peak_index;
  logic [SpanIndexW-1:0] fine_index;
  logic signed [ZW-1:0] zs_re;
  logic signed [ZW-1:0] zs_im;
  ff_sidx_t fine_timing;
  ff_sidx_t peak_timing;
  ff_sidx_t cp_origin;
  ff_sidx_t cp_start;
  logic [7:0] cp_words;

  assign fine_timing = lag_origin + ff_sidx_t'(fine_index);
  assign peak_timing = lag_origin + ff_sidx_t'(peak_index);
  assign cp_origin   = peak_timing - ff_sidx_t'(CpLen);
  assign cp_start    = {cp_origin[SampleIndexW-1:3], 3'b000};
  assign cp_words    = 8'((11'(cp_origin[2:0]) + 11'(SsbLen) + 11'd7) >> 3);

  // read requests
  logic [ProbeW-1:0] probe_req_q;
  logic [ PassW-1:0] pass_req_q;

  always_comb begin
    rd_req_o       = '0;
    rd_req_o.slot  = cand_q.slot;
    rd_req_valid_o = 1'b0;
    case (req_state_q)
      ReqProbe: begin
        rd_req_valid_o = !held_killed;
        rd_req_o.words = 8'd1;
        if (probe_req_q == '0) begin
          rd_req_o.start = {cand_q.window_first[SampleIndexW-1:3], 3'b000};
        end else begin
          rd_req_o.start = {first_block + 24'(probe_req_q), 8'h00};
        end
      end
      ReqPass: begin
        rd_req_valid_o = !held_killed;
        rd_req_o.words = 8'(PassWords);
        rd_req_o.start = {pass_origin[SampleIndexW-1:3], 3'b000} + SampleIndexW'({pass_req_q, 3'b000});
      end
      ReqCp: begin
        rd_req_valid_o = !held_killed;
        rd_req_o.words = cp_words;
        rd_req_o.start = cp_start;
      end
      default: begin
      end
    endcase
  end

  logic accept;
  logic req_fire;

  assign accept   = cand_valid_i && cand_ready_o;
  assign req_fire = rd_req_valid_o && rd_req_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_state_q <= ReqIdle;
      probe_req_q <= '0;
      pass_req_q  <= '0;
    end else if (held_killed) begin
      req_state_q <= ReqIdle;
    end else if (accept) begin
      req_state_q <= ReqProbe;
      probe_req_q <= '0;
      pass_req_q  <= '0;
    end else begin
      case (req_state_q)
        ReqProbe: begin
          if (req_fire) begin
            probe_req_q <= probe_req_q + ProbeW'(1);
            if (probe_req_q + ProbeW'(1) == num_probes) begin
              req_state_q <= ReqPass;
            end
          end
        end
        ReqPass: begin
          if (req_fire) begin
            pass_req_q <= pass_req_q + PassW'(1);
            if (pass_req_q + PassW'(1) == num_passes) begin
              req_state_q <= ReqWaitCp;
            end
          end
        end
        ReqWaitCp: begin
          if (power_done) begin
            req_state_q <= ReqCp;
          end
        end
        ReqCp: begin
          if (req_fire) begin
            req_state_q <= ReqDone;
          end
        end
        default: begin
        end
      endcase
    end
  end

  // returned beats
  logic [ProbeW-1:0] probe_rx_q;
  logic [PassW-1:0] pass_rx_q;
  logic [7:0] beat_rx_q;
  ff_bexp_t exp_max_q;
  logic beat_fire;
  logic beat_last_of_pass;
  logic beat_last_of_cp;

  assign rd_ready_o = 1'b1;
  assign beat_fire         = rd_valid_i && state_q != FsIdle && state_q != FsFlush && !held_killed
                          && rd_beat_i.slot == cand_q.slot;
  assign beat_last_of_pass = beat_rx_q == 8'(PassWords - 1);
  assign beat_last_of_cp = beat_rx_q + 8'd1 == cp_words;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_state_q <= RxProbe;
      probe_rx_q <= '0;
      pass_rx_q  <= '0;
      beat_rx_q  <= '0;
      exp_max_q  <= '0;
    end else if (accept) begin
      rx_state_q <= RxProbe;
      probe_rx_q <= '0;
      pass_rx_q  <= '0;
      beat_rx_q  <= '0;
      exp_max_q  <= '0;
    end else if (beat_fire) begin
      case (rx_state_q)
        RxProbe: begin
          probe_rx_q <= probe_rx_q + ProbeW'(1);
          if (rd_beat_i.exp[0] > exp_max_q) begin
            exp_max_q <= rd_beat_i.exp[0];
          end
          if (probe_rx_q + ProbeW'(1) == num_probes) begin
            rx_state_q <= RxPass;
          end
        end
        RxPass: begin
          beat_rx_q <= beat_last_of_pass ? '0 : beat_rx_q + 8'd1;
          if (beat_last_of_pass) begin
            pass_rx_q <= pass_rx_q + PassW'(1);
            if (pass_rx_q + PassW'(1) == num_passes) begin
              rx_state_q <= RxCp;
            end
          end
        end
        RxCp: begin
          beat_rx_q <= beat_rx_q + 8'd1;
          if (beat_last_of_cp) begin
            rx_state_q <= RxDone;
          end
        end
        default: begin
        end
      endcase
    end
  end

  // exponent alignment
  function automatic logic signed [RingSampleW-1:0] align(logic signed [RingSampleW-1:0] value,
                                                          logic [BlockExpW-1:0] shift);
    logic signed [AlignW-1:0] wide;
    wide = AlignW'(value);
    if (shift != '0) begin
      wide = wide + (AlignW'(1) << (shift - 1));
    end
    return RingSampleW'(wide >>> shift);
  endfunction

  logic align_valid_q;
  ff_sidx_t align_index_q;
  beat_meta_t align_meta_q;
  ff_iq10_t [NumAnt-1:0][Lanes-1:0] align_sample_q;
  ff_sidx_t beat_index;
  beat_meta_t beat_meta;

  always_comb begin
    beat_meta = '0;
    if (rx_state_q == RxCp) begin
      beat_index      = cp_start + SampleIndexW'({beat_rx_q, 3'b000});
      beat_meta.cp    = 1'b1;
      beat_meta.first = beat_rx_q == '0;
      beat_meta.last  = beat_last_of_cp;
      beat_meta.rel   = RelW'(beat_index - cp_origin);
    end else begin
      beat_index       = {pass_origin[SampleIndexW-1:3], 3'b000} + SampleIndexW'({pass_rx_q, 3'b000})
                       + SampleIndexW'({beat_rx_q, 3'b000});
      beat_meta.energy = pass_rx_q == energy_pass;
      beat_meta.first = beat_rx_q == '0;
      beat_meta.last = beat_last_of_pass;
      beat_meta.word = WordW'(beat_rx_q);
      beat_meta.rel = RelW'(beat_index - cand_q.coarse_timing);
    end
  end

  always_ff @(posedge clk_i) begin
    align_index_q <= beat_index;
    align_meta_q  <= beat_meta;
  end

  for (genvar a = 0; a < NumAnt; a++) begin : g_align_ant
    for (genvar i = 0; i < Lanes; i++) begin : g_align_lane
      logic [BlockExpW-1:0] shift;

      assign shift = exp_max_q - rd_beat_i.exp[i];

      always_ff @(posedge clk_i) begin
        align_sample_q[a][i].re <= align(rd_beat_i.sample[a][i].re, shift);
        align_sample_q[a][i].im <= align(rd_beat_i.sample[a][i].im, shift);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      align_valid_q <= 1'b0;
    end else begin
      align_valid_q <= beat_fire && (rx_state_q == RxPass || rx_state_q == RxCp);
    end
  end

  // derotation by the coarse CFO, phase zero at the coarse timing
  logic rot_valid;
  logic signed [NumAnt-1:0][Lanes-1:0][SampleW-1:0] rot_re;
  logic signed [NumAnt-1:0][Lanes-1:0][SampleW-1:0] rot_im;
  beat_meta_t rot_meta;

  ff_fine_sync_rotator #(
      .NumAnt(NumAnt),
      .meta_t(beat_meta_t)
  ) u_rotator (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (align_valid_q),
      .index_i (align_index_q),
      .ref_i   (cand_q.coarse_timing),
      .cfo_i   (cand_q.coarse_cfo),
      .sample_i(align_sample_q),
      .meta_i  (align_meta_q),
      .valid_o (rot_valid),
      .re_o    (rot_re),
      .im_o    (rot_im),
      .meta_o  (rot_meta)
  );

  // lag correlators
  logic corr_done;
  logic signed [7:0][NumAnt-1:0][AccW-1:0] c1_re;
  logic signed [7:0][NumAnt-1:0][AccW-1:0] c1_im;
  logic signed [7:0][NumAnt-1:0][AccW-1:0] c2_re;
  logic signed [7:0][NumAnt-1:0][AccW-1:0] c2_im;

  ff_fine_sync_corr #(
      .NumAnt(NumAnt)
  ) u_corr (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(rot_valid && !rot_meta.cp),
      .first_i(rot_meta.first),
      .last_i (rot_meta.last),
      .word_i (rot_meta.word),
      .shift_i(pass_offset),
      .nid2_i (cand_q.nid2),
      .re_i   (rot_re),
      .im_i   (rot_im),
      .done_o (corr_done),
      .c1_re_o(c1_re),
      .c1_im_o(c1_im),
      .c2_re_o(c2_re),
      .c2_im_o(c2_im)
  );

  // lag powers, peak and earliest lag
  logic [CpSumW-1:0] energy;

  ff_fine_sync_power #(
      .NumAnt(NumAnt)
  ) u_power (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (accept),
      .num_lags_i  (num_lags),
      .num_passes_i(num_passes),
      .fraction_i  (fraction_q),
      .energy_i    (energy),
      .pass_valid_i(corr_done && state_q == FsSearch),
      .c1_re_i     (c1_re),
      .c1_im_i     (c1_im),
      .c2_re_i     (c2_re),
      .c2_im_i     (c2_im),
      .done_o      (power_done),
      .peak_o      (peak),
      .peak_index_o(peak_index),
      .fine_index_o(fine_index),
      .zs_re_o     (zs_re),
      .zs_im_o     (zs_im)
  );

  // CP correlation and PSS energy
  logic cp_done;
  logic signed [CpSumW-1:0] zcp_re;
  logic signed [CpSumW-1:0] zcp_im;

  ff_fine_sync_cp #(
      .NumAnt(NumAnt)
  ) u_cp (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .clear_i  (accept),
      .valid_i  (rot_valid && (rot_meta.cp || rot_meta.energy)),
      .cp_mode_i(rot_meta.cp),
      .first_i  (rot_meta.first),
      .last_i   (rot_meta.last && rot_meta.cp),
      .rel_i    (rot_meta.rel),
      .re_i     (rot_re),
      .im_i     (rot_im),
      .done_o   (cp_done),
      .energy_o (energy),
      .zcp_re_o (zcp_re),
      .zcp_im_o (zcp_im)
  );

  // PSS quality
  logic quality_start;
  logic quality_done;
  logic [QualityW-1:0] quality_quot;
  logic [QualityW-1:0] quality_q;
  logic quality_valid_q;
  logic power_done_q;

  assign quality_start = power_done && !power_done_q && state_q == FsSearch
                      && energy != '0 && peak < energy;

  ff_fine_sync_divider #(
      .Width(PowerW),
      .QuotW(QualityW)
  ) u_quality (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(quality_start),
      .num_i  (peak),
      .den_i  (energy),
      .done_o (quality_done),
      .quot_o (quality_quot)
  );

  // angles of the split-half and CP products
  function automatic logic [5:0] cordic_shift(logic signed [ZW-1:0] x, logic signed [ZW-1:0] y);
    logic [ZW-1:0] mag;
    logic [5:0] length;
    mag    = (x[ZW-1] ? ~x : x) | (y[ZW-1] ? ~y : y);
    length = '0;
    for (int b = 0; b < ZW; b++) begin
      if (mag[b]) begin
        length = 6'(b + 1);
      end
    end
    return (length > 6'(CordicW - 1)) ? length - 6'(CordicW - 1) : 6'd0;
  endfunction

  logic cordic_in_valid;
  logic cordic_in_tag;
  logic signed [ZW-1:0] cordic_x;
  logic signed [ZW-1:0] cordic_y;
  logic [5:0] cordic_sigma;
  logic signed [CordicW-1:0] cordic_in_x;
  logic signed [CordicW-1:0] cordic_in_y;
  logic cordic_out_valid;
  logic cordic_out_tag;
  ff_phase_t cordic_phase;
  logic signed [CordicW:0] cordic_mag_x;
  logic signed [CordicW:0] cordic_mag_y;

  assign cordic_in_valid = (power_done && !power_done_q && state_q == FsSearch)
                        || (cp_done && state_q == FsCp);
  assign cordic_in_tag = state_q == FsCp;
  assign cordic_x = (state_q == FsCp) ? ZW'(zcp_re) : zs_re;
  assign cordic_y = (state_q == FsCp) ? ZW'(zcp_im) : zs_im;
  assign cordic_sigma = cordic_shift(cordic_x, cordic_y);
  assign cordic_in_x = CordicW'(cordic_x >>> cordic_sigma);
  assign cordic_in_y = CordicW'(cordic_y >>> cordic_sigma);

  ff_cordic #(
      .InW (CordicW),
      .TagW(1)
  ) u_cordic (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (cordic_in_valid),
      .in_vector_i(1'b1),
      .in_x_i     (cordic_in_x),
      .in_y_i     (cordic_in_y),
      .in_phase_i ('0),
      .in_tag_i   (cordic_in_tag),
      .out_valid_o(cordic_out_valid),
      .out_x_o    (cordic_mag_x),
      .out_y_o    (cordic_mag_y),
      .out_phase_o(cordic_phase),
      .out_tag_o  (cordic_out_tag)
  );

  logic signed [PhaseW-1:0] theta_split_q;
  logic signed [PhaseW-1:0] theta_cp_q;
  logic split_valid_q;
  logic cp_valid_q;

  // frequency combination in units of 2^-16 subcarrier
  logic signed [AngleW-1:0] est_split;
  logic signed [AngleW-1:0] est_cp_raw;
  logic signed [AngleW-1:0] est_cp;
  logic signed [AngleW-1:0] est_delta;
  logic signed [AngleW-1:0] est_sum;
  logic signed [AngleW-1:0] est_fine;
  logic signed [CfoW:0] cfo_wide;
  ff_cfo_t cfo_total;

  logic signed [PhaseW-1:0] theta_split;

  assign theta_split = theta_split_q - ff_fine_sync_tables_pkg::split_bias(cand_q.nid2);
  assign est_split   = AngleW'(theta_split) <<< 1;
  assign est_cp_raw  = AngleW'(theta_cp_q);
  assign est_delta   = est_split - est_cp_raw;

  always_comb begin
    if (est_delta > AngleW'(32768)) begin
      est_cp = est_cp_raw + AngleW'(65536);
    end else if (est_delta < -AngleW'(32768)) begin
      est_cp = est_cp_raw - AngleW'(65536);
    end else begin
      est_cp = est_cp_raw;
    end
    est_sum  = est_split + est_cp + (est_cp <<< 1) + AngleW'(32);
    est_fine = est_sum >>> 6;
    cfo_wide = (CfoW + 1)'(cand_q.coarse_cfo) + (CfoW + 1)'(est_fine);
    if (cfo_wide > (CfoW + 1)'(2 ** (CfoW - 1) - 1)) begin
      cfo_total = {1'b0, {(CfoW - 1) {1'b1}}};
    end else if (cfo_wide < -(CfoW + 1)'(2 ** (CfoW - 1))) begin
      cfo_total = {1'b1, {(CfoW - 1) {1'b0}}};
    end else begin
      cfo_total = CfoW'(cfo_wide);
    end
  end

  // main control
  logic [FlushW-1:0] flush_q;
  logic res_valid_q;
  sync_res_t res_q;
  ff_end_t end_q;
  logic idle_q;
  logic finished;

  assign finished     = split_valid_q && cp_valid_q && quality_valid_q;
  assign cand_ready_o = state_q == FsIdle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= FsIdle;
      cand_q          <= '0;
      half_q          <= '0;
      fraction_q      <= '0;
      quality_min_q   <= '0;
      flush_q         <= '0;
      power_done_q    <= 1'b0;
      quality_q       <= '0;
      quality_valid_q <= 1'b0;
      theta_split_q   <= '0;
      theta_cp_q      <= '0;
      split_valid_q   <= 1'b0;
      cp_valid_q      <= 1'b0;
      res_valid_q     <= 1'b0;
      res_q           <= '0;
      end_q           <= '0;
    end else begin
      end_q        <= '0;
      power_done_q <= power_done;
      if (held_killed) begin
        state_q     <= FsFlush;
        flush_q     <= '0;
        res_valid_q <= 1'b0;
      end else begin
        case (state_q)
          FsIdle: begin
            if (accept) begin
              state_q         <= FsSearch;
              cand_q          <= cand_i;
              half_q          <= thr_i.fine_half_range;
              fraction_q      <= thr_i.fine_peak_fraction;
              quality_min_q   <= thr_i.pss_quality_min;
              quality_valid_q <= 1'b0;
              split_valid_q   <= 1'b0;
              cp_valid_q      <= 1'b0;
            end
          end
          FsSearch: begin
            if (power_done && !power_done_q) begin
              state_q <= FsCp;
              if (energy == '0) begin
                quality_q       <= '0;
                quality_valid_q <= 1'b1;
              end else if (peak >= energy) begin
                quality_q       <= '1;
                quality_valid_q <= 1'b1;
              end
            end
          end
          FsCp: begin
            if (cp_done) begin
              state_q <= FsFinish;
            end
          end
          FsFinish: begin
            if (finished) begin
              if (quality_q < quality_min_q) begin
                state_q     <= FsIdle;
                end_q.valid <= 1'b1;
                end_q.slot  <= cand_q.slot;
                end_q.code  <= EndFreqFail;
              end else begin
                state_q           <= FsOutput;
                res_valid_q       <= 1'b1;
                res_q.cand        <= cand_q;
                res_q.fine_timing <= fine_timing;
                res_q.cfo         <= cfo_total;
                res_q.pss_quality <= quality_q;
              end
            end
          end
          FsOutput: begin
            if (res_ready_i) begin
              state_q     <= FsIdle;
              res_valid_q <= 1'b0;
            end
          end
          default: begin
            flush_q <= flush_q + FlushW'(1);
            if (flush_q == FlushW'(FlushCycles)) begin
              state_q <= FsIdle;
            end
          end
        endcase
      end

      if (quality_done && state_q != FsIdle && state_q != FsFlush && !quality_valid_q) begin
        quality_q       <= quality_quot;
        quality_valid_q <= 1'b1;
      end
      if (cordic_out_valid && !cordic_out_tag) begin
        theta_split_q <= cordic_phase;
        split_valid_q <= 1'b1;
      end
      if (cordic_out_valid && cordic_out_tag) begin
        theta_cp_q <= cordic_phase;
        cp_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q <= 1'b1;
    end else begin
      idle_q <= state_q == FsIdle && !accept;
    end
  end

  assign res_valid_o = res_valid_q;
  assign res_o       = res_q;
  assign end_o       = end_q;
  assign idle_o      = idle_q;

  // unused inputs
  logic unused;
  assign unused = ^{job_i, thr_i, cordic_mag_x, cordic_mag_y, est_fine};

  // assertions
  // the sequencer withdraws a killed candidate in the cycle of the kill
  a_cand_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(
      cand_valid_i && !cand_ready_o
  ) || kill_i[$past(
      cand_i.slot
  )] || (cand_valid_i && $stable(
      cand_i
  )))
  else $error("candidate changed before it was accepted");

  a_res_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(
      res_valid_o && !res_ready_i && !held_killed
  ) || (res_valid_o && $stable(
      res_o
  )))
  else $error("result withdrawn or changed before it was taken");

  a_req_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(
      rd_req_valid_o && !rd_req_ready_i && !held_killed
  ) || (rd_req_valid_o && $stable(
      rd_req_o
  )))
  else $error("ring request withdrawn or changed before it was taken");

  a_one_outcome :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(end_o.valid && res_valid_o))
  else $error("candidate ended and produced a result");

  a_exponent_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(beat_fire && rx_state_q != RxProbe)
      || (rd_beat_i.exp[0] <= exp_max_q && rd_beat_i.exp[Lanes-1] <= exp_max_q))
  else $error("ring beat exponent above the window maximum");

  a_probe_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(state_q == FsSearch) || (num_probes != '0 && num_probes <= ProbeW'(8)))
  else $error("window spans more blocks than the probe counter allows");

  a_beat_ends_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(beat_fire && rx_state_q == RxPass) || (rd_beat_i.last == beat_last_of_pass))
  else $error("ring beat count disagrees with the last flag");

endmodule
