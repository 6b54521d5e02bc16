module ff_cand_mgr #(
    parameter type pss_t = ff_pss_pkg::ff_pss_out_t,
    parameter type dispatch_t = ff_pkg::ff_dispatch_t,
    parameter type outcome_t = ff_pkg::ff_outcome_t
) (
    input  logic                        clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertions sample the reset, no flop takes it as data
    input  logic                        rst_ni,
    // verilator lint_on SYNCASYNCNET
    // verilator lint_off UNUSEDSIGNAL
    // only the retry budget and the four search registers concern the unit
    input  ff_pkg::ff_job_par_t         job_i,
    input  ff_pkg::ff_csr_ctrl_t        ctrl_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                 [ 7:0] cells_wanted_i,
    input  ff_pkg::ff_sidx_t            period_i,
    input  logic                        start_i,
    input  logic                        clear_i,
    input  logic                        run_i,
    input  logic                        pss_valid_i,
    output logic                        pss_ready_o,
    input  pss_t                        pss_i,
    output logic                        dispatch_valid_o,
    input  logic                        dispatch_ready_i,
    output dispatch_t                   dispatch_o,
    input  logic                        outcome_valid_i,
    input  outcome_t                    outcome_i,
    output logic                        done_o,
    output logic                 [15:0] retired_count_o,
    output logic                        settled_o,
    output logic                        idle_o
);

  import ff_cand_pkg::*;

  localparam int unsigned OutstandingW = $clog2(TotalEntries + 1);
  localparam logic [CellsW-1:0] CellsMax = '1;
  localparam logic [CountW-1:0] CountMax = '1;

  logic wipe;

  assign wipe = start_i || clear_i;

  // lag pipeline to mask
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
  ff_pkg::ff_sidx_t block_index;
  ff_cand_phase_t block_phase;
  logic event_valid;
  logic event_ready;
  logic event_flush;
  logic event_eval;
  logic event_buf;
  ff_pkg::ff_sidx_t event_index;
  ff_cand_level_t [BinsPerBlock-1:0] event_bins;
  logic mask_busy;
  logic lag_busy;

  ff_cand_lag #(
      .beat_t(pss_t)
  ) u_lag (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (wipe),
      .run_i         (run_i),
      .period_i      (period_i),
      .cfar_i        (ctrl_i.search_cfar),
      .pss_valid_i   (pss_valid_i),
      .pss_ready_o   (pss_ready_o),
      .pss_i         (pss_i),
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
      .event_ready_i (event_ready),
      .event_flush_o (event_flush),
      .event_eval_o  (event_eval),
      .event_buf_o   (event_buf),
      .event_index_o (event_index),
      .event_bins_o  (event_bins),
      .mask_busy_i   (mask_busy),
      .busy_o        (lag_busy)
  );

  // mask to list engine
  logic op_valid;
  logic op_ready;
  ff_cand_op_t op;

  ff_cand_mask u_mask (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (wipe),
      .dominance_i   (ctrl_i.search_dominance),
      .period_i      (period_i),
      .bin_write_i   (bin_write),
      .bin_buf_i     (bin_buf),
      .bin_nid2_i    (bin_nid2),
      .bin_index_i   (bin_index),
      .bin_peak_i    (bin_peak),
      .region_write_i(region_write),
      .region_buf_i  (region_buf),
      .region_nid2_i (region_nid2),
      .region_level_i(region_level),
      .block_write_i (block_write),
      .block_buf_i   (block_buf),
      .block_index_i (block_index),
      .block_phase_i (block_phase),
      .event_valid_i (event_valid),
      .event_ready_o (event_ready),
      .event_flush_i (event_flush),
      .event_eval_i  (event_eval),
      .event_buf_i   (event_buf),
      .event_index_i (event_index),
      .event_bins_i  (event_bins),
      .busy_o        (mask_busy),
      .op_valid_o    (op_valid),
      .op_ready_i    (op_ready),
      .op_o          (op)
  );

  // outcome queue
  logic outcome_in_ready;
  logic outcome_valid;
  logic outcome_ready;
  outcome_t outcome;
  logic [$clog2(OutcomeDepth+1)-1:0] outcome_count;

  ff_fifo #(
      .T    (outcome_t),
      .Depth(OutcomeDepth)
  ) u_outcomes (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (wipe),
      .in_valid_i (outcome_valid_i),
      .in_ready_o (outcome_in_ready),
      .in_data_i  (outcome_i),
      .out_valid_o(outcome_valid),
      .out_ready_i(outcome_ready),
      .out_data_o (outcome),
      .count_o    (outcome_count)
  );

  // list engine
  logic done_q;
  logic req_valid;
  ff_cand_req_t req;
  logic cell_event;
  logic retired_event;
  logic retry_event;
  logic abandoned_event;
  ff_pkg::ff_entry_tag_t lookup_tag;
  ff_cand_entry_t lookup;
  logic list_busy;

  ff_cand_list #(
      .answer_t(outcome_t)
  ) u_list (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .clear_i             (wipe),
      .dispatch_threshold_i(ctrl_i.search_dispatch),
      .merge_i             (ctrl_i.search_merge),
      .period_i            (period_i),
      .budget_i            (job_i.retry_budget),
      .done_i              (done_q),
      .op_valid_i          (op_valid),
      .op_ready_o          (op_ready),
      .op_i                (op),
      .outcome_valid_i     (outcome_valid),
      .outcome_ready_o     (outcome_ready),
      .outcome_i           (outcome),
      .req_valid_o         (req_valid),
      .req_o               (req),
      .cell_o              (cell_event),
      .retired_o           (retired_event),
      .retry_o             (retry_event),
      .abandoned_o         (abandoned_event),
      .lookup_tag_i        (lookup_tag),
      .lookup_o            (lookup),
      .busy_o              (list_busy)
  );

  // request queue
  logic req_in_ready;
  logic head_valid;
  logic head_pop;
  ff_cand_req_t head;
  logic [$clog2(RequestDepth+1)-1:0] req_count;

  ff_fifo #(
      .T    (ff_cand_req_t),
      .Depth(RequestDepth)
  ) u_requests (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (wipe),
      .in_valid_i (req_valid),
      .in_ready_o (req_in_ready),
      .in_data_i  (req),
      .out_valid_o(head_valid),
      .out_ready_i(head_pop),
      .out_data_o (head),
      .count_o    (req_count)
  );

  // dispatch register, loaded from the head of the queue
  logic offer_q;
  dispatch_t dispatch_q;
  dispatch_t dispatch_next;
  logic take;
  logic signed [ff_pkg::CfoW-1:0] cfo;

  assign take       = offer_q && dispatch_ready_i;
  assign head_pop   = head_valid && !done_q && (!offer_q || take);
  assign lookup_tag = head.tag;
  assign cfo        = (ff_pkg::CfoW'(lookup.hyp) - ff_pkg::CfoW'(2)) * ff_pkg::CfoW'(CfoStep);

  always_comb begin
    dispatch_next               = '0;
    dispatch_next.tag           = head.tag;
    dispatch_next.nid2          = lookup_tag[ff_pkg::EntryTagW-1-:Nid2W];
    dispatch_next.coarse_timing = lookup.timing;
    dispatch_next.coarse_cfo    = cfo;
    dispatch_next.metric        = head.metric;
    dispatch_next.retry         = head.retry;
    dispatch_next.exclude_valid = lookup.exclude;
    dispatch_next.exclude_nid1  = lookup.exclude_nid1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_q    <= 1'b0;
      dispatch_q <= '0;
    end else if (wipe) begin
      offer_q <= 1'b0;
    end else if (head_pop) begin
      offer_q    <= 1'b1;
      dispatch_q <= dispatch_next;
    end else if (take) begin
      offer_q <= 1'b0;
    end
  end

  assign dispatch_valid_o = offer_q;
  assign dispatch_o       = dispatch_q;

  // counts
  logic [CellsW-1:0] cells_q;
  logic [CellsW-1:0] cells_next;
  logic [CountW-1:0] retired_q;
  logic [PendingW-1:0] pending_q;
  logic [PendingW-1:0] pending_next;
  logic [CountW:0] retired_sum;
  logic [CountW-1:0] retired_count_q;
  logic [OutstandingW-1:0] outstanding_q;

  assign cells_next = (cell_event && cells_q != CellsMax) ? cells_q + 1'b1 : cells_q;
  assign pending_next = pending_q + PendingW'(retry_event) - PendingW'(take && dispatch_q.retry) -
      PendingW'(abandoned_event);
  assign retired_sum = (CountW + 1)'(retired_q) + (CountW + 1)'(pending_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cells_q         <= '0;
      done_q          <= 1'b0;
      retired_q       <= '0;
      pending_q       <= '0;
      retired_count_q <= '0;
      outstanding_q   <= '0;
    end else begin
      retired_count_q <= retired_sum[CountW] ? CountMax : retired_sum[CountW-1:0];
      if (start_i) begin
        cells_q       <= '0;
        done_q        <= 1'b0;
        retired_q     <= '0;
        pending_q     <= '0;
        outstanding_q <= '0;
      end else if (clear_i) begin
        retired_q     <= retired_sum[CountW] ? CountMax : retired_sum[CountW-1:0];
        pending_q     <= '0;
        outstanding_q <= '0;
        done_q        <= (cells_wanted_i != '0) && (cells_q >= cells_wanted_i);
      end else begin
        cells_q       <= cells_next;
        done_q        <= (cells_wanted_i != '0) && (cells_next >= cells_wanted_i);
        pending_q     <= pending_next;
        outstanding_q <= outstanding_q + OutstandingW'(take) - OutstandingW'(outcome_valid_i);
        if ((retired_event || abandoned_event) && retired_q != CountMax) begin
          retired_q <= retired_q + 1'b1;
        end
      end
    end
  end

  assign done_o          = done_q;
  assign retired_count_o = retired_count_q;

  // idle
  logic idle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q <= 1'b0;
    end else begin
      idle_q <= !lag_busy && !mask_busy && !list_busy && !outcome_valid && !outcome_valid_i &&
          !req_valid && (done_q || (!head_valid && !offer_q)) && !wipe;
    end
  end

  assign idle_o = idle_q;

  // outcomes and counts settled, two quiet cycles cover the count registers
  logic quiet;
  logic quiet_q;
  logic settled_q;

  assign quiet = !outcome_valid && !outcome_valid_i && !list_busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_q   <= 1'b1;
      settled_q <= 1'b1;
    end else begin
      quiet_q   <= quiet;
      settled_q <= quiet && quiet_q;
    end
  end

  assign settled_o = settled_q;

  logic unused;

  assign unused = ^{outcome_count, req_count, lookup.metric, lookup.peak, lookup.phase, lookup.id,
      lookup.retries, lookup.state};

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) !outcome_valid_i || outcome_in_ready)
  else $error("outcome queue overflow");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !req_valid || req_in_ready)
  else $error("request queue overflow");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !outcome_valid_i || (outstanding_q != '0))
  else $error("outcome without an outstanding dispatch");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !wipe || ((outstanding_q == '0) &&
      settled_q))
  else $error("start or clear while an outcome is outstanding or being applied");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(wipe && take))
  else $error("dispatch taken in the cycle of start or clear");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !take || !done_q)
  else $error("dispatch taken while done");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !head_pop || (lookup.state == EntryBusy))
  else $error("request for an entry that is not busy");

  assert property (@(posedge clk_i) disable iff (!rst_ni) pending_q <= PendingW'(TotalEntries))
  else $error("more pending retries than entries");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !abandoned_event || (pending_q != '0))
  else $error("retry abandoned with no retry pending");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(abandoned_event && retired_event))
  else $error("retry abandoned and entry retired in one cycle");

  // Icarus 13 cannot parse an implication and checks no concurrent assertion
`ifndef __ICARUS__
  a_dispatch_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      offer_q && !dispatch_ready_i && !wipe |=> offer_q)
  else $error("dispatch withdrawn before the transfer");

  a_dispatch_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      offer_q && !dispatch_ready_i && !wipe |=> $stable(
      dispatch_q
  ))
  else $error("dispatch changed before the transfer");
`endif

endmodule
