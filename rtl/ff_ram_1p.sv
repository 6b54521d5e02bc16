module ff_ram_1p #(
    parameter  int unsigned Depth = 256,
    parameter  int unsigned Width = 32,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

  import ff_ram_pkg::*;

  localparam bit UseMacro = use_macro(KindRam, Depth, Width);
  localparam int unsigned Macro = pick_macro(KindRam, Depth, Width);
  localparam int unsigned MacroDepth = macro_depth(Macro);
  localparam int unsigned MacroWidth = macro_width(Macro);
  localparam int unsigned MacroAddrW = $clog2(MacroDepth);
  localparam int unsigned Rows = macro_rows(Macro, Depth);
  localparam int unsigned Cols = macro_cols(Macro, Width);
  localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned PadWidth = Cols * MacroWidth;

  logic read;

  assign read = req_i && !we_i;

  if (!UseMacro) begin : g_flops
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (read) begin
        rdata_q <= mem_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;

  end else begin : g_macros
    localparam int unsigned WideAddrW = MacroAddrW + RowW;

    logic [ WideAddrW-1:0]               addr_wide;
    logic [MacroAddrW-1:0]               macro_addr;
    logic [      RowW-1:0]               row;
    logic [  PadWidth-1:0]               wdata_pad;
    logic [      Rows-1:0][PadWidth-1:0] row_rdata;

    assign addr_wide  = WideAddrW'(addr_i);
    assign macro_addr = addr_wide[MacroAddrW-1:0];
    assign row        = addr_wide[MacroAddrW+:RowW];
    assign wdata_pad  = PadWidth'(wdata_i);

    // tiles
    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic ce;

      assign ce = req_i && (row == RowW'(r));

      for (genvar c = 0; c < Cols; c++) begin : g_col
        logic [MacroWidth-1:0] wd;
        logic [MacroWidth-1:0] rd;

        assign wd = wdata_pad[c*MacroWidth+:MacroWidth];
        assign row_rdata[r][c*MacroWidth+:MacroWidth] = rd;

        if (Macro == Ram256x256) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk_i),
              .ce_in  (ce),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end else if (Macro == Ram2048x39) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk_i),
              .ce_in  (ce),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end else if (Macro == Ram128x64) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk_i),
              .ce_in  (ce),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end else if (Macro == Ram256x32) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk_i),
              .ce_in  (ce),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end else if (Macro == Ram256x34) begin : g_256x34
          fakeram7_256x34 u_macro (
              .clk    (clk_i),
              .ce_in  (ce),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end else if (Macro == Ram256x128) begin : g_256x128
          fakeram_256x128 u_macro (
              .clk    (clk_i),
              .ce_in  (ce),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end else begin : g_256x64
          fakeram_256x64 u_macro (
              .clk    (clk_i),
              .ce_in  (ce),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end
      end
    end

    // read data steering and hold
    ff_ram_readout #(
        .Width   (Width),
        .Rows    (Rows),
        .PadWidth(PadWidth)
    ) u_readout (
        .clk_i      (clk_i),
        .read_i     (read),
        .row_i      (row),
        .row_rdata_i(row_rdata),
        .rdata_o    (rdata_o)
    );
  end

  // assertions
  // the ring proof reads this module with read_slang, which takes no implication
  if (Depth < 2 ** AddrW) begin : g_addr_check
    a_addr_range :
    assert property (@(posedge clk_i) !req_i || addr_i < AddrW'(Depth))
    else $error("address beyond depth");
  end

endmodule
