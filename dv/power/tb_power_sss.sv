`timescale 1ps / 1ps

module tb_power_sss;

  import ff_pkg::*;

  localparam int unsigned ResetCycles = 4;
  localparam int unsigned CandidateInterval = 4000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;
  longint unsigned run_cycles;
  longint unsigned start_cycle;
  longint unsigned start_time;
  int unsigned results = 0;

  ff_job_par_t job;
  ff_thresholds_t thr;
  logic in_valid;
  logic in_ready;
  ff_demod_res_t in_res;
  logic rebuf_valid;
  ff_rebuf_req_t rebuf_req;
  ff_iq16_t [7:0] rebuf_rdata;
  logic res_valid;
  ff_sss_res_t res;
  ff_end_t end_info;
  logic [2:0] rebuf_free;
  logic idle;

  // clock, 2,713 ps
  always begin
    #1357 clk = 1'b1;
    #1356 clk = 1'b0;
  end

  ff_sss u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .job_i        (job),
      .thr_i        (thr),
      .in_valid_i   (in_valid),
      .in_ready_o   (in_ready),
      .in_i         (in_res),
      .rebuf_valid_o(rebuf_valid),
      .rebuf_req_o  (rebuf_req),
      .rebuf_rdata_i(rebuf_rdata),
      .res_valid_o  (res_valid),
      .res_ready_i  (1'b1),
      .res_o        (res),
      .end_o        (end_info),
      .rebuf_free_o (rebuf_free),
      .kill_i       ('0),
      .idle_o       (idle)
  );

  // Random candidates and RE buffer words. The same calls in the same order
  // give the RTL and the netlist the same inputs.
  always @(posedge clk) begin
    cycle <= cycle + 1;
    for (int lane = 0; lane < 8; lane++) rebuf_rdata[lane] <= {$urandom, $urandom};
    if (in_valid && in_ready) begin
      in_valid <= 1'b0;
    end else if (!in_valid && rst_n && ($urandom % CandidateInterval) == 0) begin
      in_valid <= 1'b1;
      for (int word = 0; word < ($bits(in_res) + 31) / 32; word++) in_res[word*32+:32] <= $urandom;
    end
    results <= results + int'(res_valid);
  end

  initial begin
    if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = 40000;
    job = '0;
    thr = '0;
    in_res = '0;
    in_valid = 1'b0;
    rebuf_rdata = '0;
    repeat (ResetCycles) @(posedge clk);
    rst_n = 1'b1;

    // The dump starts after reset, because the two simulations start from
    // different states until the reset has reached every flop.
    repeat (ResetCycles) @(posedge clk);
    start_cycle = cycle;
    start_time = $time;
    $dumpfile("sim.saif");
    $dumpvars(0);
    repeat (run_cycles) @(posedge clk);
    $display("SAIF window job cycles %0d to %0d, time %0d to %0d ps", start_cycle, cycle, start_time, $time);
    $display("results %0d", results);
    $finish;
  end

endmodule
