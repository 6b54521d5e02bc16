module ff_dmrs_smooth #(
    localparam int unsigned ValW   = 16,
    localparam int unsigned SumW   = 20,
    localparam int unsigned Pilots = 60
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  flush_i,
    input  logic [1:0]                            v_i,
    input  logic                                  in_valid_i,
    input  logic [4:0]                            in_pos_i,
    input  logic [1:0][       1:0][1:0][SumW-1:0] in_sum_i,
    output logic [1:0][Pilots-1:0][1:0][ValW-1:0] h_o,
    output logic                                  done_o
);

  localparam int unsigned NumAnt = 2;
  localparam int unsigned WeightW = 17;
  localparam int unsigned ProdW = SumW + WeightW;
  localparam int unsigned AvgShift = 16;
  localparam int unsigned AvgW = 18;
  localparam int unsigned FiltW = 24;
  localparam int unsigned FiltShift = 4;
  localparam int unsigned Window = 6;
  localparam int unsigned BandLow = 57;
  localparam int unsigned BandHigh = 181;
  localparam int unsigned EdgeLow = 6;
  localparam int unsigned EdgeHigh = 24;
  localparam int unsigned LastPos = Pilots / 2 - 1;
  localparam int unsigned WeightBand = 8192;
  localparam int unsigned WeightEdge = 21845;
  localparam int unsigned WeightOther = 32768;

  typedef logic signed [ProdW-1:0] prod_t;
  typedef logic signed [AvgW-1:0] avg_t;
  typedef logic signed [FiltW-1:0] filt_t;
  typedef logic signed [ValW-1:0] val_t;

  // the rounded value fits the narrow type, so the upper bits are sign copies
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic avg_t round_avg(prod_t value);
    prod_t rounded;
    rounded = (value + ProdW'(1 << (AvgShift - 1))) >>> AvgShift;
    return avg_t'(rounded);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic val_t sat16(filt_t value);
    if (value > $signed(FiltW'(32767))) begin
      return val_t'(32767);
    end else if (value < -$signed(FiltW'(32768))) begin
      return val_t'(-32768);
    end
    return val_t'(value);
  endfunction

  // sums and weight of each pilot of the group
  logic signed [SumW-1:0] sum_value[NumAnt][2][2];

  for (genvar a = 0; a < NumAnt; a++) begin : g_sum_ant
    for (genvar c = 0; c < 2; c++) begin : g_sum_pilot
      assign sum_value[a][c][0] = $signed(in_sum_i[a][c][0]);
      assign sum_value[a][c][1] = $signed(in_sum_i[a][c][1]);
    end
  end

  logic [7:0] sub[2];
  logic [WeightW-1:0] weight[2];

  for (genvar c = 0; c < 2; c++) begin : g_weight
    assign sub[c] = {in_pos_i, 3'd0} + 8'(4 * c) + 8'(v_i);

    always_comb begin
      if (sub[c] >= 8'(BandLow) && sub[c] <= 8'(BandHigh)) begin
        weight[c] = WeightW'(WeightBand);
      end else if (in_pos_i < 5'(EdgeLow) || in_pos_i >= 5'(EdgeHigh)) begin
        weight[c] = WeightW'(WeightEdge);
      end else begin
        weight[c] = WeightW'(WeightOther);
      end
    end
  end

  // group order for the assertions
  logic [4:0] last_pos_q;

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      last_pos_q <= in_pos_i;
    end
  end

  // stage 1 and 2, averages Y shifted into a window of six pilots per antenna
  logic f1_valid_q;
  logic [4:0] f1_pos_q;
  prod_t f1_prod_q[NumAnt][2][2];
  logic f2_valid_q;
  logic [4:0] f2_pos_q;
  avg_t win_q[NumAnt][2][Window];

  always_ff @(posedge clk_i) begin
    for (int a = 0; a < NumAnt; a++) begin
      for (int c = 0; c < 2; c++) begin
        for (int q = 0; q < 2; q++) begin
          f1_prod_q[a][c][q] <= ProdW'(sum_value[a][c][q]) * $signed({1'b0, weight[c]});
        end
      end
    end
    f1_pos_q <= in_pos_i;
    if (f1_valid_q) begin
      for (int a = 0; a < NumAnt; a++) begin
        for (int q = 0; q < 2; q++) begin
          for (int i = 0; i < Window - 2; i++) begin
            win_q[a][q][i] <= win_q[a][q][i+2];
          end
          win_q[a][q][Window-2] <= round_avg(f1_prod_q[a][0][q]);
          win_q[a][q][Window-1] <= round_avg(f1_prod_q[a][1][q]);
        end
      end
    end
    f2_pos_q <= f1_pos_q;
  end

  // stage 3 to 6, the filter -2 5 10 5 -2 centred on window entries 2 and 3
  logic f3_valid_q;
  logic [4:0] f3_pos_q;
  filt_t f3_outer_q[NumAnt][2][2];
  filt_t f3_inner_q[NumAnt][2][2];
  filt_t f3_centre_q[NumAnt][2][2];
  filt_t f3_end_q[NumAnt][2][2];
  logic f4_valid_q;
  logic [4:0] f4_pos_q;
  filt_t f4_inner_q[NumAnt][2][2];
  filt_t f4_centre_q[NumAnt][2][2];
  filt_t f4_outer_q[NumAnt][2][2];
  filt_t f4_raw_q[NumAnt][2][2];
  filt_t f4_end_q[NumAnt][2][2];
  logic f5_valid_q;
  logic [4:0] f5_pos_q;
  filt_t f5_side_q[NumAnt][2][2];
  filt_t f5_centre_q[NumAnt][2][2];
  filt_t f5_raw_q[NumAnt][2][2];
  filt_t f5_end_q[NumAnt][2][2];
  logic f6_valid_q;
  logic [4:0] f6_pos_q;
  val_t f6_value_q[NumAnt][2][2];
  val_t f6_end_q[NumAnt][2][2];

  always_ff @(posedge clk_i) begin
    for (int a = 0; a < NumAnt; a++) begin
      for (int o = 0; o < 2; o++) begin
        for (int q = 0; q < 2; q++) begin
          f3_outer_q[a][o][q]  <= FiltW'(win_q[a][q][o]) + FiltW'(win_q[a][q][o+4]);
          f3_inner_q[a][o][q]  <= FiltW'(win_q[a][q][o+1]) + FiltW'(win_q[a][q][o+3]);
          f3_centre_q[a][o][q] <= FiltW'(win_q[a][q][o+2]);
          f3_end_q[a][o][q]    <= FiltW'(win_q[a][q][o+4]);

          f4_inner_q[a][o][q]  <= (f3_inner_q[a][o][q] <<< 2) + f3_inner_q[a][o][q];
          f4_centre_q[a][o][q] <= (f3_centre_q[a][o][q] <<< 3) + (f3_centre_q[a][o][q] <<< 1);
          f4_outer_q[a][o][q]  <= f3_outer_q[a][o][q] <<< 1;
          f4_raw_q[a][o][q]    <= f3_centre_q[a][o][q];
          f4_end_q[a][o][q]    <= f3_end_q[a][o][q];

          f5_side_q[a][o][q]   <= f4_inner_q[a][o][q] - f4_outer_q[a][o][q];
          f5_centre_q[a][o][q] <= f4_centre_q[a][o][q] + FiltW'(1 << (FiltShift - 1));
          f5_raw_q[a][o][q]    <= f4_raw_q[a][o][q];
          f5_end_q[a][o][q]    <= f4_end_q[a][o][q];

          // pilots 0 and 1 are not smoothed
          if (f5_pos_q == 5'd1) begin
            f6_value_q[a][o][q] <= sat16(f5_raw_q[a][o][q]);
          end else begin
            f6_value_q[a][o][q] <= sat16((f5_side_q[a][o][q] + f5_centre_q[a][o][q]) >>> FiltShift);
          end
          f6_end_q[a][o][q] <= sat16(f5_end_q[a][o][q]);
        end
      end
    end
    f3_pos_q <= f2_pos_q;
    f4_pos_q <= f3_pos_q;
    f5_pos_q <= f4_pos_q;
    f6_pos_q <= f5_pos_q;
  end

  // the estimate, written two pilots per group and the last two raw
  logic write;
  logic write_end;
  logic [5:0] write_index;

  assign write       = f6_valid_q && f6_pos_q != '0;
  assign write_end   = f6_valid_q && f6_pos_q == 5'(LastPos);
  assign write_index = {f6_pos_q, 1'b0} - 6'd2;

  // Each pilot is its own register. One array written in a loop elaborates
  // into a chain of full-width multiplexers, on which the synthesis check
  // does not finish.
  for (genvar a = 0; a < NumAnt; a++) begin : g_store_ant
    for (genvar j = 0; j < Pilots; j++) begin : g_store_pilot
      logic [1:0][ValW-1:0] h_q;

      always_ff @(posedge clk_i) begin
        if (write_end && j == Pilots - 1) begin
          h_q <= {f6_end_q[a][1][1], f6_end_q[a][1][0]};
        end else if (write && write_index + 6'd1 == 6'(j)) begin
          h_q <= {f6_value_q[a][1][1], f6_value_q[a][1][0]};
        end else if (write_end && j == Pilots - 2) begin
          h_q <= {f6_end_q[a][0][1], f6_end_q[a][0][0]};
        end else if (write && write_index == 6'(j)) begin
          h_q <= {f6_value_q[a][0][1], f6_value_q[a][0][0]};
        end
      end

      assign h_o[a][j] = h_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f1_valid_q <= 1'b0;
      f2_valid_q <= 1'b0;
      f3_valid_q <= 1'b0;
      f4_valid_q <= 1'b0;
      f5_valid_q <= 1'b0;
      f6_valid_q <= 1'b0;
    end else if (flush_i) begin
      f1_valid_q <= 1'b0;
      f2_valid_q <= 1'b0;
      f3_valid_q <= 1'b0;
      f4_valid_q <= 1'b0;
      f5_valid_q <= 1'b0;
      f6_valid_q <= 1'b0;
    end else begin
      f1_valid_q <= in_valid_i;
      f2_valid_q <= f1_valid_q;
      f3_valid_q <= f2_valid_q;
      f4_valid_q <= f3_valid_q;
      f5_valid_q <= f4_valid_q;
      f6_valid_q <= f5_valid_q;
    end
  end

  assign done_o = write_end;

  // assertions
  a_group_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(in_valid_i && in_pos_i != '0) || last_pos_q == in_pos_i - 5'd1)
  else $error("pilot groups out of order");

  a_group_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !in_valid_i || in_pos_i <= 5'(LastPos))
  else $error("pilot group out of range");

endmodule
