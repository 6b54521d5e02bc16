module tb_ram_1p_check #(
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

  logic                    req;
  logic                    we;
  logic        [AddrW-1:0] addr;
  logic        [Width-1:0] wdata;
  logic        [Width-1:0] rdata;

  logic        [Width-1:0] ref_mem        [   Depth];
  bit                      ref_known      [   Depth];
  logic        [Width-1:0] expected;
  bit                      expected_known;
  int unsigned             pool           [PoolSize];

  ff_ram_1p #(
      .Depth(Depth),
      .Width(Width)
  ) u_dut (
      .clk_i  (clk_i),
      .req_i  (req),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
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

  // a small address pool gives reads of written words, spread over every tile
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
    errors_o = 0;
    done_o = 1'b0;
    req = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;

    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk_i);

      // held or fresh read data
      if (expected_known && rdata !== expected) begin
        errors_o++;
        if (errors_o <= 5) begin
          $display("ram_1p %0dx%0d: cycle %0d read %h, expected %h", Depth, Width, cycle, rdata,
                   expected);
        end
      end

      req   = $urandom_range(99, 0) < 80;
      we    = $urandom_range(1, 0) == 1;
      addr  = AddrW'(pool[$urandom_range(PoolSize-1, 0)]);
      wdata = random_word();

      if (req && we) begin
        ref_mem[addr]   = wdata;
        ref_known[addr] = 1'b1;
      end else if (req) begin
        expected       = ref_mem[addr];
        expected_known = ref_known[addr];
      end
    end

    @(negedge clk_i);
    req = 1'b0;
    done_o = 1'b1;
  end

endmodule
