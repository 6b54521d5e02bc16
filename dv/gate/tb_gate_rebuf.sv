module tb_gate_rebuf;

  import ff_pkg::*;

  localparam int unsigned Lanes = 8;
  localparam int unsigned ResetCycles = 4;
  localparam int unsigned Words = 16;
  localparam int unsigned ReadLatency = 2;
  localparam int unsigned WordW = Lanes * $bits(ff_iq16_t);

  logic clk;
  logic rst_n;
  logic wr_valid;
  ff_rebuf_req_t wr_req;
  logic sss_valid;
  ff_rebuf_req_t sss_req;
  ff_iq16_t [Lanes-1:0] sss_rdata;
  logic dmrs_valid;
  ff_rebuf_req_t dmrs_req;
  ff_iq16_t [Lanes-1:0] dmrs_rdata;
  logic [WordW-1:0] sss_expect[ReadLatency];
  logic [WordW-1:0] dmrs_expect[ReadLatency];
  logic [ReadLatency-1:0] sss_pending;
  logic [ReadLatency-1:0] dmrs_pending;
  int errors;
  int reads;

  ff_rebuf u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .wr_valid_i  (wr_valid),
      .wr_i        (wr_req),
      .sss_valid_i (sss_valid),
      .sss_req_i   (sss_req),
      .sss_rdata_o (sss_rdata),
      .dmrs_valid_i(dmrs_valid),
      .dmrs_req_i  (dmrs_req),
      .dmrs_rdata_o(dmrs_rdata)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  function automatic logic [WordW-1:0] pattern(input int unsigned buffer, input int unsigned addr);
    logic [WordW-1:0] value;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      value[lane*32+:32] = {8'(buffer), 8'(addr), 8'(lane), 8'(buffer + addr + lane)};
    end
    return value;
  endfunction

  // read data is compared two cycles after its request
  always @(negedge clk) begin
    if (sss_pending[ReadLatency-1]) begin
      reads++;
      if (sss_rdata !== sss_expect[ReadLatency-1]) begin
        if (errors < 10) begin
          $display("SSS port read %h, expected %h", sss_rdata, sss_expect[ReadLatency-1]);
        end
        errors++;
      end
    end
    if (dmrs_pending[ReadLatency-1]) begin
      reads++;
      if (dmrs_rdata !== dmrs_expect[ReadLatency-1]) begin
        if (errors < 10) begin
          $display("DMRS port read %h, expected %h", dmrs_rdata, dmrs_expect[ReadLatency-1]);
        end
        errors++;
      end
    end
    for (int unsigned stage = ReadLatency - 1; stage > 0; stage--) begin
      sss_expect[stage]  = sss_expect[stage-1];
      dmrs_expect[stage] = dmrs_expect[stage-1];
    end
    sss_pending  = {sss_pending[ReadLatency-2:0], sss_valid};
    dmrs_pending = {dmrs_pending[ReadLatency-2:0], dmrs_valid};
  end

  // every buffer is written, then read on both ports from different buffers
  initial begin
    rst_n = 1'b0;
    wr_valid = 1'b0;
    wr_req = 'x;
    sss_valid = 1'b0;
    sss_req = 'x;
    dmrs_valid = 1'b0;
    dmrs_req = 'x;
    sss_pending = '0;
    dmrs_pending = '0;
    errors = 0;
    reads = 0;
    repeat (ResetCycles) @(posedge clk);
    #1 rst_n = 1'b1;

    for (int unsigned buffer = 0; buffer < NumReBufs; buffer++) begin
      for (int unsigned addr = 0; addr < Words; addr++) begin
        @(negedge clk);
        #1;
        wr_valid = 1'b1;
        wr_req.buffer = ff_rebuf_t'(buffer);
        wr_req.addr = ReWordW'(addr);
        wr_req.write = 1'b1;
        wr_req.data = pattern(buffer, addr);
      end
    end
    @(negedge clk);
    #1 wr_valid = 1'b0;
    wr_req = 'x;

    for (int unsigned buffer = 0; buffer < NumReBufs; buffer++) begin
      for (int unsigned addr = 0; addr < Words; addr++) begin
        @(negedge clk);
        #1;
        sss_valid = 1'b1;
        sss_req = 'x;
        sss_req.buffer = ff_rebuf_t'(buffer);
        sss_req.addr = ReWordW'(addr);
        sss_req.write = 1'b0;
        sss_expect[0] = pattern(buffer, addr);
        dmrs_valid = 1'b1;
        dmrs_req = 'x;
        dmrs_req.buffer = ff_rebuf_t'((buffer + 1) % NumReBufs);
        dmrs_req.addr = ReWordW'(Words - 1 - addr);
        dmrs_req.write = 1'b0;
        dmrs_expect[0] = pattern((buffer + 1) % NumReBufs, Words - 1 - addr);
      end
    end
    @(negedge clk);
    #1 sss_valid = 1'b0;
    dmrs_valid = 1'b0;
    repeat (ReadLatency + 2) @(negedge clk);

    if (errors == 0 && reads == 2 * NumReBufs * Words) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED %0d mismatches, %0d of %0d reads", errors, reads,
               2 * NumReBufs * Words);
    end
    $finish;
  end

endmodule
