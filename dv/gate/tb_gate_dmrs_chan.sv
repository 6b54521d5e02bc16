module tb_gate_dmrs_chan;

  localparam int unsigned ValW = 16;
  localparam int unsigned RotW = 19;
  localparam int unsigned SumW = 20;
  localparam int unsigned PowerW = 44;
  localparam int unsigned ResetCycles = 4;
  localparam int unsigned Groups = 30;
  localparam int unsigned GroupWords = 6;
  localparam int unsigned DrainCycles = 20;

  logic clk;
  logic rst_n;
  logic clear;
  logic in_valid;
  logic [1:0] in_part;
  logic [1:0] in_slot;
  logic [4:0] in_pos;
  logic in_last;
  logic [7:0][1:0][ValW-1:0] in_word;
  logic sum_valid;
  logic [4:0] sum_pos;
  logic [1:0][1:0][1:0][SumW-1:0] sum;
  logic [PowerW-1:0] signal_sum;
  logic [PowerW-1:0] noise_sum;
  int errors;
  int groups_out;

  ff_dmrs_chan u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .flush_i     (1'b0),
      .clear_i     (clear),
      .v_i         (2'd1),
      .nid_i       (10'd321),
      .rot_i       ('x),
      .rot0_i      ('x),
      .in_valid_i  (in_valid),
      .in_part_i   (in_part),
      .in_slot_i   (in_slot),
      .in_pos_i    (in_pos),
      .in_last_i   (in_last),
      .in_word_i   (in_word),
      .gen_sym1_i  ('x),
      .gen_sym2_i  ('x),
      .gen_sym3_i  ('x),
      .sum_valid_o (sum_valid),
      .sum_pos_o   (sum_pos),
      .sum_o       (sum),
      .signal_sum_o(signal_sum),
      .noise_sum_o (noise_sum)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(negedge clk) begin
    if (rst_n) begin
      if ($isunknown(sum_valid) || (sum_valid === 1'b1 && $isunknown(sum_pos))) begin
        if (errors < 10) begin
          $display("control output unknown at %0t: valid %b position %h", $time, sum_valid,
                   sum_pos);
        end
        errors++;
      end
      if (sum_valid === 1'b1) begin
        if (sum_pos !== 5'(groups_out)) begin
          if (errors < 10) begin
            $display("group %0d out at position %0d", groups_out, sum_pos);
          end
          errors++;
        end
        groups_out++;
      end
    end
  end

  // Words, rotations and pilot sequence bits stay unknown. A group holds the
  // symbol 1 and symbol 3 words of each antenna back to back, then the symbol 2
  // words, the last of which ends the group.
  initial begin
    rst_n = 1'b0;
    clear = 1'b0;
    in_valid = 1'b0;
    in_part = 'x;
    in_slot = 'x;
    in_pos = 'x;
    in_last = 'x;
    in_word = 'x;
    errors = 0;
    groups_out = 0;
    repeat (ResetCycles) @(posedge clk);
    #1 rst_n = 1'b1;

    @(negedge clk);
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;

    for (int unsigned group = 0; group < Groups; group++) begin
      for (int unsigned word = 0; word < GroupWords; word++) begin
        @(negedge clk);
        in_valid = 1'b1;
        in_pos   = 5'(group);
        in_last  = word == GroupWords - 1;
        if (word < 4) begin
          in_part = 2'd0;
          in_slot = {1'(word / 2), 1'(word % 2)};
        end else begin
          in_part = 2'd1;
          in_slot = {1'b0, 1'(word - 4)};
        end
      end
      @(negedge clk);
      in_valid = 1'b0;
      in_part  = 'x;
      in_slot  = 'x;
      in_pos   = 'x;
      in_last  = 'x;
    end
    repeat (DrainCycles) @(negedge clk);

    if (errors == 0 && groups_out == Groups) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED %0d errors, %0d of %0d groups out", errors, groups_out, Groups);
    end
    $finish;
  end

endmodule
