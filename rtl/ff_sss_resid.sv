module ff_sss_resid #(
    localparam int unsigned ZW      = 34,
    localparam int unsigned QW      = 16,
    localparam int unsigned EnergyW = 40,
    localparam int unsigned PowerW  = 36
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       main_flush_i,
    input  logic                       main_start_i,
    input  logic                       main_load_i,
    input  logic                       main_enable_i,
    input  logic [        9:0]         main_nid_i,
    input  logic                       main_spare_i,
    input  logic                       pair_valid_i,
    input  logic [        1:0]         pair_index_i,
    input  logic                       pair_store_i,
    input  logic [        1:0][ZW-1:0] pair_re_i,
    input  logic [        1:0][ZW-1:0] pair_im_i,
    input  logic                       post_flush_i,
    input  logic                       post_start_i,
    input  logic [        9:0]         post_cancel_nid_i,
    input  logic [        9:0]         post_second_nid_i,
    input  logic                       post_valid_i,
    input  logic [        1:0][QW-1:0] post_re_i,
    input  logic [        1:0][QW-1:0] post_im_i,
    output logic                       out_valid_o,
    output logic [        1:0][QW-1:0] out_re_o,
    output logic [        1:0][QW-1:0] out_im_o,
    output logic [EnergyW-1:0]         energy_o,
    output logic                       post_busy_o,
    output logic                       post_done_o,
    output logic [ PowerW-1:0]         post_power_o,
    output logic [EnergyW-1:0]         post_energy_o
);

  localparam int unsigned WordRes = 8;
  localparam int unsigned Pairs = 4;
  localparam int unsigned Words = 16;
  localparam int unsigned WordW = 5;
  localparam int unsigned RW = QW + 1;
  localparam int unsigned SquareW = 2 * RW - 1;
  localparam int unsigned CorrW = 24;
  localparam int unsigned NarrowW = 19;
  localparam int unsigned NarrowShift = 5;
  localparam int unsigned TagW = WordRes + 2;
  localparam int unsigned TagPost = WordRes;
  localparam int unsigned TagLast = WordRes + 1;
  localparam int unsigned FlushGap = 4;

  localparam int unsigned QMagBits = 14;
  localparam int unsigned ShiftW = 5;

  typedef logic signed [ZW-1:0] z_t;
  typedef logic signed [QW-1:0] q_t;
  typedef logic signed [RW-1:0] r_t;
  typedef logic signed [CorrW-1:0] corr_t;

  logic [ZW-2:0] magnitude_q;
  logic [ShiftW-1:0] shift;
  logic q_valid_q;
  logic [1:0] q_index_q;
  logic [1:0][QW-1:0] q_re_q;
  logic [1:0][QW-1:0] q_im_q;

  // product shift from the scan sweep
  function automatic logic [ZW-2:0] magnitude(z_t value);
    return value[ZW-2:0] ^ {(ZW - 1) {value[ZW-1]}};
  endfunction

  // the retry with an excluded N_ID1 keeps one bit for the cancellation
  function automatic logic [ShiftW-1:0] shift_of(logic [ZW-2:0] bits, logic spare);
    logic [ShiftW-1:0] len;
    logic [ShiftW-1:0] limit;
    len = '0;
    for (int unsigned b = 0; b < ZW - 1; b++) begin
      if (bits[b]) begin
        len = ShiftW'(b + 1);
      end
    end
    limit = ShiftW'(QMagBits) - ShiftW'(spare);
    return (len > limit) ? len - limit : '0;
  endfunction

  // the shift leaves every value within 15 bits, so the upper bits are sign copies
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic q_t narrow(z_t value, logic [ShiftW-1:0] sh);
    z_t rounded;
    if (sh == '0) begin
      rounded = value;
    end else begin
      rounded = (value + (z_t'(1) <<< (sh - ShiftW'(1)))) >>> sh;
    end
    return q_t'(rounded);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      magnitude_q <= '0;
    end else if (main_start_i) begin
      magnitude_q <= '0;
    end else if (pair_valid_i && !pair_store_i) begin
      magnitude_q <= magnitude_q | magnitude(pair_re_i[0]) | magnitude(pair_re_i[1]) |
          magnitude(pair_im_i[0]) | magnitude(pair_im_i[1]);
    end
  end

  assign shift = shift_of(magnitude_q, main_spare_i);

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < 2; s++) begin
      q_re_q[s] <= narrow(pair_re_i[s], shift);
      q_im_q[s] <= narrow(pair_im_i[s], shift);
    end
    q_index_q <= pair_index_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      q_valid_q <= 1'b0;
    end else if (main_start_i || main_flush_i) begin
      q_valid_q <= 1'b0;
    end else begin
      q_valid_q <= pair_valid_i && pair_store_i;
    end
  end


  // pairs of the store sweep or of the replay, gathered into words of eight subcarriers
  logic pair_valid;
  logic [1:0] pair_index;
  logic [1:0][QW-1:0] pair_re;
  logic [1:0][QW-1:0] pair_im;
  logic [1:0] post_index_q;
  logic [7:0][1:0][QW-1:0] gather_q;
  logic [7:0][1:0][QW-1:0] word;
  logic word_valid_q;
  logic word_first_q;
  logic [7:0][1:0][QW-1:0] word_q;
  logic [WordW-1:0] words_q;
  logic [1:0] gap_q;
  logic tail_valid;
  logic post_mode_q;
  logic shared_flush;

  // the pipeline below serves whichever sequence entered it last
  assign shared_flush = (main_flush_i && !post_mode_q) || (post_flush_i && post_mode_q);

  assign pair_valid = q_valid_q || post_valid_i;
  assign pair_index = post_valid_i ? post_index_q : q_index_q;
  assign pair_re    = post_valid_i ? post_re_i : q_re_q;
  assign pair_im    = post_valid_i ? post_im_i : q_im_q;

  always_comb begin
    word = gather_q;
    for (int s = 0; s < 2; s++) begin
      word[{pair_index, 1'(s)}] = {pair_im[s], pair_re[s]};
    end
  end

  always_ff @(posedge clk_i) begin
    if (pair_valid) begin
      gather_q <= word;
    end
    if (pair_valid && pair_index == 2'(Pairs - 1)) begin
      word_q <= word;
    end else if (tail_valid) begin
      word_q <= '0;
    end
  end

  // after the sixteenth word a zero word lets the cancellation finish the last one
  assign tail_valid = words_q == WordW'(Words) && gap_q == 2'(FlushGap - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      post_index_q <= '0;
      word_valid_q <= 1'b0;
      word_first_q <= 1'b0;
      words_q      <= '0;
      gap_q        <= '0;
    end else if (shared_flush) begin
      post_index_q <= '0;
      word_valid_q <= 1'b0;
      word_first_q <= 1'b0;
      words_q      <= '0;
      gap_q        <= '0;
    end else begin
      if (post_start_i) begin
        post_index_q <= '0;
      end else if (post_valid_i) begin
        post_index_q <= post_index_q + 2'd1;
      end
      word_valid_q <= (pair_valid && pair_index == 2'(Pairs - 1)) || tail_valid;
      word_first_q <= pair_valid && pair_index == 2'(Pairs - 1) && words_q == '0;
      if (pair_valid && pair_index == 2'(Pairs - 1)) begin
        words_q <= words_q + WordW'(1);
        gap_q   <= '0;
      end else if (tail_valid) begin
        words_q <= '0;
      end else if (words_q == WordW'(Words)) begin
        gap_q <= gap_q + 2'd1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      post_mode_q <= 1'b0;
    end else if (post_start_i) begin
      post_mode_q <= 1'b1;
    end else if (q_valid_q) begin
      post_mode_q <= 1'b0;
    end
  end

  // sequences: the excluded cell for the store sweep, the best and second N_ID1 for the replay
  logic [7:0] main_negate;
  logic [7:0] cancel_negate;
  logic [7:0] second_negate;

  ff_dmrs_sss u_main_seq (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .load_i  (main_load_i),
      .nid_i   (main_nid_i),
      .step_i  (word_valid_q && !post_mode_q && !main_load_i),
      .negate_o(main_negate)
  );

  ff_dmrs_sss u_cancel_seq (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .load_i  (post_start_i),
      .nid_i   (post_cancel_nid_i),
      .step_i  (word_valid_q && post_mode_q && !post_start_i),
      .negate_o(cancel_negate)
  );

  ff_dmrs_sss u_second_seq (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .load_i  (post_start_i),
      .nid_i   (post_second_nid_i),
      .step_i  (word_valid_q && post_mode_q && !post_start_i),
      .negate_o(second_negate)
  );

  // cancellation
  logic cancel_valid;
  logic [TagW-1:0] cancel_tag;
  logic [7:0][1:0][RW-1:0] cancel_word;
  logic unused_ch;

  ff_sss_cancel #(
      .W    (QW),
      .NumCh(1),
      .TagW (TagW)
  ) u_cancel (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (shared_flush),
      .in_valid_i (word_valid_q),
      .in_ch_i    (1'b0),
      .in_first_i (word_first_q),
      .in_enable_i(post_mode_q || main_enable_i),
      .in_negate_i(post_mode_q ? cancel_negate : main_negate),
      .in_tag_i   ({words_q == WordW'(Words), post_mode_q, second_negate}),
      .in_word_i  (word_q),
      .out_valid_o(cancel_valid),
      .out_ch_o   (unused_ch),
      .out_tag_o  (cancel_tag),
      .out_word_o (cancel_word)
  );

  // back to subcarrier pairs
  logic ser_busy_q;
  logic [1:0] ser_index_q;
  logic [7:0][1:0][RW-1:0] ser_word_q;
  logic [TagW-1:0] ser_tag_q;
  logic ser_valid;
  logic ser_post;
  logic [1:0] ser_negate;
  r_t ser_re[2];
  r_t ser_im[2];

  // subcarrier 127 lies outside the sequence, and its cancelled value is dropped
  always_ff @(posedge clk_i) begin
    if (cancel_valid) begin
      ser_word_q <= cancel_word;
      ser_tag_q  <= cancel_tag;
      if (cancel_tag[TagLast]) begin
        ser_word_q[WordRes-1] <= '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ser_busy_q  <= 1'b0;
      ser_index_q <= '0;
    end else if (shared_flush) begin
      ser_busy_q  <= 1'b0;
      ser_index_q <= '0;
    end else if (cancel_valid) begin
      ser_busy_q  <= 1'b1;
      ser_index_q <= '0;
    end else if (ser_busy_q) begin
      ser_index_q <= ser_index_q + 2'd1;
      ser_busy_q  <= ser_index_q != 2'(Pairs - 1);
    end
  end

  assign ser_valid = ser_busy_q;
  assign ser_post  = ser_tag_q[TagPost];

  logic [WordRes-1:0] ser_second;

  assign ser_second = ser_tag_q[WordRes-1:0];

  for (genvar s = 0; s < 2; s++) begin : g_ser
    logic [2:0] element;
    logic [1:0][RW-1:0] value;

    assign element       = {ser_index_q, 1'(s)};
    assign value         = ser_word_q[element];
    assign ser_re[s]     = $signed(value[0]);
    assign ser_im[s]     = $signed(value[1]);
    assign ser_negate[s] = ser_second[element];
  end

  // the cancelled products of the store sweep keep within 16 bits, so the top bit is a sign copy
  for (genvar s = 0; s < 2; s++) begin : g_out
    assign out_re_o[s] = QW'(ser_re[s]);
    assign out_im_o[s] = QW'(ser_im[s]);
  end

  assign out_valid_o = ser_valid && !ser_post;

  // energies, of the store sweep into E and of the replay into E_2
  logic square_valid_q;
  logic square_post_q;
  logic [SquareW-1:0] square_q[4];
  logic sum_valid_q;
  logic sum_post_q;
  logic [SquareW:0] sum_q[2];
  logic [EnergyW-1:0] energy_q;
  logic [EnergyW-1:0] post_energy_q;

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < 2; s++) begin
      square_q[2*s]   <= SquareW'(ser_re[s] * ser_re[s]);
      square_q[2*s+1] <= SquareW'(ser_im[s] * ser_im[s]);
      sum_q[s]        <= (SquareW + 1)'(square_q[2*s]) + (SquareW + 1)'(square_q[2*s+1]);
    end
    square_post_q <= ser_post;
    sum_post_q    <= square_post_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      square_valid_q <= 1'b0;
      sum_valid_q    <= 1'b0;
      energy_q       <= '0;
    end else begin
      square_valid_q <= ser_valid && !(main_flush_i && !ser_post) && !(post_flush_i && ser_post);
      sum_valid_q    <= square_valid_q && !(main_flush_i && !square_post_q)
          && !(post_flush_i && square_post_q);
      if (main_start_i || main_flush_i) begin
        energy_q <= '0;
      end else if (sum_valid_q && !sum_post_q) begin
        energy_q <= energy_q + EnergyW'(sum_q[0]) + EnergyW'(sum_q[1]);
      end
    end
  end

  // replay: C_2 against the second N_ID1 and E_2
  logic [5:0] post_pairs_q;
  corr_t c2_re_q;
  corr_t c2_im_q;
  logic post_last_q;
  logic [2:0] post_done_q;
  logic signed [NarrowW-1:0] c2n_re_q;
  logic signed [NarrowW-1:0] c2n_im_q;
  logic [PowerW-1:0] power_q;
  logic post_busy_q;
  corr_t c2_round_re;
  corr_t c2_round_im;
  logic unused_round;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      post_pairs_q  <= '0;
      c2_re_q       <= '0;
      c2_im_q       <= '0;
      post_last_q   <= 1'b0;
      post_done_q   <= '0;
      post_energy_q <= '0;
      post_busy_q   <= 1'b0;
    end else if (post_flush_i) begin
      post_pairs_q  <= '0;
      c2_re_q       <= '0;
      c2_im_q       <= '0;
      post_last_q   <= 1'b0;
      post_done_q   <= '0;
      post_energy_q <= '0;
      post_busy_q   <= 1'b0;
    end else begin
      post_last_q <= 1'b0;
      post_done_q <= {post_done_q[1:0], post_last_q};
      if (post_start_i) begin
        post_pairs_q  <= '0;
        c2_re_q       <= '0;
        c2_im_q       <= '0;
        post_energy_q <= '0;
        post_busy_q   <= 1'b1;
      end else begin
        if (ser_valid && ser_post) begin
          post_pairs_q <= post_pairs_q + 6'd1;
          post_last_q <= post_pairs_q == '1;
          c2_re_q      <= c2_re_q + (ser_negate[0] ? -CorrW'(ser_re[0]) : CorrW'(ser_re[0]))
              + (ser_negate[1] ? -CorrW'(ser_re[1]) : CorrW'(ser_re[1]));
          c2_im_q      <= c2_im_q + (ser_negate[0] ? -CorrW'(ser_im[0]) : CorrW'(ser_im[0]))
              + (ser_negate[1] ? -CorrW'(ser_im[1]) : CorrW'(ser_im[1]));
        end
        if (sum_valid_q && sum_post_q) begin
          post_energy_q <= post_energy_q + EnergyW'(sum_q[0]) + EnergyW'(sum_q[1]);
        end
        if (post_done_q[2]) begin
          post_busy_q <= 1'b0;
        end
      end
    end
  end

  // the energy of the last pair lands two cycles after it, with the power of C_2
  assign c2_round_re  = c2_re_q + CorrW'(1 << (NarrowShift - 1));
  assign c2_round_im  = c2_im_q + CorrW'(1 << (NarrowShift - 1));
  assign unused_round = ^{c2_round_re[NarrowShift-1:0], c2_round_im[NarrowShift-1:0], unused_ch};

  always_ff @(posedge clk_i) begin
    c2n_re_q <= c2_round_re[CorrW-1:NarrowShift];
    c2n_im_q <= c2_round_im[CorrW-1:NarrowShift];
    power_q  <= PowerW'(c2n_re_q * c2n_re_q) + PowerW'(c2n_im_q * c2n_im_q);
  end

  assign energy_o      = energy_q;
  assign post_busy_o   = post_busy_q;
  assign post_done_o   = post_done_q[2];
  assign post_power_o  = power_q;
  assign post_energy_o = post_energy_q;

  // assertions
  function automatic logic q_in_range(q_t value);
    return value <= q_t'(1 << QMagBits) && value >= -q_t'(1 << QMagBits);
  endfunction

  a_q_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !q_valid_q || (q_in_range(
      q_re_q[0]
  ) && q_in_range(
      q_re_q[1]
  ) && q_in_range(
      q_im_q[0]
  ) && q_in_range(
      q_im_q[1]
  )))
  else $error("product shift left a value outside 15 bits");

  a_one_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(q_valid_q && post_valid_i))
  else $error("store sweep and replay pairs in the same cycle");

  a_no_store_sweep_in_replay :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(q_valid_q && post_mode_q && (
      word_valid_q || cancel_valid || ser_busy_q)))
  else $error("store sweep while the replay is still in the cancellation");

  a_serializer_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !cancel_valid || !ser_busy_q || ser_index_q == 2'(Pairs - 1))
  else $error("cancelled word arrived before the previous one was split");

  a_store_sweep_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !out_valid_o || (
      ser_re[0] == r_t'($signed(
      out_re_o[0]
  )) && ser_im[0] == r_t'($signed(
      out_im_o[0]
  )) && ser_re[1] == r_t'($signed(
      out_re_o[1]
  )) && ser_im[1] == r_t'($signed(
      out_im_o[1]
  ))))
  else $error("cancelled product outside 16 bits");

endmodule
