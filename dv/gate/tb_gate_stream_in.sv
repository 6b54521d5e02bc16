module tb_gate_stream_in;

  import ff_pkg::*;

  localparam int unsigned ResetCycles = 4;
  localparam int unsigned RunCycles = 200;
  localparam int unsigned DrainCycles = 4;
  localparam int unsigned SamplesPerBeat = 2;

  logic clk;
  logic rst_n;
  ff_axis_req_t axis_req;
  ff_axis_rsp_t axis_rsp;
  logic beat_valid;
  logic [$bits(axis_req.tdata)-1:0] beat_data;
  ff_time_t beat_index;
  ff_time_t timebase;
  logic [2*TimebaseW+1:0] control;
  int errors;
  int beats_in;
  int beats_out;

  ff_stream_in u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .s_axis_req_i(axis_req),
      .s_axis_rsp_o(axis_rsp),
      .beat_valid_o(beat_valid),
      .beat_data_o (beat_data),
      .beat_index_o(beat_index),
      .timebase_o  (timebase)
  );

  // Icarus misreads $isunknown of a concatenation, so the outputs are gathered first
  assign control = {axis_rsp.tready, beat_valid, beat_index, timebase};

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // samples stay unknown throughout, and every third cycle has no beat
  initial begin
    rst_n = 1'b0;
    axis_req.tvalid = 1'b0;
    axis_req.tdata = 'x;
    errors = 0;
    beats_in = 0;
    beats_out = 0;
    repeat (ResetCycles) @(posedge clk);
    #1 rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < RunCycles; cycle++) begin
      @(negedge clk);
      if ($isunknown(control)) begin
        if (errors < 10) begin
          $display(
              "control output unknown %0d cycles after reset: ready %b valid %b index %h timebase %h",
              cycle, axis_rsp.tready, beat_valid, beat_index, timebase);
        end
        errors++;
      end
      beats_out += int'(beat_valid === 1'b1);
      axis_req.tvalid = (cycle % 3) != 2;
      beats_in += int'(axis_req.tvalid && axis_rsp.tready === 1'b1);
    end

    for (int unsigned cycle = 0; cycle < DrainCycles; cycle++) begin
      @(negedge clk);
      beats_out += int'(beat_valid === 1'b1);
      axis_req.tvalid = 1'b0;
    end

    if (errors == 0 && beats_out == beats_in && timebase === ff_time_t'(SamplesPerBeat * beats_in))
    begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED %0d unknown control outputs, %0d of %0d beats out, timebase %0d",
               errors, beats_out, beats_in, timebase);
    end
    $finish;
  end

endmodule
