module tb_ram_1r1w_check #(
    parameter int unsigned Depth  = 64,
    parameter int unsigned Width  = 32,
    parameter int unsigned Cycles = 2000
) (
    input  logic clk_i,
    output logic done_o,
    output int   errors_o
);

  localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned PoolSize = 24;

  logic                    we;
  logic        [AddrW-1:0] waddr;
  logic        [Width-1:0] wdata;
  logic                    re;
  logic        [AddrW-1:0] raddr;
  logic        [Width-1:0] rdata;

  logic        [Width-1:0] ref_mem        [   Depth];
  bit                      ref_known      [   Depth];
  logic        [Width-1:0] expected;
  bit                      expected_known;
  int unsigned             pool           [PoolSize];
  int                      collisions;

  ff_ram_1r1w #(
      .Depth(Depth),
      .Width(Width)
  ) u_dut (
      .clk_i  (clk_i),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata)
  );

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] value;
    logic [31:0] chunk;
    for (int k = 0; k < Width; k += 32) begin
      chunk = $urandom;
      for (int b = 0; b < 32 && k + b < Width; b++) begin
        value[k+b] = chunk[b];
      end
    end
    return value;
  endfunction

  initial begin
    pool[0] = 0;
    pool[1] = Depth - 1;
    for (int k = 2; k < PoolSize; k++) begin
      pool[k] = $urandom_range(Depth - 1, 0);
    end
    for (int k = 0; k < Depth; k++) begin
      ref_known[k] = 1'b0;
    end
    expected_known = 1'b0;
    collisions = 0;
    errors_o = 0;
    done_o = 1'b0;
    we = 1'b0;
    re = 1'b0;
    waddr = '0;
    raddr = '0;
    wdata = '0;

    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk_i);

      if (expected_known && rdata !== expected) begin
        errors_o++;
        if (errors_o <= 5) begin
          $display("ram_1r1w %0dx%0d: cycle %0d read %h, expected %h", Depth, Width, cycle, rdata,
                   expected);
        end
      end

      we    = $urandom_range(99, 0) < 60;
      re    = $urandom_range(99, 0) < 60;
      waddr = AddrW'(pool[$urandom_range(PoolSize-1, 0)]);
      raddr = ($urandom_range(3, 0) == 0) ? waddr : AddrW'(pool[$urandom_range(PoolSize-1, 0)]);
      wdata = random_word();

      // a read of the word written in the same cycle returns the old word
      if (re) begin
        expected       = ref_mem[raddr];
        expected_known = ref_known[raddr];
        if (we && raddr == waddr && ref_known[raddr]) begin
          collisions++;
        end
      end
      if (we) begin
        ref_mem[waddr]   = wdata;
        ref_known[waddr] = 1'b1;
      end
    end

    @(negedge clk_i);
    we = 1'b0;
    re = 1'b0;
    if (collisions < 10) begin
      errors_o++;
      $display("ram_1r1w %0dx%0d: only %0d same-address collisions", Depth, Width, collisions);
    end
    done_o = 1'b1;
  end

endmodule
