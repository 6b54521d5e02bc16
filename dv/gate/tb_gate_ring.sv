module tb_gate_ring;

  import ff_pkg::*;

  localparam int unsigned ResetCycles = 4;
  localparam int unsigned Samples = 1400;
  localparam int unsigned WindowLast = 1129;
  localparam int unsigned ReadWords = 8;
  localparam int unsigned DrainCycles = 200;

  logic clk;
  logic rst_n;
  logic sample_valid;
  ff_ssb_sample_t sample;
  logic open_valid;
  ff_win_open_t open_req;
  logic open_ok;
  logic open_stale;
  ff_slot_mask_t complete;
  ff_slot_mask_t dropped;
  ff_sidx_t write_index;
  logic [1:0] req_valid;
  logic [1:0] req_ready;
  ff_ring_rd_req_t [1:0] req;
  logic [1:0] beat_valid;
  ff_ring_rd_beat_t beat;
  logic idle;
  logic [2*NumSlots+SampleIndexW+6:0] control;
  int errors;
  int completions;
  int beats;

  ff_ring u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .sample_valid_i   (sample_valid),
      .sample_i         (sample),
      .timebase_i       ('0),
      .dec_stages_i     ('0),
      .win_open_valid_i (open_valid),
      .win_open_i       (open_req),
      .win_open_ok_o    (open_ok),
      .win_open_stale_o (open_stale),
      .win_close_valid_i(1'b0),
      .win_close_slot_i ('0),
      .release_valid_i  (1'b0),
      .release_slot_i   ('0),
      .win_complete_o   (complete),
      .win_drop_o       (dropped),
      .write_index_o    (write_index),
      .kill_i           ('0),
      .rd_req_valid_i   (req_valid),
      .rd_req_ready_o   (req_ready),
      .rd_req_i         (req),
      .rd_valid_o       (beat_valid),
      .rd_ready_i       (2'b11),
      .rd_beat_o        (beat),
      .idle_o           (idle)
  );

  // Icarus misreads $isunknown of a concatenation, so the outputs are gathered first
  assign control = {open_ok, open_stale, complete, dropped, write_index, req_ready, beat_valid, idle};

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(negedge clk) begin
    if (rst_n) begin
      if ($isunknown(control)) begin
        if (errors < 10) begin
          $display("control output unknown at %0t: ok %b stale %b complete %b drop %b index %h ready %b valid %b idle %b",
                   $time, open_ok, open_stale, complete, dropped, write_index, req_ready, beat_valid,
                   idle);
        end
        errors++;
      end
      completions += int'(complete[0] === 1'b1);
      beats += int'(beat_valid[0] === 1'b1);
    end
  end

  // samples stay unknown throughout, only their index, exponent and flag are known
  initial begin
    rst_n = 1'b0;
    sample_valid = 1'b0;
    sample = 'x;
    open_valid = 1'b0;
    open_req = '0;
    req_valid = '0;
    req = '0;
    errors = 0;
    completions = 0;
    beats = 0;
    repeat (ResetCycles) @(posedge clk);
    #1 rst_n = 1'b1;

    @(negedge clk);
    open_valid = 1'b1;
    open_req.slot = '0;
    open_req.first = '0;
    open_req.last = ff_sidx_t'(WindowLast);
    @(negedge clk);
    open_valid = 1'b0;

    for (int unsigned index = 0; index < Samples; index++) begin
      @(negedge clk);
      sample_valid = 1'b1;
      sample.index = ff_sidx_t'(index);
      sample.exp = '0;
      sample.bad = 1'b0;
      @(negedge clk);
      sample_valid = 1'b0;
    end

    @(negedge clk);
    req_valid[0] = 1'b1;
    req[0].slot = '0;
    req[0].start = '0;
    req[0].words = 8'(ReadWords);
    #1;
    for (int unsigned wait_cycles = 0; req_ready[0] !== 1'b1 && wait_cycles < DrainCycles;
         wait_cycles++) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    req_valid[0] = 1'b0;
    repeat (DrainCycles) @(negedge clk);

    if (errors == 0 && completions > 0 && beats == ReadWords) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED %0d unknown control outputs, %0d completions, %0d of %0d beats", errors,
               completions, beats, ReadWords);
    end
    $finish;
  end

endmodule
