module tb_gate_seq_track;

  import ff_pkg::*;
  import ff_seq_pkg::*;

  localparam int unsigned ResetCycles = 4;
  localparam int unsigned StartCycle = 20;
  localparam int unsigned FrameAhead = 6000;
  localparam int unsigned SsbOffset = 1000;
  localparam int unsigned HalfRange = 16;
  localparam int unsigned AnswerDelay = 3;
  localparam int unsigned EndDelay = 40;
  localparam int unsigned RunCycles = 12000;

  logic clk;
  logic rst_n;
  logic start;
  ff_seq_desc_t desc;
  ff_seq_cell_t entry;
  ff_seq_cell_t [MaxTrackCells-1:0] cells;
  logic terminate;
  ff_time_t timebase;
  logic [5:0] ssb_index;
  logic create_valid;
  ff_cand_t create_cand;
  ff_slot_mask_t created;
  ff_slot_mask_t ended;
  logic done;
  ff_count_t skipped;
  logic [$bits(skipped)+1:0] control;
  int errors;
  int transfers;
  int ends;
  longint cycle;
  longint answer_at;
  longint end_at;

  ff_seq_track u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .start_i           (start),
      .track_start_i     (start),
      .desc_i            (desc),
      .half_range_i      (6'(HalfRange)),
      .terminate_i       (terminate),
      .timebase_i        (timebase),
      .ssb_index_o       (ssb_index),
      .ssb_offset_i      (20'(SsbOffset)),
      .create_valid_o    (create_valid),
      .create_ready_i    (1'b1),
      .create_cand_o     (create_cand),
      .created_i         (created),
      .stale_i           ('0),
      .ended_i           (ended),
      .reported_i        ('0),
      .sync_snoop_valid_i(1'b0),
      .sync_snoop_i      ('x),
      .done_o            (done),
      .skipped_o         (skipped)
  );

  // Icarus misreads $isunknown of a concatenation, so the outputs are gathered first
  assign control = {create_valid, done, skipped};

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // one sample of the timebase per cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timebase <= '0;
      cycle <= 0;
    end else begin
      timebase <= timebase + 1'b1;
      cycle <= cycle + 1;
    end
  end

  // window answers: created a few cycles after the request, the candidate ended later
  always @(negedge clk) begin
    created = '0;
    ended   = '0;
    if (rst_n) begin
      if ($isunknown(control) || $isunknown(ssb_index)) begin
        if (errors < 10) begin
          $display("control output unknown in cycle %0d: index %h valid %b done %b skipped %h",
                   cycle, ssb_index, create_valid, done, skipped);
        end
        errors++;
      end
      if (create_valid === 1'b1) begin
        if ($isunknown(create_cand.slot) || create_cand.slot != '0) begin
          errors++;
          $display("window request for slot %b in cycle %0d", create_cand.slot, cycle);
        end
        transfers++;
        answer_at = cycle + AnswerDelay;
      end
      if (cycle == answer_at) begin
        created[0] = 1'b1;
        end_at = cycle + EndDelay;
      end
      if (cycle == end_at) begin
        ended[0] = 1'b1;
        ends++;
      end
    end
  end

  // a tracking job of one cell and one period, the cell's timing fields known
  initial begin
    rst_n = 1'b0;
    start = 1'b0;
    terminate = 1'b0;
    desc = 'x;
    errors = 0;
    transfers = 0;
    ends = 0;
    answer_at = -1;
    end_at = -1;
    repeat (ResetCycles) @(posedge clk);
    #1 rst_n = 1'b1;

    repeat (StartCycle) @(negedge clk);
    start = 1'b1;
    desc.par.scs = Scs30;
    desc.par.dec_stages = '0;
    desc.par.period_code = 3'd1;
    desc.num_periods = 8'd1;
    desc.num_cells = 4'd1;
    for (int unsigned c = 0; c < MaxTrackCells; c++) begin
      entry.nid = 10'(17 + c);
      entry.ssb_index = '0;
      entry.half_frame = timebase + ff_time_t'(FrameAhead);
      entry.cfo = '0;
      cells[c] = entry;
    end
    desc.cells = cells;
    @(negedge clk);
    start = 1'b0;
    desc  = 'x;
    repeat (2) @(negedge clk);

    for (
        int unsigned wait_cycles = 0;
        wait_cycles < RunCycles && !(ends > 0 && done === 1'b1);
        wait_cycles++
    ) begin
      @(negedge clk);
    end
    repeat (4) @(negedge clk);

    if (errors == 0 && transfers == 1 && ends == 1 && done === 1'b1 && skipped === '0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED %0d errors, %0d window requests, %0d ends, done %b, skipped %0d",
               errors, transfers, ends, done, skipped);
    end
    $finish;
  end

endmodule
