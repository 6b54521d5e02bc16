module ff_sss_span #(
    parameter  int unsigned NumAnt = 2,
    parameter  int unsigned Lanes  = 16,
    localparam int unsigned LagW   = 8,
    localparam int unsigned AccW   = 23,
    localparam int unsigned AllW   = Lanes * NumAnt * AccW
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   flush_i,
    input  logic                   start_i,
    input  logic        [     7:0] fraction_i,
    input  logic                   pass_end_i,
    input  logic signed [LagW-1:0] pass_base_i,
    input  logic                   pass_refine_i,
    input  logic                   pass_final_i,
    input  logic        [AllW-1:0] acc_re_i,
    input  logic        [AllW-1:0] acc_im_i,
    input  logic        [    31:0] energy_i,
    output logic                   busy_o,
    output logic                   refine_o,
    output logic signed [LagW-1:0] refine_base_o,
    output logic                   done_o,
    output logic signed [LagW-1:0] lag_o
);

  localparam int unsigned LaneW = $clog2(Lanes);
  localparam int unsigned KW = 16;
  localparam int unsigned KShift = 7;
  localparam int unsigned SquareW = 29;
  localparam int unsigned AntPowerW = 30;
  localparam int unsigned PowerW = 32;
  localparam int unsigned PairPowerW = 33;
  localparam int unsigned SpanW = 34;
  localparam int unsigned EnergyW = 32;
  localparam int unsigned FloorW = EnergyW + 2;
  localparam int unsigned FloorShift = 7;
  localparam int unsigned ProductW = 40;
  localparam int unsigned FractionShift = 8;
  localparam int unsigned StagePower = 3;
  localparam int unsigned StagePair = 4;
  localparam int unsigned StageSpan = 5;
  localparam int unsigned StageEnd = 6;
  localparam int unsigned Stages = StageEnd + 1;
  localparam int signed PeakFirst = -64;
  localparam int signed PeakLast = 64;
  localparam int signed SpanLead = 3;
  localparam int signed CpLags = 18;

  typedef logic signed [LagW-1:0] lag_t;
  typedef logic signed [AccW-1:0] acc_t;
  typedef logic signed [KW-1:0] k_t;

  logic [7:0] fraction_q;
  logic [1:0] step_q;
  logic threshold_run_q;
  logic refine_q;
  logic profile_end;
  logic refine_end;
  lag_t low_lag_q;

  // one lane per cycle after a pass
  logic eval_q;
  logic [LaneW-1:0] eval_lane_q;
  lag_t eval_base_q;
  logic eval_refine_q;
  logic eval_final_q;

  assign busy_o = eval_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eval_q        <= 1'b0;
      eval_lane_q   <= '0;
      eval_base_q   <= '0;
      eval_refine_q <= 1'b0;
      eval_final_q  <= 1'b0;
    end else if (start_i || flush_i) begin
      eval_q        <= 1'b0;
      eval_lane_q   <= '0;
      eval_base_q   <= '0;
      eval_refine_q <= 1'b0;
      eval_final_q  <= 1'b0;
    end else if (pass_end_i) begin
      eval_q        <= 1'b1;
      eval_lane_q   <= '0;
      eval_base_q   <= pass_base_i;
      eval_refine_q <= pass_refine_i;
      eval_final_q  <= pass_final_i;
    end else if (eval_q) begin
      eval_lane_q <= eval_lane_q + LaneW'(1);
      eval_q      <= eval_lane_q != LaneW'(Lanes - 1);
    end
  end

  // tags of the serial stages
  logic [Stages-1:0] tag_valid_q;
  logic [Stages-1:0] tag_refine_q;
  logic [Stages-1:0] tag_final_q;
  lag_t tag_lag_q[Stages];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_valid_q <= '0;
    end else if (start_i || flush_i) begin
      tag_valid_q <= '0;
    end else begin
      tag_valid_q <= {tag_valid_q[Stages-2:0], eval_q};
    end
  end

  always_ff @(posedge clk_i) begin
    tag_refine_q[0] <= eval_refine_q;
    tag_final_q[0]  <= eval_final_q && eval_lane_q == LaneW'(Lanes - 1);
    tag_lag_q[0]    <= eval_base_q + lag_t'(eval_lane_q);
    for (int s = 1; s < Stages; s++) begin
      tag_refine_q[s] <= tag_refine_q[s-1];
      tag_final_q[s]  <= tag_final_q[s-1];
      tag_lag_q[s]    <= tag_lag_q[s-1];
    end
  end

  // lag power
  k_t k_re_q[NumAnt];
  k_t k_im_q[NumAnt];
  logic [SquareW-1:0] square_re_q[NumAnt];
  logic [SquareW-1:0] square_im_q[NumAnt];
  logic [AntPowerW-1:0] ant_power_q[NumAnt];
  logic [PowerW-1:0] power_q;
  logic [PowerW-1:0] power_sum;

  function automatic k_t narrow_k(acc_t value);
    acc_t rounded;
    rounded = value + acc_t'(1 << (KShift - 1));
    return k_t'(rounded >>> KShift);
  endfunction

  always_comb begin
    power_sum = '0;
    for (int a = 0; a < NumAnt; a++) begin
      power_sum = power_sum + PowerW'(ant_power_q[a]);
    end
  end

  for (genvar a = 0; a < NumAnt; a++) begin : g_power
    always_ff @(posedge clk_i) begin
      k_re_q[a]      <= narrow_k(acc_re_i[(int'(eval_lane_q)*NumAnt+a)*AccW+:AccW]);
      k_im_q[a]      <= narrow_k(acc_im_i[(int'(eval_lane_q)*NumAnt+a)*AccW+:AccW]);
      square_re_q[a] <= SquareW'(k_re_q[a] * k_re_q[a]);
      square_im_q[a] <= SquareW'(k_im_q[a] * k_im_q[a]);
      ant_power_q[a] <= AntPowerW'(square_re_q[a]) + AntPowerW'(square_im_q[a]);
    end
  end

  always_ff @(posedge clk_i) begin
    power_q <= power_sum;
  end

  // peak, spans and the first path
  logic [PowerW-1:0] peak_q;
  lag_t peak_lag_q;
  logic peak_valid_q;
  logic [PowerW-1:0] last_power_q;
  logic [PairPowerW-1:0] pair_power_q;
  logic [PairPowerW-1:0] pair_history_q[2];
  logic [SpanW-1:0] span_q;
  logic [ProductW-1:0] product_q;
  logic [PowerW-1:0] floor_q;
  logic [PowerW-1:0] level_q;
  logic [PowerW-1:0] threshold_q;
  logic found_q;
  lag_t found_lag_q;
  logic in_peak_range;
  logic in_path_range;

  assign in_peak_range = tag_lag_q[StagePower] >= lag_t'(PeakFirst) && tag_lag_q[StagePower] <= lag_t'(PeakLast);
  assign in_path_range = tag_lag_q[StageSpan] >= low_lag_q && tag_lag_q[StageSpan] <= peak_lag_q;
  assign profile_end = tag_valid_q[StagePower] && tag_final_q[StagePower] && !tag_refine_q[StagePower];
  assign refine_end = tag_valid_q[StageEnd] && tag_final_q[StageEnd] && tag_refine_q[StageEnd];

  always_ff @(posedge clk_i) begin
    if (tag_valid_q[StagePower]) begin
      last_power_q <= power_q;
      pair_power_q <= PairPowerW'(power_q) + PairPowerW'(last_power_q);
    end
    if (tag_valid_q[StagePair]) begin
      pair_history_q[0] <= pair_power_q;
      pair_history_q[1] <= pair_history_q[0];
      span_q            <= SpanW'(pair_power_q) + SpanW'(pair_history_q[1]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fraction_q      <= '0;
      step_q          <= '0;
      threshold_run_q <= 1'b0;
      refine_q        <= 1'b0;
      peak_q          <= '0;
      peak_lag_q      <= '0;
      peak_valid_q    <= 1'b0;
      product_q       <= '0;
      floor_q         <= '0;
      level_q         <= '0;
      threshold_q     <= '0;
      low_lag_q       <= '0;
      found_q         <= 1'b0;
      found_lag_q     <= '0;
    end else if (start_i || flush_i) begin
      fraction_q      <= start_i ? fraction_i : fraction_q;
      step_q          <= '0;
      threshold_run_q <= 1'b0;
      refine_q        <= 1'b0;
      peak_valid_q    <= 1'b0;
      found_q         <= 1'b0;
    end else begin
      refine_q <= 1'b0;

      // peak over the profile, ties to the earlier lag
      if (tag_valid_q[StagePower] && !tag_refine_q[StagePower] && in_peak_range
          && (!peak_valid_q || power_q > peak_q)) begin
        peak_q       <= power_q;
        peak_lag_q   <= tag_lag_q[StagePower];
        peak_valid_q <= 1'b1;
      end
      if (profile_end) begin
        threshold_run_q <= 1'b1;
      end

      // threshold in three steps
      if (threshold_run_q) begin
        step_q <= step_q + 2'd1;
        unique case (step_q)
          2'd0: begin
            product_q <= ProductW'(fraction_q) * ProductW'(peak_q);
            floor_q   <= PowerW'((FloorW'(energy_i) + (FloorW'(energy_i) << 1)) >> FloorShift);
          end
          2'd1: begin
            level_q   <= (PowerW'(product_q >> FractionShift) > floor_q)
                ? PowerW'(product_q >> FractionShift) : floor_q;
            low_lag_q <= (peak_lag_q - lag_t'(CpLags) < lag_t'(PeakFirst))
                ? lag_t'(PeakFirst) : peak_lag_q - lag_t'(CpLags);
          end
          default: begin
            threshold_q     <= (level_q < peak_q) ? level_q : peak_q;
            threshold_run_q <= 1'b0;
            step_q          <= '0;
            refine_q        <= 1'b1;
          end
        endcase
      end

      // first span from the low lag that reaches the threshold
      if (tag_valid_q[StageSpan] && tag_refine_q[StageSpan] && in_path_range && !found_q
          && span_q >= SpanW'(threshold_q)) begin
        found_q     <= 1'b1;
        found_lag_q <= tag_lag_q[StageSpan];
      end
    end
  end

  logic done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
    end else begin
      done_q <= refine_end && !flush_i && !start_i;
    end
  end

  assign refine_o      = refine_q;
  assign refine_base_o = low_lag_q - lag_t'(SpanLead);
  assign done_o        = done_q;
  assign lag_o         = found_lag_q;

  // assertions
  a_pass_while_reading :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(pass_end_i && eval_q))
  else $error("pass ended while the lanes of the previous one are read");

  a_first_path_found :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !refine_end || found_q)
  else $error("no span reached the threshold up to the peak");

  a_low_before_peak :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(tag_valid_q[StageSpan] && tag_refine_q[StageSpan])
      || (low_lag_q <= peak_lag_q && peak_lag_q - low_lag_q <= lag_t'(CpLags)))
  else $error("first-path range outside the cyclic prefix ahead of the peak");

endmodule
