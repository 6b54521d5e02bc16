module ff_dmrs_pilot #(
    localparam int unsigned NumHyp = 8,
    localparam int unsigned ValW = 16,
    localparam int unsigned CorrW = 26,
    localparam int unsigned EnergyW = 44
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     clear_i,
    input  logic [        9:0]                       nid_i,
    input  logic                                     in_valid_i,
    input  logic [        1:0]                       in_part_i,
    input  logic [        1:0]                       in_slot_i,
    input  logic [        4:0]                       in_pos_i,
    input  logic [        7:0][      1:0][ ValW-1:0] in_word_i,
    input  logic [ NumHyp-1:0][      3:0]            gen_sym1_i,
    input  logic [ NumHyp-1:0][      3:0]            gen_sym3_i,
    output logic [ NumHyp-1:0][      1:0][CorrW-1:0] corr_o,
    output logic [ NumHyp-1:0][      1:0][CorrW-1:0] drift_o,
    output logic [        1:0][CorrW-1:0]            sss_drift_o,
    output logic [EnergyW-1:0]                       energy_o
);

  localparam int unsigned NumAnt = 2;
  localparam int unsigned ProdW = 2 * ValW;
  localparam int unsigned SumW = ProdW + 1;
  localparam int unsigned PairW = SumW + 1;
  localparam int unsigned NarrowW = 18;
  localparam int unsigned NarrowShift = 12;
  localparam int unsigned SquareW = 2 * NarrowW;
  localparam int unsigned ZW = 34;
  localparam int unsigned NumProd = 4;
  localparam int unsigned ProdCross = 0;
  localparam int unsigned ProdWithin = 1;
  localparam int unsigned ProdDrift0 = 2;
  localparam int unsigned ProdDrift1 = 3;
  localparam logic [1:0] PartInter = 2'd0;
  localparam logic [1:0] PartSym2 = 2'd1;
  localparam logic [1:0] PartSss = 2'd2;
  localparam logic [4:0] Sym2SecondRun = 5'd24;
  localparam int unsigned Nid1Mult = 683;
  localparam int unsigned Nid1Shift = 11;

  typedef logic signed [ValW-1:0] val_t;
  typedef logic signed [NarrowW-1:0] narrow_t;
  typedef logic signed [CorrW-1:0] corr_t;
  typedef logic [1:0][ValW-1:0] cval_t;

  // symbol classes that keep a previous pilot
  localparam int unsigned ClassSym1 = 0;
  localparam int unsigned ClassSym3 = 1;

  // the rounded value fits the narrow type, so the upper bits are sign copies
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic narrow_t narrow(logic signed [PairW-1:0] value);
    logic signed [PairW-1:0] rounded;
    rounded = (value + PairW'(1 << (NarrowShift - 1))) >>> NarrowShift;
    return narrow_t'(rounded);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // r(m) conj(r(m')) / 2 from the bit pairs, as {imaginary, negative}
  function automatic logic [1:0] pair_factor(logic [1:0] first, logic [1:0] second);
    logic flip_re;
    logic flip_im;
    flip_re = first[0] ^ second[0];
    flip_im = first[1] ^ second[1];
    if (flip_re == flip_im) begin
      return {1'b0, flip_re};
    end
    return {1'b1, first[1] ^ second[0]};
  endfunction

  // value times the factor, or times its conjugate
  function automatic logic [1:0][CorrW-1:0] apply(narrow_t re, narrow_t im, logic [1:0] factor,
                                                  logic conjugate);
    corr_t wre;
    corr_t wim;
    wre = CorrW'(re);
    wim = CorrW'(im);
    if (!factor[1]) begin
      return factor[0] ? {-wim, -wre} : {wim, wre};
    end
    // times j is (-im, re), times -j is (im, -re)
    if (factor[0] ^ conjugate) begin
      return {-wre, wim};
    end
    return {wre, -wim};
  endfunction

  // input stage
  logic s1_valid_q;
  logic [1:0] s1_part_q;
  logic [1:0] s1_slot_q;
  logic [4:0] s1_pos_q;
  cval_t s1_pilot_q[2];
  logic [NumHyp-1:0][3:0] s1_gen1_q;
  logic [NumHyp-1:0][3:0] s1_gen3_q;
  logic [1:0] v;

  // previous pilots and held symbol-1 pilots
  cval_t prev_q[2][NumAnt];
  cval_t sym1_hold_q[NumAnt][2];

  // product stage
  logic s2_valid_q;
  logic s2_ant_q;
  logic s2_sym3_q;
  logic s2_cross_q;
  logic signed [ProdW-1:0] prod_q[NumProd][4];

  // per-antenna sums and the held antenna 0
  logic s3_valid_q;
  logic s3_ant_q;
  logic s3_sym3_q;
  logic s3_cross_q;
  logic signed [SumW-1:0] sum_re_q[NumProd];
  logic signed [SumW-1:0] sum_im_q[NumProd];
  logic signed [SumW-1:0] ant0_re_q[NumProd];
  logic signed [SumW-1:0] ant0_im_q[NumProd];

  // narrowed antenna sums
  logic s4_valid_q;
  logic s4_sym3_q;
  logic s4_cross_q;
  narrow_t nar_re_q[NumProd];
  narrow_t nar_im_q[NumProd];

  // accumulators
  corr_t corr_re_q[NumHyp];
  corr_t corr_im_q[NumHyp];
  corr_t drift_re_q[NumHyp];
  corr_t drift_im_q[NumHyp];
  logic s5_valid_q;
  logic [SquareW-1:0] square_q[4];
  logic [EnergyW-1:0] energy_q;

  // SSS and PSS-estimate part
  logic [9:0] nid1_full;
  logic [8:0] nid1;
  logic [1:0] nid2;
  logic [15:0][1:0] negate;
  logic [1:0] lane_negate;
  logic z_valid;
  logic [1:0] z_index;
  logic z_tag;
  logic signed [1:0][ZW-1:0] z_re;
  logic signed [1:0][ZW-1:0] z_im;
  logic signed [ZW:0] u_re[2];
  logic signed [ZW:0] u_im[2];
  logic u_valid_q;
  corr_t u_re_q[2];
  corr_t u_im_q[2];
  corr_t sss_re_q;
  corr_t sss_im_q;
  logic unused;

  assign v = nid_i[1:0];

  // pilots at elements v and v + 4
  always_ff @(posedge clk_i) begin
    s1_part_q     <= in_part_i;
    s1_slot_q     <= in_slot_i;
    s1_pos_q      <= in_pos_i;
    s1_pilot_q[0] <= in_word_i[{1'b0, v}];
    s1_pilot_q[1] <= in_word_i[{1'b1, v}];
    s1_gen1_q     <= gen_sym1_i;
    s1_gen3_q     <= gen_sym3_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= in_valid_i && in_part_i != PartSss && !clear_i;
    end
  end

  // products of the word, a times conj(b)
  logic s1_ant;
  logic s1_sym3;
  logic s1_class;
  cval_t prod_a[NumProd];
  cval_t prod_b[NumProd];

  assign s1_ant   = s1_slot_q[0];
  assign s1_sym3  = s1_part_q == PartInter && s1_slot_q[1];
  assign s1_class = s1_sym3 ? 1'(ClassSym3) : 1'(ClassSym1);

  always_comb begin
    prod_a[ProdCross]  = prev_q[s1_class][s1_ant];
    prod_b[ProdCross]  = s1_pilot_q[0];
    prod_a[ProdWithin] = s1_pilot_q[0];
    prod_b[ProdWithin] = s1_pilot_q[1];
    prod_a[ProdDrift0] = s1_pilot_q[0];
    prod_b[ProdDrift0] = sym1_hold_q[s1_ant][0];
    prod_a[ProdDrift1] = s1_pilot_q[1];
    prod_b[ProdDrift1] = sym1_hold_q[s1_ant][1];
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NumProd; p++) begin
      prod_q[p][0] <= $signed(prod_a[p][0]) * $signed(prod_b[p][0]);
      prod_q[p][1] <= $signed(prod_a[p][1]) * $signed(prod_b[p][1]);
      prod_q[p][2] <= $signed(prod_a[p][1]) * $signed(prod_b[p][0]);
      prod_q[p][3] <= $signed(prod_a[p][0]) * $signed(prod_b[p][1]);
    end
    s2_ant_q   <= s1_ant;
    s2_sym3_q  <= s1_sym3;
    s2_cross_q <= s1_pos_q != '0 && !(s1_part_q == PartSym2 && s1_pos_q == Sym2SecondRun);
  end

  // previous pilots and bits, kept per symbol class
  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      prev_q[s1_class][s1_ant] <= s1_pilot_q[1];
      if (!s1_sym3) begin
        sym1_hold_q[s1_ant][0] <= s1_pilot_q[0];
        sym1_hold_q[s1_ant][1] <= s1_pilot_q[1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NumProd; p++) begin
      sum_re_q[p] <= SumW'(prod_q[p][0]) + SumW'(prod_q[p][1]);
      sum_im_q[p] <= SumW'(prod_q[p][2]) - SumW'(prod_q[p][3]);
    end
    s3_ant_q   <= s2_ant_q;
    s3_sym3_q  <= s2_sym3_q;
    s3_cross_q <= s2_cross_q;
  end

  // antenna 1 follows antenna 0 in the next cycle
  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NumProd; p++) begin
      if (s3_valid_q && !s3_ant_q) begin
        ant0_re_q[p] <= sum_re_q[p];
        ant0_im_q[p] <= sum_im_q[p];
      end
    end
    for (int p = 0; p < NumProd; p++) begin
      nar_re_q[p] <= narrow(PairW'(ant0_re_q[p]) + PairW'(sum_re_q[p]));
      nar_im_q[p] <= narrow(PairW'(ant0_im_q[p]) + PairW'(sum_im_q[p]));
    end
    s4_sym3_q  <= s3_sym3_q;
    s4_cross_q <= s3_cross_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
      s5_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
      s4_valid_q <= s3_valid_q && s3_ant_q;
      s5_valid_q <= s4_valid_q;
    end
  end

  // hypothesis factors and accumulators
  for (genvar h = 0; h < NumHyp; h++) begin : g_hyp
    logic [3:0] gen1;
    logic [3:0] gen3;
    logic [1:0] first;
    logic [1:0] second;
    logic [1:0] prev_bits_q[2];
    logic [1:0] f2_q[NumProd];
    logic [1:0] f3_q[NumProd];
    logic [1:0] f4_q[NumProd];
    logic [1:0][CorrW-1:0] term_cross;
    logic [1:0][CorrW-1:0] term_within;
    logic [1:0][CorrW-1:0] term_drift0;
    logic [1:0][CorrW-1:0] term_drift1;

    assign gen1   = s1_gen1_q[h];
    assign gen3   = s1_gen3_q[h];
    assign first  = s1_sym3 ? gen3[1:0] : gen1[1:0];
    assign second = s1_sym3 ? gen3[3:2] : gen1[3:2];

    always_ff @(posedge clk_i) begin
      f2_q[ProdCross]  <= pair_factor(prev_bits_q[s1_class], first);
      f2_q[ProdWithin] <= pair_factor(first, second);
      f2_q[ProdDrift0] <= pair_factor(gen1[1:0], gen3[1:0]);
      f2_q[ProdDrift1] <= pair_factor(gen1[3:2], gen3[3:2]);
      for (int p = 0; p < NumProd; p++) begin
        f3_q[p] <= f2_q[p];
        f4_q[p] <= f3_q[p];
      end
      if (s1_valid_q && s1_ant) begin
        prev_bits_q[s1_class] <= second;
      end
    end

    always_comb begin
      term_cross  = apply(nar_re_q[ProdCross], nar_im_q[ProdCross], f4_q[ProdCross], 1'b1);
      term_within = apply(nar_re_q[ProdWithin], nar_im_q[ProdWithin], f4_q[ProdWithin], 1'b1);
      term_drift0 = apply(nar_re_q[ProdDrift0], nar_im_q[ProdDrift0], f4_q[ProdDrift0], 1'b0);
      term_drift1 = apply(nar_re_q[ProdDrift1], nar_im_q[ProdDrift1], f4_q[ProdDrift1], 1'b0);
      if (!s4_cross_q) begin
        term_cross = '0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (clear_i) begin
        corr_re_q[h]  <= '0;
        corr_im_q[h]  <= '0;
        drift_re_q[h] <= '0;
        drift_im_q[h] <= '0;
      end else if (s4_valid_q) begin
        corr_re_q[h] <= corr_re_q[h] + $signed(term_cross[0]) + $signed(term_within[0]);
        corr_im_q[h] <= corr_im_q[h] + $signed(term_cross[1]) + $signed(term_within[1]);
        if (s4_sym3_q) begin
          drift_re_q[h] <= drift_re_q[h] + $signed(term_drift0[0]) + $signed(term_drift1[0]);
          drift_im_q[h] <= drift_im_q[h] + $signed(term_drift0[1]) + $signed(term_drift1[1]);
        end
      end
    end
  end

  // pair energy
  always_ff @(posedge clk_i) begin
    square_q[0] <= s4_cross_q ? SquareW'(nar_re_q[ProdCross] * nar_re_q[ProdCross]) : '0;
    square_q[1] <= s4_cross_q ? SquareW'(nar_im_q[ProdCross] * nar_im_q[ProdCross]) : '0;
    square_q[2] <= SquareW'(nar_re_q[ProdWithin] * nar_re_q[ProdWithin]);
    square_q[3] <= SquareW'(nar_im_q[ProdWithin] * nar_im_q[ProdWithin]);
    if (clear_i) begin
      energy_q <= '0;
    end else if (s5_valid_q) begin
      energy_q <= energy_q + EnergyW'(square_q[0]) + EnergyW'(square_q[1])
          + EnergyW'(square_q[2]) + EnergyW'(square_q[3]);
    end
  end

  // SSS times the PSS estimate, with the cell's own SSS
  assign nid1_full = 10'((20'(nid_i) * 20'(Nid1Mult)) >> Nid1Shift);
  assign nid1 = nid1_full[8:0];
  assign nid2 = 2'(nid_i - {nid1_full[8:0], 1'b0} - nid1_full);

  ff_sss_seq #(
      .Lanes(16)
  ) u_seq (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .load_i  (clear_i),
      .nid2_i  (nid2),
      .pass_i  (nid1[8:4]),
      .step_i  (z_valid && !clear_i),
      .negate_o(negate)
  );

  ff_sss_prod #(
      .TagW(1)
  ) u_prod (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .word_valid_i(in_valid_i && in_part_i == PartSss),
      .word_kind_i (in_slot_i),
      .word_last_i (in_pos_i[3:0] == 4'hf),
      .word_tag_i  (1'b0),
      .word_i      (in_word_i),
      .pair_valid_o(z_valid),
      .pair_index_o(z_index),
      .pair_tag_o  (z_tag),
      .pair_re_o   (z_re),
      .pair_im_o   (z_im)
  );

  assign lane_negate = negate[nid1[3:0]];

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      if (lane_negate[s]) begin
        u_re[s] = -(ZW + 1)'(z_re[s]);
        u_im[s] = -(ZW + 1)'(z_im[s]);
      end else begin
        u_re[s] = (ZW + 1)'(z_re[s]);
        u_im[s] = (ZW + 1)'(z_im[s]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < 2; s++) begin
      u_re_q[s] <= corr_t'(narrow(PairW'(u_re[s])));
      u_im_q[s] <= corr_t'(narrow(PairW'(u_im[s])));
    end
    if (clear_i) begin
      sss_re_q <= '0;
      sss_im_q <= '0;
    end else if (u_valid_q) begin
      sss_re_q <= sss_re_q + u_re_q[0] + u_re_q[1];
      sss_im_q <= sss_im_q + u_im_q[0] + u_im_q[1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      u_valid_q <= 1'b0;
    end else begin
      u_valid_q <= z_valid && !clear_i;
    end
  end

  assign unused = ^{z_index, z_tag, nid1_full[9]};

  for (genvar h = 0; h < NumHyp; h++) begin : g_out
    assign corr_o[h]  = {corr_im_q[h], corr_re_q[h]};
    assign drift_o[h] = {drift_im_q[h], drift_re_q[h]};
  end
  assign sss_drift_o = {sss_im_q, sss_re_q};
  assign energy_o    = energy_q;

  // assertions
  a_antennas_adjacent :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(s3_valid_q && s3_ant_q) || $past(
      s3_valid_q && !s3_ant_q
  ))
  else $error("antenna 1 products without antenna 0 in the cycle before");

endmodule
