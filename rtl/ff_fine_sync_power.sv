module ff_fine_sync_power #(
    parameter int unsigned NumAnt = 2,
    localparam int unsigned Lags = 8,
    localparam int unsigned AccW = 20,
    localparam int unsigned KW = 16,
    localparam int unsigned PowerW = 32,
    localparam int unsigned EnergyW = 32,
    localparam int unsigned ZW = 34,
    localparam int unsigned LagIndexW = 8,
    localparam int unsigned SpanIndexW = 7,
    localparam int unsigned PassW = 5
) (
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    input  logic                                               start_i,
    input  logic        [ LagIndexW-1:0]                       num_lags_i,
    input  logic        [     PassW-1:0]                       num_passes_i,
    input  logic        [           7:0]                       fraction_i,
    input  logic        [   EnergyW-1:0]                       energy_i,
    input  logic                                               pass_valid_i,
    input  logic signed [      Lags-1:0][NumAnt-1:0][AccW-1:0] c1_re_i,
    input  logic signed [      Lags-1:0][NumAnt-1:0][AccW-1:0] c1_im_i,
    input  logic signed [      Lags-1:0][NumAnt-1:0][AccW-1:0] c2_re_i,
    input  logic signed [      Lags-1:0][NumAnt-1:0][AccW-1:0] c2_im_i,
    output logic                                               done_o,
    output logic        [    PowerW-1:0]                       peak_o,
    output logic        [SpanIndexW-1:0]                       peak_index_o,
    output logic        [SpanIndexW-1:0]                       fine_index_o,
    output logic signed [        ZW-1:0]                       zs_re_o,
    output logic signed [        ZW-1:0]                       zs_im_o
);

  localparam int unsigned BankW = $clog2(Lags);
  localparam int unsigned GroupW = SpanIndexW - BankW;
  localparam int unsigned Groups = 2 ** GroupW;
  localparam int unsigned Terms = 4;
  localparam int unsigned ProductW = 2 * KW;
  localparam int unsigned ThresholdW = PowerW + 8;
  localparam int unsigned PairW = PowerW + 1;
  localparam int unsigned SpanW = PowerW + 2;
  localparam int unsigned FloorShift = 4;
  localparam int unsigned DrainCycles = 3;
  localparam int unsigned AheadLags = 3;

  typedef logic signed [KW-1:0] k_t;

  typedef enum logic [2:0] {
    PowerIdle,
    PowerLags,
    PowerDrain,
    PowerSplit,
    PowerThreshold,
    PowerLimit,
    PowerScan,
    PowerDone
  } power_state_e;

  power_state_e state_q;
  logic [2:0] lag_q;
  logic [PassW-1:0] pass_q;
  logic [2:0] drain_q;
  logic [GroupW-1:0] group_q;

  // narrowed correlations of the pass, K = (C + 8) >> 4
  k_t k_q[Lags][NumAnt][Terms];

  for (genvar j = 0; j < Lags; j++) begin : g_lag
    for (genvar a = 0; a < NumAnt; a++) begin : g_ant
      always_ff @(posedge clk_i) begin
        if (pass_valid_i) begin
          k_q[j][a][0] <= KW'(($signed(c1_re_i[j][a]) + AccW'(8)) >>> 4);
          k_q[j][a][1] <= KW'(($signed(c1_im_i[j][a]) + AccW'(8)) >>> 4);
          k_q[j][a][2] <= KW'(($signed(c2_re_i[j][a]) + AccW'(8)) >>> 4);
          k_q[j][a][3] <= KW'(($signed(c2_im_i[j][a]) + AccW'(8)) >>> 4);
        end
      end
    end
  end

  // operands, squares of one lag or the split-half cross terms
  k_t peak_k_q[NumAnt][Terms];
  k_t op_a[NumAnt][Terms];
  k_t op_b[NumAnt][Terms];
  logic split_mode;

  assign split_mode = state_q == PowerSplit;

  always_comb begin
    for (int a = 0; a < NumAnt; a++) begin
      if (split_mode) begin
        op_a[a][0] = peak_k_q[a][2];
        op_b[a][0] = peak_k_q[a][0];
        op_a[a][1] = peak_k_q[a][3];
        op_b[a][1] = peak_k_q[a][1];
        op_a[a][2] = peak_k_q[a][3];
        op_b[a][2] = peak_k_q[a][0];
        op_a[a][3] = peak_k_q[a][2];
        op_b[a][3] = peak_k_q[a][1];
      end else begin
        for (int m = 0; m < Terms; m++) begin
          op_a[a][m] = k_q[lag_q][a][m];
          op_b[a][m] = k_q[lag_q][a][m];
        end
      end
    end
  end

  // stage 1, products
  logic product_valid_q;
  logic product_split_q;
  logic [LagIndexW-1:0] product_index_q;
  logic [2:0] product_lag_q;
  logic signed [ProductW-1:0] product_q[NumAnt][Terms];

  always_ff @(posedge clk_i) begin
    product_split_q <= split_mode;
    product_index_q <= {pass_q, lag_q} - LagIndexW'(AheadLags);
    product_lag_q   <= lag_q;
    for (int a = 0; a < NumAnt; a++) begin
      for (int m = 0; m < Terms; m++) begin
        product_q[a][m] <= op_a[a][m] * op_b[a][m];
      end
    end
  end

  // stage 2, lag power or split-half product
  logic power_valid_q;
  logic [LagIndexW-1:0] power_index_q;
  logic [2:0] power_lag_q;
  logic [PowerW-1:0] power_q;
  logic signed [ZW-1:0] zs_re_q;
  logic signed [ZW-1:0] zs_im_q;
  logic [ZW-1:0] power_sum;
  logic signed [ZW-1:0] split_re;
  logic signed [ZW-1:0] split_im;

  always_comb begin
    power_sum = '0;
    split_re  = '0;
    split_im  = '0;
    for (int a = 0; a < NumAnt; a++) begin
      for (int m = 0; m < Terms; m++) begin
        power_sum = power_sum + ZW'(unsigned'(product_q[a][m]));
      end
      split_re = split_re + ZW'(product_q[a][0]) + ZW'(product_q[a][1]);
      split_im = split_im + ZW'(product_q[a][2]) - ZW'(product_q[a][3]);
    end
  end

  always_ff @(posedge clk_i) begin
    power_index_q <= product_index_q;
    power_lag_q   <= product_lag_q;
    power_q       <= PowerW'(power_sum);
    if (product_valid_q && product_split_q) begin
      zs_re_q <= split_re;
      zs_im_q <= split_im;
    end
  end

  // stage 3, peak and pair sums
  logic [PowerW-1:0] peak_q;
  logic [SpanIndexW-1:0] peak_index_q;
  logic peak_seen_q;
  logic power_ahead;
  logic new_peak;

  // The index counts from lag -H, so the three lags ahead of it are negative.
  assign power_ahead = power_index_q[LagIndexW-1];
  assign new_peak = power_valid_q && !power_ahead && (!peak_seen_q || power_q > peak_q);

  always_ff @(posedge clk_i) begin
    if (new_peak) begin
      for (int a = 0; a < NumAnt; a++) begin
        for (int m = 0; m < Terms; m++) begin
          peak_k_q[a][m] <= k_q[power_lag_q][a][m];
        end
      end
    end
  end

  // span energy over four lags
  logic pair_valid_q;
  logic [LagIndexW-1:0] pair_index_q;
  logic [PowerW-1:0] previous_power_q;
  logic [PairW-1:0] pair_q;
  logic [PairW-1:0] pair_history_q[2];
  logic span_valid_q;
  logic [LagIndexW-1:0] span_index_q;
  logic [SpanW-1:0] span_q;

  always_ff @(posedge clk_i) begin
    if (power_valid_q) begin
      pair_q       <= PairW'(power_q) + PairW'(previous_power_q);
      pair_index_q <= power_index_q;
    end
    if (pair_valid_q) begin
      span_q       <= SpanW'(pair_q) + SpanW'(pair_history_q[1]);
      span_index_q <= pair_index_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      previous_power_q  <= '0;
      pair_history_q[0] <= '0;
      pair_history_q[1] <= '0;
      pair_valid_q      <= 1'b0;
      span_valid_q      <= 1'b0;
    end else begin
      pair_valid_q <= power_valid_q && !start_i;
      span_valid_q <= pair_valid_q && !start_i;
      if (start_i) begin
        previous_power_q  <= '0;
        pair_history_q[0] <= '0;
        pair_history_q[1] <= '0;
      end else begin
        if (power_valid_q) begin
          previous_power_q <= power_q;
        end
        if (pair_valid_q) begin
          pair_history_q[0] <= pair_q;
          pair_history_q[1] <= pair_history_q[0];
        end
      end
    end
  end

  // threshold from the peak and the energy floor
  logic [ThresholdW-1:0] threshold_product;
  logic [PowerW-1:0] floor_q;
  logic [PowerW-1:0] fraction_q;
  logic [PowerW-1:0] limit_q;
  logic [PowerW-1:0] threshold_q;
  logic [Lags-1:0] hit;
  logic [2:0] hit_lag;
  logic [SpanIndexW-1:0] fine_index_q;
  logic [SpanIndexW-1:0] span_count_q;

  logic unused_fraction_bits;

  assign threshold_product = ThresholdW'(peak_q) * ThresholdW'(fraction_i);
  assign unused_fraction_bits = ^{threshold_product[7:0], energy_i[FloorShift-1:0]};

  always_ff @(posedge clk_i) begin
    if (state_q == PowerSplit) begin
      floor_q <= PowerW'(energy_i >> FloorShift);
    end
    if (state_q == PowerThreshold) begin
      fraction_q <= threshold_product[ThresholdW-1:8];
      limit_q    <= (floor_q < peak_q) ? floor_q : peak_q;
    end
    if (state_q == PowerLimit) begin
      threshold_q <= (fraction_q > limit_q) ? fraction_q : limit_q;
    end
    if (state_q == PowerScan && hit != '0) begin
      fine_index_q <= {group_q, hit_lag};
    end
  end

  // span banks, one per lag of a scan group
  logic scan_read;
  logic [GroupW-1:0] scan_group;
  logic [Lags-1:0][SpanW-1:0] group_span;

  // The bank output is registered, so the read address runs one group ahead
  // of group_q and group 0 is read in PowerLimit.
  assign scan_read  = (state_q == PowerLimit) || (state_q == PowerScan);
  assign scan_group = (state_q == PowerScan) ? group_q + GroupW'(1) : '0;

  for (genvar j = 0; j < Lags; j++) begin : g_bank
    logic bank_write;

    assign bank_write = span_valid_q && !span_index_q[LagIndexW-1]
                     && (span_index_q[BankW-1:0] == BankW'(j));

    ff_ram_1r1w #(
        .Depth(Groups),
        .Width(SpanW)
    ) u_span_ram (
        .clk_i  (clk_i),
        .we_i   (bank_write),
        .waddr_i(span_index_q[SpanIndexW-1:BankW]),
        .wdata_i(span_q),
        .re_i   (scan_read),
        .raddr_i(scan_group),
        .rdata_o(group_span[j])
    );
  end

  // scan for the earliest lag at or above the threshold
  always_comb begin
    hit     = '0;
    hit_lag = '0;
    for (int j = 0; j < Lags; j++) begin
      logic [SpanIndexW-1:0] index;
      index  = {group_q, BankW'(j)};
      hit[j] = index < span_count_q && group_span[j] >= SpanW'(threshold_q);
    end
    for (int j = Lags - 1; j >= 0; j--) begin
      if (hit[j]) begin
        hit_lag = 3'(j);
      end
    end
  end

  // control
  logic last_lag;
  logic lag_valid;

  assign last_lag  = lag_q == 3'(Lags - 1);
  assign lag_valid = (state_q == PowerLags) && ({pass_q, lag_q} < num_lags_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= PowerIdle;
      lag_q           <= '0;
      pass_q          <= '0;
      drain_q         <= '0;
      group_q         <= '0;
      product_valid_q <= 1'b0;
      power_valid_q   <= 1'b0;
      peak_q          <= '0;
      peak_index_q    <= '0;
      peak_seen_q     <= 1'b0;
      span_count_q    <= '0;
    end else begin
      product_valid_q <= lag_valid || split_mode;
      power_valid_q   <= product_valid_q && !product_split_q;
      if (new_peak) begin
        peak_q       <= power_q;
        peak_index_q <= power_index_q[SpanIndexW-1:0];
        peak_seen_q  <= 1'b1;
      end
      if (start_i) begin
        state_q     <= PowerIdle;
        pass_q      <= '0;
        lag_q       <= '0;
        group_q     <= '0;
        peak_q      <= '0;
        peak_seen_q <= 1'b0;
      end else begin
        case (state_q)
          PowerIdle: begin
            if (pass_valid_i) begin
              state_q <= PowerLags;
              lag_q   <= '0;
            end
          end
          PowerLags: begin
            lag_q <= lag_q + 3'd1;
            if (last_lag) begin
              if (pass_q + PassW'(1) == num_passes_i) begin
                state_q <= PowerDrain;
                drain_q <= '0;
              end else begin
                state_q <= PowerIdle;
                pass_q  <= pass_q + PassW'(1);
              end
            end
          end
          PowerDrain: begin
            drain_q <= drain_q + 3'd1;
            if (drain_q == 3'(DrainCycles - 1)) begin
              state_q <= PowerSplit;
            end
          end
          PowerSplit: begin
            state_q      <= PowerThreshold;
            span_count_q <= SpanIndexW'(num_lags_i - LagIndexW'(AheadLags));
          end
          PowerThreshold: begin
            state_q <= PowerLimit;
          end
          PowerLimit: begin
            state_q <= PowerScan;
            group_q <= '0;
          end
          PowerScan: begin
            group_q <= group_q + GroupW'(1);
            if (hit != '0) begin
              state_q <= PowerDone;
            end
          end
          default: begin
          end
        endcase
      end
    end
  end

  assign done_o       = state_q == PowerDone;
  assign peak_o       = peak_q;
  assign peak_index_o = peak_index_q;
  assign fine_index_o = fine_index_q;
  assign zs_re_o      = zs_re_q;
  assign zs_im_o      = zs_im_q;

  // assertions
`ifndef __ICARUS__
  logic splitting;

  assign splitting = state_q == PowerSplit;

  a_pass_while_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pass_valid_i |-> state_q == PowerIdle)
  else $error("pass result arrived while the previous pass was being read");

  a_scan_finds_peak :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == PowerScan |-> {1'b0, group_q, 3'd0} <= {1'b0, peak_index_q})
  else $error("scan passed the peak lag without a hit");

  a_floor_settled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) splitting |-> $stable(energy_i))
  else $error("PSS energy changed while the threshold was formed");

  a_peak_settled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      splitting |-> !product_valid_q && !power_valid_q)
  else $error("lag power still in flight when the threshold was started");

  a_spans_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni) scan_read |-> !pair_valid_q && !span_valid_q)
  else $error("span banks read before the last span energy was stored");

  a_power_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      product_valid_q && !product_split_q |-> power_sum[ZW-1:PowerW] == '0)
  else $error("lag power exceeds 32 bits");
`endif

endmodule
