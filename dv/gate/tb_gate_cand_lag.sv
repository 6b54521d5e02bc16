module tb_gate_cand_lag;

  import ff_pkg::*;
  import ff_cand_pkg::*;

  localparam int unsigned ResetCycles = 4;
  localparam int unsigned Blocks = 6;
  localparam int unsigned BlockBeats = 48;
  localparam int unsigned Period = 19200;
  localparam int unsigned Cfar = 16'h0380;
  localparam int unsigned DrainCycles = 400;

  logic clk;
  logic rst_n;
  logic clear;
  logic run;
  logic pss_valid;
  logic pss_ready;
  ff_pss_pkg::ff_pss_out_t pss;
  logic bin_write;
  logic bin_buf;
  logic [Nid2W-1:0] bin_nid2;
  logic [BinW-1:0] bin_index;
  ff_cand_peak_t bin_peak;
  logic region_write;
  logic region_buf;
  logic [Nid2W-1:0] region_nid2;
  ff_cand_level_t region_level;
  logic block_write;
  logic block_buf;
  ff_sidx_t block_index;
  ff_cand_phase_t block_phase;
  logic event_valid;
  logic event_flush;
  logic event_eval;
  logic event_buf;
  ff_sidx_t event_index;
  ff_cand_level_t [BinsPerBlock-1:0] event_bins;
  logic busy;
  logic [6:0] control;
  int errors;
  int beats;
  int block_writes;
  int events;
  ff_cand_clip_loss_t [LagsPerBeat-1:0] losses;
  int unsigned lag;

  ff_cand_lag u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .clear_i       (clear),
      .run_i         (run),
      .period_i      (ff_sidx_t'(Period)),
      .cfar_i        (16'(Cfar)),
      .pss_valid_i   (pss_valid),
      .pss_ready_o   (pss_ready),
      .pss_i         (pss),
      .bin_write_o   (bin_write),
      .bin_buf_o     (bin_buf),
      .bin_nid2_o    (bin_nid2),
      .bin_index_o   (bin_index),
      .bin_peak_o    (bin_peak),
      .region_write_o(region_write),
      .region_buf_o  (region_buf),
      .region_nid2_o (region_nid2),
      .region_level_o(region_level),
      .block_write_o (block_write),
      .block_buf_o   (block_buf),
      .block_index_o (block_index),
      .block_phase_o (block_phase),
      .event_valid_o (event_valid),
      .event_ready_i (1'b1),
      .event_flush_o (event_flush),
      .event_eval_o  (event_eval),
      .event_buf_o   (event_buf),
      .event_index_o (event_index),
      .event_bins_o  (event_bins),
      .mask_busy_i   (1'b0),
      .busy_o        (busy)
  );

  // Icarus misreads $isunknown of a concatenation, so the outputs are gathered first
  assign control = {pss_ready, bin_write, region_write, block_write, event_valid, busy, run};

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(negedge clk) begin
    if (rst_n) begin
      if ($isunknown(
              control
          ) || (event_valid === 1'b1 && ($isunknown(
              event_flush
          ) || $isunknown(
              event_eval
          )))) begin
        if (errors < 10) begin
          $display(
              "control output unknown at %0t: ready %b bin %b region %b block %b event %b busy %b",
              $time, pss_ready, bin_write, region_write, block_write, event_valid, busy);
        end
        errors++;
      end
      block_writes += int'(block_write === 1'b1);
      events += int'(event_valid === 1'b1);
    end
  end

  // powers and hypotheses stay unknown, the beat framing and the clip losses are known
  initial begin
    rst_n = 1'b0;
    clear = 1'b0;
    run = 1'b0;
    pss_valid = 1'b0;
    pss = 'x;
    errors = 0;
    beats = 0;
    block_writes = 0;
    events = 0;
    repeat (ResetCycles) @(posedge clk);
    #1 rst_n = 1'b1;

    @(negedge clk);
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;
    run   = 1'b1;

    for (int unsigned block = 0; block < Blocks; block++) begin
      for (int unsigned position = 0; position < BlockBeats; position++) begin
        @(negedge clk);
        pss_valid = 1'b1;
        pss.index = ff_sidx_t'(NumLags * (block + 1));
        pss.nid2  = 2'(position / ff_pss_pkg::LagGroups);
        pss.group = GroupW'(position % ff_pss_pkg::LagGroups);
        pss.last  = (position % ff_pss_pkg::LagGroups) == ff_pss_pkg::LagGroups - 1;
        for (int unsigned lane = 0; lane < LagsPerBeat; lane++) begin
          lag = (position % ff_pss_pkg::LagGroups) * LagsPerBeat + lane;
          losses[lane] = ClipLossW'((block * 4099 + lag * 127) % (ClipLossMax + 1));
        end
        pss.clip_loss = losses;
        pss.exp = '0;
        pss.power = 'x;
        pss.hyp = 'x;
        @(posedge clk);
        while (pss_ready !== 1'b1) begin
          @(posedge clk);
        end
        beats++;
      end
    end
    @(negedge clk);
    pss_valid = 1'b0;
    pss = 'x;
    repeat (DrainCycles) @(negedge clk);

    if (errors == 0 && beats == Blocks * BlockBeats && block_writes > 0 && events > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED %0d unknown control outputs, %0d beats, %0d block writes, %0d events",
               errors, beats, block_writes, events);
    end
    $finish;
  end

endmodule
