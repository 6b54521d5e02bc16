module ff_dmrs_detect #(
    localparam int unsigned NumHyp  = ff_dmrs_pkg::NumHyp,
    localparam int unsigned CorrW   = 26,
    localparam int unsigned EnergyW = 44,
    localparam int unsigned MetricW = 16
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               kill_i,
    input  logic                               drain_i,
    input  logic                               drain_last_i,
    input  logic                               detect_i,
    input  logic [        2:0]                 hyp_i,
    input  logic                               index_known_i,
    input  logic [        2:0]                 ssb_index_i,
    input  logic                               lmax4_i,
    input  logic [ NumHyp-1:0][1:0][CorrW-1:0] corr_i,
    input  logic                               ratio_start_i,
    input  logic [EnergyW-1:0]                 energy_i,
    output logic [        2:0]                 best_hyp_o,
    output logic                               ratio_valid_o,
    output logic [MetricW-1:0]                 ratio_o,
    output logic [MetricW-1:0]                 metric_o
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

  // DMRS metric
  logic ratio_valid;
  logic [MetricW-1:0] ratio;
  logic [MetricW-1:0] metric_q;

  ff_sss_ratio #(
      .NumW(RatioNumW),
      .DenW(RatioDenW)
  ) u_ratio (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ratio_start_i),
      .num_i      (RatioNumW'(best_power_q) << {corr_shift_q, 1'b0}),
      .den_i      (RatioDenW'(energy_i)),
      .out_valid_o(ratio_valid),
      .ratio_o    (ratio)
  );

  always_ff @(posedge clk_i) begin
    if (ratio_valid) begin
      metric_q <= ratio;
    end
  end

  assign best_hyp_o    = best_hyp_q;
  assign ratio_valid_o = ratio_valid;
  assign ratio_o       = ratio;
  assign metric_o      = metric_q;

  // assertions
  a_corr_settled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !drain_last_i || corr_i == $past(corr_i))
  else $error("pilot correlations changed in the last drain cycle");

endmodule
