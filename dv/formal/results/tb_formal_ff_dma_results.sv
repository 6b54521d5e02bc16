module formal_ff_dma_results_sva (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic [2:0]            res_size_i,
    input logic [2:0]            res_pi_q,
    input logic [2:0]            res_ci_q,
    input ff_pkg::ff_slot_mask_t kill_i,
    input logic                  soft_start,
    input logic [2:0]            soft_entry_next,
    input logic                  rec_issue,
    input logic [2:0]            record_entry,
    input logic [3:0]            record_type,
    input logic [2:0]            record_seq,
    input logic [2:0]            soft_ok_q     [8],
    input logic [2:0]            soft_out_q    [8],
    input logic [2:0]            soft_seq_q    [8],
    input logic [2:0]            rec_out_q     [8],
    input logic [7:0]            rec_ok_q,
    input logic [7:0]            rec_cell_q,
    input ff_pkg::ff_slot_t      rec_slot_q    [8],
    input logic [2:0]            rec_seq_q     [8],
    input logic [7:0]            pending_q,
    input logic [2:0]            pending_seq_q [8],
    input logic                  res_pi_advance,
    input ff_pkg::ff_end_t       end_o,
    input logic                  cmpl_done,
    input logic                  ev_cell,
    input logic                  ev_job_done
);

  import ff_pkg::*;

  localparam int unsigned Bursts = ff_dma_pkg::SoftBursts;

  // distance from RES_CI in ring order, firmware owns the entries below RES_PI's distance
  function automatic logic [2:0] from_ci(logic [2:0] index);
    return (index >= res_ci_q) ? index - res_ci_q : index + res_size_i - res_ci_q;
  endfunction

  logic [2:0] pi;
  logic [2:0] slot_seen;

  assign pi = res_pi_q;
  assign slot_seen = 3'(rec_slot_q[pi]);

  write_in_ring :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      soft_start |-> soft_entry_next < res_size_i &&
      from_ci(soft_entry_next) >= from_ci(res_pi_q) &&
      from_ci(soft_entry_next) + 3'd1 < res_size_i);

  record_in_ring :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec_issue |-> record_entry < res_size_i && from_ci(record_entry) >= from_ci(res_pi_q));

  record_after_soft :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec_issue && record_type == 4'(ff_regs_pkg::RecordTypeCell) |->
      soft_ok_q[record_entry] == 3'(Bursts) && soft_out_q[record_entry] == '0 &&
      soft_seq_q[record_entry] == record_seq);

  visible_after_responses :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      res_pi_advance |-> rec_out_q[pi] == '0 && rec_ok_q[pi] && soft_out_q[pi] == '0 &&
      (!rec_cell_q[pi] || (soft_ok_q[pi] == 3'(Bursts) && soft_seq_q[pi] == rec_seq_q[pi])));

  visible_is_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      res_pi_advance && rec_cell_q[pi] |->
      pending_q[slot_seen] && !kill_i[slot_seen] && pending_seq_q[slot_seen] == rec_seq_q[pi]);

  reported_at_visibility :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      end_o.valid && end_o.code == EndReported |->
      res_pi_advance && rec_cell_q[pi] && end_o.slot == rec_slot_q[pi]);

  visible_cell_reported :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      res_pi_advance && rec_cell_q[pi] |-> end_o.valid && end_o.code == EndReported && ev_cell);

  end_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      end_o.valid |-> pending_q[end_o.slot] && !kill_i[end_o.slot] &&
      (end_o.code == EndReported || end_o.code == EndAborted));

  completion_after_cells :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      res_pi_advance && !rec_cell_q[pi] |-> pending_q == '0 && cmpl_done && ev_job_done);

endmodule

module tb_formal_ff_dma_results;

  import ff_pkg::*;

  localparam int unsigned Cycles = 8000;

  logic clk = 1'b0;
  logic rst_n;
  int cycle;

  always #5 clk = !clk;

  logic ci_advance = 1'b0;
  ff_slot_mask_t kill;
  ff_slot_mask_t kill_random = '0;
  logic kill_head = 1'b0;
  logic cell_valid;
  ff_slot_t cell_slot;
  logic cmpl_valid;
  logic soft_issue;
  logic soft_sent;
  logic soft_finish;
  logic rec_cmd_ready;
  logic rec_data_ready;
  logic rsp_valid;
  logic rsp_error = 1'b0;

  formal_ff_dma_results u_formal (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .res_size_i      (3'd3),
      .ci_advance_i    (ci_advance),
      .kill_i          (kill),
      .cell_valid_i    (cell_valid),
      .cell_slot_i     (cell_slot),
      .cmpl_valid_i    (cmpl_valid),
      .soft_issue_i    (soft_issue),
      .soft_sent_i     (soft_sent),
      .soft_finish_i   (soft_finish),
      .rec_cmd_ready_i (rec_cmd_ready),
      .rec_data_ready_i(rec_data_ready),
      .rsp_valid_i     (rsp_valid),
      .rsp_error_i     (rsp_error)
  );

  bind formal_ff_dma_results formal_ff_dma_results_sva u_sva (.*);

  // random choices, registered, then limited to what the harness allows
  logic [7:0] pick = '0;
  ff_slot_t slot_pick = '0;
  logic cell_hold_q = 1'b0;
  ff_slot_t cell_slot_q = '0;
  logic cmpl_hold_q = 1'b0;

  always_ff @(posedge clk) begin
    pick <= 8'($urandom);
    slot_pick <= ff_slot_t'($urandom_range(0, 2));
    ci_advance <= $urandom_range(0, 3) == 0;
    kill_random <= rst_n && $urandom_range(0, 59) == 0 ? NumSlots'(1) << $urandom_range(0, 2) :
        '0;
    kill_head <= rst_n && $urandom_range(0, 7) == 0;
    rsp_error <= $urandom_range(0, 39) == 0;
    cell_hold_q <= rst_n && cell_valid && !u_formal.cell_ready && (kill == '0);
    cell_slot_q <= cell_slot;
    cmpl_hold_q <= rst_n && cmpl_valid && !u_formal.cmpl_ready;
  end

  // some kills are aimed at the record that is about to become visible
  always_comb begin
    kill = kill_random;
    if (kill_head && u_formal.dut.head_done && u_formal.dut.q_cell_q[u_formal.dut.head_q]) begin
      kill[u_formal.dut.q_slot_q[u_formal.dut.head_q]] = 1'b1;
    end
  end

  always_comb begin
    logic rec_offer;
    rec_offer = 1'b0;
    cell_valid = 1'b0;
    cell_slot = slot_pick;
    cmpl_valid = 1'b0;
    soft_issue = 1'b0;
    soft_sent = 1'b0;
    soft_finish = 1'b0;
    rec_cmd_ready = 1'b0;
    rec_data_ready = 1'b0;
    rsp_valid = 1'b0;
    if (rst_n) begin
      if (cell_hold_q && kill == '0) begin
        cell_valid = 1'b1;
        cell_slot = cell_slot_q;
      end else if (pick[0] && pick[1] && !u_formal.cmpl_wait_q && !cmpl_hold_q &&
                   !u_formal.pending_q[slot_pick]) begin
        cell_valid = 1'b1;
      end
      if (cmpl_hold_q) begin
        cmpl_valid = 1'b1;
      end else if (pick[2] && pick[3] && pick[4] && u_formal.pending_q == '0 &&
                   !u_formal.cmpl_taken_q && !cell_valid && !cell_hold_q) begin
        cmpl_valid = 1'b1;
      end
      soft_issue = pick[5] && u_formal.soft_busy_q && u_formal.soft_bursts_q < 3'd4 &&
          u_formal.writes_q < 3'd4;
      rec_offer = u_formal.rec_cmd_valid;
      rec_cmd_ready = pick[6] && !soft_issue && u_formal.writes_q < 3'd4;
      rec_data_ready = pick[7] && !rec_offer;
      soft_sent = u_formal.soft_busy_q && u_formal.soft_live_q && !u_formal.soft_sent_q &&
          u_formal.soft_bursts_q == 3'd4 && pick[1];
      soft_finish = u_formal.soft_busy_q && !soft_issue && (u_formal.soft_live_q ?
          u_formal.soft_sent_q : 1'b1) && pick[2];
      rsp_valid = u_formal.head_ready && pick[3];
    end
  end

  int cells_seen = 0;
  int completions_seen = 0;
  int aborted_seen = 0;

  always_ff @(posedge clk) begin
    if (rst_n && u_formal.res_pi_advance) begin
      if (u_formal.ev_cell) begin
        cells_seen <= cells_seen + 1;
      end else begin
        completions_seen <= completions_seen + 1;
      end
    end
    if (rst_n && u_formal.end_o.valid && u_formal.end_o.code == EndAborted) begin
      aborted_seen <= aborted_seen + 1;
    end
  end

  initial begin
    rst_n = 1'b0;
    cycle = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (int i = 0; i < Cycles; i++) begin
      @(posedge clk);
      cycle <= i;
      if (i == Cycles / 2) begin
        rst_n <= 1'b0;
      end else if (i == Cycles / 2 + 2) begin
        rst_n <= 1'b1;
      end
    end
    $display("records made visible: %0d cell, %0d completion, %0d aborted ends", cells_seen,
             completions_seen, aborted_seen);
    if (cells_seen == 0 || completions_seen == 0) begin
      $display("TEST FAILED: the stimulus made no record visible");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
