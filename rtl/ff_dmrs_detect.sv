module ff_dmrs_detect #(
    localparam int unsigned NumHyp = ff_dmrs_pkg::NumHyp,
    localparam int unsigned CorrW = 26,
    localparam int unsigned EnergyW = 44,
    localparam int unsigned OwnEnergyW = 48,
    localparam int unsigned MetricW = 16
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic                                             kill_i,
    input  logic                                             measured_i,
    input  logic                                             drain_i,
    input  logic                                             drain_last_i,
    input  logic                                             detect_i,
    input  logic [           2:0]                            hyp_i,
    input  logic                                             index_known_i,
    input  logic [           2:0]                            ssb_index_i,
    input  logic                                             lmax4_i,
    input  logic [    NumHyp-1:0][1:0][CorrW-1:0]            corr_i,
    input  logic [    NumHyp-1:0][1:0][      1:0][CorrW-1:0] own_i,
    input  logic                                             ratio_start_i,
    input  logic [           4:0]                            ratio_step_i,
    input  logic [   EnergyW-1:0]                            energy_i,
    input  logic [OwnEnergyW-1:0]                            own_energy_i,
    output logic [           2:0]                            best_hyp_o,
    output logic                                             ratio_valid_o,
    output logic [   MetricW-1:0]                            ratio_o,
    output logic [   MetricW-1:0]                            metric_o
);

  localparam int unsigned KW = 17;
  localparam int unsigned HypPowerW = 2 * KW;
  localparam int unsigned RatioNumW = 56;
  localparam int unsigned RatioDenW = 48;

  typedef logic signed [CorrW-1:0] corr_t;

  function automatic logic [CorrW-2:0] magnitude_bits(corr_t value);
    return value[CorrW-2:0] ^ {(CorrW - 1) {value[CorrW-1]}};
  endfunction

  function automatic logic [4:0] bitlen_magnitude(logic [CorrW-2:0] bits);
    logic [4:0] len;
    len = '0;
    for (int unsigned b = 0; b < CorrW - 1; b++) begin
      if (bits[b]) begin
        len = 5'(b + 1);
      end
    end
    return len;
  endfunction

  // detection, one hypothesis per cycle
  logic [4:0] corr_width;
  logic [CorrW-2:0] hyp_bits[NumHyp];
  logic [CorrW-2:0] corr_bits;
  logic [CorrW-2:0] corr_bits_q;
  logic [4:0] corr_shift_q;
  logic det_valid_q;
  logic [2:0] det_hyp_q;
  logic signed [KW-1:0] det_re_q;
  logic signed [KW-1:0] det_im_q;
  logic sq_valid_q;
  logic [2:0] sq_hyp_q;
  logic [HypPowerW-1:0] sq_re_q;
  logic [HypPowerW-1:0] sq_im_q;
  logic [HypPowerW:0] best_power_q;
  logic [2:0] best_hyp_q;
  logic best_valid_q;
  logic [NumHyp-1:0] allowed;
  logic [HypPowerW:0] sq_power;
  logic [1:0][CorrW-1:0] sel_corr;
  corr_t sel_re;
  corr_t sel_im;

  // widest correlation, merged magnitudes then leading one
  for (genvar h = 0; h < NumHyp; h++) begin : g_width
    logic [1:0][CorrW-1:0] value;

    assign value       = corr_i[h];
    assign hyp_bits[h] = magnitude_bits($signed(value[0])) | magnitude_bits($signed(value[1]));
  end

  always_comb begin
    corr_bits = '0;
    for (int h = 0; h < NumHyp; h++) begin
      corr_bits = corr_bits | hyp_bits[h];
    end
  end

  // the shift lags the correlations by a cycle, which holds because they settle
  // several cycles before the last drain cycle (a_corr_settled)
  always_ff @(posedge clk_i) begin
    corr_bits_q <= corr_bits;
  end

  assign corr_width = bitlen_magnitude(corr_bits_q);

  always_comb begin
    allowed = '1;
    if (index_known_i) begin
      allowed = '0;
      if (lmax4_i) begin
        allowed[{1'b0, ssb_index_i[1:0]}] = 1'b1;
        allowed[{1'b1, ssb_index_i[1:0]}] = 1'b1;
      end else begin
        allowed[ssb_index_i] = 1'b1;
      end
    end
  end

  assign sel_corr = corr_i[hyp_i];
  assign sel_re   = $signed(sel_corr[0]);
  assign sel_im   = $signed(sel_corr[1]);
  assign sq_power = (HypPowerW + 1)'(sq_re_q) + (HypPowerW + 1)'(sq_im_q);

  always_ff @(posedge clk_i) begin
    if (drain_last_i) begin
      corr_shift_q <= (corr_width > 5'd16) ? corr_width - 5'd16 : '0;
    end
    det_re_q  <= KW'(sel_re >>> corr_shift_q);
    det_im_q  <= KW'(sel_im >>> corr_shift_q);
    det_hyp_q <= hyp_i;
    sq_re_q   <= HypPowerW'(det_re_q * det_re_q);
    sq_im_q   <= HypPowerW'(det_im_q * det_im_q);
    sq_hyp_q  <= det_hyp_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      det_valid_q  <= 1'b0;
      sq_valid_q   <= 1'b0;
      best_valid_q <= 1'b0;
      best_power_q <= '0;
      best_hyp_q   <= '0;
    end else begin
      det_valid_q <= detect_i && !kill_i;
      sq_valid_q  <= det_valid_q && !kill_i;
      if (drain_i) begin
        best_valid_q <= 1'b0;
      end else if (sq_valid_q && allowed[sq_hyp_q]
                   && (!best_valid_q || sq_power > best_power_q)) begin
        best_valid_q <= 1'b1;
        best_power_q <= sq_power;
        best_hyp_q   <= sq_hyp_q;
      end
    end
  end

  // coherent test of a measured candidate, narrowed by its own common shift
  logic [CorrW-2:0] own_hyp_bits[NumHyp];
  logic [CorrW-2:0] own_bits;
  logic [CorrW-2:0] own_bits_q;
  logic [4:0] own_shift_q;
  logic [NumHyp-1:0][1:0][1:0][CorrW-1:0] own_sel;
  logic [1:0][1:0][CorrW-1:0] own_hyp;
  logic signed [KW-1:0] own_k_q[4];
  logic [HypPowerW-1:0] own_sq_q[4];
  logic [HypPowerW:0] own_pair_q[2];
  logic [2:0] own_hyp_q[3];
  logic [HypPowerW:0] diff_power_q[NumHyp];
  logic [HypPowerW+1:0] own_power_q[NumHyp];

  for (genvar h = 0; h < NumHyp; h++) begin : g_own_width
    logic [1:0][1:0][CorrW-1:0] value;

    assign value = own_i[h];
    assign own_hyp_bits[h] = magnitude_bits(
        $signed(value[0][0])
    ) | magnitude_bits(
        $signed(value[0][1])
    ) | magnitude_bits(
        $signed(value[1][0])
    ) | magnitude_bits(
        $signed(value[1][1])
    );
  end

  always_comb begin
    own_bits = '0;
    for (int h = 0; h < NumHyp; h++) begin
      own_bits = own_bits | own_hyp_bits[h];
    end
  end

  assign own_sel = own_i;
  assign own_hyp = own_sel[hyp_i];

  always_ff @(posedge clk_i) begin
    own_bits_q <= own_bits;
    if (drain_last_i) begin
      own_shift_q <= (bitlen_magnitude(own_bits_q) > 5'd16) ? bitlen_magnitude(own_bits_q) - 5'd16 :
          '0;
    end
    own_k_q[0]   <= KW'($signed(own_hyp[0][0]) >>> own_shift_q);
    own_k_q[1]   <= KW'($signed(own_hyp[0][1]) >>> own_shift_q);
    own_k_q[2]   <= KW'($signed(own_hyp[1][0]) >>> own_shift_q);
    own_k_q[3]   <= KW'($signed(own_hyp[1][1]) >>> own_shift_q);
    own_hyp_q[0] <= hyp_i;
    for (int k = 0; k < 4; k++) begin
      own_sq_q[k] <= HypPowerW'(own_k_q[k] * own_k_q[k]);
    end
    own_hyp_q[1]  <= own_hyp_q[0];
    own_pair_q[0] <= (HypPowerW + 1)'(own_sq_q[0]) + (HypPowerW + 1)'(own_sq_q[1]);
    own_pair_q[1] <= (HypPowerW + 1)'(own_sq_q[2]) + (HypPowerW + 1)'(own_sq_q[3]);
    own_hyp_q[2]  <= own_hyp_q[1];
  end

  // powers of every hypothesis, for the sixteen ratios of a measured candidate
  logic [2:0] own_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      own_valid_q <= '0;
    end else begin
      own_valid_q[0] <= detect_i && !kill_i;
      own_valid_q[1] <= own_valid_q[0] && !kill_i;
      own_valid_q[2] <= own_valid_q[1] && !kill_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sq_valid_q) begin
      diff_power_q[sq_hyp_q] <= sq_power;
    end
    if (own_valid_q[2]) begin
      own_power_q[own_hyp_q[2]] <= (HypPowerW + 2)'(own_pair_q[0]) + (HypPowerW + 2)'(own_pair_q[1]);
    end
  end

  // DMRS metric: the best power's ratio, or for a measured candidate M_i + M_F,i - 256 of every i
  logic ratio_in_valid;
  logic [RatioNumW-1:0] ratio_num;
  logic [RatioDenW-1:0] ratio_den;
  logic ratio_valid;
  logic [MetricW-1:0] ratio;
  logic [MetricW-1:0] metric_q;
  logic [3:0] take_q;
  logic [MetricW-1:0] diff_metric_q[NumHyp];
  logic [MetricW+1:0] combined;
  logic [MetricW-1:0] combined_sat;
  logic [MetricW-1:0] best_metric_q;
  logic [2:0] best_combined_q;
  logic best_combined_valid_q;
  logic final_valid_q;
  logic [2:0] take_hyp;

  always_comb begin
    ratio_in_valid = 1'b0;
    ratio_num      = RatioNumW'(best_power_q) << {corr_shift_q, 1'b0};
    ratio_den      = RatioDenW'(energy_i);
    if (!measured_i) begin
      ratio_in_valid = ratio_start_i;
    end else if (ratio_step_i < 5'(2 * NumHyp)) begin
      ratio_in_valid = ratio_start_i;
      if (!ratio_step_i[3]) begin
        ratio_num = RatioNumW'(diff_power_q[ratio_step_i[2:0]]) << {corr_shift_q, 1'b0};
      end else begin
        ratio_num = RatioNumW'(own_power_q[ratio_step_i[2:0]]) << {own_shift_q, 1'b0};
        ratio_den = RatioDenW'(own_energy_i);
      end
    end
  end

  ff_sss_ratio #(
      .NumW(RatioNumW),
      .DenW(RatioDenW)
  ) u_ratio (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ratio_in_valid),
      .num_i      (ratio_num),
      .den_i      (ratio_den),
      .out_valid_o(ratio_valid),
      .ratio_o    (ratio)
  );

  assign take_hyp = take_q[2:0];
  assign combined = (MetricW + 2)'(diff_metric_q[take_hyp]) + (MetricW + 2)'(ratio);

  always_comb begin
    if (combined < (MetricW + 2)'(256)) begin
      combined_sat = '0;
    end else if (combined >= (MetricW + 2)'(65535 + 256)) begin
      combined_sat = '1;
    end else begin
      combined_sat = MetricW'(combined - (MetricW + 2)'(256));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_q                <= '0;
      best_combined_valid_q <= 1'b0;
      best_combined_q       <= '0;
      best_metric_q         <= '0;
      final_valid_q         <= 1'b0;
    end else begin
      final_valid_q <= 1'b0;
      if (drain_i || kill_i) begin
        take_q                <= '0;
        best_combined_valid_q <= 1'b0;
      end else if (measured_i && ratio_valid) begin
        take_q <= take_q + 4'd1;
        if (take_q[3] && allowed[take_hyp]
            && (!best_combined_valid_q || combined_sat > best_metric_q)) begin
          best_combined_valid_q <= 1'b1;
          best_combined_q       <= take_hyp;
          best_metric_q         <= combined_sat;
        end
        final_valid_q <= take_q == 4'hf;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (measured_i && ratio_valid && !take_q[3]) begin
      diff_metric_q[take_hyp] <= ratio;
    end
    if (measured_i ? final_valid_q : ratio_valid) begin
      metric_q <= measured_i ? best_metric_q : ratio;
    end
  end

  assign best_hyp_o    = measured_i ? best_combined_q : best_hyp_q;
  assign ratio_valid_o = measured_i ? final_valid_q : ratio_valid;
  assign ratio_o       = measured_i ? best_metric_q : ratio;
  assign metric_o      = metric_q;

  // assertions
  a_own_ratios_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(measured_i && ratio_valid && final_valid_q))
  else $error("ratio of a measured candidate after its last one");

  a_corr_settled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !drain_last_i || corr_i == $past(corr_i))
  else $error("pilot correlations changed in the last drain cycle");

endmodule
