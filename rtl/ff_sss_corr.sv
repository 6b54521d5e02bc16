module ff_sss_corr (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              flush_i,
    input  logic              start_i,
    input  logic [ 1:0]       nid2_i,
    input  logic              exclude_valid_i,
    input  logic [ 8:0]       exclude_nid1_i,
    input  logic              known_valid_i,
    input  logic [ 9:0]       known_nid_i,
    input  logic              in_valid_i,
    input  logic [ 1:0][15:0] in_re_i,
    input  logic [ 1:0][15:0] in_im_i,
    input  logic              post_flush_i,
    input  logic              post_start_i,
    output logic              post_valid_o,
    output logic [ 1:0][15:0] post_re_o,
    output logic [ 1:0][15:0] post_im_o,
    output logic              done_o,
    output logic [32:0]       best_power_o,
    output logic [ 8:0]       best_nid1_o,
    output logic [32:0]       second_power_o,
    output logic [ 8:0]       second_nid1_o,
    output logic [32:0]       known_power_o
);

  localparam int unsigned Lanes = 16;
  localparam int unsigned Passes = 21;
  localparam int unsigned Pairs = 64;
  localparam int unsigned PairW = 6;
  localparam int unsigned PassW = 5;
  localparam int unsigned LaneW = 4;
  localparam int unsigned QW = 16;
  localparam int unsigned AccW = 22;
  localparam int unsigned NarrowW = 17;
  localparam int unsigned SquareW = 32;
  localparam int unsigned PowerW = 33;
  localparam int unsigned Nid1W = 9;
  localparam int unsigned NidW = 10;
  localparam int unsigned NarrowShift = 5;

  typedef logic signed [QW-1:0] q_t;
  typedef logic signed [AccW-1:0] acc_t;
  typedef logic [PowerW-1:0] power_t;
  typedef logic [Nid1W-1:0] nid1_t;

  // stored products, one subcarrier pair per entry
  logic [1:0][QW-1:0] store_re_q[Pairs];
  logic [1:0][QW-1:0] store_im_q[Pairs];
  logic [PairW-1:0] in_count_q;

  // correlator input stage
  logic ci_valid_q;
  logic [PairW-1:0] ci_pair_q;
  logic [PassW-1:0] ci_pass_q;
  logic [1:0][QW-1:0] ci_re_q;
  logic [1:0][QW-1:0] ci_im_q;

  // replay of the stored products
  logic replay_q;
  logic [PairW-1:0] replay_pair_q;
  logic [PassW-1:0] replay_pass_q;

  logic seq_load;
  logic seq_step;
  logic [PassW-1:0] seq_pass;
  logic [Lanes-1:0][1:0] negate;
  logic pass_end;

  acc_t acc_re_q[Lanes];
  acc_t acc_im_q[Lanes];
  acc_t hold_re_q[Lanes];
  acc_t hold_im_q[Lanes];
  logic [PassW-1:0] hold_pass_q;

  // serial ranking stages
  logic eval_q;
  logic [LaneW-1:0] eval_lane_q;
  logic [PassW-1:0] eval_pass_q;
  logic narrow_valid_q;
  logic signed [NarrowW-1:0] narrow_re_q;
  logic signed [NarrowW-1:0] narrow_im_q;
  nid1_t narrow_nid1_q;
  logic square_valid_q;
  logic [SquareW-1:0] square_re_q;
  logic [SquareW-1:0] square_im_q;
  nid1_t square_nid1_q;
  logic power_valid_q;
  power_t power_q;
  nid1_t power_nid1_q;
  logic power_last_q;
  logic narrow_last_q;
  logic square_last_q;

  logic best_valid_q;
  logic second_valid_q;
  power_t best_power_q;
  power_t second_power_q;
  power_t known_power_q;
  nid1_t best_nid1_q;
  nid1_t second_nid1_q;
  logic done_q;

  logic [NidW-1:0] power_nid;
  logic excluded;
  logic known_hit;
  acc_t eval_re;
  acc_t eval_im;
  acc_t round_re;
  acc_t round_im;
  logic unused_round;

  // the stored products once more for the second metric
  logic post_q;
  logic [PairW-1:0] post_pair_q;
  logic post_valid_q;
  logic [1:0][QW-1:0] post_re_q;
  logic [1:0][QW-1:0] post_im_q;

  assign pass_end = ci_valid_q && ci_pair_q == PairW'(Pairs - 1);

  // pass 0 comes from the product sweep and fills the store
  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      store_re_q[in_count_q] <= in_re_i;
      store_im_q[in_count_q] <= in_im_i;
    end
    if (in_valid_i) begin
      ci_re_q   <= in_re_i;
      ci_im_q   <= in_im_i;
      ci_pair_q <= in_count_q;
      ci_pass_q <= '0;
    end else begin
      ci_re_q   <= store_re_q[replay_pair_q];
      ci_im_q   <= store_im_q[replay_pair_q];
      ci_pair_q <= replay_pair_q;
      ci_pass_q <= replay_pass_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_count_q    <= '0;
      ci_valid_q    <= 1'b0;
      replay_q      <= 1'b0;
      replay_pair_q <= '0;
      replay_pass_q <= '0;
    end else if (flush_i || start_i) begin
      in_count_q    <= '0;
      ci_valid_q    <= 1'b0;
      replay_q      <= 1'b0;
      replay_pair_q <= '0;
      replay_pass_q <= '0;
    end else begin
      ci_valid_q <= in_valid_i || replay_q;
      if (in_valid_i) begin
        in_count_q <= in_count_q + PairW'(1);
        if (in_count_q == PairW'(Pairs - 1)) begin
          replay_q      <= 1'b1;
          replay_pair_q <= '0;
          replay_pass_q <= PassW'(1);
        end
      end else if (replay_q) begin
        replay_pair_q <= replay_pair_q + PairW'(1);
        if (replay_pair_q == PairW'(Pairs - 1)) begin
          replay_pass_q <= replay_pass_q + PassW'(1);
          replay_q      <= replay_pass_q != PassW'(Passes - 1);
        end
      end
    end
  end

  // the next candidate's first sweep leaves the store untouched, so neither its start nor its
  // kill stops this replay
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      post_q       <= 1'b0;
      post_pair_q  <= '0;
      post_valid_q <= 1'b0;
    end else if (post_flush_i) begin
      post_q       <= 1'b0;
      post_pair_q  <= '0;
      post_valid_q <= 1'b0;
    end else begin
      post_valid_q <= post_q;
      if (post_start_i) begin
        post_q      <= 1'b1;
        post_pair_q <= '0;
      end else if (post_q) begin
        post_pair_q <= post_pair_q + PairW'(1);
        post_q      <= post_pair_q != PairW'(Pairs - 1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    post_re_q <= store_re_q[post_pair_q];
    post_im_q <= store_im_q[post_pair_q];
  end

  assign post_valid_o = post_valid_q;
  assign post_re_o    = post_re_q;
  assign post_im_o    = post_im_q;

  // sequences follow the correlator input stage
  assign seq_load = start_i || (pass_end && ci_pass_q != PassW'(Passes - 1));
  assign seq_step = ci_valid_q && !pass_end && !start_i;
  assign seq_pass = start_i ? '0 : ci_pass_q + PassW'(1);

  ff_sss_seq #(
      .Lanes(Lanes)
  ) u_seq (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .load_i  (seq_load),
      .nid2_i  (nid2_i),
      .pass_i  (seq_pass),
      .step_i  (seq_step),
      .negate_o(negate)
  );

  // lanes
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    acc_t term_re [2];
    acc_t term_im [2];
    acc_t base_re;
    acc_t base_im;
    acc_t sum_re;
    acc_t sum_im;

    for (genvar s = 0; s < 2; s++) begin : g_sub
      q_t value_re;
      q_t value_im;

      assign value_re   = q_t'(ci_re_q[s]);
      assign value_im   = q_t'(ci_im_q[s]);
      assign term_re[s] = negate[lane][s] ? -AccW'(value_re) : AccW'(value_re);
      assign term_im[s] = negate[lane][s] ? -AccW'(value_im) : AccW'(value_im);
    end

    assign base_re = (ci_pair_q == '0) ? '0 : acc_re_q[lane];
    assign base_im = (ci_pair_q == '0) ? '0 : acc_im_q[lane];
    assign sum_re  = base_re + term_re[0] + term_re[1];
    assign sum_im  = base_im + term_im[0] + term_im[1];

    always_ff @(posedge clk_i) begin
      if (ci_valid_q) begin
        acc_re_q[lane] <= sum_re;
        acc_im_q[lane] <= sum_im;
      end
      if (pass_end) begin
        hold_re_q[lane] <= sum_re;
        hold_im_q[lane] <= sum_im;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pass_end) begin
      hold_pass_q <= ci_pass_q;
    end
  end

  // ranking, one lane per cycle during the next pass
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eval_q      <= 1'b0;
      eval_lane_q <= '0;
      eval_pass_q <= '0;
    end else if (flush_i || start_i) begin
      eval_q      <= 1'b0;
      eval_lane_q <= '0;
      eval_pass_q <= '0;
    end else if (pass_end) begin
      eval_q      <= 1'b1;
      eval_lane_q <= '0;
      eval_pass_q <= ci_pass_q;
    end else if (eval_q) begin
      eval_lane_q <= eval_lane_q + LaneW'(1);
      eval_q      <= eval_lane_q != LaneW'(Lanes - 1);
    end
  end

  assign eval_re = hold_re_q[eval_lane_q];
  assign eval_im = hold_im_q[eval_lane_q];
  assign round_re = eval_re + AccW'(1 << (NarrowShift - 1));
  assign round_im = eval_im + AccW'(1 << (NarrowShift - 1));
  assign unused_round = ^round_re[NarrowShift-1:0] ^ ^round_im[NarrowShift-1:0] ^ ^hold_pass_q;

  always_ff @(posedge clk_i) begin
    narrow_re_q   <= round_re[AccW-1:NarrowShift];
    narrow_im_q   <= round_im[AccW-1:NarrowShift];
    narrow_nid1_q <= nid1_t'({eval_pass_q, eval_lane_q});
    narrow_last_q <= eval_pass_q == PassW'(Passes - 1) && eval_lane_q == LaneW'(Lanes - 1);
    square_re_q   <= SquareW'(narrow_re_q * narrow_re_q);
    square_im_q   <= SquareW'(narrow_im_q * narrow_im_q);
    square_nid1_q <= narrow_nid1_q;
    square_last_q <= narrow_last_q;
    power_q       <= PowerW'(square_re_q) + PowerW'(square_im_q);
    power_nid1_q  <= square_nid1_q;
    power_last_q  <= square_last_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      narrow_valid_q <= 1'b0;
      square_valid_q <= 1'b0;
      power_valid_q  <= 1'b0;
    end else if (flush_i || start_i) begin
      narrow_valid_q <= 1'b0;
      square_valid_q <= 1'b0;
      power_valid_q  <= 1'b0;
    end else begin
      narrow_valid_q <= eval_q;
      square_valid_q <= narrow_valid_q;
      power_valid_q  <= square_valid_q;
    end
  end

  assign power_nid = {power_nid1_q, 1'b0} + NidW'(power_nid1_q) + NidW'(nid2_i);
  assign excluded  = exclude_valid_i && power_nid1_q == exclude_nid1_i;
  assign known_hit = known_valid_i && power_nid == known_nid_i;

  // best two, ties to the smaller N_ID1
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      best_valid_q   <= 1'b0;
      second_valid_q <= 1'b0;
      best_power_q   <= '0;
      second_power_q <= '0;
      known_power_q  <= '0;
      best_nid1_q    <= '0;
      second_nid1_q  <= '0;
      done_q         <= 1'b0;
    end else if (flush_i || start_i) begin
      best_valid_q   <= 1'b0;
      second_valid_q <= 1'b0;
      best_power_q   <= '0;
      second_power_q <= '0;
      known_power_q  <= '0;
      best_nid1_q    <= '0;
      second_nid1_q  <= '0;
      done_q         <= 1'b0;
    end else begin
      done_q <= power_valid_q && power_last_q;
      if (power_valid_q && known_hit) begin
        known_power_q <= power_q;
      end
      if (power_valid_q && !excluded && !known_hit) begin
        if (!best_valid_q || power_q > best_power_q) begin
          best_valid_q   <= 1'b1;
          best_power_q   <= power_q;
          best_nid1_q    <= power_nid1_q;
          second_valid_q <= best_valid_q;
          second_power_q <= best_power_q;
          second_nid1_q  <= best_nid1_q;
        end else if (!second_valid_q || power_q > second_power_q) begin
          second_valid_q <= 1'b1;
          second_power_q <= power_q;
          second_nid1_q  <= power_nid1_q;
        end
      end
    end
  end

  assign done_o         = done_q;
  assign best_power_o   = best_power_q;
  assign best_nid1_o    = best_nid1_q;
  assign second_power_o = second_power_q;
  assign second_nid1_o  = second_nid1_q;
  assign known_power_o  = known_power_q;

  // assertions
  a_input_only_in_pass0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(in_valid_i && replay_q))
  else $error("product arrived during a replayed pass");

  a_store_not_written_in_replay :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(in_valid_i && (post_q || post_start_i)))
  else $error("products stored while the store is read for the second metric");

  a_ranking_keeps_pace :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(pass_end && eval_q))
  else $error("ranking of the previous pass still running at a pass end");

  a_second_below_best :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !second_valid_q || second_power_q <= best_power_q)
  else $error("second power above the best");

endmodule
