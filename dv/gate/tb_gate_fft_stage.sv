module tb_gate_fft_stage;

  import ff_pkg::*;
  import ff_fft_pkg::*;

  localparam int unsigned ResetCycles = 4;
  localparam int unsigned Frames = 3;
  localparam int unsigned RunCycles = 400;

  logic clk;
  logic rst_n;
  logic move;
  logic valid_in;
  ff_fft_lanes_t data_in;
  ff_fft_ctrl_t ctrl_in;
  logic valid_out;
  ff_fft_lanes_t data_out;
  ff_fft_ctrl_t ctrl_out;
  logic busy;
  logic active;
  logic [2:0] control;
  int errors;
  int beats_in;
  int beats_out;
  int unsigned cycle;

  ff_fft_stage u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .test_mode_i(1'b0),
      .move_i     (move),
      .valid_i    (valid_in),
      .data_i     (data_in),
      .ctrl_i     (ctrl_in),
      .valid_o    (valid_out),
      .data_o     (data_out),
      .ctrl_o     (ctrl_out),
      .busy_o     (busy),
      .active_o   (active)
  );

  // Icarus misreads $isunknown of a concatenation, so the outputs are gathered first
  assign control = {valid_out, busy, active};

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Samples stay unknown throughout, and so does the block shift, which the
  // stage takes from their peaks. The beat fields travel with valid beats only.
  // The pipeline moves in seven cycles of eight.
  initial begin
    rst_n = 1'b0;
    move = 1'b0;
    valid_in = 1'b0;
    data_in = 'x;
    ctrl_in = 'x;
    errors = 0;
    beats_in = 0;
    beats_out = 0;
    repeat (ResetCycles) @(posedge clk);
    #1 rst_n = 1'b1;

    for (cycle = 0; cycle < RunCycles; cycle++) begin
      @(negedge clk);
      if ($isunknown(
              control
          ) || (valid_out === 1'b1 && ($isunknown(
              ctrl_out.beat
          ) || $isunknown(
              ctrl_out.inverse
          )))) begin
        if (errors < 10) begin
          $display(
              "control output unknown %0d cycles after reset: valid %b busy %b active %b beat %h",
              cycle, valid_out, busy, active, ctrl_out.beat);
        end
        errors++;
      end
      if (move && valid_out === 1'b1) begin
        if (ctrl_out.beat !== ff_fft_beat_index_t'(beats_out % FftBeats)) begin
          if (errors < 10) begin
            $display("beat %0d out as beat %h", beats_out, ctrl_out.beat);
          end
          errors++;
        end
        beats_out++;
      end
      beats_in += int'(move && valid_in);

      move = (cycle % 8) != 7;
      valid_in = beats_in < Frames * FftBeats;
      ctrl_in.beat = ff_fft_beat_index_t'(beats_in % FftBeats);
      ctrl_in.shift = 'x;
      ctrl_in.inverse = 1'b0;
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
