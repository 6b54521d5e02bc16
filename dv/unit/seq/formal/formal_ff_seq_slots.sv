module formal_ff_seq_slots (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  start_i,
    input logic                  terminate_i,
    input logic                  create_valid_i,
    input ff_pkg::ff_cand_t      create_cand_i,
    input logic                  win_open_ok_i,
    input logic                  win_open_stale_i,
    input ff_pkg::ff_slot_mask_t win_complete_i,
    input ff_pkg::ff_slot_mask_t win_drop_i,
    input ff_pkg::ff_slot_mask_t dup_kill_i,
    input ff_pkg::ff_sidx_t      ring_write_index_i,
    input logic                  cand_ready_i,
    input ff_pkg::ff_end_t       end_fine_i,
    input ff_pkg::ff_end_t       end_sss_i,
    input ff_pkg::ff_end_t       end_dmrs_i,
    input ff_pkg::ff_end_t       end_dma_i
);

  import ff_pkg::*;
  import ff_seq_pkg::*;

  logic create_ready;
  ff_slot_mask_t created;
  ff_slot_mask_t stale;
  logic win_open_valid;
  ff_win_open_t win_open;
  logic win_close_valid;
  ff_slot_t win_close_slot;
  logic cand_valid;
  ff_cand_t cand;
  ff_slot_mask_t kill;
  ff_slot_mask_t ended;
  ff_slot_mask_t reported;
  ff_end_e [NumSlots-1:0] end_code;
  ff_slot_mask_t free_slots;
  ff_slot_mask_t capturing;
  logic idle;
  ff_seq_counts_t counts;
  logic ev_overrun;
  logic [3:0] overrun_count;

  ff_seq_slots dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .start_i           (start_i),
      .terminate_i       (terminate_i),
      .decide_i          (1'b0),
      .create_valid_i    (create_valid_i),
      .create_ready_o    (create_ready),
      .create_cand_i     (create_cand_i),
      .created_o         (created),
      .stale_o           (stale),
      .win_open_valid_o  (win_open_valid),
      .win_open_o        (win_open),
      .win_open_ok_i     (win_open_ok_i),
      .win_open_stale_i  (win_open_stale_i),
      .win_close_valid_o (win_close_valid),
      .win_close_slot_o  (win_close_slot),
      .win_complete_i    (win_complete_i),
      .win_drop_i        (win_drop_i),
      .dup_kill_i        (dup_kill_i),
      .ring_write_index_i(ring_write_index_i),
      .cand_valid_o      (cand_valid),
      .cand_ready_i      (cand_ready_i),
      .cand_o            (cand),
      .end_fine_i        (end_fine_i),
      .end_sss_i         (end_sss_i),
      .end_dmrs_i        (end_dmrs_i),
      .end_dma_i         (end_dma_i),
      .kill_o            (kill),
      .ended_o           (ended),
      .reported_o        (reported),
      .end_code_o        (end_code),
      .free_o            (free_slots),
      .capturing_o       (capturing),
      .idle_o            (idle),
      .counts_o          (counts),
      .ev_overrun_o      (ev_overrun),
      .overrun_count_o   (overrun_count)
  );

  // reset in the first cycle, and a job starts only with every slot free
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    if (start_i) begin
      assume (idle);
    end
  end

  // candidates of each slot created and not yet ended
  logic [1:0] open_q[NumSlots];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < NumSlots; s++) begin
        open_q[s] <= '0;
      end
    end else begin
      for (int s = 0; s < NumSlots; s++) begin
        open_q[s] <= open_q[s] + 2'(created[s]) - 2'(ended[s]);
      end
    end
  end

  // every slot ends exactly once after its creation
  always_ff @(posedge clk_i) begin
    if (rst_ni && started_q) begin
      for (int s = 0; s < NumSlots; s++) begin
        assert (open_q[s] == 2'(dut.live_q[s]));
        assert (!ended[s] || (open_q[s] == 2'd1));
        assert (!created[s] || (open_q[s] == 2'd0));
      end
    end
  end

endmodule
