module ff_dmrs_sss (
    input  logic       clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertions sample the reset, no flop takes it as data
    input  logic       rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic       load_i,
    input  logic [9:0] nid_i,
    input  logic       step_i,
    output logic [7:0] negate_o
);

  import ff_sss_seq_pkg::*;

  localparam int unsigned Positions = 8;
  localparam int unsigned GroupSize = 112;
  localparam int unsigned Nid1Mult = 683;
  localparam int unsigned Nid1Shift = 11;

  typedef logic [Period*LfsrW-1:0] table_t;

  // state at every position of the period, so a start is a constant select
  function automatic table_t state_table(bit second);
    table_t t;
    for (int unsigned p = 0; p < Period; p++) begin
      t[p*LfsrW+:LfsrW] = second ? x1_at(p) : x0_at(p);
    end
    return t;
  endfunction

  localparam table_t X0Table = state_table(1'b0);
  localparam table_t X1Table = state_table(1'b1);

  // cyclic shifts m0 and m1 of the cell
  logic [19:0] nid1_product;
  logic [8:0] nid1;
  logic [1:0] nid2;
  group_t nid1_split;
  logic [1:0] group;
  logic [5:0] m0;
  logic [6:0] m1;
  lfsr_t x0_start;
  lfsr_t x1_start;
  logic unused;

  assign nid1_product = 20'(nid_i) * 20'(Nid1Mult);
  assign nid1 = nid1_product[Nid1Shift+8:Nid1Shift];
  assign nid2 = 2'(nid_i - 10'({nid1, 1'b0}) - 10'(nid1));
  assign unused = ^nid1_product[Nid1Shift-1:0];

  assign nid1_split = group_of(nid1, GroupSize);
  assign group = nid1_split.group;
  assign m1 = 7'(nid1_split.place);

  assign m0 = 6'({group, 4'd0} - 6'(group)) + 6'({nid2, 2'd0} + 4'(nid2));
  assign x0_start = X0Table[m0*LfsrW+:LfsrW];
  assign x1_start = X1Table[m1*LfsrW+:LfsrW];

  // eight positions per step
  lfsr_t x0_q;
  lfsr_t x1_q;
  lfsr_t x0_next;
  lfsr_t x1_next;
  logic [Positions-1:0] x0_window;
  logic [Positions-1:0] x1_window;

  always_comb begin
    x0_next = x0_q;
    x1_next = x1_q;
    for (int unsigned i = 0; i < Positions; i++) begin
      x0_next = step_x0(x0_next);
      x1_next = step_x1(x1_next);
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      x0_q <= x0_start;
      x1_q <= x1_start;
    end else if (step_i) begin
      x0_q <= x0_next;
      x1_q <= x1_next;
    end
  end

  assign x0_window = {x0_q[4] ^ x0_q[0], x0_q};
  assign x1_window = {x1_q[1] ^ x1_q[0], x1_q};
  assign negate_o  = x0_window ^ x1_window;

  // assertions
  a_load_or_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(load_i && step_i))
  else $error("SSS generator loaded and stepped together");

endmodule
