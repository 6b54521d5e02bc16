module ff_dmrs_chan #(
    localparam int unsigned ValW   = 16,
    localparam int unsigned RotW   = 19,
    localparam int unsigned SumW   = 20,
    localparam int unsigned PowerW = 44
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic                                            flush_i,
    input  logic                                            clear_i,
    input  logic [       1:0]                               v_i,
    input  logic [       9:0]                               nid_i,
    input  logic [       1:0][RotW-1:0]                     rot_i,
    input  logic [       1:0][RotW-1:0]                     rot0_i,
    input  logic                                            in_valid_i,
    input  logic [       1:0]                               in_part_i,
    input  logic [       1:0]                               in_slot_i,
    input  logic [       4:0]                               in_pos_i,
    input  logic                                            in_last_i,
    input  logic [       7:0][     1:0][ValW-1:0]           in_word_i,
    input  logic [       3:0]                               gen_sym1_i,
    input  logic [       3:0]                               gen_sym2_i,
    input  logic [       3:0]                               gen_sym3_i,
    output logic                                            sum_valid_o,
    output logic [       4:0]                               sum_pos_o,
    output logic [       1:0][     1:0][     1:0][SumW-1:0] sum_o,
    output logic [PowerW-1:0]                               signal_sum_o,
    output logic [PowerW-1:0]                               noise_sum_o
);

  localparam int unsigned NumAnt = 2;
  localparam int unsigned WordRes = 8;
  localparam int unsigned ExtRes = WordRes + 2;
  localparam int unsigned OpW = ValW + 1;
  localparam int unsigned ProdW = OpW + RotW;
  localparam int unsigned RotShift = 14;
  localparam int unsigned RotOutW = 19;
  localparam int unsigned DenseW = 20;
  localparam int unsigned ScaleW = DenseW + 8;
  localparam int unsigned Sqrt2 = 181;
  localparam int unsigned Sqrt2Shift = 7;
  localparam int unsigned SquareW = 2 * SumW;
  localparam int unsigned BandLow = 57;
  localparam int unsigned BandHigh = 181;
  localparam int unsigned Stages = 6;
  localparam logic [1:0] PartInter = 2'd0;
  localparam logic [1:0] PartSym2 = 2'd1;

  typedef logic signed [ValW-1:0] val_t;
  typedef logic signed [OpW-1:0] op_t;
  typedef logic signed [ProdW:0] prod_t;
  typedef logic signed [RotOutW-1:0] rot_t;
  typedef logic signed [DenseW-1:0] dense_t;
  typedef logic signed [SumW-1:0] sum_t;
  typedef logic [1:0][ValW-1:0] cval_t;

  typedef enum logic [2:0] {
    KindSym1,
    KindSym3,
    KindSym2,
    KindSss,
    KindPss
  } kind_e;

  // y times conj(r), r = (1 - 2c0) + j(1 - 2c1)
  function automatic logic [1:0][OpW-1:0] despread(cval_t y, logic [1:0] bits);
    op_t yr;
    op_t yi;
    yr = OpW'($signed(y[0]));
    yi = OpW'($signed(y[1]));
    // real yr sr + yi si, imaginary yi sr - yr si
    return {
      (bits[0] ? -yi : yi) - (bits[1] ? -yr : yr), (bits[0] ? -yr : yr) + (bits[1] ? -yi : yi)
    };
  endfunction

  // the rounded value fits the narrow type, so the upper bits are sign copies
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic rot_t round_rot(prod_t value);
    prod_t rounded;
    rounded = (value + (ProdW + 1)'(1 << (RotShift - 1))) >>> RotShift;
    return rot_t'(rounded);
  endfunction

  function automatic dense_t round_scale(logic signed [ScaleW-1:0] value);
    logic signed [ScaleW-1:0] rounded;
    rounded = (value + ScaleW'(1 << (Sqrt2Shift - 1))) >>> Sqrt2Shift;
    return dense_t'(rounded);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // word kind and pilot elements
  kind_e kind;
  logic [Stages:1] stage_valid_q;
  logic in_ant;
  logic [1:0] v;
  cval_t pilot[2];

  assign v = v_i;

  always_comb begin
    unique case (in_part_i)
      PartInter: begin
        if (in_slot_i[0]) begin
          kind = KindSym3;
        end else begin
          kind = KindSym1;
        end
        in_ant = in_slot_i[1];
      end
      PartSym2: begin
        kind   = KindSym2;
        in_ant = in_slot_i[0];
      end
      default: begin
        if (in_slot_i[0]) begin
          kind = KindPss;
        end else begin
          kind = KindSss;
        end
        in_ant = in_slot_i[1];
      end
    endcase
  end

  assign pilot[0] = in_word_i[{1'b0, v}];
  assign pilot[1] = in_word_i[{1'b1, v}];

  // SSS of the cell, eight subcarriers per word
  logic [WordRes-1:0] sss_negate;

  ff_dmrs_sss u_sss (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .load_i  (clear_i),
      .nid_i   (nid_i),
      .step_i  (in_valid_i && kind == KindSss && in_ant && !clear_i),
      .negate_o(sss_negate)
  );

  // SSS and PSS words: the cells of the held word use its neighbours on both sides
  cval_t despread_sss[WordRes];
  cval_t fresh_sss_q[WordRes];
  cval_t held_sss_q[NumAnt][WordRes];
  cval_t held_pss_q[NumAnt][WordRes];
  cval_t prev_sss_q[NumAnt];
  cval_t prev_pss_q[NumAnt];
  cval_t ext_sss[ExtRes];
  cval_t ext_pss[ExtRes];
  logic signed [1:0][ValW-1:0] cell_sss[2];
  logic signed [1:0][ValW-1:0] cell_pss[2];

  for (genvar e = 0; e < WordRes; e++) begin : g_despread
    val_t word_re;
    val_t word_im;

    assign word_re = $signed(in_word_i[e][0]);
    assign word_im = $signed(in_word_i[e][1]);
    assign despread_sss[e] = sss_negate[e] ? {-word_im, -word_re} : {word_im, word_re};
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i && kind == KindSss) begin
      for (int e = 0; e < WordRes; e++) begin
        fresh_sss_q[e] <= despread_sss[e];
      end
    end
    if (in_valid_i && kind == KindPss) begin
      prev_sss_q[in_ant] <= held_sss_q[in_ant][WordRes-1];
      prev_pss_q[in_ant] <= held_pss_q[in_ant][WordRes-1];
      for (int e = 0; e < WordRes; e++) begin
        held_sss_q[in_ant][e] <= fresh_sss_q[e];
        held_pss_q[in_ant][e] <= in_word_i[e];
      end
    end
  end

  always_comb begin
    ext_sss[0] = prev_sss_q[in_ant];
    ext_pss[0] = prev_pss_q[in_ant];
    for (int e = 0; e < WordRes; e++) begin
      ext_sss[e+1] = held_sss_q[in_ant][e];
      ext_pss[e+1] = held_pss_q[in_ant][e];
    end
    ext_sss[ExtRes-1] = fresh_sss_q[0];
    ext_pss[ExtRes-1] = in_word_i[0];
  end

  // three subcarriers around each pilot, at most 3 x 2^13 per component
  always_comb begin
    for (int c = 0; c < 2; c++) begin
      for (int q = 0; q < 2; q++) begin
        cell_sss[c][q] = '0;
        cell_pss[c][q] = '0;
        for (int vv = 0; vv < 4; vv++) begin
          if (v == 2'(vv)) begin
            cell_sss[c][q] = $signed(ext_sss[4*c+vv][q]) + $signed(ext_sss[4*c+vv+1][q]) +
                $signed(ext_sss[4*c+vv+2][q]);
            cell_pss[c][q] = $signed(ext_pss[4*c+vv][q]) + $signed(ext_pss[4*c+vv+1][q]) +
                $signed(ext_pss[4*c+vv+2][q]);
          end
        end
      end
    end
  end

  // stage 1, operands of the rotation
  kind_e s1_kind_q;
  logic s1_ant_q;
  logic [4:0] s1_pos_q;
  logic s1_last_q;
  logic [1:0][OpW-1:0] s1_op_q[2];
  logic signed [1:0][ValW-1:0] s1_cell_q[2];

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < 2; c++) begin
      unique case (kind)
        KindSym1: s1_op_q[c] <= despread(pilot[c], gen_sym1_i[2*c+:2]);
        KindSym3: s1_op_q[c] <= despread(pilot[c], gen_sym3_i[2*c+:2]);
        KindSym2: s1_op_q[c] <= despread(pilot[c], gen_sym2_i[2*c+:2]);
        default:  s1_op_q[c] <= {OpW'($signed(cell_pss[c][1])), OpW'($signed(cell_pss[c][0]))};
      endcase
      s1_cell_q[c] <= cell_sss[c];
    end
    s1_kind_q <= kind;
    s1_ant_q  <= in_ant;
    s1_pos_q  <= in_pos_i;
    s1_last_q <= in_last_i;
  end

  // stage 2, products with w, conj(w) or w0
  logic signed [RotW-1:0] rot_re;
  logic signed [RotW-1:0] rot_im;
  kind_e s2_kind_q;
  logic s2_ant_q;
  logic [4:0] s2_pos_q;
  logic s2_last_q;
  logic signed [ProdW-1:0] s2_prod_q[2][4];
  logic [1:0][OpW-1:0] s2_op_q[2];
  logic signed [1:0][ValW-1:0] s2_cell_q[2];

  always_comb begin
    if (s1_kind_q == KindPss) begin
      rot_re = $signed(rot0_i[0]);
      rot_im = $signed(rot0_i[1]);
    end else begin
      rot_re = $signed(rot_i[0]);
      rot_im = $signed(rot_i[1]);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < 2; c++) begin
      s2_prod_q[c][0] <= $signed(s1_op_q[c][0]) * rot_re;
      s2_prod_q[c][1] <= $signed(s1_op_q[c][1]) * rot_im;
      s2_prod_q[c][2] <= $signed(s1_op_q[c][0]) * rot_im;
      s2_prod_q[c][3] <= $signed(s1_op_q[c][1]) * rot_re;
      s2_op_q[c]      <= s1_op_q[c];
      s2_cell_q[c]    <= s1_cell_q[c];
    end
    s2_kind_q <= s1_kind_q;
    s2_ant_q  <= s1_ant_q;
    s2_pos_q  <= s1_pos_q;
    s2_last_q <= s1_last_q;
  end

  // stage 3, rounded rotation, symbol 3 takes the conjugate
  kind_e s3_kind_q;
  logic s3_ant_q;
  logic [4:0] s3_pos_q;
  logic s3_last_q;
  rot_t s3_re_q[2];
  rot_t s3_im_q[2];
  logic signed [1:0][ValW-1:0] s3_cell_q[2];

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < 2; c++) begin
      if (s2_kind_q == KindSym3) begin
        s3_re_q[c] <= round_rot(prod_t'(s2_prod_q[c][0]) + prod_t'(s2_prod_q[c][1]));
        s3_im_q[c] <= round_rot(prod_t'(s2_prod_q[c][3]) - prod_t'(s2_prod_q[c][2]));
      end else if (s2_kind_q == KindSym2) begin
        s3_re_q[c] <= rot_t'($signed(s2_op_q[c][0]));
        s3_im_q[c] <= rot_t'($signed(s2_op_q[c][1]));
      end else begin
        s3_re_q[c] <= round_rot(prod_t'(s2_prod_q[c][0]) - prod_t'(s2_prod_q[c][1]));
        s3_im_q[c] <= round_rot(prod_t'(s2_prod_q[c][2]) + prod_t'(s2_prod_q[c][3]));
      end
      s3_cell_q[c] <= s2_cell_q[c];
    end
    s3_kind_q <= s2_kind_q;
    s3_ant_q  <= s2_ant_q;
    s3_pos_q  <= s2_pos_q;
    s3_last_q <= s2_last_q;
  end

  // stage 4, SSS added to the rotated PSS cell
  kind_e s4_kind_q;
  logic s4_ant_q;
  logic [4:0] s4_pos_q;
  logic s4_last_q;
  dense_t s4_re_q[2];
  dense_t s4_im_q[2];

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < 2; c++) begin
      if (s3_kind_q == KindPss) begin
        s4_re_q[c] <= DenseW'(s3_re_q[c]) + DenseW'($signed(s3_cell_q[c][0]));
        s4_im_q[c] <= DenseW'(s3_im_q[c]) + DenseW'($signed(s3_cell_q[c][1]));
      end else begin
        s4_re_q[c] <= DenseW'(s3_re_q[c]);
        s4_im_q[c] <= DenseW'(s3_im_q[c]);
      end
    end
    s4_kind_q <= s3_kind_q;
    s4_ant_q  <= s3_ant_q;
    s4_pos_q  <= s3_pos_q;
    s4_last_q <= s3_last_q;
  end

  // stage 5 and 6, PSS and SSS values to the DMRS scale
  kind_e s5_kind_q;
  logic s5_ant_q;
  logic [4:0] s5_pos_q;
  logic s5_last_q;
  logic signed [ScaleW-1:0] s5_re_q[2];
  logic signed [ScaleW-1:0] s5_im_q[2];
  dense_t s5_pass_re_q[2];
  dense_t s5_pass_im_q[2];
  kind_e s6_kind_q;
  logic s6_ant_q;
  logic [4:0] s6_pos_q;
  logic s6_last_q;
  dense_t s6_re_q[2];
  dense_t s6_im_q[2];

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < 2; c++) begin
      s5_re_q[c]      <= ScaleW'(s4_re_q[c]) * $signed(ScaleW'(Sqrt2));
      s5_im_q[c]      <= ScaleW'(s4_im_q[c]) * $signed(ScaleW'(Sqrt2));
      s5_pass_re_q[c] <= s4_re_q[c];
      s5_pass_im_q[c] <= s4_im_q[c];
      if (s5_kind_q == KindPss) begin
        s6_re_q[c] <= round_scale(s5_re_q[c]);
        s6_im_q[c] <= round_scale(s5_im_q[c]);
      end else begin
        s6_re_q[c] <= s5_pass_re_q[c];
        s6_im_q[c] <= s5_pass_im_q[c];
      end
    end
    s5_kind_q <= s4_kind_q;
    s5_ant_q  <= s4_ant_q;
    s5_pos_q  <= s4_pos_q;
    s5_last_q <= s4_last_q;
    s6_kind_q <= s5_kind_q;
    s6_ant_q  <= s5_ant_q;
    s6_pos_q  <= s5_pos_q;
    s6_last_q <= s5_last_q;
  end

  // pilot sums of the group, and the band pilots that take the PSS and SSS cell
  sum_t x_re_q[NumAnt][2];
  sum_t x_im_q[NumAnt][2];
  logic [1:0] in_band;
  logic [7:0] cell_sub[2];

  for (genvar c = 0; c < 2; c++) begin : g_band
    assign cell_sub[c] = {s6_pos_q, 3'd0} + 8'(4 * c) + 8'(v);
    assign in_band[c]  = cell_sub[c] >= 8'(BandLow) && cell_sub[c] <= 8'(BandHigh);
  end

  always_ff @(posedge clk_i) begin
    if (stage_valid_q[6]) begin
      for (int c = 0; c < 2; c++) begin
        unique case (s6_kind_q)
          KindSym1: begin
            x_re_q[s6_ant_q][c] <= SumW'(s6_re_q[c]);
            x_im_q[s6_ant_q][c] <= SumW'(s6_im_q[c]);
          end
          KindPss: begin
            if (in_band[c]) begin
              x_re_q[s6_ant_q][c] <= x_re_q[s6_ant_q][c] + SumW'(s6_re_q[c]);
              x_im_q[s6_ant_q][c] <= x_im_q[s6_ant_q][c] + SumW'(s6_im_q[c]);
            end
          end
          default: begin
            x_re_q[s6_ant_q][c] <= x_re_q[s6_ant_q][c] + SumW'(s6_re_q[c]);
            x_im_q[s6_ant_q][c] <= x_im_q[s6_ant_q][c] + SumW'(s6_im_q[c]);
          end
        endcase
      end
    end
  end

  // the group is complete one cycle after its last word, before the next group lands
  logic sum_valid_q;
  logic [4:0] sum_pos_q;

  always_ff @(posedge clk_i) begin
    sum_pos_q <= s6_pos_q;
  end

  for (genvar a = 0; a < NumAnt; a++) begin : g_sum_ant
    for (genvar c = 0; c < 2; c++) begin : g_sum_pilot
      assign sum_o[a][c] = {x_im_q[a][c], x_re_q[a][c]};
    end
  end

  // H2 = A + B and D2 = A - B when symbol 3 lands on A of symbol 1
  logic q1_valid_q;
  sum_t h2_re_q[2];
  sum_t h2_im_q[2];
  sum_t d2_re_q[2];
  sum_t d2_im_q[2];
  logic q2_valid_q;
  logic [SquareW-1:0] square_q[8];
  logic [PowerW-1:0] signal_q;
  logic [PowerW-1:0] noise_q;

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < 2; c++) begin
      h2_re_q[c] <= x_re_q[s6_ant_q][c] + SumW'(s6_re_q[c]);
      h2_im_q[c] <= x_im_q[s6_ant_q][c] + SumW'(s6_im_q[c]);
      d2_re_q[c] <= x_re_q[s6_ant_q][c] - SumW'(s6_re_q[c]);
      d2_im_q[c] <= x_im_q[s6_ant_q][c] - SumW'(s6_im_q[c]);
      square_q[4*c] <= SquareW'(h2_re_q[c] * h2_re_q[c]);
      square_q[4*c+1] <= SquareW'(h2_im_q[c] * h2_im_q[c]);
      square_q[4*c+2] <= SquareW'(d2_re_q[c] * d2_re_q[c]);
      square_q[4*c+3] <= SquareW'(d2_im_q[c] * d2_im_q[c]);
    end
    if (clear_i) begin
      signal_q <= '0;
      noise_q  <= '0;
    end else if (q2_valid_q) begin
      signal_q <= signal_q + PowerW'(square_q[0]) + PowerW'(square_q[1])
          + PowerW'(square_q[4]) + PowerW'(square_q[5]);
      noise_q <= noise_q + PowerW'(square_q[2]) + PowerW'(square_q[3])
          + PowerW'(square_q[6]) + PowerW'(square_q[7]);
    end
  end

  // valid pipeline, SSS words end at the gather
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
      sum_valid_q   <= 1'b0;
      q1_valid_q    <= 1'b0;
      q2_valid_q    <= 1'b0;
    end else if (flush_i || clear_i) begin
      stage_valid_q <= '0;
      sum_valid_q   <= 1'b0;
      q1_valid_q    <= 1'b0;
      q2_valid_q    <= 1'b0;
    end else begin
      stage_valid_q <= {stage_valid_q[Stages-1:1], in_valid_i && kind != KindSss};
      sum_valid_q   <= stage_valid_q[Stages] && s6_last_q;
      q1_valid_q    <= stage_valid_q[Stages] && s6_kind_q == KindSym3;
      q2_valid_q    <= q1_valid_q;
    end
  end

  assign sum_valid_o  = sum_valid_q;
  assign sum_pos_o    = sum_pos_q;
  assign signal_sum_o = signal_q;
  assign noise_sum_o  = noise_q;

  // assertions
  a_sym3_after_sym1 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(stage_valid_q[6] && s6_kind_q == KindSym3) || ($past(
      stage_valid_q[6] && s6_kind_q == KindSym1
  ) && $past(
      s6_ant_q
  ) == s6_ant_q))
  else $error("symbol 3 pilots without symbol 1 of the same antenna in the cycle before");

  a_last_ends_group :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(stage_valid_q[6] && s6_last_q) || s6_kind_q != KindSym1)
  else $error("group ended on a symbol-1 word");

endmodule
