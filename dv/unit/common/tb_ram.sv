module tb_ram;

  localparam int unsigned NumChecks = 22;
  localparam int unsigned WatchdogCycles = 10000;

  logic clk;
  logic [NumChecks-1:0] done;
  int errors[NumChecks];
  int mapping_errors = 0;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // one port
  tb_ram_1p_check #(
      .Depth(64),
      .Width(32)
  ) u_1p_64 (
      .clk_i   (clk),
      .done_o  (done[0]),
      .errors_o(errors[0])
  );

  tb_ram_1p_check #(
      .Depth(256),
      .Width(160)
  ) u_1p_ring (
      .clk_i   (clk),
      .done_o  (done[1]),
      .errors_o(errors[1])
  );

  tb_ram_1p_check #(
      .Depth(256),
      .Width(256)
  ) u_1p_rebuf (
      .clk_i   (clk),
      .done_o  (done[2]),
      .errors_o(errors[2])
  );

  tb_ram_1p_check #(
      .Depth(300),
      .Width(20)
  ) u_1p_deep (
      .clk_i   (clk),
      .done_o  (done[3]),
      .errors_o(errors[3])
  );

  tb_ram_1p_check #(
      .Depth(512),
      .Width(48)
  ) u_1p_rows (
      .clk_i   (clk),
      .done_o  (done[4]),
      .errors_o(errors[4])
  );

  tb_ram_1p_check #(
      .Depth(64),
      .Width(300)
  ) u_1p_wide (
      .clk_i   (clk),
      .done_o  (done[5]),
      .errors_o(errors[5])
  );

  tb_ram_1p_check #(
      .Depth(256),
      .Width(100)
  ) u_1p_34 (
      .clk_i   (clk),
      .done_o  (done[6]),
      .errors_o(errors[6])
  );

  tb_ram_1p_check #(
      .Depth(256),
      .Width(128)
  ) u_1p_128 (
      .clk_i   (clk),
      .done_o  (done[7]),
      .errors_o(errors[7])
  );

  tb_ram_1p_check #(
      .Depth(2048),
      .Width(36)
  ) u_1p_2048 (
      .clk_i   (clk),
      .done_o  (done[8]),
      .errors_o(errors[8])
  );

  tb_ram_1p_check #(
      .Depth(16),
      .Width(32)
  ) u_1p_small (
      .clk_i   (clk),
      .done_o  (done[14]),
      .errors_o(errors[14])
  );

  tb_ram_1p_check #(
      .Depth(1024),
      .Width(2)
  ) u_1p_narrow (
      .clk_i   (clk),
      .done_o  (done[15]),
      .errors_o(errors[15])
  );

  // one read and one write port
  tb_ram_1r1w_check #(
      .Depth(32),
      .Width(16)
  ) u_1r1w_flops (
      .clk_i   (clk),
      .done_o  (done[9]),
      .errors_o(errors[9])
  );

  tb_ram_1r1w_check #(
      .Depth(32),
      .Width(160)
  ) u_1r1w_32 (
      .clk_i   (clk),
      .done_o  (done[10]),
      .errors_o(errors[10])
  );

  tb_ram_1r1w_check #(
      .Depth(64),
      .Width(80)
  ) u_1r1w_grid (
      .clk_i   (clk),
      .done_o  (done[11]),
      .errors_o(errors[11])
  );

  tb_ram_1r1w_check #(
      .Depth(64),
      .Width(100)
  ) u_1r1w_64 (
      .clk_i   (clk),
      .done_o  (done[12]),
      .errors_o(errors[12])
  );

  tb_ram_1r1w_check #(
      .Depth(256),
      .Width(64)
  ) u_1r1w_128 (
      .clk_i   (clk),
      .done_o  (done[13]),
      .errors_o(errors[13])
  );

  tb_ram_1r1w_check #(
      .Depth(64),
      .Width(32)
  ) u_1r1w_bank (
      .clk_i   (clk),
      .done_o  (done[16]),
      .errors_o(errors[16])
  );

  tb_ram_1r1w_check #(
      .Depth(32),
      .Width(32)
  ) u_1r1w_floor (
      .clk_i   (clk),
      .done_o  (done[17]),
      .errors_o(errors[17])
  );

  tb_ram_1r1w_check #(
      .Depth(32),
      .Width(31)
  ) u_1r1w_below (
      .clk_i   (clk),
      .done_o  (done[18]),
      .errors_o(errors[18])
  );

  tb_ram_1r1w_check #(
      .Depth(16),
      .Width(34)
  ) u_1r1w_span (
      .clk_i   (clk),
      .done_o  (done[19]),
      .errors_o(errors[19])
  );

  tb_ram_1r1w_check #(
      .Depth(16),
      .Width(256)
  ) u_1r1w_antenna (
      .clk_i   (clk),
      .done_o  (done[20]),
      .errors_o(errors[20])
  );

  tb_ram_1r1w_check #(
      .Depth(256),
      .Width(4)
  ) u_1r1w_deep (
      .clk_i   (clk),
      .done_o  (done[21]),
      .errors_o(errors[21])
  );

  // expected tiling, worked out by hand from the mapping rule
  task automatic check_map(input string name, input bit use_macro, input int unsigned depth,
                           input int unsigned width, input int unsigned rows,
                           input int unsigned cols, input bit got_use_macro,
                           input int unsigned got_depth, input int unsigned got_width,
                           input int unsigned got_rows, input int unsigned got_cols);
    if (got_use_macro != use_macro ||
        (use_macro && (got_depth != depth || got_width != width ||
                       got_rows != rows || got_cols != cols))) begin
      mapping_errors++;
      $display("%s: mapped to %0d x %0d bits in %0d x %0d tiles (macro %0d)", name, got_depth,
               got_width, got_rows, got_cols, got_use_macro);
    end
  endtask

  initial begin
    check_map("1p 64x32", 1, 128, 64, 1, 1, u_1p_64.u_dut.UseMacro, u_1p_64.u_dut.MacroDepth,
              u_1p_64.u_dut.MacroWidth, u_1p_64.u_dut.Rows, u_1p_64.u_dut.Cols);
    check_map("1p 256x160", 1, 256, 32, 1, 5, u_1p_ring.u_dut.UseMacro, u_1p_ring.u_dut.MacroDepth,
              u_1p_ring.u_dut.MacroWidth, u_1p_ring.u_dut.Rows, u_1p_ring.u_dut.Cols);
    check_map("1p 256x256", 1, 256, 256, 1, 1, u_1p_rebuf.u_dut.UseMacro,
              u_1p_rebuf.u_dut.MacroDepth, u_1p_rebuf.u_dut.MacroWidth, u_1p_rebuf.u_dut.Rows,
              u_1p_rebuf.u_dut.Cols);
    check_map("1p 300x20", 1, 256, 32, 2, 1, u_1p_deep.u_dut.UseMacro, u_1p_deep.u_dut.MacroDepth,
              u_1p_deep.u_dut.MacroWidth, u_1p_deep.u_dut.Rows, u_1p_deep.u_dut.Cols);
    check_map("1p 512x48", 1, 256, 64, 2, 1, u_1p_rows.u_dut.UseMacro, u_1p_rows.u_dut.MacroDepth,
              u_1p_rows.u_dut.MacroWidth, u_1p_rows.u_dut.Rows, u_1p_rows.u_dut.Cols);
    check_map("1p 64x300", 1, 128, 64, 1, 5, u_1p_wide.u_dut.UseMacro, u_1p_wide.u_dut.MacroDepth,
              u_1p_wide.u_dut.MacroWidth, u_1p_wide.u_dut.Rows, u_1p_wide.u_dut.Cols);
    check_map("1p 256x100", 1, 256, 34, 1, 3, u_1p_34.u_dut.UseMacro, u_1p_34.u_dut.MacroDepth,
              u_1p_34.u_dut.MacroWidth, u_1p_34.u_dut.Rows, u_1p_34.u_dut.Cols);
    check_map("1p 256x128", 1, 256, 128, 1, 1, u_1p_128.u_dut.UseMacro, u_1p_128.u_dut.MacroDepth,
              u_1p_128.u_dut.MacroWidth, u_1p_128.u_dut.Rows, u_1p_128.u_dut.Cols);
    check_map("1p 2048x36", 1, 2048, 39, 1, 1, u_1p_2048.u_dut.UseMacro, u_1p_2048.u_dut.MacroDepth,
              u_1p_2048.u_dut.MacroWidth, u_1p_2048.u_dut.Rows, u_1p_2048.u_dut.Cols);
    check_map("1p 16x32", 0, 0, 0, 0, 0, u_1p_small.u_dut.UseMacro, u_1p_small.u_dut.MacroDepth,
              u_1p_small.u_dut.MacroWidth, u_1p_small.u_dut.Rows, u_1p_small.u_dut.Cols);
    check_map("1p 1024x2", 0, 0, 0, 0, 0, u_1p_narrow.u_dut.UseMacro, u_1p_narrow.u_dut.MacroDepth,
              u_1p_narrow.u_dut.MacroWidth, u_1p_narrow.u_dut.Rows, u_1p_narrow.u_dut.Cols);
    check_map("1r1w 32x16", 0, 0, 0, 0, 0, u_1r1w_flops.u_dut.UseMacro,
              u_1r1w_flops.u_dut.MacroDepth, u_1r1w_flops.u_dut.MacroWidth, u_1r1w_flops.u_dut.Rows,
              u_1r1w_flops.u_dut.Cols);
    check_map("1r1w 32x160", 1, 32, 46, 1, 4, u_1r1w_32.u_dut.UseMacro, u_1r1w_32.u_dut.MacroDepth,
              u_1r1w_32.u_dut.MacroWidth, u_1r1w_32.u_dut.Rows, u_1r1w_32.u_dut.Cols);
    check_map("1r1w 64x80", 1, 64, 64, 1, 2, u_1r1w_grid.u_dut.UseMacro,
              u_1r1w_grid.u_dut.MacroDepth, u_1r1w_grid.u_dut.MacroWidth, u_1r1w_grid.u_dut.Rows,
              u_1r1w_grid.u_dut.Cols);
    check_map("1r1w 64x100", 1, 64, 64, 1, 2, u_1r1w_64.u_dut.UseMacro, u_1r1w_64.u_dut.MacroDepth,
              u_1r1w_64.u_dut.MacroWidth, u_1r1w_64.u_dut.Rows, u_1r1w_64.u_dut.Cols);
    check_map("1r1w 256x64", 1, 128, 64, 2, 1, u_1r1w_128.u_dut.UseMacro,
              u_1r1w_128.u_dut.MacroDepth, u_1r1w_128.u_dut.MacroWidth, u_1r1w_128.u_dut.Rows,
              u_1r1w_128.u_dut.Cols);
    check_map("1r1w 64x32", 1, 64, 64, 1, 1, u_1r1w_bank.u_dut.UseMacro,
              u_1r1w_bank.u_dut.MacroDepth, u_1r1w_bank.u_dut.MacroWidth, u_1r1w_bank.u_dut.Rows,
              u_1r1w_bank.u_dut.Cols);
    check_map("1r1w 32x32", 1, 32, 46, 1, 1, u_1r1w_floor.u_dut.UseMacro,
              u_1r1w_floor.u_dut.MacroDepth, u_1r1w_floor.u_dut.MacroWidth, u_1r1w_floor.u_dut.Rows,
              u_1r1w_floor.u_dut.Cols);
    check_map("1r1w 32x31", 0, 0, 0, 0, 0, u_1r1w_below.u_dut.UseMacro,
              u_1r1w_below.u_dut.MacroDepth, u_1r1w_below.u_dut.MacroWidth, u_1r1w_below.u_dut.Rows,
              u_1r1w_below.u_dut.Cols);
    check_map("1r1w 16x34", 0, 0, 0, 0, 0, u_1r1w_span.u_dut.UseMacro, u_1r1w_span.u_dut.MacroDepth,
              u_1r1w_span.u_dut.MacroWidth, u_1r1w_span.u_dut.Rows, u_1r1w_span.u_dut.Cols);
    check_map("1r1w 16x256", 1, 32, 46, 1, 6, u_1r1w_antenna.u_dut.UseMacro,
              u_1r1w_antenna.u_dut.MacroDepth, u_1r1w_antenna.u_dut.MacroWidth,
              u_1r1w_antenna.u_dut.Rows, u_1r1w_antenna.u_dut.Cols);
    check_map("1r1w 256x4", 0, 0, 0, 0, 0, u_1r1w_deep.u_dut.UseMacro, u_1r1w_deep.u_dut.MacroDepth,
              u_1r1w_deep.u_dut.MacroWidth, u_1r1w_deep.u_dut.Rows, u_1r1w_deep.u_dut.Cols);
  end

  initial begin
    int total;
    int cycle;
    cycle = 0;
    while (done !== '1 && cycle < WatchdogCycles) begin
      @(posedge clk);
      cycle++;
    end
    if (done !== '1) begin
      $display("TEST FAILED watchdog expired");
      $finish;
    end
    total = mapping_errors;
    for (int k = 0; k < NumChecks; k++) begin
      total += errors[k];
    end
    if (total == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED %0d mismatches", total);
    end
    $finish;
  end

endmodule
