module formal_ff_dma_results (
    input logic                                        clk_i,
    input logic                                        rst_ni,
    input logic                  [                2:0] res_size_i,
    input logic                                        ci_advance_i,
    input ff_pkg::ff_slot_mask_t                       kill_i,
    input logic                                        cell_valid_i,
    input ff_pkg::ff_slot_t                            cell_slot_i,
    input logic                                        cmpl_valid_i,
    input logic                                        soft_issue_i,
    input logic                                        soft_sent_i,
    input logic                                        soft_finish_i,
    input logic                                        rec_cmd_ready_i,
    input logic                                        rec_data_ready_i,
    input logic                                        rsp_valid_i,
    input logic                                        rsp_error_i
);

  import ff_pkg::*;
  import ff_regs_pkg::*;
  import ff_dma_pkg::*;

  localparam int unsigned Entries = 8;
  localparam int unsigned SeqW = 3;
  localparam int unsigned Slots = 3;

  typedef logic [2:0] entry_t;
  typedef logic [WriteTagW-1:0] tag_t;

  // reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // result ring registers, firmware reads behind RES_PI
  logic [2:0] res_size_q;
  entry_t res_pi_q;
  entry_t res_ci_q;
  ff_csr_ctrl_t ctrl;
  logic res_pi_advance;

  always_ff @(posedge clk_i) begin
    res_size_q <= res_size_i;
  end

  always_comb begin
    if (started_q) begin
      assume (res_size_i == res_size_q);
    end
    assume (res_size_i == 3'd3);
  end

  function automatic entry_t ring_next(entry_t index, logic [2:0] size);
    return (index + 1'b1 == size) ? '0 : index + 1'b1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_pi_q <= '0;
      res_ci_q <= '0;
    end else begin
      if (res_pi_advance) begin
        res_pi_q <= ring_next(res_pi_q, res_size_i);
      end
      if (ci_advance_i && res_ci_q != res_pi_q) begin
        res_ci_q <= ring_next(res_ci_q, res_size_i);
      end
    end
  end

  always_comb begin
    ctrl = '0;
    ctrl.res_size = RingSizeW'(res_size_i);
    ctrl.res_pi = RingIndexW'(res_pi_q);
    ctrl.res_ci = RingIndexW'(res_ci_q);
  end

  // cell fields carry the slot and a sequence number, the rest is zero
  logic [SeqW-1:0] seq_q;
  ff_dma_cell_t cell_fields;
  ff_record_t cmpl_record;

  always_comb begin
    cell_fields = '0;
    cell_fields.slot = cell_slot_i;
    cell_fields.meas_count = 8'(seq_q);
    cmpl_record = '0;
    cmpl_record[RecordTypeWord][RecordTypeShift+:RecordTypeWidth] =
        RecordTypeWidth'(RecordTypeCompletion);
  end

  logic cell_ready;
  logic cmpl_ready;
  tag_t soft_tag_q;
  entry_t soft_entry_next;
  logic cmpl_done;
  logic cmpl_fatal;
  logic soft_start;
  ff_addr_t soft_addr;
  tag_t soft_tag;
  ff_slot_t soft_slot;
  logic soft_abandon;
  logic soft_idle;
  logic rec_cmd_valid;
  ff_mgr_wr_cmd_t rec_cmd;
  logic rec_data_valid;
  ff_mgr_data_t rec_data;
  logic [NumWriters-1:0] wr_rsp_valid;
  ff_mgr_wr_rsp_t wr_rsp;
  ff_end_t end_o;
  logic rec_bus_error;
  ff_slot_t rec_bus_error_slot;
  logic ev_cell;
  logic ev_job_done;
  logic result_wait;
  logic ev_result_full;
  logic fatal;
  logic idle;

  ff_dma_results dut (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .ctrl_i              (ctrl),
      .kill_i              (kill_i),
      .cell_valid_i        (cell_valid_i),
      .cell_ready_o        (cell_ready),
      .cell_i              (cell_fields),
      .cmpl_valid_i        (cmpl_valid_i),
      .cmpl_ready_o        (cmpl_ready),
      .cmpl_record_i       (cmpl_record),
      .cmpl_done_o         (cmpl_done),
      .cmpl_fatal_o        (cmpl_fatal),
      .soft_start_o        (soft_start),
      .soft_addr_o         (soft_addr),
      .soft_tag_o          (soft_tag),
      .soft_slot_o         (soft_slot),
      .soft_abandon_o      (soft_abandon),
      .soft_idle_i         (soft_idle),
      .soft_sent_i         (soft_sent_i),
      .soft_issue_i        (soft_issue_i),
      .soft_issue_tag_i    (soft_tag_q),
      .rec_cmd_valid_o     (rec_cmd_valid),
      .rec_cmd_ready_i     (rec_cmd_ready_i),
      .rec_cmd_o           (rec_cmd),
      .rec_data_valid_o    (rec_data_valid),
      .rec_data_ready_i    (rec_data_ready_i),
      .rec_data_o          (rec_data),
      .wr_rsp_valid_i      (wr_rsp_valid),
      .wr_rsp_i            (wr_rsp),
      .end_o               (end_o),
      .rec_bus_error_o     (rec_bus_error),
      .rec_bus_error_slot_o(rec_bus_error_slot),
      .res_pi_advance_o    (res_pi_advance),
      .ev_cell_o           (ev_cell),
      .ev_job_done_o       (ev_job_done),
      .result_wait_o       (result_wait),
      .ev_result_full_o    (ev_result_full),
      .fatal_o             (fatal),
      .idle_o              (idle)
  );

  // soft-bit writer: four bursts under the start tag, the last beat reported once, idle only
  // after its issued bursts are sent, and a stopped writer issues no new burst
  logic soft_busy_q;
  logic soft_live_q;
  logic soft_sent_q;
  entry_t soft_entry_q;
  ff_slot_t soft_slot_q;
  logic [2:0] soft_bursts_q;
  logic soft_stop;

  assign soft_idle = !soft_busy_q;
  assign soft_stop = soft_busy_q && soft_live_q && (soft_abandon || kill_i[soft_slot_q]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      soft_busy_q   <= 1'b0;
      soft_live_q   <= 1'b0;
      soft_sent_q   <= 1'b0;
      soft_tag_q    <= '0;
      soft_entry_q  <= '0;
      soft_slot_q   <= '0;
      soft_bursts_q <= '0;
    end else if (soft_start) begin
      soft_busy_q   <= 1'b1;
      soft_live_q   <= 1'b1;
      soft_sent_q   <= 1'b0;
      soft_tag_q    <= soft_tag;
      soft_entry_q  <= entry_t'(soft_addr >> $clog2(SoftSlotBytes));
      soft_slot_q   <= soft_slot;
      soft_bursts_q <= '0;
    end else begin
      if (soft_finish_i) begin
        soft_busy_q <= 1'b0;
      end
      if (soft_stop) begin
        soft_live_q <= 1'b0;
      end
      if (soft_sent_i) begin
        soft_sent_q <= 1'b1;
      end
      if (soft_issue_i) begin
        soft_bursts_q <= soft_bursts_q + 1'b1;
      end
    end
  end

  // write responses in command order, at most four outstanding, a record answered only after
  // its last beat
  typedef struct packed {
    logic record;
    tag_t tag;
    entry_t entry;
  } write_t;

  localparam int unsigned MaxWrites = 4;

  write_t write_q[MaxWrites];
  logic [2:0] writes_q;
  logic rec_issue;
  logic rec_send;
  logic [1:0] rec_beat_q;
  logic rec_open_q;
  logic take;
  write_t take_write;
  logic head_ready;

  assign rec_issue = rec_cmd_valid && rec_cmd_ready_i;
  assign rec_send  = rec_data_valid && rec_data_ready_i;
  assign take = soft_issue_i || rec_issue;
  assign take_write.record = rec_issue;
  assign take_write.tag = rec_issue ? rec_cmd.tag : soft_tag_q;
  assign take_write.entry = rec_issue ? entry_t'(rec_cmd.addr >> $clog2(RecordBytes)) :
      soft_entry_q;
  assign head_ready = writes_q != '0 && (!write_q[0].record || !rec_open_q ||
                                         writes_q != 3'd1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writes_q   <= '0;
      rec_beat_q <= '0;
      rec_open_q <= 1'b0;
      for (int i = 0; i < MaxWrites; i++) begin
        write_q[i] <= '0;
      end
    end else begin
      if (rsp_valid_i) begin
        for (int i = 0; i < MaxWrites - 1; i++) begin
          write_q[i] <= write_q[i+1];
        end
      end
      if (take) begin
        write_q[writes_q-3'(rsp_valid_i)] <= take_write;
      end
      writes_q <= writes_q + 3'(take) - 3'(rsp_valid_i);
      if (rec_issue) begin
        rec_open_q <= 1'b1;
      end
      if (rec_send) begin
        rec_beat_q <= rec_beat_q + 1'b1;
        if (rec_beat_q == 2'd3) begin
          rec_open_q <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    wr_rsp_valid = '0;
    wr_rsp_valid[WriterSoft] = rsp_valid_i && !write_q[0].record;
    wr_rsp_valid[WriterRecord] = rsp_valid_i && write_q[0].record;
    wr_rsp.tag = write_q[0].tag;
    wr_rsp.error = rsp_error_i;
  end

  // environment of the producers and the manager
  logic cell_stall_q;
  ff_slot_t cell_slot_q;
  logic cmpl_wait_q;
  logic cmpl_stall_q;
  logic cmpl_taken_q;
  logic [Entries-1:0] pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cell_stall_q <= 1'b0;
      cell_slot_q  <= '0;
      cmpl_wait_q  <= 1'b0;
      cmpl_stall_q <= 1'b0;
      cmpl_taken_q <= 1'b0;
    end else begin
      if (cmpl_valid_i && cmpl_ready) begin
        cmpl_taken_q <= 1'b1;
      end
      if (cmpl_done || cmpl_fatal) begin
        cmpl_taken_q <= 1'b0;
      end
      cmpl_stall_q <= cmpl_valid_i && !cmpl_ready;
      cell_stall_q <= cell_valid_i && !cell_ready && kill_i == '0;
      cell_slot_q  <= cell_slot_i;
      if (cmpl_valid_i) begin
        cmpl_wait_q <= 1'b1;
      end
      if (cmpl_done || cmpl_fatal) begin
        cmpl_wait_q <= 1'b0;
      end
    end
  end

  always_comb begin
    if (!rst_ni) begin
      assume (!cell_valid_i && !cmpl_valid_i && !soft_issue_i && !soft_sent_i && !rsp_valid_i);
    end else begin
      if (cell_stall_q && kill_i == '0) begin
        assume (cell_valid_i && cell_slot_i == cell_slot_q);
      end
      assume (!cmpl_stall_q || cmpl_valid_i);
      assume (!(cmpl_taken_q && cmpl_valid_i));
      assume (!cmpl_valid_i || pending_q == '0);
      assume (!(cell_valid_i && cmpl_wait_q));
      assume (!cell_valid_i || !pending_q[cell_slot_i]);
      assume (cell_slot_i < ff_slot_t'(Slots) && kill_i[NumSlots-1:Slots] == '0);
      assume (!(soft_issue_i && rec_issue));
      assume (!take || writes_q < 3'(MaxWrites));
      assume (!soft_issue_i || (soft_busy_q && soft_bursts_q < 3'(SoftBursts)));
      assume (!soft_sent_i || (soft_busy_q && soft_live_q && !soft_sent_q &&
                               soft_bursts_q == 3'(SoftBursts)));
      assume (!soft_finish_i || (soft_busy_q && !soft_issue_i &&
                                 (soft_live_q ? soft_sent_q : soft_stop || !soft_live_q)));
      assume (!rsp_valid_i || head_ready);
      assume (!rec_data_ready_i || !rec_cmd_valid);
    end
  end

  // reference: candidates held by the DMA, and per ring entry the writes and their responses
  logic [SeqW-1:0] pending_seq_q[Entries];
  logic [SeqW-1:0] soft_seq_q[Entries];
  logic [2:0] soft_ok_q[Entries];
  logic [2:0] soft_out_q[Entries];
  logic [2:0] soft_stale_q[Entries];
  logic [Entries-1:0] soft_rsp;
  logic [2:0] rec_out_q[Entries];
  logic [Entries-1:0] rec_ok_q;
  logic [Entries-1:0] rec_cell_q;
  ff_slot_t rec_slot_q[Entries];
  logic [SeqW-1:0] rec_seq_q[Entries];
  logic [SeqW-1:0] active_seq_q;
  logic cell_take;
  write_t head;
  logic [3:0] record_type;
  ff_slot_t record_slot;
  logic [SeqW-1:0] record_seq;
  entry_t record_entry;

  assign cell_take = cell_valid_i && cell_ready;
  assign head = write_q[0];

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      soft_rsp[e] = rsp_valid_i && !head.record && head.entry == entry_t'(e);
    end
  end
  assign record_type = rec_data[RecordTypeShift+:RecordTypeWidth];
  assign record_slot = rec_data[32*CellSlotWord+CellSlotShift+:CellSlotWidth];
  assign record_seq = rec_data[32*CellMeasCountWord+CellMeasCountShift+:SeqW];
  assign record_entry = entry_t'(rec_cmd.addr >> $clog2(RecordBytes));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q        <= '0;
      active_seq_q <= '0;
      pending_q    <= '0;
      rec_ok_q     <= '0;
      rec_cell_q   <= '0;
      for (int e = 0; e < Entries; e++) begin
        pending_seq_q[e] <= '0;
        soft_seq_q[e]    <= '0;
        soft_ok_q[e]     <= '0;
        soft_out_q[e]    <= '0;
        soft_stale_q[e]  <= '0;
        rec_out_q[e]     <= '0;
        rec_slot_q[e]    <= '0;
        rec_seq_q[e]     <= '0;
      end
    end else begin
      if (cell_take) begin
        seq_q <= seq_q + 1'b1;
        active_seq_q <= seq_q;
      end
      for (int s = 0; s < NumSlots; s++) begin
        if ((end_o.valid && end_o.slot == SlotW'(s)) || kill_i[s]) begin
          pending_q[s] <= 1'b0;
        end
      end
      if (cell_take) begin
        pending_q[cell_slot_i] <= 1'b1;
        pending_seq_q[cell_slot_i] <= seq_q;
      end

      for (int e = 0; e < Entries; e++) begin
        soft_out_q[e] <= soft_out_q[e] +
            3'(soft_issue_i && soft_entry_q == entry_t'(e)) -
            3'(rsp_valid_i && !head.record && head.entry == entry_t'(e));
        rec_out_q[e] <= rec_out_q[e] + 3'(rec_issue && record_entry == entry_t'(e)) -
            3'(rsp_valid_i && head.record && head.entry == entry_t'(e));
      end
      // responses of bursts issued before the latest start of an entry belong to older runs
      for (int e = 0; e < Entries; e++) begin
        if (soft_start && soft_entry_next == entry_t'(e)) begin
          soft_ok_q[e] <= '0;
          soft_seq_q[e] <= active_seq_q;
          soft_stale_q[e] <= soft_out_q[e] - 3'(soft_rsp[e]);
        end else if (soft_rsp[e] && soft_stale_q[e] != '0) begin
          soft_stale_q[e] <= soft_stale_q[e] - 1'b1;
        end else if (soft_rsp[e] && !rsp_error_i) begin
          soft_ok_q[e] <= soft_ok_q[e] + 1'b1;
        end
      end
      if (rsp_valid_i && head.record) begin
        rec_ok_q[head.entry] <= !rsp_error_i;
      end
      if (rec_issue) begin
        rec_cell_q[record_entry] <= record_type == 4'(RecordTypeCell);
        rec_slot_q[record_entry] <= record_slot;
        rec_seq_q[record_entry]  <= record_seq;
      end
    end
  end

  assign soft_entry_next = entry_t'(soft_addr >> $clog2(SoftSlotBytes));

  // entries that firmware owns: from RES_CI up to RES_PI
  function automatic logic owned_by_firmware(entry_t index);
    entry_t from_ci;
    entry_t from_pi;
    from_ci = (index >= res_ci_q) ? index - res_ci_q : index + entry_t'(res_size_i) - res_ci_q;
    from_pi = (res_pi_q >= res_ci_q) ? res_pi_q - res_ci_q :
        res_pi_q + entry_t'(res_size_i) - res_ci_q;
    return from_ci < from_pi;
  endfunction

  // properties
  entry_t visible_entry;
  logic visible_cell;

  assign visible_entry = res_pi_q;
  assign visible_cell = rec_cell_q[visible_entry];

  always_comb begin
    if (rst_ni && started_q) begin
      write_in_ring : assert (!soft_start || (soft_entry_next < res_size_i &&
          !owned_by_firmware(soft_entry_next) && ring_next(soft_entry_next, res_size_i) != res_ci_q));
      record_in_ring : assert (!rec_issue || (record_entry < res_size_i &&
          !owned_by_firmware(record_entry)));
      record_after_soft : assert (!(rec_issue && record_type == 4'(RecordTypeCell)) ||
          (soft_ok_q[record_entry] == 3'(SoftBursts) && soft_out_q[record_entry] == '0 &&
           soft_seq_q[record_entry] == record_seq));
      visible_after_responses : assert (!res_pi_advance || (rec_out_q[visible_entry] == '0 &&
          rec_ok_q[visible_entry] && soft_out_q[visible_entry] == '0 && (!visible_cell ||
          (soft_ok_q[visible_entry] == 3'(SoftBursts) &&
           soft_seq_q[visible_entry] == rec_seq_q[visible_entry]))));
      visible_is_live : assert (!(res_pi_advance && visible_cell) ||
          (pending_q[rec_slot_q[visible_entry]] && !kill_i[rec_slot_q[visible_entry]] &&
           pending_seq_q[rec_slot_q[visible_entry]] == rec_seq_q[visible_entry]));
      reported_at_visibility : assert ((end_o.valid && end_o.code == EndReported) ==
          (res_pi_advance && visible_cell) && (!(end_o.valid && end_o.code == EndReported) ||
          end_o.slot == rec_slot_q[visible_entry]));
      end_once : assert (!end_o.valid || (pending_q[end_o.slot] && !kill_i[end_o.slot]));
      end_code : assert (!end_o.valid || end_o.code == EndReported || end_o.code == EndAborted);
      completion_after_cells : assert (!(res_pi_advance && !visible_cell) ||
          (pending_q == '0 && cmpl_done));
      cell_event : assert (ev_cell == (res_pi_advance && visible_cell) &&
          ev_job_done == (res_pi_advance && !visible_cell));
    end
  end

endmodule
