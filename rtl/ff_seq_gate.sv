module ff_seq_gate (
    input  logic                  clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertions sample the reset, no flop takes it as data
    input  logic                  rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  ff_pkg::ff_gate_mask_t cg_override_i,
    input  ff_pkg::ff_gate_mask_t idle_i,
    input  ff_pkg::ff_gate_mask_t wake_i,
    input  logic                  fft_active_i,
    input  ff_pkg::ff_slot_mask_t capturing_i,
    input  logic                  search_run_i,
    input  logic                  pss_run_i,
    input  logic                  cand_run_i,
    input  logic                  cand_clear_i,
    input  logic                  cand_settled_i,
    input  logic                  outcome_valid_i,
    input  logic                  win_open_valid_i,
    input  logic                  win_close_valid_i,
    input  logic                  cand_valid_i,
    input  ff_pkg::ff_slot_mask_t kill_i,
    output logic                  ingress_run_o,
    output ff_pkg::ff_gate_mask_t gate_en_o,
    output logic                  datapath_active_o
);

  import ff_pkg::*;

  logic run_q;
  logic cand_run_q;
  logic any_kill;
  ff_gate_mask_t request;

  // The ingress runs from the open time of a window, which already holds
  // its warm-up, until the ring has every sample of every open window, and
  // while a search interval or a dispatch needs it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q      <= 1'b0;
      cand_run_q <= 1'b0;
    end else begin
      run_q      <= (capturing_i != '0) || search_run_i;
      cand_run_q <= cand_run_i;
    end
  end

  // inputs that the sequencer itself presents to a unit
  assign any_kill = kill_i != '0;

  always_comb begin
    request = '0;
    request[GateIngress] = run_q;
    request[GateRing] = win_open_valid_i || win_close_valid_i || any_kill;
    request[GateFineSync] = cand_valid_i || any_kill;
    request[GateDemod] = any_kill;
    request[GateSss] = any_kill;
    request[GateDmrs] = any_kill;
    request[GateMeas] = any_kill;
    request[GatePss] = pss_run_i;
    // The manager is clocked for each change of its run level, not
    // throughout. It reports idle before its counts have settled, so it stays
    // clocked until they have, or the drain of a point waits for ever.
    request[GateCand] = any_kill || cand_clear_i || outcome_valid_i || (cand_run_i != cand_run_q) ||
        !cand_settled_i;
  end

  assign gate_en_o = ~idle_i | wake_i | request | cg_override_i;
  assign ingress_run_o = run_q;
  assign datapath_active_o = (gate_en_o != '0) || fft_active_i;

  // assertions
  a_ingress_clocked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !run_q || gate_en_o[GateIngress])
  else $error("ingress gated while it runs");

  a_candidate_clocked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !cand_valid_i || gate_en_o[GateFineSync])
  else $error("fine sync gated while a candidate is presented");

  a_search_clocked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!pss_run_i || gate_en_o[GatePss]) && (!outcome_valid_i || gate_en_o[GateCand]) &&
      (!cand_clear_i || gate_en_o[GateCand]) && (cand_settled_i || gate_en_o[GateCand]))
  else $error("search unit gated while it is given work");

  a_window_clocked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(win_open_valid_i || win_close_valid_i) || gate_en_o[GateRing])
  else $error("ring gated while a window request is presented");

endmodule
