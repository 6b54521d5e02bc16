module tb_gate_fft;

  import ff_pkg::*;

  localparam int unsigned NumClients = 2;
  localparam int unsigned ResetCycles = 4;
  localparam int unsigned Frames = 3;
  localparam int unsigned RunCycles = 600;

  logic clk;
  logic rst_n;
  logic [NumClients-1:0] in_valid;
  logic [NumClients-1:0] in_ready;
  ff_fft_beat_t [NumClients-1:0] in_beat;
  logic [NumClients-1:0] out_valid;
  logic [NumClients-1:0] out_ready;
  ff_fft_beat_t out_beat;
  logic idle;
  logic active;
  logic [2*NumClients+1:0] control;
  int errors;
  int beats_in;
  int beats_out;

  ff_fft u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .test_mode_i(1'b0),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_beat_i  (in_beat),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_beat_o (out_beat),
      .idle_o     (idle),
      .active_o   (active)
  );

  // Icarus misreads $isunknown of a concatenation, so the outputs are gathered first
  assign control = {in_ready, out_valid, idle, active};

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  function automatic ff_fft_beat_t beat_header(input int unsigned index);
    ff_fft_beat_t value;
    value.data = 'x;
    value.tag = FftTagW'(index / FftBeats);
    value.inverse = 1'b0;
    value.exp = '0;
    value.last = (index % FftBeats) == FftBeats - 1;
    return value;
  endfunction

  // samples stay unknown throughout, so only control may become known
  initial begin
    rst_n = 1'b0;
    in_valid = '0;
    in_beat = 'x;
    out_ready = '1;
    errors = 0;
    beats_in = 0;
    beats_out = 0;
    repeat (ResetCycles) @(posedge clk);
    #1 rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < RunCycles; cycle++) begin
      @(negedge clk);
      if ($isunknown(control)) begin
        if (errors < 10) begin
          $display("control output unknown %0d cycles after reset: ready %b valid %b idle %b active %b",
                   cycle, in_ready, out_valid, idle, active);
        end
        errors++;
      end
      beats_in += int'(in_valid[0] && in_ready[0] === 1'b1);
      beats_out += int'(out_valid[0] === 1'b1);

      @(posedge clk);
      #1 in_valid[0] = beats_in < Frames * FftBeats;
      in_beat[0] = beat_header(beats_in);
    end

    if (errors == 0 && beats_out == Frames * FftBeats) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED %0d unknown control outputs, %0d of %0d beats out", errors, beats_out,
               Frames * FftBeats);
    end
    $finish;
  end

endmodule
