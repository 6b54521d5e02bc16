module tb_gate_csr;

  import ff_pkg::*;

  localparam int unsigned ResetCycles = 4;
  localparam int unsigned RunCycles = 40;
  localparam int unsigned WaitCycles = 8;
  localparam logic [ApbAddrW-1:0] IdOffset = 12'h000;
  localparam logic [ApbAddrW-1:0] JobBaseLoOffset = 12'h010;
  localparam logic [31:0] IdValue = 32'h4646_4353;
  localparam logic [31:0] JobBase = 32'h0abc_d000;

  logic clk;
  logic rst_n;
  ff_apb_req_t apb_req;
  ff_apb_rsp_t apb_rsp;
  ff_csr_ctrl_t ctrl;
  ff_csr_stat_t stat;
  logic [SsbOffsetW-1:0] ssb_offset;
  logic irq;
  logic [$bits(ff_apb_rsp_t)+$bits(ff_csr_ctrl_t)+SsbOffsetW:0] control;
  logic [31:0] read_data;
  int errors;
  int transfers;

  ff_csr u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .apb_req_i   (apb_req),
      .apb_rsp_o   (apb_rsp),
      .ctrl_o      (ctrl),
      .stat_i      (stat),
      .ssb_index_i (6'd0),
      .ssb_offset_o(ssb_offset),
      .irq_o       (irq)
  );

  // Icarus misreads $isunknown of a concatenation, so the outputs are gathered first
  assign control = {apb_rsp, ctrl, ssb_offset, irq};

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(negedge clk) begin
    if (rst_n && $isunknown(control)) begin
      if (errors < 10) begin
        $display("control output unknown at %0t: response %h irq %b", $time, apb_rsp, irq);
      end
      errors++;
    end
  end

  task automatic apb_transfer(input logic write, input logic [ApbAddrW-1:0] addr,
                              input logic [31:0] wdata, output logic [31:0] rdata);
    @(negedge clk);
    apb_req = '0;
    apb_req.psel = 1'b1;
    apb_req.pwrite = write;
    apb_req.paddr = addr;
    apb_req.pwdata = write ? wdata : 'x;
    apb_req.pstrb = write ? '1 : '0;
    @(negedge clk);
    apb_req.penable = 1'b1;
    for (int unsigned cycle = 0; cycle < WaitCycles && apb_rsp.pready !== 1'b1; cycle++) begin
      @(negedge clk);
    end
    rdata = apb_rsp.prdata;
    if (apb_rsp.pready === 1'b1 && apb_rsp.pslverr === 1'b0) begin
      transfers++;
    end
    @(posedge clk);
    #1 apb_req = '0;
  endtask

  // the status inputs are held at zero, and one register is written and read back
  initial begin
    rst_n = 1'b0;
    apb_req = '0;
    stat = '0;
    errors = 0;
    transfers = 0;
    repeat (ResetCycles) @(posedge clk);
    #1 rst_n = 1'b1;

    apb_transfer(1'b0, IdOffset, '0, read_data);
    if (read_data !== IdValue) begin
      $display("ID read %h, expected %h", read_data, IdValue);
      errors++;
    end
    apb_transfer(1'b1, JobBaseLoOffset, JobBase, read_data);
    apb_transfer(1'b0, JobBaseLoOffset, '0, read_data);
    if (read_data !== JobBase) begin
      $display("JOB_BASE_LO read %h, expected %h", read_data, JobBase);
      errors++;
    end
    repeat (RunCycles) @(negedge clk);

    if (errors == 0 && transfers == 3) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED %0d errors, %0d of 3 transfers", errors, transfers);
    end
    $finish;
  end

endmodule
