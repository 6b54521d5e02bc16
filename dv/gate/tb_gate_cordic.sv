module tb_gate_cordic;

  localparam int unsigned InW = 18;
  localparam int unsigned OutW = InW + 1;
  localparam int unsigned ResetCycles = 4;
  localparam int unsigned RunCycles = 200;
  localparam int unsigned Latency = 25;

  logic clk;
  logic rst_n;
  logic in_valid;
  logic in_vector;
  logic signed [InW-1:0] in_x;
  logic signed [InW-1:0] in_y;
  ff_pkg::ff_phase_t in_phase;
  logic in_tag;
  logic out_valid;
  logic signed [OutW-1:0] out_x;
  logic signed [OutW-1:0] out_y;
  ff_pkg::ff_phase_t out_phase;
  logic out_tag;
  int errors;
  int valid_seen;

  ff_cordic u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid),
      .in_vector_i(in_vector),
      .in_x_i     (in_x),
      .in_y_i     (in_y),
      .in_phase_i (in_phase),
      .in_tag_i   (in_tag),
      .out_valid_o(out_valid),
      .out_x_o    (out_x),
      .out_y_o    (out_y),
      .out_phase_o(out_phase),
      .out_tag_o  (out_tag)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // data stays unknown throughout, so only control may become known
  initial begin
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_vector = 1'bx;
    in_x = 'x;
    in_y = 'x;
    in_phase = 'x;
    in_tag = 1'bx;
    errors = 0;
    valid_seen = 0;
    repeat (ResetCycles) @(posedge clk);
    #1 rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < RunCycles; cycle++) begin
      @(negedge clk);
      if ($isunknown(out_valid)) begin
        if (errors < 10) $display("out_valid_o unknown %0d cycles after reset", cycle);
        errors++;
      end
      valid_seen += int'(out_valid === 1'b1);
      in_valid = (cycle % 3) == 0 && cycle < RunCycles - 2 * Latency;
    end

    if (errors == 0 && valid_seen > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED %0d unknown control outputs, %0d valid outputs", errors, valid_seen);
    end
    $finish;
  end

endmodule
