module ff_dmrs_own #(
    localparam int unsigned NumHyp  = ff_dmrs_pkg::NumHyp,
    localparam int unsigned ValW    = 16,
    localparam int unsigned CellW   = 18,
    localparam int unsigned CorrW   = 26,
    localparam int unsigned EnergyW = 48,
    localparam int unsigned BandPos = 16
) (
    input  logic                                                            clk_i,
    input  logic                                                            rst_ni,
    input  logic                                                            flush_i,
    input  logic                                                            clear_i,
    input  logic [        9:0]                                              nid_i,
    input  logic [        9:0]                                              excluded_nid_i,
    input  logic [        1:0]                                              v_i,
    input  logic                                                            in_valid_i,
    input  logic [        1:0]                                              in_part_i,
    input  logic [        1:0]                                              in_slot_i,
    input  logic [        4:0]                                              in_pos_i,
    input  logic [        7:0][        1:0][ValW-1:0]                       in_word_i,
    input  logic [ NumHyp-1:0][        3:0]                                 gen_sym1_i,
    input  logic [ NumHyp-1:0][        3:0]                                 gen_sym3_i,
    output logic [ NumHyp-1:0][        1:0][     1:0][CorrW-1:0]            corr_o,
    output logic [EnergyW-1:0]                                              energy_o,
    output logic [        1:0][BandPos-1:0][     1:0][      1:0][CellW-1:0] cell_o
);

  localparam int unsigned NumAnt = 2;
  localparam int unsigned WordRes = 8;
  localparam int unsigned ExtRes = WordRes + 2;
  localparam int unsigned EW = ValW + 1;
  localparam int unsigned ProdW = ValW + CellW;
  localparam int unsigned AntW = ProdW + 1;
  localparam int unsigned VW = 32;
  localparam int unsigned NarrowW = 20;
  localparam int unsigned NarrowShift = 12;
  localparam int unsigned TermW = NarrowW + 1;
  localparam int unsigned SquareW = 2 * NarrowW - 1;
  localparam int unsigned Delay = 6;
  localparam int unsigned FirstPos = 7;
  localparam int unsigned LastPos = 22;
  localparam int unsigned BandLow = 57;
  localparam int unsigned BandHigh = 181;
  localparam logic [1:0] PartInter = 2'd0;
  localparam logic [1:0] PartSss = 2'd2;

  typedef logic signed [EW-1:0] e_t;
  typedef logic signed [CellW-1:0] cell_t;
  typedef logic signed [NarrowW-1:0] narrow_t;
  typedef logic signed [CorrW-1:0] corr_t;
  typedef logic [1:0][CellW-1:0] ccell_t;
  typedef logic [1:0][ValW-1:0] cval_t;

  // V' times conj(r), r = (1 - 2c0) + j(1 - 2c1)
  function automatic logic [1:0][TermW-1:0] despread(narrow_t re, narrow_t im, logic [1:0] bits);
    logic signed [TermW-1:0] vr;
    logic signed [TermW-1:0] vi;
    vr = TermW'(re);
    vi = TermW'(im);
    return {
      (bits[0] ? -vi : vi) - (bits[1] ? -vr : vr), (bits[0] ? -vr : vr) + (bits[1] ? -vi : vi)
    };
  endfunction

  // the rounded value fits the narrow type, so the upper bits are sign copies
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic narrow_t narrow(logic signed [VW-1:0] value);
    logic signed [VW-1:0] rounded;
    rounded = (value + VW'(1 << (NarrowShift - 1))) >>> NarrowShift;
    return narrow_t'(rounded);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic sss_word;
  logic sym_word;
  logic in_ant;

  assign sss_word = in_valid_i && in_part_i == PartSss;
  assign sym_word = in_valid_i && in_part_i == PartInter;
  assign in_ant   = in_slot_i[0];

  // SSS of the cell and of the excluded cell, one position for both antennas
  logic [WordRes-1:0] own_negate;
  logic [WordRes-1:0] excluded_negate;

  ff_dmrs_sss u_own_seq (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .load_i  (clear_i),
      .nid_i   (nid_i),
      .step_i  (sss_word && in_ant && !clear_i),
      .negate_o(own_negate)
  );

  ff_dmrs_sss u_excluded_seq (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .load_i  (clear_i),
      .nid_i   (excluded_nid_i),
      .step_i  (sss_word && in_ant && !clear_i),
      .negate_o(excluded_negate)
  );

  // subcarrier 183 of the last SSS word does not belong to the sequence
  logic [7:0][1:0][ValW-1:0] sss_in;

  always_comb begin
    sss_in = in_word_i;
    if (in_pos_i == 5'(LastPos)) begin
      sss_in[WordRes-1] = '0;
    end
  end

  logic cancel_valid;
  logic cancel_ant;
  logic [WordRes-1:0] cancel_negate;
  logic [7:0][1:0][EW-1:0] cancel_word;

  ff_sss_cancel #(
      .W    (ValW),
      .NumCh(NumAnt),
      .TagW (WordRes)
  ) u_cancel (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i || clear_i),
      .in_valid_i (sss_word && !clear_i),
      .in_ch_i    (in_ant),
      .in_first_i (in_pos_i == 5'(FirstPos)),
      .in_enable_i(1'b1),
      .in_negate_i(excluded_negate),
      .in_tag_i   (own_negate),
      .in_word_i  (sss_in),
      .out_valid_o(cancel_valid),
      .out_ch_o   (cancel_ant),
      .out_tag_o  (cancel_negate),
      .out_word_o (cancel_word)
  );

  // own SSS values s = d e, and the cells of the position before the arriving one
  e_t s_new[2][WordRes];
  e_t cur_q[NumAnt][2][WordRes];
  e_t nxt_q[NumAnt][2][WordRes];
  e_t ext[2][ExtRes];
  cell_t cell_q[NumAnt][2][2];
  logic [4:0] cell_pos_q[NumAnt];
  ccell_t store_q[NumAnt][BandPos][2];
  logic [3:0] store_index;

  for (genvar e = 0; e < WordRes; e++) begin : g_own
    for (genvar q = 0; q < 2; q++) begin : g_part
      assign s_new[q][e] = cancel_negate[e] ? -$signed(
          cancel_word[e][q]
      ) : $signed(
          cancel_word[e][q]
      );
    end
  end

  always_comb begin
    for (int q = 0; q < 2; q++) begin
      ext[q][0] = cur_q[cancel_ant][q][WordRes-1];
      for (int e = 0; e < WordRes; e++) begin
        ext[q][e+1] = nxt_q[cancel_ant][q][e];
      end
      ext[q][ExtRes-1] = s_new[q][0];
    end
  end

  assign store_index = 4'(cell_pos_q[cancel_ant] - 5'(FirstPos - 1));

  // three subcarriers around each pilot of the word
  cell_t cell_new[2][2];

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      for (int q = 0; q < 2; q++) begin
        cell_new[c][q] = '0;
        for (int vv = 0; vv < 4; vv++) begin
          if (v_i == 2'(vv)) begin
            cell_new[c][q] = CellW'(ext[q][4*c+vv]) + CellW'(ext[q][4*c+vv+1])
                + CellW'(ext[q][4*c+vv+2]);
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (clear_i) begin
      for (int a = 0; a < NumAnt; a++) begin
        for (int q = 0; q < 2; q++) begin
          for (int e = 0; e < WordRes; e++) begin
            cur_q[a][q][e] <= '0;
            nxt_q[a][q][e] <= '0;
          end
        end
        cell_pos_q[a] <= 5'(FirstPos - 2);
      end
    end else if (cancel_valid) begin
      for (int q = 0; q < 2; q++) begin
        for (int c = 0; c < 2; c++) begin
          cell_q[cancel_ant][c][q] <= cell_new[c][q];
        end
        for (int e = 0; e < WordRes; e++) begin
          cur_q[cancel_ant][q][e] <= nxt_q[cancel_ant][q][e];
          nxt_q[cancel_ant][q][e] <= s_new[q][e];
        end
      end
      cell_pos_q[cancel_ant] <= cell_pos_q[cancel_ant] + 5'd1;
    end
  end

  // the cells of the band positions wait for the channel sweep
  always_ff @(posedge clk_i) begin
    if (cancel_valid && cell_pos_q[cancel_ant] >= 5'(FirstPos - 1)
        && cell_pos_q[cancel_ant] < 5'(LastPos)) begin
      for (int c = 0; c < 2; c++) begin
        for (int q = 0; q < 2; q++) begin
          store_q[cancel_ant][store_index][c][q] <= cell_new[c][q];
        end
      end
    end
  end

  for (genvar a = 0; a < NumAnt; a++) begin : g_store_ant
    for (genvar p = 0; p < BandPos; p++) begin : g_store_pos
      for (genvar c = 0; c < 2; c++) begin : g_store_pilot
        assign cell_o[a][p][c] = store_q[a][p][c];
      end
    end
  end

  // pilots wait until the cells of their position are formed
  logic [Delay-1:0] dl_valid_q;
  logic dl_sym3_q[Delay];
  logic dl_ant_q[Delay];
  logic [4:0] dl_pos_q[Delay];
  cval_t dl_pilot_q[Delay][2];
  logic [NumHyp-1:0][3:0] dl_bits_q[Delay];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dl_valid_q <= '0;
    end else if (flush_i || clear_i) begin
      dl_valid_q <= '0;
    end else begin
      dl_valid_q <= {dl_valid_q[Delay-2:0], sym_word};
    end
  end

  always_ff @(posedge clk_i) begin
    dl_sym3_q[0]     <= in_slot_i[1];
    dl_ant_q[0]      <= in_slot_i[0];
    dl_pos_q[0]      <= in_pos_i;
    dl_pilot_q[0][0] <= in_word_i[{1'b0, v_i}];
    dl_pilot_q[0][1] <= in_word_i[{1'b1, v_i}];
    dl_bits_q[0]     <= in_slot_i[1] ? gen_sym3_i : gen_sym1_i;
    for (int s = 1; s < Delay; s++) begin
      dl_sym3_q[s] <= dl_sym3_q[s-1];
      dl_ant_q[s] <= dl_ant_q[s-1];
      dl_pos_q[s] <= dl_pos_q[s-1];
      dl_pilot_q[s][0] <= dl_pilot_q[s-1][0];
      dl_pilot_q[s][1] <= dl_pilot_q[s-1][1];
      dl_bits_q[s] <= dl_bits_q[s-1];
    end
  end

  // y times conj(S) per antenna, antenna 1 follows antenna 0 in the next cycle
  logic p_ant;
  logic [1:0] p_band;
  logic signed [ProdW-1:0] prod_q[2][4];
  logic m_valid_q;
  logic m_ant_q;
  logic m_sym3_q;
  logic [1:0] m_band_q;
  logic [NumHyp-1:0][3:0] m_bits_q;
  logic signed [AntW-1:0] ant_re_q[2];
  logic signed [AntW-1:0] ant_im_q[2];
  logic a_valid_q;
  logic a_ant_q;
  logic a_sym3_q;
  logic [1:0] a_band_q;
  logic [NumHyp-1:0][3:0] a_bits_q;
  logic signed [AntW-1:0] ant0_re_q[2];
  logic signed [AntW-1:0] ant0_im_q[2];
  logic signed [VW-1:0] v_re_q[2];
  logic signed [VW-1:0] v_im_q[2];
  logic s_valid_q;
  logic s_sym3_q;
  logic [1:0] s_band_q;
  logic [NumHyp-1:0][3:0] s_bits_q;
  narrow_t vn_re_q[2];
  narrow_t vn_im_q[2];
  logic n_valid_q;
  logic n_sym3_q;
  logic [NumHyp-1:0][3:0] n_bits_q;

  assign p_ant = dl_ant_q[Delay-1];

  for (genvar c = 0; c < 2; c++) begin : g_band
    logic [7:0] sub;

    assign sub       = {dl_pos_q[Delay-1], 3'd0} + 8'(4 * c) + 8'(v_i);
    assign p_band[c] = sub >= 8'(BandLow) && sub <= 8'(BandHigh);
  end

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < 2; c++) begin
      prod_q[c][0] <= $signed(dl_pilot_q[Delay-1][c][0]) * cell_q[p_ant][c][0];
      prod_q[c][1] <= $signed(dl_pilot_q[Delay-1][c][1]) * cell_q[p_ant][c][1];
      prod_q[c][2] <= $signed(dl_pilot_q[Delay-1][c][1]) * cell_q[p_ant][c][0];
      prod_q[c][3] <= $signed(dl_pilot_q[Delay-1][c][0]) * cell_q[p_ant][c][1];
    end
    m_ant_q  <= p_ant;
    m_sym3_q <= dl_sym3_q[Delay-1];
    m_band_q <= p_band;
    m_bits_q <= dl_bits_q[Delay-1];

    for (int c = 0; c < 2; c++) begin
      ant_re_q[c] <= AntW'(prod_q[c][0]) + AntW'(prod_q[c][1]);
      ant_im_q[c] <= AntW'(prod_q[c][2]) - AntW'(prod_q[c][3]);
    end
    a_ant_q  <= m_ant_q;
    a_sym3_q <= m_sym3_q;
    a_band_q <= m_band_q;
    a_bits_q <= m_bits_q;

    for (int c = 0; c < 2; c++) begin
      if (a_valid_q && !a_ant_q) begin
        ant0_re_q[c] <= ant_re_q[c];
        ant0_im_q[c] <= ant_im_q[c];
      end
      v_re_q[c] <= VW'(ant0_re_q[c]) + VW'(ant_re_q[c]);
      v_im_q[c] <= VW'(ant0_im_q[c]) + VW'(ant_im_q[c]);
    end
    s_sym3_q <= a_sym3_q;
    s_band_q <= a_band_q;
    s_bits_q <= a_bits_q;

    for (int c = 0; c < 2; c++) begin
      vn_re_q[c] <= s_band_q[c] ? narrow(v_re_q[c]) : '0;
      vn_im_q[c] <= s_band_q[c] ? narrow(v_im_q[c]) : '0;
    end
    n_sym3_q <= s_sym3_q;
    n_bits_q <= s_bits_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_valid_q <= 1'b0;
      a_valid_q <= 1'b0;
      s_valid_q <= 1'b0;
      n_valid_q <= 1'b0;
    end else if (flush_i || clear_i) begin
      m_valid_q <= 1'b0;
      a_valid_q <= 1'b0;
      s_valid_q <= 1'b0;
      n_valid_q <= 1'b0;
    end else begin
      m_valid_q <= dl_valid_q[Delay-1];
      a_valid_q <= m_valid_q;
      s_valid_q <= a_valid_q && a_ant_q;
      n_valid_q <= s_valid_q;
    end
  end

  // coherent sums of the eight hypotheses
  corr_t own_re_q[NumHyp][2];
  corr_t own_im_q[NumHyp][2];

  for (genvar h = 0; h < NumHyp; h++) begin : g_hyp
    logic [1:0][TermW-1:0] term0;
    logic [1:0][TermW-1:0] term1;

    assign term0 = despread(vn_re_q[0], vn_im_q[0], n_bits_q[h][1:0]);
    assign term1 = despread(vn_re_q[1], vn_im_q[1], n_bits_q[h][3:2]);

    always_ff @(posedge clk_i) begin
      if (clear_i) begin
        for (int l = 0; l < 2; l++) begin
          own_re_q[h][l] <= '0;
          own_im_q[h][l] <= '0;
        end
      end else if (n_valid_q) begin
        own_re_q[h][n_sym3_q] <= own_re_q[h][n_sym3_q] + CorrW'($signed(
            term0[0]
        )) + CorrW'($signed(
            term1[0]
        ));
        own_im_q[h][n_sym3_q] <= own_im_q[h][n_sym3_q] + CorrW'($signed(
            term0[1]
        )) + CorrW'($signed(
            term1[1]
        ));
      end
    end

    for (genvar l = 0; l < 2; l++) begin : g_sym
      assign corr_o[h][l] = {own_im_q[h][l], own_re_q[h][l]};
    end
  end

  // E_F, twice the power of V' because |r|^2 is 2
  logic [SquareW-1:0] square_q[4];
  logic q_valid_q;
  logic [SquareW:0] pair_q[2];
  logic r_valid_q;
  logic [EnergyW-1:0] energy_q;

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < 2; c++) begin
      square_q[2*c]   <= SquareW'(vn_re_q[c] * vn_re_q[c]);
      square_q[2*c+1] <= SquareW'(vn_im_q[c] * vn_im_q[c]);
      pair_q[c]       <= (SquareW + 1)'(square_q[2*c]) + (SquareW + 1)'(square_q[2*c+1]);
    end
    if (clear_i) begin
      energy_q <= '0;
    end else if (r_valid_q) begin
      energy_q <= energy_q + (EnergyW'(pair_q[0]) << 1) + (EnergyW'(pair_q[1]) << 1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      q_valid_q <= 1'b0;
      r_valid_q <= 1'b0;
    end else if (flush_i || clear_i) begin
      q_valid_q <= 1'b0;
      r_valid_q <= 1'b0;
    end else begin
      q_valid_q <= n_valid_q;
      r_valid_q <= q_valid_q;
    end
  end

  assign energy_o = energy_q;

  // assertions
  a_cells_of_the_position :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !dl_valid_q[Delay-1] || cell_pos_q[p_ant] == dl_pos_q[Delay-1])
  else $error("pilots met the cells of another position");

  a_antennas_adjacent :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(a_valid_q && a_ant_q) || $past(
      a_valid_q && !a_ant_q
  ))
  else $error("antenna 1 products without antenna 0 in the cycle before");

endmodule
