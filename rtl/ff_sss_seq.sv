module ff_sss_seq #(
    parameter int unsigned Lanes = 16
) (
    input  logic                  clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertions sample the reset, no flop takes it as data
    input  logic                  rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                  load_i,
    input  logic [      1:0]      nid2_i,
    input  logic [      4:0]      pass_i,
    input  logic                  step_i,
    output logic [Lanes-1:0][1:0] negate_o
);

  import ff_sss_seq_pkg::*;

  localparam int unsigned WindowW = Lanes + 1;
  localparam int unsigned PassesPerGroup = 7;
  localparam int unsigned LaneShiftPerPass = 16;
  localparam int unsigned GroupShift = 15;
  localparam int unsigned Nid2Shift = 5;

  lfsr_t x0_q;
  lfsr_t x1_q;
  lfsr_t x0_start;
  lfsr_t x1_start;
  group_t pass_split;
  logic [1:0] group;
  logic [2:0] pass_in_group;
  logic [WindowW-1:0] window;

  // pass start positions
  assign pass_split = group_of(9'(pass_i), PassesPerGroup);
  assign group = pass_split.group;
  assign pass_in_group = 3'(pass_split.place);

  always_comb begin
    x0_start = x0_at(0);
    for (int unsigned n2 = 0; n2 < 3; n2++) begin
      for (int unsigned g = 0; g < 3; g++) begin
        if (nid2_i == 2'(n2) && group == 2'(g)) begin
          x0_start = x0_at(Nid2Shift * n2 + GroupShift * g);
        end
      end
    end
  end

  always_comb begin
    x1_start = x1_at(0);
    for (int unsigned p = 0; p < PassesPerGroup; p++) begin
      if (pass_in_group == 3'(p)) begin
        x1_start = x1_at(LaneShiftPerPass * p);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      x0_q <= x0_start;
      x1_q <= x1_start;
    end else if (step_i) begin
      x0_q <= step_x0(step_x0(x0_q));
      x1_q <= step_x1(step_x1(x1_q));
    end
  end

  // x1 window for lanes 0 to Lanes, two positions per cycle
  always_comb begin
    window = '0;
    window[LfsrW-1:0] = x1_q;
    for (int unsigned b = LfsrW; b < WindowW; b++) begin
      window[b] = window[b-LfsrW+1] ^ window[b-LfsrW];
    end
  end

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    assign negate_o[lane][0] = x0_q[0] ^ window[lane];
    assign negate_o[lane][1] = x0_q[1] ^ window[lane+1];
  end

  // assertions
  a_pass_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !load_i || pass_i < 5'(3 * PassesPerGroup))
  else $error("SSS pass out of range");

  a_load_or_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(load_i && step_i))
  else $error("SSS sequence loaded and stepped together");

endmodule
