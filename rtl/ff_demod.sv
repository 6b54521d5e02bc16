module ff_demod #(
    parameter ff_pkg::ff_cfg_t Cfg = ff_pkg::FfCfgBuild,
    parameter type sync_res_t = ff_pkg::ff_sync_res_t,
    parameter type demod_res_t = ff_pkg::ff_demod_res_t,
    parameter type rd_req_t = ff_pkg::ff_ring_rd_req_t,
    parameter type rd_beat_t = ff_pkg::ff_ring_rd_beat_t,
    parameter type fft_beat_t = ff_pkg::ff_fft_beat_t,
    parameter type rebuf_req_t = ff_pkg::ff_rebuf_req_t
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  ff_pkg::ff_job_par_t          job_i,
    input  ff_pkg::ff_thresholds_t       thr_i,
    input  logic                         sync_valid_i,
    output logic                         sync_ready_o,
    input  sync_res_t                    sync_i,
    output logic                         rd_req_valid_o,
    input  logic                         rd_req_ready_i,
    output rd_req_t                      rd_req_o,
    input  logic                         rd_valid_i,
    output logic                         rd_ready_o,
    input  rd_beat_t                     rd_beat_i,
    output logic                         fft_in_valid_o,
    input  logic                         fft_in_ready_i,
    output fft_beat_t                    fft_in_beat_o,
    input  logic                         fft_out_valid_i,
    output logic                         fft_out_ready_o,
    input  fft_beat_t                    fft_out_beat_i,
    output logic                         release_valid_o,
    output ff_pkg::ff_slot_t             release_slot_o,
    output logic                         rebuf_wr_valid_o,
    output rebuf_req_t                   rebuf_wr_o,
    output logic                         res_valid_o,
    input  logic                         res_ready_i,
    output demod_res_t                   res_o,
    input  logic                   [2:0] rebuf_free_i,
    input  ff_pkg::ff_slot_mask_t        kill_i,
    output logic                         idle_o
);

  import ff_pkg::*;

  localparam int unsigned NumAnt = cfg_num_ant(Cfg);
  localparam int unsigned NumFrames = 4 * NumAnt;
  localparam int unsigned Lanes = WordSamples;
  localparam int unsigned Symbols = 4;
  localparam int unsigned SampleW = 12;
  localparam int unsigned WordsW = 8;
  localparam int unsigned BeatW = 5;
  localparam int unsigned ShiftW = 4;
  localparam int unsigned SymbolStride = 274;
  localparam int unsigned MaxAdvance = 18;
  localparam int unsigned FifoDepth = 16;
  localparam int unsigned FlushCycles = 15;
  localparam int unsigned FlushW = 4;
  localparam int unsigned EpochW = 3;
  localparam int unsigned SumW = 23;
  localparam int unsigned EnergyW = 38;
  localparam int unsigned RssiW = 32;

  typedef struct packed {
    logic frame;
    logic [1:0] symbol;
    logic ant;
    logic [BeatW-1:0] beat;
    logic last;
  } stream_meta_t;

  typedef enum logic [2:0] {
    DmIdle,
    DmRun,
    DmMetric,
    DmOutput,
    DmFlush
  } dm_state_e;

  dm_state_e state_q;
  sync_res_t sync_q;
  logic [4:0] advance_q;
  ff_phase_t phase_step_q;
  logic [EpochW-1:0] epoch_q;
  ff_rebuf_t buffer_q;
  logic held_killed;
  logic accept;

  assign held_killed = (state_q == DmRun || state_q == DmMetric || state_q == DmOutput)
                    && kill_i[sync_q.cand.slot];

  // RE buffer ownership
  logic [NumReBufs-1:0] busy_q;
  ff_slot_t buffer_slot_q[NumReBufs];
  ff_rebuf_t next_buffer_q;
  logic flush_busy;
  logic pad_active;

  assign sync_ready_o = state_q == DmIdle && !busy_q[next_buffer_q] && !pad_active;
  assign accept       = sync_valid_i && sync_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q        <= '0;
      next_buffer_q <= '0;
      for (int b = 0; b < NumReBufs; b++) begin
        buffer_slot_q[b] <= '0;
      end
    end else begin
      for (int b = 0; b < NumReBufs; b++) begin
        if (rebuf_free_i[b] || kill_i[buffer_slot_q[b]]) begin
          busy_q[b] <= 1'b0;
        end
      end
      if (accept) begin
        busy_q[next_buffer_q] <= 1'b1;
        buffer_slot_q[next_buffer_q] <= sync_i.cand.slot;
        next_buffer_q <= (next_buffer_q == ff_rebuf_t'(NumReBufs - 1)) ? '0 : next_buffer_q + 1'b1;
      end
    end
  end

  // window geometry
  ff_sidx_t window_start;
  ff_sidx_t [Symbols-1:0] symbol_start;
  ff_sidx_t [Symbols-1:0] symbol_base;
  logic [Symbols-1:0][WordsW-1:0] symbol_words;
  logic [Symbols-1:0][2:0] symbol_offset;

  assign window_start = sync_q.fine_timing - ff_sidx_t'(advance_q);

  always_comb begin
    for (int l = 0; l < Symbols; l++) begin
      ff_sidx_t start;
      start            = window_start + ff_sidx_t'(SymbolStride * l);
      symbol_start[l]  = start;
      symbol_base[l]   = {start[SampleIndexW-1:3], 3'b000};
      symbol_offset[l] = start[2:0];
      symbol_words[l]  = (start[2:0] == '0) ? 8'd32 : 8'd33;
    end
  end

  // ring reads
  logic run;
  logic data_valid;
  logic data_frame;
  logic [1:0] data_symbol;
  logic data_ant;
  logic [WordsW-1:0] data_word;
  ff_bexp_t exp_max;
  logic fifo_pop;
  logic word_dropped;

  assign run        = state_q == DmRun;
  assign rd_ready_o = 1'b1;

  ff_demod_read #(
      .NumAnt   (NumAnt),
      .FifoDepth(FifoDepth),
      .req_t    (rd_req_t)
  ) u_read (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (accept),
      .flush_i       (held_killed),
      .run_i         (run),
      .slot_i        (sync_q.cand.slot),
      .window_start_i(window_start),
      .symbol_base_i (symbol_base),
      .symbol_words_i(symbol_words),
      .rd_req_valid_o(rd_req_valid_o),
      .rd_req_ready_i(rd_req_ready_i),
      .rd_req_o      (rd_req_o),
      .rd_valid_i    (rd_valid_i),
      .rd_slot_i     (rd_beat_i.slot),
      .rd_exp_i      (rd_beat_i.exp[0]),
      .fifo_pop_i    (fifo_pop),
      .word_dropped_i(word_dropped),
      .data_valid_o  (data_valid),
      .frame_o       (data_frame),
      .symbol_o      (data_symbol),
      .ant_o         (data_ant),
      .word_o        (data_word),
      .exp_max_o     (exp_max),
      .release_o     (release_valid_o)
  );

  assign release_slot_o = sync_q.cand.slot;

  // exponent alignment, realignment and RSSI energy
  ff_iq10_t [NumAnt-1:0][Lanes-1:0] beat_sample;
  logic realign_valid;
  stream_meta_t realign_meta;
  ff_sidx_t realign_index;
  ff_iq10_t [NumAnt-1:0][Lanes-1:0] realign_sample;
  logic [RssiW-1:0] rssi;

  for (genvar a = 0; a < NumAnt; a++) begin : g_beat_sample
    assign beat_sample[a] = rd_beat_i.sample[a];
  end

  ff_demod_align #(
      .NumAnt(NumAnt)
  ) u_align (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (accept),
      .flush_i        (held_killed),
      .run_i          (run),
      .valid_i        (data_valid),
      .frame_i        (data_frame),
      .symbol_i       (data_symbol),
      .ant_i          (data_ant),
      .word_i         (data_word),
      .exp_max_i      (exp_max),
      .exp_i          (rd_beat_i.exp),
      .sample_i       (beat_sample),
      .symbol_start_i (symbol_start),
      .symbol_offset_i(symbol_offset),
      .valid_o        (realign_valid),
      .frame_o        (realign_meta.frame),
      .symbol_o       (realign_meta.symbol),
      .ant_o          (realign_meta.ant),
      .beat_o         (realign_meta.beat),
      .last_o         (realign_meta.last),
      .index_o        (realign_index),
      .sample_o       (realign_sample),
      .dropped_o      (word_dropped),
      .rssi_o         (rssi)
  );

  // derotation by the CFO, phase zero at the fine timing
  logic rot_valid;
  logic signed [NumAnt-1:0][Lanes-1:0][SampleW-1:0] rot_re;
  logic signed [NumAnt-1:0][Lanes-1:0][SampleW-1:0] rot_im;
  stream_meta_t rot_meta;

  ff_fine_sync_rotator #(
      .NumAnt(NumAnt),
      .meta_t(stream_meta_t)
  ) u_rotator (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (realign_valid),
      .index_i (realign_index),
      .ref_i   (sync_q.fine_timing),
      .cfo_i   (sync_q.cfo),
      .sample_i(realign_sample),
      .meta_i  (realign_meta),
      .valid_o (rot_valid),
      .re_o    (rot_re),
      .im_o    (rot_im),
      .meta_o  (rot_meta)
  );

  // shift counts, frame FIFO and FFT input
  logic fifo_valid;
  logic [ShiftW-1:0] max_shift;
  logic fft_in_fire;

  ff_demod_feed #(
      .NumAnt   (NumAnt),
      .FifoDepth(FifoDepth),
      .EpochW   (EpochW),
      .beat_t   (fft_beat_t)
  ) u_feed (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (held_killed),
      .run_i         (run),
      .epoch_i       (epoch_q),
      .exp_max_i     (exp_max),
      .valid_i       (rot_valid),
      .frame_i       (rot_meta.frame),
      .symbol_i      (rot_meta.symbol),
      .ant_i         (rot_meta.ant),
      .beat_i        (rot_meta.beat),
      .last_i        (rot_meta.last),
      .re_i          (rot_re),
      .im_i          (rot_im),
      .fft_in_valid_o(fft_in_valid_o),
      .fft_in_ready_i(fft_in_ready_i),
      .fft_in_beat_o (fft_in_beat_o),
      .fifo_pop_o    (fifo_pop),
      .fifo_valid_o  (fifo_valid),
      .pad_o         (pad_active),
      .max_shift_o   (max_shift)
  );

  assign fft_in_fire = fft_in_valid_o && fft_in_ready_i;

  // spectra
  logic [BeatW-1:0] fft_out_beat_q;
  logic [3:0] frames_out_q;
  logic [4:0] frames_in_flight_q;
  logic spectrum_valid;
  logic [EpochW-1:0] out_epoch;
  logic [FftTagW-1:0] out_tag;
  ff_fexp_t re_exp;
  logic extract_busy;
  logic signed [NumAnt-1:0][SumW-1:0] pss_sum_re;
  logic signed [NumAnt-1:0][SumW-1:0] pss_sum_im;
  logic [NumAnt-1:0][EnergyW-1:0] pss_energy;

  assign fft_out_ready_o = 1'b1;
  assign out_tag         = fft_out_beat_i.tag;
  assign out_epoch       = out_tag[FftTagW-1-:EpochW];
  assign spectrum_valid  = fft_out_valid_i && state_q == DmRun && out_epoch == epoch_q;
  assign re_exp          = ff_fexp_t'(exp_max) + ff_fexp_t'(max_shift);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fft_out_beat_q     <= '0;
      frames_out_q       <= '0;
      frames_in_flight_q <= '0;
    end else begin
      if (fft_out_valid_i) begin
        fft_out_beat_q <= fft_out_beat_i.last ? '0 : fft_out_beat_q + 5'd1;
      end
      if (accept) begin
        frames_out_q <= '0;
      end else if (spectrum_valid && fft_out_beat_i.last) begin
        frames_out_q <= frames_out_q + 4'd1;
      end
      frames_in_flight_q <= frames_in_flight_q
                          + ((fft_in_fire && fft_in_beat_o.last) ? 5'd1 : 5'd0)
                          - ((fft_out_valid_i && fft_out_beat_i.last) ? 5'd1 : 5'd0);
    end
  end

  ff_demod_extract #(
      .NumAnt  (NumAnt),
      .wr_req_t(rebuf_req_t)
  ) u_extract (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (accept),
      .flush_i     (held_killed),
      .valid_i     (spectrum_valid),
      .data_i      (fft_out_beat_i.data),
      .beat_i      (fft_out_beat_q),
      .symbol_i    (out_tag[2:1]),
      .ant_i       (out_tag[0]),
      .exp_i       (fft_out_beat_i.exp),
      .re_exp_i    (re_exp),
      .advance_i   (advance_q),
      .phase_step_i(phase_step_q),
      .nid2_i      (sync_q.cand.nid2),
      .buffer_i    (buffer_q),
      .wr_valid_o  (rebuf_wr_valid_o),
      .wr_o        (rebuf_wr_o),
      .pss_sum_re_o(pss_sum_re),
      .pss_sum_im_o(pss_sum_im),
      .pss_energy_o(pss_energy),
      .busy_o      (extract_busy)
  );

  // PSS metric
  logic metric_start;
  logic metric_done;
  logic [15:0] metric;

  assign metric_start = state_q == DmRun && frames_out_q == 4'(NumFrames) && !extract_busy
                     && !spectrum_valid;

  ff_demod_metric #(
      .NumAnt(NumAnt)
  ) u_metric (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .start_i (metric_start),
      .sum_re_i(pss_sum_re),
      .sum_im_i(pss_sum_im),
      .energy_i(pss_energy),
      .done_o  (metric_done),
      .metric_o(metric)
  );

  // main control
  logic [FlushW-1:0] flush_q;
  logic res_valid_q;
  demod_res_t res_q;
  logic idle_q;
  logic metric_seen_q;

  assign flush_busy = state_q == DmFlush;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= DmIdle;
      sync_q        <= '0;
      advance_q     <= '0;
      phase_step_q  <= '0;
      epoch_q       <= '0;
      buffer_q      <= '0;
      flush_q       <= '0;
      res_valid_q   <= 1'b0;
      res_q         <= '0;
      metric_seen_q <= 1'b0;
    end else if (held_killed) begin
      state_q     <= DmFlush;
      flush_q     <= '0;
      res_valid_q <= 1'b0;
    end else begin
      case (state_q)
        DmIdle: begin
          if (accept) begin
            state_q <= DmRun;
            sync_q <= sync_i;
            advance_q <= (thr_i.fft_advance > 5'(MaxAdvance)) ? 5'(MaxAdvance) : thr_i.fft_advance;
            phase_step_q <= job_i.symbol_phase_step;
            epoch_q <= epoch_q + EpochW'(1);
            buffer_q <= next_buffer_q;
            metric_seen_q <= 1'b0;
          end
        end
        DmRun: begin
          if (metric_start) begin
            state_q <= DmMetric;
          end
        end
        DmMetric: begin
          metric_seen_q <= 1'b1;
          if (metric_done && metric_seen_q) begin
            state_q           <= DmOutput;
            res_valid_q       <= 1'b1;
            res_q.sync        <= sync_q;
            res_q.rebuf       <= buffer_q;
            res_q.re_exp      <= re_exp;
            res_q.pss_metric  <= metric;
            res_q.rssi_energy <= rssi;
            res_q.rssi_exp    <= exp_max;
          end
        end
        DmOutput: begin
          if (res_ready_i) begin
            state_q     <= DmIdle;
            res_valid_q <= 1'b0;
          end
        end
        default: begin
          flush_q <= flush_q + FlushW'(1);
          if (flush_q == FlushW'(FlushCycles)) begin
            state_q <= DmIdle;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q <= 1'b1;
    end else begin
      idle_q <= state_q == DmIdle && !accept && !pad_active && frames_in_flight_q == '0 && !fifo_valid;
    end
  end

  assign res_valid_o = res_valid_q;
  assign res_o       = res_q;
  assign idle_o      = idle_q;

  // unused inputs
  logic unused;
  assign unused = ^{thr_i, job_i, flush_busy, rd_beat_i.last, fft_out_beat_i.inverse};

  // assertions
`ifndef __ICARUS__
  logic sync_stalled;
  logic res_stalled;

  assign sync_stalled = sync_valid_i && !sync_ready_o;
  assign res_stalled  = res_valid_o && !res_ready_i && !held_killed;

  // Fine sync withdraws a result whose slot is killed, which can happen while this clock
  // is stopped, so the check only covers a result of the same slot that stays offered.
  // verilog_format: off
  a_sync_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sync_stalled ##1 sync_valid_i && $stable(sync_i.cand.slot) |-> $stable(sync_i))
  else $error("fine sync result changed before it was accepted");
  // verilog_format: on

  a_res_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) res_stalled |=> res_valid_o)
  else $error("result withdrawn before it was taken");

  a_res_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) res_stalled |=> $stable(res_o))
  else $error("result changed before it was taken");

  a_free_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (rebuf_free_i & ~busy_q) == '0)
  else $error("free pulse for a buffer that is not busy");

  a_write_own_buffer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rebuf_wr_valid_o |-> busy_q[rebuf_wr_o.buffer])
  else $error("write to a buffer that the demodulator does not hold");
`endif

endmodule
