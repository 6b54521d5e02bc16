module ff_sss_lanes #(
    parameter  int unsigned NumAnt = 2,
    parameter  int unsigned Lanes  = 16,
    localparam int unsigned LagW   = 8,
    localparam int unsigned YW     = 13,
    localparam int unsigned AccW   = 23
) (
    input  logic                                             clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertions sample the reset, no flop takes it as data
    input  logic                                             rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                                             flush_i,
    input  logic                                             beat_i,
    input  logic                                             first_i,
    input  logic                                             last_i,
    input  logic signed [             LagW-1:0]              base_i,
    input  logic        [                  1:0]              negate_i,
    input  logic signed [           NumAnt-1:0][1:0][YW-1:0] y_re_i,
    input  logic signed [           NumAnt-1:0][1:0][YW-1:0] y_im_i,
    output logic                                             last_o,
    output logic        [Lanes*NumAnt*AccW-1:0]              acc_re_o,
    output logic        [Lanes*NumAnt*AccW-1:0]              acc_im_o
);

  localparam int unsigned SumW = YW + 1;
  localparam int unsigned VW = 16;
  localparam int unsigned PairSumW = VW + 1;
  localparam int unsigned Octants = 8;
  localparam int unsigned OctW = 3;
  localparam int unsigned PhaseW = 8;
  localparam int unsigned OctRound = 16;
  localparam int unsigned Depth = 5;
  localparam int unsigned LaneStage = 2;

  typedef logic signed [SumW-1:0] sum_t;
  typedef logic signed [VW-1:0] v_t;
  typedef logic signed [PairSumW-1:0] pair_t;
  typedef logic [PhaseW-1:0] phase_t;
  typedef logic [OctW-1:0] oct_t;

  // beat tags along the shared stages
  logic [Depth-1:0] valid_q;
  logic [Depth-1:0] first_q;
  logic [Depth-1:0] last_q;
  logic signed [LagW-1:0] base_q[LaneStage+1];
  logic [1:0] negate_q[LaneStage+1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (flush_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Depth-2:0], beat_i};
    end
  end

  always_ff @(posedge clk_i) begin
    first_q[0]  <= first_i;
    last_q[0]   <= last_i;
    base_q[0]   <= base_i;
    negate_q[0] <= negate_i;
    for (int s = 1; s < Depth; s++) begin
      first_q[s] <= first_q[s-1];
      last_q[s]  <= last_q[s-1];
    end
    for (int s = 1; s <= LaneStage; s++) begin
      base_q[s]   <= base_q[s-1];
      negate_q[s] <= negate_q[s-1];
    end
  end

  // products with the eight twiddles, formed once per subcarrier
  v_t twiddled_q[NumAnt][2][Octants];

  for (genvar a = 0; a < NumAnt; a++) begin : g_product_ant
    for (genvar s = 0; s < 2; s++) begin : g_product_sub
      logic signed [YW-1:0] y_re_q;
      logic signed [YW-1:0] y_im_q;
      logic signed [YW-1:0] y2_re_q;
      logic signed [YW-1:0] y2_im_q;
      sum_t diff_q;
      sum_t sum_q;
      v_t seven_re_q;
      v_t seven_im_q;
      v_t five_diff_q;
      v_t five_sum_q;

      always_ff @(posedge clk_i) begin
        y_re_q              <= y_re_i[a][s];
        y_im_q              <= y_im_i[a][s];

        y2_re_q             <= y_re_q;
        y2_im_q             <= y_im_q;
        diff_q              <= sum_t'(y_re_q) - sum_t'(y_im_q);
        sum_q               <= sum_t'(y_re_q) + sum_t'(y_im_q);

        seven_re_q          <= (v_t'(y2_re_q) <<< 3) - v_t'(y2_re_q);
        seven_im_q          <= (v_t'(y2_im_q) <<< 3) - v_t'(y2_im_q);
        five_diff_q         <= (v_t'(diff_q) <<< 2) + v_t'(diff_q);
        five_sum_q          <= (v_t'(sum_q) <<< 2) + v_t'(sum_q);

        twiddled_q[a][s][0] <= seven_re_q;
        twiddled_q[a][s][1] <= five_diff_q;
        twiddled_q[a][s][2] <= -seven_im_q;
        twiddled_q[a][s][3] <= -five_sum_q;
        twiddled_q[a][s][4] <= -seven_re_q;
        twiddled_q[a][s][5] <= -five_diff_q;
        twiddled_q[a][s][6] <= seven_im_q;
        twiddled_q[a][s][7] <= five_sum_q;
      end
    end
  end

  // lanes, lag base + lane
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    logic signed [LagW-1:0] tau;
    phase_t phase_q;
    phase_t phase0;
    phase_t phase1;
    oct_t octant0;
    oct_t octant1;
    oct_t oct_q[2];
    pair_t pair_re_q[NumAnt];
    pair_t pair_im_q[NumAnt];
    logic signed [AccW-1:0] acc_re_q[NumAnt];
    logic signed [AccW-1:0] acc_im_q[NumAnt];

    assign tau    = base_q[LaneStage] + LagW'(lane);
    assign phase0 = first_q[LaneStage] ? '0 : phase_q;
    assign phase1 = phase0 + phase_t'(tau);
    assign octant0 = oct_t'((phase0 + phase_t'(OctRound)) >> (PhaseW - OctW));
    assign octant1 = oct_t'((phase1 + phase_t'(OctRound)) >> (PhaseW - OctW));

    // d(n) = -1 turns the product by half a turn, four octants
    always_ff @(posedge clk_i) begin
      if (valid_q[LaneStage]) begin
        phase_q  <= phase0 + phase_t'({tau, 1'b0});
        oct_q[0] <= octant0 ^ {negate_q[LaneStage][0], 2'b00};
        oct_q[1] <= octant1 ^ {negate_q[LaneStage][1], 2'b00};
      end
    end

    for (genvar a = 0; a < NumAnt; a++) begin : g_ant
      always_ff @(posedge clk_i) begin
        if (valid_q[3]) begin
          pair_re_q[a] <= pair_t'(twiddled_q[a][0][oct_q[0]]) + pair_t'(twiddled_q[a][1][oct_q[1]]);
          pair_im_q[a] <= pair_t'(twiddled_q[a][0][oct_q[0]-oct_t'(2)])
              + pair_t'(twiddled_q[a][1][oct_q[1]-oct_t'(2)]);
        end
        if (valid_q[4]) begin
          acc_re_q[a] <= (first_q[4] ? '0 : acc_re_q[a]) + AccW'(pair_re_q[a]);
          acc_im_q[a] <= (first_q[4] ? '0 : acc_im_q[a]) + AccW'(pair_im_q[a]);
        end
      end

      assign acc_re_o[(lane*NumAnt+a)*AccW+:AccW] = acc_re_q[a];
      assign acc_im_o[(lane*NumAnt+a)*AccW+:AccW] = acc_im_q[a];
    end
  end

  // the accumulators hold the pass one cycle after its last pair reaches them
  logic last_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_done_q <= 1'b0;
    end else if (flush_i) begin
      last_done_q <= 1'b0;
    end else begin
      last_done_q <= valid_q[4] && last_q[4];
    end
  end

  assign last_o = last_done_q;

  // assertions
  a_pass_longer_than_one_pair :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(valid_q[4] && last_q[4] && last_done_q))
  else $error("two pass ends in a row");

endmodule
