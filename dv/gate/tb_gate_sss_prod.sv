module tb_gate_sss_prod;

  import ff_pkg::*;

  localparam int unsigned ZW = 34;
  localparam int unsigned ResetCycles = 4;
  localparam int unsigned Groups = 16;
  localparam int unsigned PairsPerGroup = 4;
  localparam int unsigned DrainCycles = 10;

  logic clk;
  logic rst_n;
  logic word_valid;
  logic [1:0] word_kind;
  logic word_last;
  logic word_tag;
  ff_iq16_t [7:0] word;
  logic pair_valid;
  logic [1:0] pair_index;
  logic pair_tag;
  logic signed [1:0][ZW-1:0] pair_re;
  logic signed [1:0][ZW-1:0] pair_im;
  int errors;
  int pairs;

  ff_sss_prod u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .word_valid_i(word_valid),
      .word_kind_i (word_kind),
      .word_last_i (word_last),
      .word_tag_i  (word_tag),
      .word_i      (word),
      .pair_valid_o(pair_valid),
      .pair_index_o(pair_index),
      .pair_tag_o  (pair_tag),
      .pair_re_o   (pair_re),
      .pair_im_o   (pair_im)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(negedge clk) begin
    if (rst_n) begin
      if ($isunknown(
              pair_valid
          ) || (pair_valid === 1'b1 && ($isunknown(
              pair_index
          ) || $isunknown(
              pair_tag
          )))) begin
        if (errors < 10) begin
          $display("control output unknown at %0t: valid %b index %b tag %b", $time, pair_valid,
                   pair_index, pair_tag);
        end
        errors++;
      end
      if (pair_valid === 1'b1) begin
        if (pair_index !== 2'(pairs % PairsPerGroup) ||
            pair_tag !== 1'((pairs / PairsPerGroup) % 2)) begin
          if (errors < 10) begin
            $display("pair %0d out as index %0d tag %b", pairs, pair_index, pair_tag);
          end
          errors++;
        end
        pairs++;
      end
    end
  end

  // words stay unknown, their kind, tag and last flag are known
  initial begin
    rst_n = 1'b0;
    word_valid = 1'b0;
    word_kind = 'x;
    word_last = 'x;
    word_tag = 'x;
    word = 'x;
    errors = 0;
    pairs = 0;
    repeat (ResetCycles) @(posedge clk);
    #1 rst_n = 1'b1;

    for (int unsigned group = 0; group < Groups; group++) begin
      for (int unsigned kind = 0; kind < 4; kind++) begin
        @(negedge clk);
        word_valid = 1'b1;
        word_kind  = 2'(kind);
        word_last  = group == Groups - 1;
        word_tag   = 1'(group % 2);
      end
      @(negedge clk);
      word_valid = 1'b0;
      word_kind  = 'x;
      word_last  = 'x;
      word_tag   = 'x;
    end
    repeat (DrainCycles) @(negedge clk);

    if (errors == 0 && pairs == Groups * PairsPerGroup) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED %0d errors, %0d of %0d pairs", errors, pairs, Groups * PairsPerGroup);
    end
    $finish;
  end

endmodule
