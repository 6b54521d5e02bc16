module tb_gate_fine_sync_corr;

  import ff_pkg::*;

  localparam int unsigned NumAnt = 2;
  localparam int unsigned Lanes = WordSamples;
  localparam int unsigned Lags = 8;
  localparam int unsigned SampleW = 12;
  localparam int unsigned AccW = 20;
  localparam int unsigned ResetCycles = 4;
  localparam int unsigned Passes = 4;
  localparam int unsigned PassWords = 34;
  localparam int unsigned GapCycles = 5;

  logic clk;
  logic rst_n;
  logic valid;
  logic first;
  logic last;
  logic [5:0] word;
  logic [2:0] shift;
  logic [1:0] nid2;
  logic signed [NumAnt-1:0][Lanes-1:0][SampleW-1:0] re;
  logic signed [NumAnt-1:0][Lanes-1:0][SampleW-1:0] im;
  logic done;
  logic signed [Lags-1:0][NumAnt-1:0][AccW-1:0] c1_re;
  logic signed [Lags-1:0][NumAnt-1:0][AccW-1:0] c1_im;
  logic signed [Lags-1:0][NumAnt-1:0][AccW-1:0] c2_re;
  logic signed [Lags-1:0][NumAnt-1:0][AccW-1:0] c2_im;
  int errors;
  int passes_done;

  ff_fine_sync_corr u_dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_i(valid),
      .first_i(first),
      .last_i (last),
      .word_i (word),
      .shift_i(shift),
      .nid2_i (nid2),
      .re_i   (re),
      .im_i   (im),
      .done_o (done),
      .c1_re_o(c1_re),
      .c1_im_o(c1_im),
      .c2_re_o(c2_re),
      .c2_im_o(c2_im)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(negedge clk) begin
    if (rst_n) begin
      if ($isunknown(done)) begin
        if (errors < 10) begin
          $display("done unknown at %0t", $time);
        end
        errors++;
      end
      passes_done += int'(done === 1'b1);
    end
  end

  // samples stay unknown, the pass framing, lag shift and N_ID2 are known
  initial begin
    rst_n = 1'b0;
    valid = 1'b0;
    first = 'x;
    last = 'x;
    word = 'x;
    shift = 'x;
    nid2 = 'x;
    re = 'x;
    im = 'x;
    errors = 0;
    passes_done = 0;
    repeat (ResetCycles) @(posedge clk);
    #1 rst_n = 1'b1;

    for (int unsigned pass = 0; pass < Passes; pass++) begin
      for (int unsigned index = 0; index < PassWords; index++) begin
        @(negedge clk);
        valid = 1'b1;
        first = index == 0;
        last  = index == PassWords - 1;
        word  = 6'(index);
        shift = 3'(pass);
        nid2  = 2'(pass % 3);
      end
      @(negedge clk);
      valid = 1'b0;
      first = 'x;
      last  = 'x;
      word  = 'x;
      repeat (GapCycles) @(negedge clk);
    end
    repeat (GapCycles) @(negedge clk);

    if (errors == 0 && passes_done == Passes) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED %0d unknown outputs, %0d of %0d passes done", errors, passes_done,
               Passes);
    end
    $finish;
  end

endmodule
