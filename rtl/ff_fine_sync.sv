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
  localparam int unsigned QualityW = 16;
  localparam int unsigned FlushCycles = 31;
  localparam int unsigned FlushW = 5;
  localparam int unsigned ProbeW = 4;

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

  fs_state_e state_q;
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

  // fine lag and peak lag
  logic power_done;
  logic [PowerW-1:0] peak;
  logic [SpanIndexW-1:0] peak_index;
  logic [SpanIndexW-1:0] fine_index;
  logic signed [ZW-1:0] zs_re;
  logic signed [ZW-1:0] zs_im;
  ff_sidx_t fine_timing;
  ff_sidx_t peak_timing;

  assign fine_timing = lag_origin + ff_sidx_t'(fine_index);
  assign peak_timing = lag_origin + ff_sidx_t'(peak_index);

  // ring reads and exponent alignment
  logic accept;
  logic active;
  logic align_valid;
  ff_sidx_t align_index;
  beat_meta_t align_meta;
  ff_iq10_t [NumAnt-1:0][Lanes-1:0] align_sample;

  assign accept     = cand_valid_i && cand_ready_o;
  assign active     = state_q != FsIdle && state_q != FsFlush;
  assign rd_ready_o = 1'b1;

  ff_fine_sync_read #(
      .NumAnt(NumAnt),
      .req_t (rd_req_t),
      .beat_t(rd_beat_t)
  ) u_read (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (accept),
      .flush_i        (held_killed),
      .active_i       (active),
      .slot_i         (cand_q.slot),
      .window_base_i  ({cand_q.window_first[SampleIndexW-1:3], 3'b000}),
      .first_block_i  (first_block),
      .num_probes_i   (num_probes),
      .coarse_timing_i(cand_q.coarse_timing),
      .pass_start_i   ({pass_origin[SampleIndexW-1:3], 3'b000}),
      .num_passes_i   (num_passes),
      .energy_pass_i  (energy_pass),
      .peak_timing_i  (peak_timing),
      .power_done_i   (power_done),
      .rd_req_valid_o (rd_req_valid_o),
      .rd_req_ready_i (rd_req_ready_i),
      .rd_req_o       (rd_req_o),
      .rd_valid_i     (rd_valid_i),
      .rd_beat_i      (rd_beat_i),
      .valid_o        (align_valid),
      .index_o        (align_index),
      .cp_o           (align_meta.cp),
      .energy_o       (align_meta.energy),
      .first_o        (align_meta.first),
      .last_o         (align_meta.last),
      .word_o         (align_meta.word),
      .rel_o          (align_meta.rel),
      .sample_o       (align_sample)
  );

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
      .valid_i (align_valid),
      .index_i (align_index),
      .ref_i   (cand_q.coarse_timing),
      .cfo_i   (cand_q.coarse_cfo),
      .sample_i(align_sample),
      .meta_i  (align_meta),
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
  logic search_done;

  assign search_done   = power_done && !power_done_q && state_q == FsSearch;
  assign quality_start = search_done && energy != '0 && peak < energy;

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

  // frequency estimate
  logic angles_done;
  ff_cfo_t cfo_total;

  ff_fine_sync_freq u_freq (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (accept),
      .valid_i     (search_done || (cp_done && state_q == FsCp)),
      .cp_i        (state_q == FsCp),
      .zs_re_i     (zs_re),
      .zs_im_i     (zs_im),
      .zcp_re_i    (zcp_re),
      .zcp_im_i    (zcp_im),
      .nid2_i      (cand_q.nid2),
      .coarse_cfo_i(cand_q.coarse_cfo),
      .done_o      (angles_done),
      .cfo_o       (cfo_total)
  );

  // main control
  logic [FlushW-1:0] flush_q;
  logic res_valid_q;
  sync_res_t res_q;
  ff_end_t end_q;
  logic idle_q;
  logic finished;

  assign finished     = angles_done && quality_valid_q;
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
  assign unused = ^{job_i, thr_i};

  // assertions
`ifndef __ICARUS__
  logic cand_stalled;
  logic res_stalled;

  assign cand_stalled = cand_valid_i && !cand_ready_o;
  assign res_stalled  = res_valid_o && !res_ready_i && !held_killed;

  // the sequencer withdraws a killed candidate in the cycle of the kill
  // verilog_format: off
  a_cand_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cand_stalled ##1 !kill_i[$past(cand_i.slot)] |-> cand_valid_i && $stable(cand_i))
  else $error("candidate changed before it was accepted");
  // verilog_format: on

  a_res_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) res_stalled |=> res_valid_o)
  else $error("result withdrawn before it was taken");

  a_res_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) res_stalled |=> $stable(res_o))
  else $error("result changed before it was taken");

  a_one_outcome :
  assert property (@(posedge clk_i) disable iff (!rst_ni) end_o.valid |-> !res_valid_o)
  else $error("candidate ended and produced a result");

  a_probe_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == FsSearch |-> num_probes != '0 && num_probes <= ProbeW'(8))
  else $error("window spans more blocks than the probe counter allows");
`endif

endmodule
