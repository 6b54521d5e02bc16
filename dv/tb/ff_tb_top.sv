`timescale 1ps / 1ps

module ff_tb_top;
  import ff_tb_pkg::*;

  localparam ff_pkg::ff_cfg_t Cfg = ff_pkg::FfCfgBuild;
  localparam bit BuildRx2 = ff_pkg::cfg_rx2(Cfg);
  localparam bit BuildFr2 = ff_pkg::cfg_fr2(Cfg);
  localparam bit BuildTrack = ff_pkg::cfg_track(Cfg);
  localparam int unsigned SsbTableLen = ff_pkg::cfg_ssb_table_len(Cfg);

  typedef ff_pkg::ff_axis_req_t tb_axis_req_t;
  typedef ff_pkg::ff_axis_rsp_t tb_axis_rsp_t;
  typedef ff_pkg::ff_apb_req_t tb_apb_req_t;
  typedef ff_pkg::ff_apb_rsp_t tb_apb_rsp_t;
  typedef ff_pkg::ff_axi_req_t tb_axi_req_t;
  typedef ff_pkg::ff_axi_rsp_t tb_axi_rsp_t;

  // clock, 2,713 ps
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic test_mode = 1'b0;
  longint unsigned cycle = 0;

  always begin
    #1357 clk = 1'b1;
    #1356 clk = 1'b0;
  end

  always @(posedge clk) cycle <= cycle + 1;

  tb_axis_req_t axis_req;
  tb_axis_rsp_t axis_rsp;
  tb_apb_req_t apb_req;
  tb_apb_rsp_t apb_rsp;
  tb_axi_req_t axi_req;
  tb_axi_rsp_t axi_rsp;
  logic irq;

  // The synthesized netlist takes no parameters. It was built with the
  // defaults, which are the values passed here.
`ifdef FF_TB_NETLIST
  ff_cell_search u_dut (
`else
  ff_cell_search #(
      .Cfg(Cfg),
      .axis_req_t(tb_axis_req_t),
      .axis_rsp_t(tb_axis_rsp_t),
      .apb_req_t(tb_apb_req_t),
      .apb_rsp_t(tb_apb_rsp_t),
      .axi_req_t(tb_axi_req_t),
      .axi_rsp_t(tb_axi_rsp_t)
  ) u_dut (
`endif
      .clk_i(clk),
      .rst_ni(rst_n),
      .test_mode_i(test_mode),
      .s_axis_req_i(axis_req),
      .s_axis_rsp_o(axis_rsp),
      .apb_req_i(apb_req),
      .apb_rsp_o(apb_rsp),
      .m_axi_req_o(axi_req),
      .m_axi_rsp_i(axi_rsp),
      .irq_o(irq)
  );

  ff_tb_axis_source #(
      .axis_req_t(tb_axis_req_t),
      .axis_rsp_t(tb_axis_rsp_t)
  ) u_stream (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .cycle_i(cycle),
      .req_o  (axis_req),
      .rsp_i  (axis_rsp)
  );

  ff_tb_apb_manager #(
      .apb_req_t(tb_apb_req_t),
      .apb_rsp_t(tb_apb_rsp_t)
  ) u_apb (
      .clk_i(clk),
      .req_o(apb_req),
      .rsp_i(apb_rsp)
  );

  ff_tb_axi_mem #(
      .axi_req_t(tb_axi_req_t),
      .axi_rsp_t(tb_axi_rsp_t)
  ) u_mem (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .cycle_i(cycle),
      .req_i  (axi_req),
      .rsp_o  (axi_rsp)
  );

  // run control
  string test_name = "";
  int seed = 1;
  longint unsigned max_cycles = 2_000_000;
  bit finishing = 0;

  task automatic finish_test();
    finishing = 1;
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED %s", first_error);
    $finish;
  endtask

  // watchdog, and an early end after the first error
  always @(posedge clk) begin
    if (!finishing && cycle >= max_cycles) begin
      finishing = 1;
      report_progress();
      tb_error($sformatf("watchdog: no end after %0d cycles", cycle));
      finish_test();
    end
  end

  always @(posedge clk) begin
    if (!finishing && errors > 0) begin
      finishing = 1;
      repeat (20) @(posedge clk);
      finish_test();
    end
  end

  `include "ff_tb_firmware.svh"
  `include "ff_tb_tests.svh"

  // power-on reset as an edge, so that the asynchronous reset of every flop is applied
  initial #100 rst_n = 1'b0;

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "";
    if (!$value$plusargs("case=%s", case_dir)) case_dir = "";
    if (!$value$plusargs("expect=%s", expect_dir)) expect_dir = {case_dir, "/expected"};
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2_000_000;
    tb_info($sformatf(
            "test %s, build rx2 %0d fr2 %0d track %0d, seed %0d",
            test_name,
            BuildRx2,
            BuildFr2,
            BuildTrack,
            seed
            ));
    u_mem.set_latency(1, 8, seed + 11);
    if (case_dir != "") prepare_case(uses_model(test_name));
    if (errors == 0) run_test(test_name);
    tb_info($sformatf("interrupt causes seen 0x%03h", irq_seen));
    finish_test();
  end

endmodule
