module tb_gate_demod_extract;

  import ff_pkg::*;

  localparam int unsigned NumAnt = 2;
  localparam int unsigned Lanes = FftLanes;
  localparam int unsigned SumW = 23;
  localparam int unsigned EnergyW = 38;
  localparam int unsigned ResetCycles = 4;
  localparam int unsigned Symbols = 4;
  localparam int unsigned Beats = 32;
  localparam int unsigned DrainCycles = 20;

  // kept beats per antenna: 16 of the PSS symbol, 30 of each other symbol
  localparam int unsigned Writes = NumAnt * (16 + 3 * 30);

  logic clk;
  logic rst_n;
  logic clear;
  logic valid;
  ff_iq16_t [Lanes-1:0] data;
  logic [4:0] beat;
  logic [1:0] symbol;
  logic antenna;
  ff_fexp_t exponent;
  logic wr_valid;
  ff_rebuf_req_t wr;
  logic signed [NumAnt-1:0][SumW-1:0] sum_re;
  logic signed [NumAnt-1:0][SumW-1:0] sum_im;
  logic [NumAnt-1:0][EnergyW-1:0] energy;
  logic busy;
  logic [1:0] control;
  int errors;
  int writes;

  ff_demod_extract u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .clear_i     (clear),
      .flush_i     (1'b0),
      .valid_i     (valid),
      .data_i      (data),
      .beat_i      (beat),
      .symbol_i    (symbol),
      .ant_i       (antenna),
      .exp_i       (exponent),
      .re_exp_i    (ff_fexp_t'(4)),
      .advance_i   (5'd3),
      .phase_step_i(ff_phase_t'(1234)),
      .nid2_i      (2'd1),
      .buffer_i    (ff_rebuf_t'(1)),
      .wr_valid_o  (wr_valid),
      .wr_o        (wr),
      .pss_sum_re_o(sum_re),
      .pss_sum_im_o(sum_im),
      .pss_energy_o(energy),
      .busy_o      (busy)
  );

  // Icarus misreads $isunknown of a concatenation, so the outputs are gathered first
  assign control = {wr_valid, busy};

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(negedge clk) begin
    if (rst_n) begin
      if ($isunknown(
              control
          ) || (wr_valid === 1'b1 && ($isunknown(
              wr.addr
          ) || $isunknown(
              wr.buffer
          ) || wr.write !== 1'b1))) begin
        if (errors < 10) begin
          $display("control output unknown at %0t: valid %b busy %b buffer %h address %h", $time,
                   wr_valid, busy, wr.buffer, wr.addr);
        end
        errors++;
      end
      writes += int'(wr_valid === 1'b1);
    end
  end

  // spectra stay unknown, their beat, symbol, antenna and exponent are known
  initial begin
    rst_n = 1'b0;
    clear = 1'b0;
    valid = 1'b0;
    data = 'x;
    beat = 'x;
    symbol = 'x;
    antenna = 'x;
    exponent = 'x;
    errors = 0;
    writes = 0;
    repeat (ResetCycles) @(posedge clk);
    #1 rst_n = 1'b1;

    @(negedge clk);
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;

    for (int unsigned frame = 0; frame < NumAnt * Symbols; frame++) begin
      for (int unsigned index = 0; index < Beats; index++) begin
        @(negedge clk);
        valid = 1'b1;
        beat = 5'(index);
        symbol = 2'(frame / NumAnt);
        antenna = frame % NumAnt;
        exponent = ff_fexp_t'(2 + frame % 3);
      end
      @(negedge clk);
      valid = 1'b0;
      beat = 'x;
      symbol = 'x;
      antenna = 'x;
      exponent = 'x;
      repeat (3) @(negedge clk);
    end
    repeat (DrainCycles) @(negedge clk);

    if (errors == 0 && writes == Writes && busy === 1'b0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED %0d errors, %0d of %0d writes, busy %b", errors, writes, Writes, busy);
    end
    $finish;
  end

endmodule
