module formal_ff_seq_slots_sva (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       decide_i,
    input ff_pkg::ff_slot_t           first_slot_i,
    input ff_pkg::ff_slot_t           second_slot_i,
    input ff_pkg::ff_slot_mask_t      created,
    input ff_pkg::ff_slot_mask_t      ended,
    input ff_pkg::ff_slot_mask_t      kill,
    input ff_pkg::ff_slot_mask_t      reported,
    input logic                       win_open_valid,
    input ff_pkg::ff_win_open_t       win_open,
    input logic                       win_close_valid,
    input ff_pkg::ff_slot_t           win_close_slot,
    input logic                       cand_valid,
    input ff_pkg::ff_cand_t           cand,
    input ff_seq_pkg::ff_seq_counts_t counts,
    input ff_pkg::ff_slot_mask_t      live_q,
    input ff_pkg::ff_slot_mask_t      done_q,
    input ff_pkg::ff_slot_mask_t      sent_q,
    input ff_pkg::ff_slot_mask_t      close_owed_q,
    input ff_pkg::ff_slot_mask_t      close_sent,
    input ff_pkg::ff_slot_mask_t      transfer,
    input logic                       open_wait_q,
    input ff_pkg::ff_slot_t           open_slot_q,
    input logic                       first_ahead_q,
    input ff_pkg::ff_cand_t           first_cand_q,
    input logic                       saturated,
    input logic [18:0]                created_total_q,
    input logic [18:0]                ended_total_q,
    input logic [18:0]                ended_sum
);

  import ff_pkg::*;

  create_only_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (created & live_q) == '0);

  end_only_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (ended & ~live_q) == '0);

  kill_wins :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      kill != '0 |-> (kill & ~live_q) == '0 && (kill & ~ended) == '0 && (kill & reported) == '0);

  reported_is_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (reported & ~ended) == '0);

  open_only_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      win_open_valid |-> !live_q[win_open.slot] && !close_owed_q[win_open.slot] &&
      !(open_wait_q && open_slot_q == win_open.slot));

  close_only_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      win_close_valid |-> close_owed_q[win_close_slot]);

  close_progress :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (close_owed_q & ~close_sent) != '0 |=> win_close_valid);

  issue_after_complete :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cand_valid |-> live_q[cand.slot] && done_q[cand.slot]);

  issue_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (transfer & sent_q) == '0);

  issue_not_killed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (transfer & kill) == '0);

  issue_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      first_ahead_q |-> !transfer[second_slot_i]);

  issue_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      transfer[first_slot_i] |-> cand == first_cand_q);

  counts_add_up :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !saturated |-> 19'(counts.created) == created_total_q && ended_sum == ended_total_q &&
      19'(counts.created) == ended_sum + 19'($countones(live_q)));

  idle_at_decision :
  assert property (@(posedge clk_i) disable iff (!rst_ni) decide_i |-> live_q == '0);

endmodule

module tb_formal_ff_seq_slots;

  import ff_pkg::*;

  localparam int unsigned Cycles = 6000;

  logic clk = 1'b0;
  logic rst_n;
  int cycle;

  always #5 clk = !clk;

  logic start;
  logic terminate = 1'b0;
  logic decide;
  logic create_valid = 1'b0;
  ff_cand_t create_cand = '0;
  logic open_ok;
  logic open_stale;
  ff_slot_mask_t complete = '0;
  ff_slot_mask_t drop = '0;
  ff_slot_mask_t dup_kill = '0;
  logic cand_ready;
  ff_end_t [3:0] ends;

  formal_ff_seq_slots u_formal (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .start_i         (start),
      .terminate_i     (terminate),
      .decide_i        (decide),
      .create_valid_i  (create_valid),
      .create_cand_i   (create_cand),
      .win_open_ok_i   (open_ok),
      .win_open_stale_i(open_stale),
      .win_complete_i  (complete),
      .win_drop_i      (drop),
      .dup_kill_i      (dup_kill),
      .cand_ready_i    (cand_ready),
      .end_fine_i      (ends[0]),
      .end_sss_i       (ends[1]),
      .end_dmrs_i      (ends[2]),
      .end_dma_i       (ends[3]),
      .first_slot_i    (3'd2),
      .second_slot_i   (3'd5)
  );

  bind formal_ff_seq_slots formal_ff_seq_slots_sva u_sva (.*);

  // random choices are registered, the constraints on them are applied from the slot state
  logic ok_pick;
  logic start_pick;
  logic decide_pick;
  logic [3:0] end_enable = '0;
  ff_slot_t [3:0] end_slot;
  ff_end_e [3:0] end_code;
  int end_percent;

  always_ff @(posedge clk) begin
    if (cycle % 500 == 0) begin
      end_percent <= $urandom_range(5, 60);
    end
    ok_pick <= $urandom_range(0, 9) != 0;
    start_pick <= $urandom_range(0, 19) == 0;
    decide_pick <= $urandom_range(0, 9) == 0;
    terminate <= rst_n && (terminate ? $urandom_range(0, 9) != 0 : $urandom_range(0, 149) == 0);
    create_valid <= rst_n && $urandom_range(0, 2) == 0;
    create_cand <= '0;
    create_cand.slot <= 3'($urandom);
    create_cand.nid <= 10'($urandom);
    create_cand.ssb_index <= 6'($urandom);
    complete <= rst_n ? NumSlots'($urandom) & NumSlots'($urandom) & NumSlots'($urandom) : '0;
    drop <= rst_n && $urandom_range(0, 19) == 0 ? NumSlots'(1) << $urandom_range(0, 7) : '0;
    dup_kill <= rst_n && $urandom_range(0, 39) == 0 ? NumSlots'(1) << $urandom_range(0, 7) : '0;
    cand_ready <= $urandom_range(0, 2) != 0;
    for (int p = 0; p < 4; p++) begin
      end_enable[p] <= rst_n && $urandom_range(0, 99) < end_percent;
      end_slot[p] <= 3'($urandom);
      end_code[p] <= ff_end_e'($urandom_range(0, 6));
    end
  end

  always_comb begin
    ff_slot_mask_t taken;
    open_ok = u_formal.open_wait_q && ok_pick;
    open_stale = u_formal.open_wait_q && !ok_pick;
    start = start_pick && u_formal.idle;
    decide = decide_pick && u_formal.idle && !start;
    taken = '0;
    for (int p = 0; p < 4; p++) begin
      ends[p] = '0;
      if (end_enable[p] && u_formal.live_q[end_slot[p]] && u_formal.sent_q[end_slot[p]] &&
          !taken[end_slot[p]]) begin
        ends[p].valid = 1'b1;
        ends[p].slot = end_slot[p];
        ends[p].code = end_code[p];
        taken[end_slot[p]] = 1'b1;
      end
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
    $display("TEST PASSED");
    $finish;
  end

endmodule
