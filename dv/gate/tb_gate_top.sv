module tb_gate_top;

  import ff_pkg::*;

  localparam int unsigned ResetCycles = 8;
  localparam int unsigned RunCycles = 400;
  localparam int unsigned ReadCycle = 40;
  localparam logic [ApbAddrW-1:0] IdOffset = 12'h000;
  localparam logic [31:0] IdExpected = 32'h4646_4353;

  logic clk;
  logic rst_n;
  ff_axis_req_t axis_req;
  ff_axis_rsp_t axis_rsp;
  ff_apb_req_t apb_req;
  ff_apb_rsp_t apb_rsp;
  ff_axi_req_t axi_req;
  ff_axi_rsp_t axi_rsp;
  logic irq;
  logic [8:0] control;
  int errors;
  int beats_in;
  int cycles_run;
  int reads_done;
  logic [31:0] id_value;

  ff_cell_search u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .test_mode_i (1'b0),
      .s_axis_req_i(axis_req),
      .s_axis_rsp_o(axis_rsp),
      .apb_req_i   (apb_req),
      .apb_rsp_o   (apb_rsp),
      .m_axi_req_o (axi_req),
      .m_axi_rsp_i (axi_rsp),
      .irq_o       (irq)
  );

  // Icarus misreads $isunknown of a concatenation, so the outputs are gathered first
  assign control = {
    axis_rsp.tready,
    apb_rsp.pready,
    apb_rsp.pslverr,
    axi_req.aw_valid,
    axi_req.w_valid,
    axi_req.b_ready,
    axi_req.ar_valid,
    axi_req.r_ready,
    irq
  };

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // one APB read
  task automatic apb_read(input logic [ApbAddrW-1:0] offset, output logic [31:0] value);
    @(negedge clk);
    apb_req.psel = 1'b1;
    apb_req.penable = 1'b0;
    apb_req.pwrite = 1'b0;
    apb_req.paddr = offset;
    @(negedge clk);
    apb_req.penable = 1'b1;
    do @(posedge clk); while (apb_rsp.pready !== 1'b1 && errors == 0);
    value = apb_rsp.prdata;
    @(negedge clk);
    apb_req.psel = 1'b0;
    apb_req.penable = 1'b0;
  endtask

  // samples and write data stay unknown throughout
  initial begin
    rst_n = 1'b0;
    axis_req = 'x;
    axis_req.tvalid = 1'b0;
    apb_req = 'x;
    apb_req.psel = 1'b0;
    apb_req.penable = 1'b0;
    axi_rsp = 'x;
    axi_rsp.aw_ready = 1'b0;
    axi_rsp.w_ready = 1'b0;
    axi_rsp.b_valid = 1'b0;
    axi_rsp.ar_ready = 1'b0;
    axi_rsp.r_valid = 1'b0;
    errors = 0;
    beats_in = 0;
    cycles_run = 0;
    reads_done = 0;
    repeat (ResetCycles) @(posedge clk);
    #1 rst_n = 1'b1;
  end

  always @(negedge clk) begin
    if (rst_n === 1'b1) begin
      if ($isunknown(control)) begin
        if (errors < 10) $display("control output unknown at %0t: %b", $time, control);
        errors++;
      end
      beats_in += int'(axis_req.tvalid === 1'b1 && axis_rsp.tready === 1'b1);
      cycles_run++;
      axis_req.tvalid = 1'b1;
    end
  end

  initial begin
    wait (rst_n === 1'b1);
    repeat (ReadCycle) @(posedge clk);
    apb_read(IdOffset, id_value);
    reads_done++;
    repeat (RunCycles - ReadCycle) @(posedge clk);
    if (errors == 0 && reads_done == 1 && id_value === IdExpected && beats_in > 0) begin
      $display("TEST PASSED ID 0x%08h, %0d beats in over %0d cycles after reset", id_value, beats_in, cycles_run);
    end else begin
      $display("TEST FAILED %0d unknown control outputs, ID 0x%08h, %0d beats in", errors, id_value, beats_in);
    end
    $finish;
  end

endmodule
