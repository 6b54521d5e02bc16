module ff_pss_search #(
    parameter ff_pkg::ff_cfg_t Cfg = ff_pkg::FfCfgBuild,
    parameter type sample_t = ff_pkg::ff_search_sample_t,
    parameter type fft_beat_t = ff_pkg::ff_fft_beat_t,
    parameter type out_t = ff_pss_pkg::ff_pss_out_t
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  ff_pkg::ff_job_par_t job_i,
    input  logic                run_i,
    input  logic                sample_valid_i,
    input  sample_t             sample_i,
    output logic                fft_in_valid_o,
    input  logic                fft_in_ready_i,
    output fft_beat_t           fft_in_beat_o,
    input  logic                fft_out_valid_i,
    output logic                fft_out_ready_o,
    input  fft_beat_t           fft_out_beat_i,
    output logic                out_valid_o,
    input  logic                out_ready_i,
    output out_t                out_o,
    output logic                overflow_o,
    output logic                idle_o
);

  import ff_pss_pkg::*;

  localparam int unsigned NumAnt = ff_pkg::cfg_num_ant(Cfg);
  localparam int unsigned AntBits = (NumAnt > 1) ? 1 : 0;
  localparam int unsigned Lanes = ff_pkg::FftLanes;
  localparam int unsigned WordW = NumAnt * ff_pkg::WordSamples * 2 * ff_pkg::RingSampleW;
  localparam int unsigned SampleWords = SlotCount * BlockSamples / ff_pkg::WordSamples;
  localparam int unsigned SpecAddrW = 5 + AntBits;
  localparam int unsigned SpecDepth = NumAnt * ff_pkg::FftBeats;
  localparam int unsigned TagDepth = 8;
  localparam int unsigned TagW = ff_pkg::FftTagW + 1;

  // collector and sample ring
  logic sram_we;
  logic [5:0] sram_waddr;
  logic [WordW-1:0] sram_wdata;
  logic sram_re;
  logic [5:0] sram_raddr;
  logic [WordW-1:0] sram_rdata;
  logic block_valid;
  logic block_pop;
  ff_pss_block_entry_t block;
  logic collect_busy;

  ff_pss_collect #(
      .Cfg        (Cfg),
      .in_sample_t(sample_t),
      .entry_t    (ff_pss_block_entry_t)
  ) u_collect (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .run_i         (run_i),
      .sample_valid_i(sample_valid_i),
      .sample_i      (sample_i),
      .ram_we_o      (sram_we),
      .ram_waddr_o   (sram_waddr),
      .ram_wdata_o   (sram_wdata),
      .block_valid_o (block_valid),
      .block_pop_i   (block_pop),
      .block_o       (block),
      .overflow_o    (overflow_o),
      .busy_o        (collect_busy)
  );

  ff_ram_1r1w #(
      .Depth(SampleWords),
      .Width(WordW)
  ) u_samples (
      .clk_i  (clk_i),
      .we_i   (sram_we),
      .waddr_i(sram_waddr),
      .wdata_i(sram_wdata),
      .re_i   (sram_re),
      .raddr_i(sram_raddr),
      .rdata_o(sram_rdata)
  );

  // frame issue
  logic spec_re;
  logic [Lanes-1:0][SpecAddrW-1:0] spec_raddr;
  ff_pkg::ff_iq16_t [Lanes-1:0] spec_rdata;
  logic spec_we;
  logic [SpecAddrW-1:0] spec_waddr;
  ff_pkg::ff_iq16_t [Lanes-1:0] spec_wdata;
  logic [NumAnt-1:0] spec_ready;
  ff_pkg::ff_fexp_t [NumAnt-1:0] spec_exp;
  logic [NumAnt-1:0][3:0] spec_shift;
  logic spec_clear;
  logic info_valid;
  ff_pss_block_info_t info;
  logic issue_valid;
  logic issue_ready;
  logic issue_busy;
  fft_beat_t issue_beat;

  ff_pss_issue #(
      .Cfg    (Cfg),
      .beat_t (fft_beat_t),
      .entry_t(ff_pss_block_entry_t)
  ) u_issue (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .block_valid_i(block_valid),
      .block_i      (block),
      .block_pop_o  (block_pop),
      .sram_re_o    (sram_re),
      .sram_raddr_o (sram_raddr),
      .sram_rdata_i (sram_rdata),
      .spec_re_o    (spec_re),
      .spec_raddr_o (spec_raddr),
      .spec_rdata_i (spec_rdata),
      .spec_ready_i (spec_ready),
      .spec_exp_i   (spec_exp),
      .spec_shift_i (spec_shift),
      .spec_clear_o (spec_clear),
      .info_valid_o (info_valid),
      .info_o       (info),
      .beat_valid_o (issue_valid),
      .beat_ready_i (issue_ready),
      .beat_o       (issue_beat),
      .busy_o       (issue_busy)
  );

  // spectrum buffer, bank k mod 8
  for (genvar bank = 0; bank < Lanes; bank++) begin : g_spectrum
    ff_ram_1r1w #(
        .Depth(SpecDepth),
        .Width($bits(ff_pkg::ff_iq16_t))
    ) u_bank (
        .clk_i  (clk_i),
        .we_i   (spec_we),
        .waddr_i(spec_waddr),
        .wdata_i(spec_wdata[bank]),
        .re_i   (spec_re),
        .raddr_i(spec_raddr[bank]),
        .rdata_o(spec_rdata[bank])
    );
  end

  // frames in the engine, in the order sent
  logic in_frame_q;
  logic tag_ready;
  logic tag_valid;
  logic [TagW-1:0] tag_head;
  logic [$clog2(TagDepth+1)-1:0] tag_count;
  logic frame_sent;
  logic frame_back;

  assign fft_in_valid_o = issue_valid && (in_frame_q || tag_ready);
  assign issue_ready = fft_in_ready_i && (in_frame_q || tag_ready);
  assign fft_in_beat_o = issue_beat;
  assign frame_sent = fft_in_valid_o && fft_in_ready_i && !in_frame_q;
  assign frame_back = fft_out_valid_i && fft_out_ready_o && fft_out_beat_i.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_frame_q <= 1'b0;
    end else if (fft_in_valid_o && fft_in_ready_i) begin
      in_frame_q <= !fft_in_beat_o.last;
    end
  end

  ff_fifo #(
      .T    (logic [TagW-1:0]),
      .Depth(TagDepth)
  ) u_frames (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (frame_sent),
      .in_ready_o (tag_ready),
      .in_data_i  ({fft_in_beat_o.inverse, fft_in_beat_o.tag}),
      .out_valid_o(tag_valid),
      .out_ready_i(frame_back),
      .out_data_o (tag_head),
      .count_o    (tag_count)
  );

  // result side
  logic result_busy;

  ff_pss_result #(
      .Cfg     (Cfg),
      .beat_t  (fft_beat_t),
      .result_t(out_t)
  ) u_result (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .fft_out_valid_i(fft_out_valid_i),
      .fft_out_ready_o(fft_out_ready_o),
      .fft_out_beat_i (fft_out_beat_i),
      .spec_we_o      (spec_we),
      .spec_waddr_o   (spec_waddr),
      .spec_wdata_o   (spec_wdata),
      .spec_ready_o   (spec_ready),
      .spec_exp_o     (spec_exp),
      .spec_shift_o   (spec_shift),
      .spec_clear_i   (spec_clear),
      .info_valid_i   (info_valid),
      .info_i         (info),
      .out_valid_o    (out_valid_o),
      .out_ready_i    (out_ready_i),
      .out_o          (out_o),
      .busy_o         (result_busy)
  );

  // idle
  logic idle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q <= 1'b1;
    end else begin
      idle_q <= !run_i && !collect_busy && !issue_busy && !tag_valid && !result_busy;
    end
  end

  assign idle_o = idle_q;

  logic unused;

  assign unused = ^{job_i, tag_count};

  // assertions
`ifndef __ICARUS__
  logic in_stalled;
  logic out_stalled;

  assign in_stalled  = fft_in_valid_o && !fft_in_ready_i;
  assign out_stalled = out_valid_o && !out_ready_i;

  a_frame_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) frame_sent |-> tag_ready)
  else $error("more frames in the engine than tracked");

  a_result_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fft_out_valid_i && fft_out_ready_o
      |-> tag_valid && tag_head == {fft_out_beat_i.inverse, fft_out_beat_i.tag})
  else $error("engine result out of order or unexpected");

  a_in_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_stalled |=> fft_in_valid_o)
  else $error("engine input withdrawn while waiting");

  a_in_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_stalled |=> $stable(fft_in_beat_o))
  else $error("engine input changed while waiting");

  a_out_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_stalled |=> out_valid_o)
  else $error("output withdrawn while waiting");

  a_out_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_stalled |=> $stable(out_o))
  else $error("output changed while waiting");

  a_idle_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) idle_o |-> !fft_in_valid_o && !out_valid_o)
  else $error("valid output while idle");
`endif

endmodule
