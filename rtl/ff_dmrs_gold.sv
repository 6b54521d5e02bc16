module ff_dmrs_gold (
    input  logic        clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertions sample the reset, no flop takes it as data
    input  logic        rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic        load_i,
    input  logic [30:0] x1_i,
    input  logic [30:0] x2_i,
    input  logic        step_i,
    output logic [ 3:0] bits_o
);

  localparam int unsigned GoldW = 31;
  localparam int unsigned BitsPerStep = 4;

  typedef logic [GoldW-1:0] state_t;

  // state bit b holds x(n + b)
  function automatic state_t step_x1(state_t s);
    return {s[3] ^ s[0], s[GoldW-1:1]};
  endfunction

  function automatic state_t step_x2(state_t s);
    return {s[3] ^ s[2] ^ s[1] ^ s[0], s[GoldW-1:1]};
  endfunction

  state_t x1_q;
  state_t x2_q;
  state_t x1_next;
  state_t x2_next;

  always_comb begin
    x1_next = x1_q;
    x2_next = x2_q;
    for (int unsigned i = 0; i < BitsPerStep; i++) begin
      x1_next = step_x1(x1_next);
      x2_next = step_x2(x2_next);
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      x1_q <= x1_i;
      x2_q <= x2_i;
    end else if (step_i) begin
      x1_q <= x1_next;
      x2_q <= x2_next;
    end
  end

  assign bits_o = x1_q[BitsPerStep-1:0] ^ x2_q[BitsPerStep-1:0];

  // assertions
  a_load_or_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(load_i && step_i))
  else $error("Gold generator loaded and stepped together");

endmodule
