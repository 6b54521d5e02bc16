module tb_gate_ingress_nco;

  import ff_pkg::*;
  import ff_ingress_pkg::*;

  localparam int unsigned NumAnt = 2;
  localparam int unsigned ResetCycles = 4;
  localparam int unsigned Samples = 200;
  localparam int unsigned DrainCycles = 20;
  localparam logic [31:0] NcoStep = 32'h0123_4567;

  logic clk;
  logic rst_n;
  logic valid_in;
  ff_iq16_t [NumAnt-1:0] data_in;
  ff_chain_idx_t index_in;
  ff_chain_flags_t flags_in;
  logic valid_out;
  ff_iq18_t [NumAnt-1:0] data_out;
  ff_chain_idx_t index_out;
  ff_chain_flags_t flags_out;
  logic busy;
  logic [1:0] control;
  int errors;
  int samples_in;
  int samples_out;
  int unsigned cycle;

  ff_ingress_nco u_dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .nco_step_i(NcoStep),
      .valid_i   (valid_in),
      .data_i    (data_in),
      .index_i   (index_in),
      .flags_i   (flags_in),
      .valid_o   (valid_out),
      .data_o    (data_out),
      .index_o   (index_out),
      .flags_o   (flags_out),
      .busy_o    (busy)
  );

  // Icarus misreads $isunknown of a concatenation, so the outputs are gathered first
  assign control = {valid_out, busy};

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // samples stay unknown, their index and flags are known, and every third cycle has none
  initial begin
    rst_n = 1'b0;
    valid_in = 1'b0;
    data_in = 'x;
    index_in = 'x;
    flags_in = 'x;
    errors = 0;
    samples_in = 0;
    samples_out = 0;
    repeat (ResetCycles) @(posedge clk);
    #1 rst_n = 1'b1;

    for (cycle = 0; cycle < Samples + DrainCycles; cycle++) begin
      @(negedge clk);
      if ($isunknown(
              control
          ) || (valid_out === 1'b1 && ($isunknown(
              index_out
          ) || $isunknown(
              flags_out
          )))) begin
        if (errors < 10) begin
          $display(
              "control output unknown %0d cycles after reset: valid %b busy %b index %h flags %b",
              cycle, valid_out, busy, index_out, flags_out);
        end
        errors++;
      end
      if (valid_out === 1'b1) begin
        if (index_out !== ff_chain_idx_t'(samples_out)) begin
          if (errors < 10) begin
            $display("sample %0d out with index %h", samples_out, index_out);
          end
          errors++;
        end
        samples_out++;
      end

      valid_in = cycle < Samples && (cycle % 3) != 2;
      if (valid_in) begin
        index_in = ff_chain_idx_t'(samples_in);
        flags_in.fresh = 1'b1;
        flags_in.start = samples_in == 0;
        flags_in.dirty = 1'b0;
        samples_in++;
      end else begin
        index_in = 'x;
        flags_in = 'x;
      end
    end

    if (errors == 0 && samples_out == samples_in && busy === 1'b0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED %0d errors, %0d of %0d samples out, busy %b", errors, samples_out,
               samples_in, busy);
    end
    $finish;
  end

endmodule
