module ff_dma #(
    parameter type axi_req_t = ff_pkg::ff_axi_req_t,
    parameter type axi_rsp_t = ff_pkg::ff_axi_rsp_t
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  ff_pkg::ff_csr_ctrl_t   ctrl_i,
    input  ff_pkg::ff_job_par_t    job_i,
    input  ff_pkg::ff_time_t       timebase_i,
    input  logic                   fetch_valid_i,
    output logic                   fetch_ready_o,
    input  ff_pkg::ff_ring_index_t fetch_index_i,
    output logic                   desc_valid_o,
    input  logic                   desc_ready_i,
    output ff_pkg::ff_descriptor_t desc_o,
    output logic                   desc_error_o,
    output logic                   desc_word0_ok_o,
    input  logic                   cmpl_valid_i,
    output logic                   cmpl_ready_o,
    input  ff_pkg::ff_record_t     cmpl_record_i,
    output logic                   cmpl_done_o,
    output logic                   cmpl_fatal_o,
    input  logic                   meas_valid_i,
    output logic                   meas_ready_o,
    input  ff_pkg::ff_meas_res_t   meas_i,
    input  logic                   soft_valid_i,
    output logic                   soft_ready_o,
    input  ff_pkg::ff_soft_beat_t  soft_i,
    input  ff_pkg::ff_slot_mask_t  kill_i,
    input  ff_dma_pkg::ff_points_t slot_points_i,
    output ff_pkg::ff_end_t        end_o,
    output logic                   rec_bus_error_o,
    output ff_pkg::ff_slot_t       rec_bus_error_slot_o,
    output logic                   res_pi_advance_o,
    output logic                   result_wait_o,
    output logic                   ev_cell_o,
    output logic                   ev_job_done_o,
    output logic                   ev_result_full_o,
    output logic                   inc_bus_error_o,
    output logic                   idle_o,
    output axi_req_t               m_axi_req_o,
    input  axi_rsp_t               m_axi_rsp_i
);

  import ff_pkg::*;
  import ff_dma_pkg::*;

  logic fatal;

  // no transfer is accepted while in reset
  logic awake_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awake_q <= 1'b0;
    end else begin
      awake_q <= 1'b1;
    end
  end

  // descriptor fetch
  logic rd_cmd_valid;
  logic rd_cmd_ready;
  ff_mgr_rd_cmd_t rd_cmd;
  logic rd_beat_valid;
  logic rd_beat_ready;
  ff_mgr_rd_beat_t rd_beat;
  logic fetch_idle;

  ff_dma_fetch u_fetch (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .awake_i(awake_q),
      .job_base_i(ctrl_i.job_base),
      .stop_i(fatal),
      .fetch_valid_i(fetch_valid_i),
      .fetch_ready_o(fetch_ready_o),
      .fetch_index_i(fetch_index_i),
      .desc_valid_o(desc_valid_o),
      .desc_ready_i(desc_ready_i),
      .desc_o(desc_o),
      .desc_error_o(desc_error_o),
      .desc_word0_ok_o(desc_word0_ok_o),
      .rd_cmd_valid_o(rd_cmd_valid),
      .rd_cmd_ready_i(rd_cmd_ready),
      .rd_cmd_o(rd_cmd),
      .rd_beat_valid_i(rd_beat_valid),
      .rd_beat_ready_o(rd_beat_ready),
      .rd_beat_i(rd_beat),
      .idle_o(fetch_idle)
  );

  // cell record fields from the measurement result
  logic cell_valid;
  logic cell_ready;
  ff_dma_cell_t cell_fields;
  logic build_idle;

  ff_dma_build u_build (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .awake_i(awake_q),
      .job_i(job_i),
      .timebase_i(timebase_i),
      .kill_i(kill_i),
      .slot_points_i(slot_points_i),
      .discard_i(fatal),
      .meas_valid_i(meas_valid_i),
      .meas_ready_o(meas_ready_o),
      .meas_i(meas_i),
      .cell_valid_o(cell_valid),
      .cell_ready_i(cell_ready),
      .cell_o(cell_fields),
      .idle_o(build_idle)
  );

  // soft bits
  logic soft_start;
  ff_addr_t soft_addr;
  logic [WriteTagW-1:0] soft_tag;
  ff_slot_t soft_slot;
  logic soft_abandon;
  logic soft_idle;
  logic soft_sent;
  logic soft_issue;
  logic [WriteTagW-1:0] soft_issue_tag;
  logic [NumWriters-1:0] wr_cmd_valid;
  logic [NumWriters-1:0] wr_cmd_ready;
  ff_mgr_wr_cmd_t [NumWriters-1:0] wr_cmd;
  logic [NumWriters-1:0] wr_data_valid;
  logic [NumWriters-1:0] wr_data_ready;
  ff_mgr_data_t [NumWriters-1:0] wr_data;
  logic [NumWriters-1:0] wr_rsp_valid;
  ff_mgr_wr_rsp_t wr_rsp;

  ff_dma_soft u_soft (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .awake_i(awake_q),
      .start_i(soft_start),
      .start_addr_i(soft_addr),
      .start_tag_i(soft_tag),
      .start_slot_i(soft_slot),
      .abandon_i(soft_abandon),
      .kill_i(kill_i),
      .discard_i(fatal),
      .idle_o(soft_idle),
      .sent_o(soft_sent),
      .issue_o(soft_issue),
      .issue_tag_o(soft_issue_tag),
      .soft_valid_i(soft_valid_i),
      .soft_ready_o(soft_ready_o),
      .soft_i(soft_i),
      .cmd_valid_o(wr_cmd_valid[WriterSoft]),
      .cmd_ready_i(wr_cmd_ready[WriterSoft]),
      .cmd_o(wr_cmd[WriterSoft]),
      .data_valid_o(wr_data_valid[WriterSoft]),
      .data_ready_i(wr_data_ready[WriterSoft]),
      .data_o(wr_data[WriterSoft])
  );

  // result queue, records and completions
  logic results_idle;

  ff_dma_results u_results (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .ctrl_i(ctrl_i),
      .kill_i(kill_i),
      .cell_valid_i(cell_valid),
      .cell_ready_o(cell_ready),
      .cell_i(cell_fields),
      .cmpl_valid_i(cmpl_valid_i),
      .cmpl_ready_o(cmpl_ready_o),
      .cmpl_record_i(cmpl_record_i),
      .cmpl_done_o(cmpl_done_o),
      .cmpl_fatal_o(cmpl_fatal_o),
      .soft_start_o(soft_start),
      .soft_addr_o(soft_addr),
      .soft_tag_o(soft_tag),
      .soft_slot_o(soft_slot),
      .soft_abandon_o(soft_abandon),
      .soft_idle_i(soft_idle),
      .soft_sent_i(soft_sent),
      .soft_issue_i(soft_issue),
      .soft_issue_tag_i(soft_issue_tag),
      .rec_cmd_valid_o(wr_cmd_valid[WriterRecord]),
      .rec_cmd_ready_i(wr_cmd_ready[WriterRecord]),
      .rec_cmd_o(wr_cmd[WriterRecord]),
      .rec_data_valid_o(wr_data_valid[WriterRecord]),
      .rec_data_ready_i(wr_data_ready[WriterRecord]),
      .rec_data_o(wr_data[WriterRecord]),
      .wr_rsp_valid_i(wr_rsp_valid),
      .wr_rsp_i(wr_rsp),
      .end_o(end_o),
      .rec_bus_error_o(rec_bus_error_o),
      .rec_bus_error_slot_o(rec_bus_error_slot_o),
      .res_pi_advance_o(res_pi_advance_o),
      .ev_cell_o(ev_cell_o),
      .ev_job_done_o(ev_job_done_o),
      .result_wait_o(result_wait_o),
      .ev_result_full_o(ev_result_full_o),
      .fatal_o(fatal),
      .idle_o(results_idle)
  );

  // the only driver of the AXI4 manager port
  logic mgr_idle;

  // The types are passed by position. Icarus reads a named association whose name is a type in
  // scope as that type and rejects it.
  ff_axi_mgr #(axi_req_t, axi_rsp_t, NumWriters) u_axi_mgr (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .rd_cmd_valid_i(rd_cmd_valid),
      .rd_cmd_ready_o(rd_cmd_ready),
      .rd_cmd_i(rd_cmd),
      .rd_beat_valid_o(rd_beat_valid),
      .rd_beat_ready_i(rd_beat_ready),
      .rd_beat_o(rd_beat),
      .wr_cmd_valid_i(wr_cmd_valid),
      .wr_cmd_ready_o(wr_cmd_ready),
      .wr_cmd_i(wr_cmd),
      .wr_data_valid_i(wr_data_valid),
      .wr_data_ready_o(wr_data_ready),
      .wr_data_i(wr_data),
      .wr_rsp_valid_o(wr_rsp_valid),
      .wr_rsp_o(wr_rsp),
      .bus_error_o(inc_bus_error_o),
      .idle_o(mgr_idle),
      .m_axi_req_o(m_axi_req_o),
      .m_axi_rsp_i(m_axi_rsp_i)
  );

  assign idle_o = fetch_idle && build_idle && soft_idle && results_idle && mgr_idle;

endmodule
