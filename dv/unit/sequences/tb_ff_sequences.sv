module tb_ff_sequences;

  localparam int unsigned Lanes = 16;
  localparam int unsigned Passes = 21;
  localparam int unsigned SssLen = 127;
  localparam int unsigned DmrsBits = 288;
  localparam int unsigned Sym3First = 168;
  localparam int unsigned Steps = DmrsBits / 4;
  localparam int unsigned Watchdog = 2000000;

  logic clk;
  logic rst_n;
  logic sss_load;
  logic sss_step;
  logic [1:0] nid2;
  logic [4:0] pass;
  logic [Lanes-1:0][1:0] negate;

  logic [9:0] nid;
  logic [2:0] issb;
  logic [30:0] sym1_x2;
  logic [30:0] sym3_x2;
  logic gold_load;
  logic gold_step;
  logic [3:0] sym1_bits;
  logic [3:0] sym3_bits;

  int fd;
  int cycle = 0;
  logic [SssLen:0] lane_bits[Lanes];
  logic [DmrsBits-1:0] sym1_seq;
  logic [DmrsBits-1:0] sym3_seq;

  ff_sss_seq #(
      .Lanes(Lanes)
  ) u_sss (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .load_i  (sss_load),
      .nid2_i  (nid2),
      .pass_i  (pass),
      .step_i  (sss_step),
      .negate_o(negate)
  );

  ff_dmrs_jump u_jump (
      .nid_i    (nid),
      .issb_i   (issb),
      .sym1_x2_o(sym1_x2),
      .sym3_x2_o(sym3_x2)
  );

  ff_dmrs_gold u_sym1 (
      .clk_i (clk),
      .rst_ni(rst_n),
      .load_i(gold_load),
      .x1_i  (ff_dmrs_gold_pkg::GoldX1At1600),
      .x2_i  (sym1_x2),
      .step_i(gold_step),
      .bits_o(sym1_bits)
  );

  ff_dmrs_gold u_sym3 (
      .clk_i (clk),
      .rst_ni(rst_n),
      .load_i(gold_load),
      .x1_i  (ff_dmrs_gold_pkg::GoldX1At1768),
      .x2_i  (sym3_x2),
      .step_i(gold_step),
      .bits_o(sym3_bits)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $display("TEST FAILED watchdog");
      $finish;
    end
  end

  initial begin
    string path;
    if (!$value$plusargs("out=%s", path)) begin
      $display("TEST FAILED no +out");
      $finish;
    end
    fd = $fopen(path, "w");
    if (fd == 0) begin
      $display("TEST FAILED cannot open %s", path);
      $finish;
    end
    rst_n = 1'b0;
    sss_load = 1'b0;
    sss_step = 1'b0;
    gold_load = 1'b0;
    gold_step = 1'b0;
    nid2 = '0;
    pass = '0;
    nid = '0;
    issb = '0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;

    // SSS, every pass of every N_ID2
    for (int n2 = 0; n2 < 3; n2++) begin
      for (int p = 0; p < Passes; p++) begin
        nid2 = 2'(n2);
        pass = 5'(p);
        sss_load = 1'b1;
        @(negedge clk);
        sss_load = 1'b0;
        for (int t = 0; t < (SssLen + 1) / 2; t++) begin
          for (int lane = 0; lane < Lanes; lane++) begin
            lane_bits[lane][2*t]   = negate[lane][0];
            lane_bits[lane][2*t+1] = negate[lane][1];
          end
          sss_step = 1'b1;
          @(negedge clk);
        end
        sss_step = 1'b0;
        for (int lane = 0; lane < Lanes; lane++) begin
          $fwrite(fd, "sss %0d ", 3 * (Lanes * p + lane) + n2);
          for (int b = 0; b < SssLen; b++) begin
            $fwrite(fd, "%0d", lane_bits[lane][b]);
          end
          $fwrite(fd, "\n");
        end
      end
    end

    // PBCH DMRS, every cell and i_SSB
    for (int id = 0; id < 1008; id++) begin
      for (int i = 0; i < 8; i++) begin
        nid = 10'(id);
        issb = 3'(i);
        gold_load = 1'b1;
        @(negedge clk);
        gold_load = 1'b0;
        for (int s = 0; s < Steps; s++) begin
          for (int b = 0; b < 4; b++) begin
            sym1_seq[4*s+b] = sym1_bits[b];
            sym3_seq[4*s+b] = sym3_bits[b];
          end
          gold_step = 1'b1;
          @(negedge clk);
        end
        gold_step = 1'b0;
        $fwrite(fd, "dmrs %0d %0d ", id, i);
        for (int b = 0; b < DmrsBits; b++) begin
          $fwrite(fd, "%0d", sym1_seq[b]);
        end
        $fwrite(fd, " ");
        for (int b = 0; b < DmrsBits - Sym3First; b++) begin
          $fwrite(fd, "%0d", sym3_seq[b]);
        end
        $fwrite(fd, "\n");
      end
    end
    $fclose(fd);
    $display("dump written");
    $finish;
  end

endmodule
