module ff_dma_results (
    input  logic                                                    clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertions sample the reset, no flop takes it as data
    input  logic                                                    rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  ff_pkg::ff_csr_ctrl_t                                    ctrl_i,
    input  ff_pkg::ff_slot_mask_t                                   kill_i,
    input  logic                                                    cell_valid_i,
    output logic                                                    cell_ready_o,
    input  ff_dma_pkg::ff_dma_cell_t                                cell_i,
    input  logic                                                    cmpl_valid_i,
    output logic                                                    cmpl_ready_o,
    input  ff_pkg::ff_record_t                                      cmpl_record_i,
    output logic                                                    cmpl_done_o,
    output logic                                                    cmpl_fatal_o,
    output logic                                                    soft_start_o,
    output ff_pkg::ff_addr_t                                        soft_addr_o,
    output logic                       [ ff_dma_pkg::WriteTagW-1:0] soft_tag_o,
    output ff_pkg::ff_slot_t                                        soft_slot_o,
    output logic                                                    soft_abandon_o,
    input  logic                                                    soft_idle_i,
    input  logic                                                    soft_sent_i,
    input  logic                                                    soft_issue_i,
    input  logic                       [ ff_dma_pkg::WriteTagW-1:0] soft_issue_tag_i,
    output logic                                                    rec_cmd_valid_o,
    input  logic                                                    rec_cmd_ready_i,
    output ff_dma_pkg::ff_mgr_wr_cmd_t                              rec_cmd_o,
    output logic                                                    rec_data_valid_o,
    input  logic                                                    rec_data_ready_i,
    output ff_dma_pkg::ff_mgr_data_t                                rec_data_o,
    input  logic                       [ff_dma_pkg::NumWriters-1:0] wr_rsp_valid_i,
    input  ff_dma_pkg::ff_mgr_wr_rsp_t                              wr_rsp_i,
    output ff_pkg::ff_end_t                                         end_o,
    output logic                                                    rec_bus_error_o,
    output ff_pkg::ff_slot_t                                        rec_bus_error_slot_o,
    output logic                                                    res_pi_advance_o,
    output logic                                                    ev_cell_o,
    output logic                                                    ev_job_done_o,
    output logic                                                    result_wait_o,
    output logic                                                    ev_result_full_o,
    output logic                                                    fatal_o,
    output logic                                                    idle_o
);

  import ff_pkg::*;
  import ff_regs_pkg::*;
  import ff_dma_pkg::*;

  localparam int unsigned SoftShift = $clog2(SoftSlotBytes);
  localparam int unsigned RecordShift = $clog2(RecordBytes);
  localparam int unsigned BeatW = $clog2(RecordBeats);
  localparam int unsigned CountW = QueueW + 1;

  typedef logic [QueueW-1:0] entry_t;

  function automatic ff_ring_index_t ring_next(ff_ring_index_t index, logic [RingSizeW-1:0] size);
    logic [RingSizeW-1:0] next;
    next = {1'b0, index} + 1'b1;
    return (next == size) ? '0 : next[RingIndexW-1:0];
  endfunction

  function automatic ff_record_t cell_record(ff_dma_cell_t fields, ff_ring_index_t index);
    ff_record_t record;
    record = '0;
    record[RecordTypeWord][RecordTypeShift+:RecordTypeWidth] = RecordTypeWidth'(RecordTypeCell);
    record[CellJobIdWord][CellJobIdShift+:CellJobIdWidth] = fields.job_id;
    record[CellNidWord][CellNidShift+:CellNidWidth] = fields.nid;
    record[CellSsbIndexWord][CellSsbIndexShift+:CellSsbIndexWidth] = fields.ssb_index;
    record[CellIndexFullWord][CellIndexFullShift] = fields.index_full;
    record[CellHalfFrameWord][CellHalfFrameShift] = fields.half_frame;
    record[CellIssbWord][CellIssbShift+:CellIssbWidth] = fields.issb;
    record[CellSlotWord][CellSlotShift+:CellSlotWidth] = fields.slot;
    record[CellMeasCountWord][CellMeasCountShift+:CellMeasCountWidth] = fields.meas_count;
    record[CellTimingLoWord] = fields.timing[31:0];
    record[CellTimingHiWord][CellTimingHiShift+:CellTimingHiWidth] = fields.timing[TimebaseW-1:32];
    record[CellCfoWord] = fields.cfo;
    record[CellRsrpWord][CellRsrpShift+:CellRsrpWidth] = fields.rsrp;
    record[CellRssiWord][CellRssiShift+:CellRssiWidth] = fields.rssi;
    record[CellSinrWord][CellSinrShift+:CellSinrWidth] = fields.sinr;
    record[CellPssQualityWord][CellPssQualityShift+:CellPssQualityWidth] = fields.pss_quality;
    record[CellSssMetricWord][CellSssMetricShift+:CellSssMetricWidth] = fields.sss_metric;
    record[CellDmrsMetricWord][CellDmrsMetricShift+:CellDmrsMetricWidth] = fields.dmrs_metric;
    record[CellPssMetricWord][CellPssMetricShift+:CellPssMetricWidth] = fields.pss_metric;
    record[CellResultIndexWord][CellResultIndexShift+:CellResultIndexWidth] = index;
    record[CellRasterPointWord][CellRasterPointShift+:CellRasterPointWidth] = fields.raster_point;
    record[CellSecondNid1Word][CellSecondNid1Shift+:CellSecondNid1Width] = fields.second_nid1;
    record[CellSecondValidWord][CellSecondValidShift] = fields.second_valid;
    record[CellSecondMetricWord][CellSecondMetricShift+:CellSecondMetricWidth] =
        fields.second_metric;
    return record;
  endfunction

  // result queue in ring order, indexed by entry and aged from the head
  logic [QueueDepth-1:0] q_valid_q;
  logic [QueueDepth-1:0] q_live_q;
  logic [QueueDepth-1:0] q_cell_q;
  logic [QueueDepth-1:0] q_rec_sent_q;
  logic [QueueDepth-1:0] q_rec_out_q;
  logic [QueueDepth-1:0] q_end_q;
  logic [QueueDepth-1:0] q_bus_q;
  ff_slot_t q_slot_q[QueueDepth];
  ff_ring_index_t q_index_q[QueueDepth];
  logic [SoftBurstW-1:0] q_soft_out_q[QueueDepth];
  entry_t head_q;
  entry_t tail_q;
  logic [CountW-1:0] count_q;
  ff_ring_index_t alloc_next_q;
  logic fatal_q;

  // candidate whose soft bits and record are being written
  logic act_valid_q;
  logic act_alloc_q;
  logic act_sent_q;
  logic act_rec_q;
  ff_dma_cell_t act_cell_q;
  entry_t act_entry_q;
  ff_ring_index_t act_index_q;
  ff_addr_t act_rec_addr_q;
  entry_t soft_entry_q;

  // record writer, shared by cell and completion records
  logic rw_busy_q;
  logic rw_cell_q;
  logic rw_cmd_q;
  logic rw_data_q;
  logic [BeatW-1:0] rw_beat_q;
  entry_t rw_entry_q;
  ff_addr_t rw_addr_q;

  logic result_wait_q;
  logic ev_result_full_q;
  logic cmpl_fatal_q;

  // responses and deaths
  logic rsp_soft;
  logic rsp_rec;
  logic rsp_error;
  entry_t rsp_entry;
  entry_t age[QueueDepth];
  logic [QueueDepth-1:0] kill_hit;
  logic [QueueDepth-1:0] error_hit;
  logic [QueueDepth-1:0] direct;
  logic [QueueDepth-1:0] doom;
  logic [QueueDepth-1:0] die;
  logic any_death;
  ff_ring_index_t oldest_dying_index;
  logic cmpl_error;

  assign rsp_soft  = wr_rsp_valid_i[WriterSoft];
  assign rsp_rec   = wr_rsp_valid_i[WriterRecord];
  assign rsp_error = (rsp_soft || rsp_rec) && wr_rsp_i.error;
  assign rsp_entry = wr_rsp_i.tag;

  always_comb begin
    for (int unsigned e = 0; e < QueueDepth; e++) begin
      age[e] = entry_t'(e) - head_q;
      kill_hit[e] = q_valid_q[e] && q_live_q[e] && q_cell_q[e] && kill_i[q_slot_q[e]];
      error_hit[e] = q_valid_q[e] && q_live_q[e] && rsp_error && (rsp_entry == entry_t'(e));
    end
    direct = kill_hit | error_hit;

    // a record dies with every younger record, whose slot is already committed behind it
    for (int unsigned e = 0; e < QueueDepth; e++) begin
      doom[e] = 1'b0;
      for (int unsigned j = 0; j < QueueDepth; j++) begin
        if (direct[j] && (age[j] < age[e])) begin
          doom[e] = q_valid_q[e] && q_live_q[e];
        end
      end
    end
    die = direct | doom;
    any_death = |die;

    oldest_dying_index = '0;
    for (int k = QueueDepth - 1; k >= 0; k--) begin
      if (die[head_q+entry_t'(k)]) begin
        oldest_dying_index = q_index_q[head_q+entry_t'(k)];
      end
    end
    cmpl_error = |(error_hit & ~q_cell_q);
  end

  // allocation of the next ring entry
  logic any_live;
  logic any_live_cell;
  ff_ring_index_t base_index;
  ff_ring_index_t next_index;
  logic ring_full;
  logic calm;
  logic alloc_cmpl;
  logic alloc_cell;
  logic alloc;
  ff_addr_t soft_addr;
  ff_addr_t rec_addr;

  assign any_live = |(q_valid_q & q_live_q);
  assign any_live_cell = |(q_valid_q & q_live_q & q_cell_q);
  assign base_index = any_live ? alloc_next_q : ctrl_i.res_pi;
  assign next_index = ring_next(base_index, ctrl_i.res_size);
  assign ring_full = next_index == ctrl_i.res_ci;

  // nothing is allocated in a cycle that kills or fails a record, so the indices stay dense
  assign calm = !fatal_q && (kill_i == '0) && !rsp_error && (count_q != CountW'(QueueDepth)) &&
      !ring_full;
  assign alloc_cmpl = calm && cmpl_valid_i && !rw_busy_q && !any_live_cell;
  assign alloc_cell = calm && !alloc_cmpl && act_valid_q && !act_alloc_q && soft_idle_i;
  assign alloc = alloc_cmpl || alloc_cell;
  assign soft_addr = {
    ctrl_i.soft_base[AxiAddrW-1:SoftShift] + (AxiAddrW - SoftShift)'(base_index), {SoftShift{1'b0}}
  };
  assign rec_addr = {
    ctrl_i.res_base[AxiAddrW-1:RecordShift] + (AxiAddrW - RecordShift)'(base_index),
    {RecordShift{1'b0}}
  };

  // visibility at the head, in ring order
  entry_t head;
  logic head_done;
  logic visible;
  logic visible_cell;
  logic [QueueDepth-1:0] owned;
  logic drop;
  logic pop;

  assign head = head_q;

  always_comb begin
    for (int unsigned e = 0; e < QueueDepth; e++) begin
      owned[e] = (act_valid_q && act_alloc_q && (act_entry_q == entry_t'(e))) ||
          (rw_busy_q && (rw_entry_q == entry_t'(e))) ||
          (!soft_idle_i && (soft_entry_q == entry_t'(e)));
    end
  end

  assign head_done = q_valid_q[head] && q_rec_sent_q[head] && !q_rec_out_q[head] &&
      (q_soft_out_q[head] == '0);
  assign visible = head_done && q_live_q[head] && !fatal_q &&
      !(q_cell_q[head] && kill_i[q_slot_q[head]]);
  assign visible_cell = visible && q_cell_q[head];
  assign drop = q_valid_q[head] && !q_live_q[head] && (q_soft_out_q[head] == '0) &&
      !q_rec_out_q[head] && !q_end_q[head] && !owned[head];
  assign pop = visible || drop;

  // aborted ends wait for a cycle without a reported end, oldest first
  logic   end_pick_valid;
  entry_t end_pick;
  logic   emit_aborted;

  always_comb begin
    end_pick_valid = 1'b0;
    end_pick = head_q;
    for (int k = QueueDepth - 1; k >= 0; k--) begin
      if (q_valid_q[head_q+entry_t'(k)] && q_end_q[head_q+entry_t'(k)]) begin
        end_pick_valid = 1'b1;
        end_pick = head_q + entry_t'(k);
      end
    end
  end

  assign emit_aborted = end_pick_valid && !visible_cell && !kill_i[q_slot_q[end_pick]];

  always_comb begin
    end_o = '0;
    if (visible_cell) begin
      end_o.valid = 1'b1;
      end_o.slot  = q_slot_q[head];
      end_o.code  = EndReported;
    end else if (emit_aborted) begin
      end_o.valid = 1'b1;
      end_o.slot  = q_slot_q[end_pick];
      end_o.code  = EndAborted;
    end
  end

  assign rec_bus_error_o = emit_aborted && q_bus_q[end_pick];
  assign rec_bus_error_slot_o = q_slot_q[end_pick];
  assign res_pi_advance_o = visible;
  assign ev_cell_o = visible_cell;
  assign ev_job_done_o = visible && !q_cell_q[head];
  assign cmpl_done_o = visible && !q_cell_q[head];

  // queue state
  logic rec_issue;
  logic rec_send;
  logic rw_finish;

  assign rec_issue = rec_cmd_valid_o && rec_cmd_ready_i;
  assign rec_send  = rec_data_valid_o && rec_data_ready_i;
  assign rw_finish = rw_busy_q && !rw_cmd_q && !rw_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      q_valid_q <= '0;
      q_live_q <= '0;
      q_cell_q <= '0;
      q_rec_sent_q <= '0;
      q_rec_out_q <= '0;
      q_end_q <= '0;
      q_bus_q <= '0;
      for (int unsigned e = 0; e < QueueDepth; e++) begin
        q_slot_q[e] <= '0;
        q_index_q[e] <= '0;
        q_soft_out_q[e] <= '0;
      end
      head_q <= '0;
      tail_q <= '0;
      count_q <= '0;
      alloc_next_q <= '0;
    end else begin
      for (int unsigned e = 0; e < QueueDepth; e++) begin
        q_soft_out_q[e] <= q_soft_out_q[e] +
            SoftBurstW'(soft_issue_i && (soft_issue_tag_i == entry_t'(e))) -
            SoftBurstW'(rsp_soft && (rsp_entry == entry_t'(e)));
        if (rec_issue && (rw_entry_q == entry_t'(e))) begin
          q_rec_sent_q[e] <= 1'b1;
          q_rec_out_q[e]  <= 1'b1;
        end else if (rsp_rec && (rsp_entry == entry_t'(e))) begin
          q_rec_out_q[e] <= 1'b0;
        end

        if (die[e]) begin
          q_live_q[e] <= 1'b0;
        end
        if (q_cell_q[e] && ((error_hit[e] && !kill_hit[e]) || (doom[e] && !direct[e]))) begin
          q_end_q[e] <= 1'b1;
          q_bus_q[e] <= error_hit[e];
        end
        // the kill wins over an end that has not been emitted
        if (q_end_q[e] && kill_i[q_slot_q[e]]) begin
          q_end_q[e] <= 1'b0;
          q_bus_q[e] <= 1'b0;
        end
      end

      if (emit_aborted) begin
        q_end_q[end_pick] <= 1'b0;
        q_bus_q[end_pick] <= 1'b0;
      end

      if (pop) begin
        q_valid_q[head] <= 1'b0;
        head_q <= head_q + 1'b1;
      end

      if (alloc) begin
        q_valid_q[tail_q] <= 1'b1;
        q_live_q[tail_q] <= 1'b1;
        q_cell_q[tail_q] <= alloc_cell;
        q_rec_sent_q[tail_q] <= 1'b0;
        q_rec_out_q[tail_q] <= 1'b0;
        q_end_q[tail_q] <= 1'b0;
        q_bus_q[tail_q] <= 1'b0;
        q_slot_q[tail_q] <= act_cell_q.slot;
        q_index_q[tail_q] <= base_index;
        tail_q <= tail_q + 1'b1;
        alloc_next_q <= next_index;
      end else if (any_death) begin
        alloc_next_q <= oldest_dying_index;
      end

      count_q <= count_q + CountW'(alloc) - CountW'(pop);
    end
  end

  // active candidate
  logic act_kill;
  logic act_dies;
  logic act_to_record;

  assign act_kill = act_valid_q && kill_i[act_cell_q.slot];
  assign act_dies = act_alloc_q ? die[act_entry_q] : act_kill;
  assign act_to_record = act_valid_q && act_alloc_q && !act_rec_q && !act_dies && act_sent_q &&
      (q_soft_out_q[act_entry_q] == '0) && !rw_busy_q;
  assign cell_ready_o = !act_valid_q;
  assign soft_start_o = alloc_cell;
  assign soft_addr_o = soft_addr;
  assign soft_tag_o = tail_q;
  assign soft_slot_o = act_cell_q.slot;
  assign soft_abandon_o = act_valid_q && act_alloc_q && !act_rec_q && (act_dies || fatal_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_valid_q <= 1'b0;
      act_alloc_q <= 1'b0;
      act_sent_q <= 1'b0;
      act_rec_q <= 1'b0;
      act_entry_q <= '0;
      act_index_q <= '0;
      act_rec_addr_q <= '0;
      soft_entry_q <= '0;
    end else begin
      if (cell_valid_i && cell_ready_o) begin
        act_valid_q <= !fatal_q;
        act_alloc_q <= 1'b0;
        act_sent_q  <= 1'b0;
        act_rec_q   <= 1'b0;
      end else if (act_rec_q) begin
        if (rw_finish) begin
          act_valid_q <= 1'b0;
          act_alloc_q <= 1'b0;
          act_rec_q   <= 1'b0;
        end
      end else if (act_valid_q && (act_dies || fatal_q)) begin
        act_valid_q <= 1'b0;
        act_alloc_q <= 1'b0;
      end else begin
        if (alloc_cell) begin
          act_alloc_q <= 1'b1;
          act_entry_q <= tail_q;
          act_index_q <= base_index;
          act_rec_addr_q <= rec_addr;
          soft_entry_q <= tail_q;
        end
        if (soft_sent_i) begin
          act_sent_q <= 1'b1;
        end
        if (act_to_record) begin
          act_rec_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cell_valid_i && cell_ready_o) begin
      act_cell_q <= cell_i;
    end
  end

  // record writer
  ff_record_t cell_words;
  logic [$bits(ff_record_t)-1:0] record;

  assign cell_words = cell_record(act_cell_q, act_index_q);
  assign record = rw_cell_q ? cell_words : cmpl_record_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rw_busy_q  <= 1'b0;
      rw_cell_q  <= 1'b0;
      rw_cmd_q   <= 1'b0;
      rw_data_q  <= 1'b0;
      rw_beat_q  <= '0;
      rw_entry_q <= '0;
      rw_addr_q  <= '0;
    end else begin
      if (alloc_cmpl || act_to_record) begin
        rw_busy_q  <= 1'b1;
        rw_cell_q  <= act_to_record;
        rw_cmd_q   <= 1'b1;
        rw_data_q  <= 1'b1;
        rw_beat_q  <= '0;
        rw_entry_q <= alloc_cmpl ? tail_q : act_entry_q;
        rw_addr_q  <= alloc_cmpl ? rec_addr : act_rec_addr_q;
      end else if (rw_finish) begin
        rw_busy_q <= 1'b0;
      end
      if (rec_issue) begin
        rw_cmd_q <= 1'b0;
      end
      if (rec_send) begin
        rw_beat_q <= rw_beat_q + 1'b1;
        if (rw_beat_q == BeatW'(RecordBeats - 1)) begin
          rw_data_q <= 1'b0;
        end
      end
    end
  end

  assign rec_cmd_valid_o = rw_cmd_q;
  assign rec_cmd_o.addr = rw_addr_q;
  assign rec_cmd_o.len = AxiLenW'(RecordBeats - 1);
  assign rec_cmd_o.tag = rw_entry_q;
  assign rec_data_valid_o = rw_data_q;
  assign rec_data_o = record[AxiDataW*rw_beat_q+:AxiDataW];
  assign cmpl_ready_o = rw_finish && !rw_cell_q;

  // result ring full, a completion write failure stops the engine
  logic waiting;

  assign waiting = !fatal_q && ring_full &&
      ((act_valid_q && !act_alloc_q) || (cmpl_valid_i && !(rw_busy_q && !rw_cell_q)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fatal_q <= 1'b0;
      cmpl_fatal_q <= 1'b0;
      result_wait_q <= 1'b0;
      ev_result_full_q <= 1'b0;
    end else begin
      if (cmpl_error) begin
        fatal_q <= 1'b1;
      end
      cmpl_fatal_q <= cmpl_error && !fatal_q;
      result_wait_q <= waiting;
      ev_result_full_q <= waiting && !result_wait_q;
    end
  end

  assign cmpl_fatal_o = cmpl_fatal_q;
  assign fatal_o = fatal_q;
  assign result_wait_o = result_wait_q;
  assign ev_result_full_o = ev_result_full_q;
  assign idle_o = (count_q == '0) && !act_valid_q && !rw_busy_q;

  logic unused_ctrl;
  assign unused_ctrl = ^ctrl_i;

  // assertions
  logic cell_stall;
  logic cmpl_stall;
  logic rec_cmd_stall;
  logic rec_data_stall;
  logic cmpl_doomed;
  logic soft_underflow;
  logic rsp_unknown;

  assign cell_stall = cell_valid_i && !cell_ready_o;
  assign cmpl_stall = cmpl_valid_i && !cmpl_ready_o;
  assign rec_cmd_stall = rec_cmd_valid_o && !rec_cmd_ready_i;
  assign rec_data_stall = rec_data_valid_o && !rec_data_ready_i;
  assign cmpl_doomed = |(doom & ~q_cell_q);
  assign soft_underflow = rsp_soft && (q_soft_out_q[rsp_entry] == '0);
  assign rsp_unknown = (rsp_soft || rsp_rec) && !q_valid_q[rsp_entry];

  a_one_response :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(rsp_soft && rsp_rec));

  a_response_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !rsp_unknown);

  a_soft_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !soft_underflow);

  a_record_response :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !rsp_rec || q_rec_out_q[rsp_entry]);

  a_visible_at_res_pi :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !visible || q_index_q[head] == ctrl_i.res_pi);

  a_completion_never_doomed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !cmpl_doomed);

  a_count_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q == CountW'($countones(
      q_valid_q
  )));

  a_cmpl_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(
      cmpl_stall
  ) || (cmpl_valid_i && cmpl_record_i == $past(
      cmpl_record_i
  )));

  a_cell_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(
      cell_stall
  ) || cell_valid_i || $past(
      |kill_i
  ) || (|kill_i));

  a_rec_cmd_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(
      rec_cmd_stall
  ) || (rec_cmd_valid_o && rec_cmd_o == $past(
      rec_cmd_o
  )));

  a_rec_data_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(
      rec_data_stall
  ) || (rec_data_valid_o && rec_data_o == $past(
      rec_data_o
  )));

endmodule
