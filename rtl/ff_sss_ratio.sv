module ff_sss_ratio #(
    parameter int unsigned NumW = 56,
    parameter int unsigned DenW = 48
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            in_valid_i,
    input  logic [NumW-1:0] num_i,
    input  logic [DenW-1:0] den_i,
    output logic            out_valid_o,
    output logic [    15:0] ratio_o
);

  localparam int unsigned MantW = 16;
  localparam int unsigned IndexW = ff_sss_recip_pkg::RecipIndexW;
  localparam int unsigned RecipW = ff_sss_recip_pkg::RecipW;
  localparam int unsigned ProdW = MantW + RecipW;
  localparam int unsigned LenW = 7;
  localparam int unsigned ExpW = LenW + 2;
  localparam int unsigned ExpBias = 22;
  localparam int unsigned MaxRight = ProdW + 1;
  localparam logic [15:0] RatioMax = 16'hffff;

  typedef logic [LenW-1:0] len_t;

  localparam int unsigned LenInW = (NumW > DenW) ? NumW : DenW;

  function automatic len_t bit_length(logic [LenInW-1:0] value);
    len_t len;
    len = '0;
    for (int unsigned b = 0; b < LenInW; b++) begin
      if (value[b]) begin
        len = len_t'(b + 1);
      end
    end
    return len;
  endfunction

  logic [4:0] valid_q;

  // stage 1, lengths
  logic [NumW-1:0] num_q;
  logic [DenW-1:0] den_q;
  len_t num_len_q;
  len_t den_len_q;

  // stage 2, mantissas
  logic [MantW-1:0] mant_q;
  logic [IndexW-1:0] index_q;
  logic signed [ExpW-1:0] exp2_q;
  logic zero2_q;

  // stage 3, table
  logic [MantW-1:0] mant3_q;
  logic [RecipW-1:0] recip_q;
  logic signed [ExpW-1:0] exp3_q;
  logic zero3_q;

  // stage 4, product
  logic [ProdW-1:0] prod_q;
  logic signed [ExpW-1:0] exp4_q;
  logic zero4_q;

  logic [ProdW+NumW-1:0] num_wide;
  logic [DenW+7:0] den_wide;
  logic [DenW-1:0] den_safe;
  logic [ProdW:0] rounded;
  logic [ExpW-1:0] right;
  logic [15:0] ratio_q;
  logic unused_low;

  assign den_safe = (den_i == '0) ? DenW'(1) : den_i;

  always_ff @(posedge clk_i) begin
    num_q     <= num_i;
    den_q     <= den_safe;
    num_len_q <= bit_length(LenInW'(num_i));
    den_len_q <= bit_length(LenInW'(den_safe));
  end

  // top 16 bits of the numerator, 7 bits after the denominator's leading one
  assign num_wide = {{ProdW{1'b0}}, num_q} << (ProdW + NumW - 32'(num_len_q));
  assign den_wide = {8'd0, den_q} << (DenW + 8 - 32'(den_len_q));

  always_ff @(posedge clk_i) begin
    mant_q  <= num_wide[ProdW+NumW-1-:MantW];
    index_q <= den_wide[DenW+6-:IndexW];
    exp2_q  <= $signed(ExpW'(num_len_q)) - $signed(ExpW'(den_len_q)) - $signed(ExpW'(ExpBias));
    zero2_q <= num_len_q == '0;
  end

  always_ff @(posedge clk_i) begin
    mant3_q <= mant_q;
    recip_q <= ff_sss_recip_pkg::recip(index_q);
    exp3_q  <= exp2_q;
    zero3_q <= zero2_q;
  end

  always_ff @(posedge clk_i) begin
    prod_q  <= mant3_q * recip_q;
    exp4_q  <= exp3_q;
    zero4_q <= zero3_q;
  end

  // round half up into Q8.8, saturating
  assign right = ExpW'(-exp4_q);

  always_comb begin
    rounded = '0;
    if (!exp4_q[ExpW-1] || zero4_q || right > ExpW'(MaxRight)) begin
      rounded = '0;
    end else begin
      rounded = ({1'b0, prod_q} + ((ProdW + 1)'(1) << (right - 1))) >> right;
    end
  end

  assign unused_low = ^{den_wide[DenW+7], den_wide[DenW-1:0]} ^ ^num_wide[ProdW+NumW-MantW-1:0];

  always_ff @(posedge clk_i) begin
    if (zero4_q) begin
      ratio_q <= '0;
    end else if (!exp4_q[ExpW-1]) begin
      ratio_q <= RatioMax;
    end else if (rounded > (ProdW + 1)'(RatioMax)) begin
      ratio_q <= RatioMax;
    end else begin
      ratio_q <= rounded[15:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[3:0], in_valid_i};
    end
  end

  assign out_valid_o = valid_q[4];
  assign ratio_o     = ratio_q;

  // assertions
  a_mantissa_normalized :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !valid_q[1] || zero2_q || mant_q[MantW-1])
  else $error("ratio mantissa not normalized");

endmodule
