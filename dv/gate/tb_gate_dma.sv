module tb_gate_dma;

  import ff_pkg::*;

  localparam int unsigned ResetCycles = 4;
  localparam int unsigned Fetches = 2;
  localparam int unsigned TimeoutCycles = 200;
  localparam int unsigned DrainCycles = 20;
  localparam logic [31:0] JobBase = 32'h0001_0000;

  logic clk;
  logic rst_n;
  ff_csr_ctrl_t ctrl;
  logic fetch_valid;
  logic fetch_ready;
  ff_ring_index_t fetch_index;
  logic desc_valid;
  ff_descriptor_t desc;
  logic desc_error;
  logic desc_word0_ok;
  logic cmpl_ready;
  logic cmpl_done;
  logic cmpl_fatal;
  logic meas_ready;
  logic soft_ready;
  ff_end_t end_flags;
  logic rec_bus_error;
  ff_slot_t rec_bus_error_slot;
  logic res_pi_advance;
  logic result_wait;
  logic ev_cell;
  logic ev_job_done;
  logic ev_result_full;
  logic inc_bus_error;
  logic idle;
  ff_axi_req_t axi_req;
  ff_axi_rsp_t axi_rsp;
  logic [$bits(ff_end_t)+$bits(ff_slot_t)+19:0] control;
  logic [AxiIdW-1:0] read_id;
  int read_beats_left;
  int errors;
  int descriptors;

  ff_dma u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .ctrl_i              (ctrl),
      .job_i               ('0),
      .timebase_i          ('0),
      .fetch_valid_i       (fetch_valid),
      .fetch_ready_o       (fetch_ready),
      .fetch_index_i       (fetch_index),
      .desc_valid_o        (desc_valid),
      .desc_ready_i        (1'b1),
      .desc_o              (desc),
      .desc_error_o        (desc_error),
      .desc_word0_ok_o     (desc_word0_ok),
      .cmpl_valid_i        (1'b0),
      .cmpl_ready_o        (cmpl_ready),
      .cmpl_record_i       ('0),
      .cmpl_done_o         (cmpl_done),
      .cmpl_fatal_o        (cmpl_fatal),
      .meas_valid_i        (1'b0),
      .meas_ready_o        (meas_ready),
      .meas_i              ('0),
      .soft_valid_i        (1'b0),
      .soft_ready_o        (soft_ready),
      .soft_i              ('0),
      .kill_i              ('0),
      .slot_points_i       ('0),
      .end_o               (end_flags),
      .rec_bus_error_o     (rec_bus_error),
      .rec_bus_error_slot_o(rec_bus_error_slot),
      .res_pi_advance_o    (res_pi_advance),
      .result_wait_o       (result_wait),
      .ev_cell_o           (ev_cell),
      .ev_job_done_o       (ev_job_done),
      .ev_result_full_o    (ev_result_full),
      .inc_bus_error_o     (inc_bus_error),
      .idle_o              (idle),
      .m_axi_req_o         (axi_req),
      .m_axi_rsp_i         (axi_rsp)
  );

  // Icarus misreads $isunknown of a concatenation, so the outputs are gathered first
  assign control = {
    fetch_ready,
    desc_valid,
    desc_error,
    desc_word0_ok,
    cmpl_ready,
    cmpl_done,
    cmpl_fatal,
    meas_ready,
    soft_ready,
    end_flags,
    rec_bus_error,
    rec_bus_error_slot,
    res_pi_advance,
    result_wait,
    ev_cell,
    ev_job_done,
    ev_result_full,
    inc_bus_error,
    idle,
    axi_req.ar_valid,
    axi_req.r_ready,
    axi_req.aw_valid
  };

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // memory that accepts every address and returns zero words in order
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_beats_left <= 0;
      read_id <= '0;
    end else begin
      if (axi_rsp.r_valid && axi_req.r_ready === 1'b1) begin
        read_beats_left <= read_beats_left - 1;
      end
      if (axi_req.ar_valid === 1'b1 && axi_rsp.ar_ready) begin
        read_beats_left <= int'(axi_req.ar.len) + 1;
        read_id <= axi_req.ar.id;
      end
    end
  end

  always_comb begin
    axi_rsp = '0;
    axi_rsp.aw_ready = 1'b1;
    axi_rsp.w_ready = 1'b1;
    axi_rsp.ar_ready = read_beats_left == 0;
    axi_rsp.r_valid = read_beats_left != 0;
    axi_rsp.r.id = read_id;
    axi_rsp.r.resp = AxiRespOkay;
    axi_rsp.r.last = read_beats_left == 1;
  end

  always @(negedge clk) begin
    if (rst_n) begin
      if ($isunknown(control)) begin
        if (errors < 10) begin
          $display("control output unknown at %0t: %b", $time, control);
        end
        errors++;
      end
      descriptors += int'(desc_valid === 1'b1);
    end
  end

  // two descriptors are fetched from a ring of zero words
  initial begin
    rst_n = 1'b0;
    ctrl = '0;
    ctrl.job_base = ff_addr_t'(JobBase);
    ctrl.job_size = 2;
    fetch_valid = 1'b0;
    fetch_index = '0;
    errors = 0;
    descriptors = 0;
    repeat (ResetCycles) @(posedge clk);
    #1 rst_n = 1'b1;

    for (int unsigned fetch = 0; fetch < Fetches; fetch++) begin
      @(negedge clk);
      fetch_valid = 1'b1;
      fetch_index = ff_ring_index_t'(fetch);
      for (int unsigned cycle = 0; cycle < TimeoutCycles && fetch_ready !== 1'b1; cycle++) begin
        @(negedge clk);
      end
      @(negedge clk);
      fetch_valid = 1'b0;
      for (int unsigned cycle = 0; cycle < TimeoutCycles && descriptors <= fetch; cycle++) begin
        @(negedge clk);
      end
    end
    repeat (DrainCycles) @(negedge clk);

    if (errors == 0 && descriptors == Fetches) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED %0d unknown control outputs, %0d of %0d descriptors", errors,
               descriptors, Fetches);
    end
    $finish;
  end

endmodule
