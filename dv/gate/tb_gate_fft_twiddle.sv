module tb_gate_fft_twiddle;

  import ff_pkg::*;
  import ff_fft_pkg::*;

  localparam int unsigned ResetCycles = 4;
  localparam int unsigned Frames = 3;
  localparam int unsigned Latency = 3;
  localparam int unsigned DrainCycles = 8;

  logic clk;
  logic rst_n;
  logic valid;
  ff_fft_lanes_t data_in;
  ff_fft_ctrl_t ctrl_in;
  ff_fft_lanes_t data_out;
  ff_fft_ctrl_t ctrl_out;
  ff_fft_beat_index_t expected_beat[$];
  logic expected_inverse[$];
  int errors;
  int beats_out;

  ff_fft_twiddle u_dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_i(valid),
      .data_i (data_in),
      .ctrl_i (ctrl_in),
      .data_o (data_out),
      .ctrl_o (ctrl_out)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // The multiplier has no valid output, so the beat fields are followed
  // through its latency. Samples stay unknown.
  initial begin
    rst_n = 1'b0;
    valid = 1'b0;
    data_in = 'x;
    ctrl_in = 'x;
    errors = 0;
    beats_out = 0;
    repeat (ResetCycles) @(posedge clk);
    #1 rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < Frames * FftBeats + Latency + DrainCycles; cycle++) begin
      @(negedge clk);
      if (cycle >= Latency && cycle < Frames * FftBeats + Latency) begin
        if (ctrl_out.beat !== expected_beat[0] || ctrl_out.inverse !== expected_inverse[0]) begin
          if (errors < 10) begin
            $display("beat %0d out as %h inverse %b", beats_out, ctrl_out.beat, ctrl_out.inverse);
          end
          errors++;
        end
        void'(expected_beat.pop_front());
        void'(expected_inverse.pop_front());
        beats_out++;
      end
      valid = cycle < Frames * FftBeats;
      if (valid) begin
        ctrl_in.beat = ff_fft_beat_index_t'(cycle % FftBeats);
        ctrl_in.shift = 'x;
        ctrl_in.inverse = (cycle / FftBeats) == 1;
        expected_beat.push_back(ctrl_in.beat);
        expected_inverse.push_back(ctrl_in.inverse);
      end else begin
        ctrl_in = 'x;
      end
    end

    if (errors == 0 && beats_out == Frames * FftBeats) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED %0d errors, %0d of %0d beats out", errors, beats_out,
               Frames * FftBeats);
    end
    $finish;
  end

endmodule
