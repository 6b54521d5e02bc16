module ff_ram_1r1w #(
    parameter  int unsigned Depth = 64,
    parameter  int unsigned Width = 32,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [Width-1:0] wdata_i,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [Width-1:0] rdata_o
);

  import ff_ram_pkg::*;

  localparam bit UseMacro = use_macro(KindRegfile, Depth, Width);
  localparam int unsigned Macro = pick_macro(KindRegfile, Depth, Width);
  localparam int unsigned MacroDepth = macro_depth(Macro);
  localparam int unsigned MacroWidth = macro_width(Macro);
  localparam int unsigned MacroAddrW = $clog2(MacroDepth);
  localparam int unsigned Rows = macro_rows(Macro, Depth);
  localparam int unsigned Cols = macro_cols(Macro, Width);
  localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned PadWidth = Cols * MacroWidth;

  if (!UseMacro) begin : g_flops
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_q <= mem_q[raddr_i];
      end
    end

    assign rdata_o = rdata_q;

  end else begin : g_macros
    localparam int unsigned WideAddrW = MacroAddrW + RowW;

    logic [ WideAddrW-1:0]               waddr_wide;
    logic [ WideAddrW-1:0]               raddr_wide;
    logic [MacroAddrW-1:0]               macro_waddr;
    logic [MacroAddrW-1:0]               macro_raddr;
    logic [      RowW-1:0]               wrow;
    logic [      RowW-1:0]               rrow;
    logic [  PadWidth-1:0]               wdata_pad;
    logic [      Rows-1:0][PadWidth-1:0] row_rdata;

    assign waddr_wide  = WideAddrW'(waddr_i);
    assign raddr_wide  = WideAddrW'(raddr_i);
    assign macro_waddr = waddr_wide[MacroAddrW-1:0];
    assign macro_raddr = raddr_wide[MacroAddrW-1:0];
    assign wrow        = waddr_wide[MacroAddrW+:RowW];
    assign rrow        = raddr_wide[MacroAddrW+:RowW];
    assign wdata_pad   = PadWidth'(wdata_i);

    // tiles, no write mask in use
    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic wen;
      logic ren;

      assign wen = we_i && (wrow == RowW'(r));
      assign ren = re_i && (rrow == RowW'(r));

      for (genvar c = 0; c < Cols; c++) begin : g_col
        logic [MacroWidth-1:0] wd;
        logic [MacroWidth-1:0] rd;

        assign wd = wdata_pad[c*MacroWidth+:MacroWidth];
        assign row_rdata[r][c*MacroWidth+:MacroWidth] = rd;

        if (Macro == Regfile128x64) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .wclk     (clk_i),
              .wen_in   (wen),
              .waddr_in (macro_waddr),
              .wdata_in (wd),
              .wmask_in ('1),
              .rclk     (clk_i),
              .ren_in   (ren),
              .raddr_in (macro_raddr),
              .rdata_out(rd)
          );
        end else if (Macro == Regfile64x64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .wclk     (clk_i),
              .wen_in   (wen),
              .waddr_in (macro_waddr),
              .wdata_in (wd),
              .wmask_in ('1),
              .rclk     (clk_i),
              .ren_in   (ren),
              .raddr_in (macro_raddr),
              .rdata_out(rd)
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_macro (
              .wclk     (clk_i),
              .wen_in   (wen),
              .waddr_in (macro_waddr),
              .wdata_in (wd),
              .wmask_in ('1),
              .rclk     (clk_i),
              .ren_in   (ren),
              .raddr_in (macro_raddr),
              .rdata_out(rd)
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
        .read_i     (re_i),
        .row_i      (rrow),
        .row_rdata_i(row_rdata),
        .rdata_o    (rdata_o)
    );
  end

  // assertions
`ifndef __ICARUS__
  if (Depth < 2 ** AddrW) begin : g_addr_check
    a_waddr_range :
    assert property (@(posedge clk_i) we_i |-> waddr_i < AddrW'(Depth))
    else $error("write address beyond depth");

    a_raddr_range :
    assert property (@(posedge clk_i) re_i |-> raddr_i < AddrW'(Depth))
    else $error("read address beyond depth");
  end
`endif

endmodule
