module ff_dmrs_chan #(
    localparam int unsigned ValW   = 16,
    localparam int unsigned RotW   = 19,
    localparam int unsigned Pilots = 60,
    localparam int unsigned PowerW = 44
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  logic                                              clear_i,
    input  logic [       1:0]                                 v_i,
    input  logic [       1:0][  RotW-1:0]                     rot_i,
    input  logic                                              in_valid_i,
    input  logic [       1:0]                                 in_slot_i,
    input  logic [       4:0]                                 in_pos_i,
    input  logic [       7:0][       1:0][ValW-1:0]           in_word_i,
    input  logic [       3:0]                                 gen_sym1_i,
    input  logic [       3:0]                                 gen_sym3_i,
    output logic [       1:0][Pilots-1:0][     1:0][ValW-1:0] h_o,
    output logic [PowerW-1:0]                                 signal_sum_o,
    output logic [PowerW-1:0]                                 noise_sum_o
);

  localparam int unsigned NumAnt = 2;
  localparam int unsigned PilotW = ValW + 1;
  localparam int unsigned ProdW = PilotW + RotW;
  localparam int unsigned RotShift = 14;
  localparam int unsigned EstW = 18;
  localparam int unsigned SumW = EstW + 1;
  localparam int unsigned SquareW = 2 * SumW;

  typedef logic signed [ValW-1:0] val_t;
  typedef logic signed [PilotW-1:0] pilot_t;
  typedef logic signed [ProdW-1:0] prod_t;
  typedef logic signed [EstW-1:0] est_t;
  typedef logic signed [SumW-1:0] sum_t;
  typedef logic [1:0][ValW-1:0] cval_t;

  // y times conj(r), r = (1 - 2c0) + j(1 - 2c1)
  function automatic logic [1:0][PilotW-1:0] despread(cval_t y, logic [1:0] bits);
    pilot_t yr;
    pilot_t yi;
    pilot_t sr;
    pilot_t si;
    yr = PilotW'($signed(y[0]));
    yi = PilotW'($signed(y[1]));
    sr = bits[0] ? -yr : yr;
    si = bits[1] ? -yi : yi;
    // real yr sr + yi si, imaginary yi sr - yr si
    return {(bits[0] ? -yi : yi) - (bits[1] ? -yr : yr), sr + si};
  endfunction

  // the rounded value fits the narrow type, so the upper bits are sign copies
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic est_t round_rot(prod_t value);
    prod_t rounded;
    rounded = (value + ProdW'(1 << (RotShift - 1))) >>> RotShift;
    return est_t'(rounded);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic val_t half_sat(sum_t value);
    sum_t half;
    half = (value + SumW'(1)) >>> 1;
    if (half > $signed(SumW'(32767))) begin
      return val_t'(32767);
    end else if (half < -$signed(SumW'(32768))) begin
      return val_t'(-32768);
    end
    return val_t'(half);
  endfunction

  cval_t sym1_q[NumAnt][2];
  logic [3:0] bits1_q;
  logic s1_valid_q;
  logic s1_ant_q;
  logic [4:0] s1_pos_q;
  logic [1:0][PilotW-1:0] p1_q[2];
  logic [1:0][PilotW-1:0] p3_q[2];

  prod_t prod_q[2][8];
  logic s2_valid_q;
  logic s2_ant_q;
  logic [4:0] s2_pos_q;
  est_t a_re_q[2];
  est_t a_im_q[2];
  est_t b_re_q[2];
  est_t b_im_q[2];
  logic s3_valid_q;
  logic s3_ant_q;
  logic [4:0] s3_pos_q;
  sum_t h2_re_q[2];
  sum_t h2_im_q[2];
  sum_t d2_re_q[2];
  sum_t d2_im_q[2];
  logic s4_valid_q;
  logic s4_ant_q;
  logic [4:0] s4_pos_q;
  logic [SquareW-1:0] square_q[8];
  logic s5_valid_q;
  logic [PowerW-1:0] signal_q;
  logic [PowerW-1:0] noise_q;
  cval_t h_q[NumAnt][Pilots];
  logic signed [RotW-1:0] rot_re;
  logic signed [RotW-1:0] rot_im;

  assign rot_re = $signed(rot_i[0]);
  assign rot_im = $signed(rot_i[1]);

  // slots per word: symbol 1 then symbol 3 of antenna 0, then of antenna 1
  always_ff @(posedge clk_i) begin
    if (in_valid_i && !in_slot_i[0]) begin
      sym1_q[in_slot_i[1]][0] <= in_word_i[{1'b0, v_i}];
      sym1_q[in_slot_i[1]][1] <= in_word_i[{1'b1, v_i}];
      bits1_q <= gen_sym1_i;
    end
    if (in_valid_i && in_slot_i[0]) begin
      for (int k = 0; k < 2; k++) begin
        p1_q[k] <= despread(sym1_q[in_slot_i[1]][k], bits1_q[2*k+:2]);
        p3_q[k] <= despread(in_word_i[{1'(k), v_i}], gen_sym3_i[2*k+:2]);
      end
    end
    s1_ant_q <= in_slot_i[1];
    s1_pos_q <= in_pos_i;
  end

  // A = P1 w and B = P3 conj(w)
  always_ff @(posedge clk_i) begin
    for (int k = 0; k < 2; k++) begin
      prod_q[k][0] <= $signed(p1_q[k][0]) * rot_re;
      prod_q[k][1] <= $signed(p1_q[k][1]) * rot_im;
      prod_q[k][2] <= $signed(p1_q[k][0]) * rot_im;
      prod_q[k][3] <= $signed(p1_q[k][1]) * rot_re;
      prod_q[k][4] <= $signed(p3_q[k][0]) * rot_re;
      prod_q[k][5] <= $signed(p3_q[k][1]) * rot_im;
      prod_q[k][6] <= $signed(p3_q[k][1]) * rot_re;
      prod_q[k][7] <= $signed(p3_q[k][0]) * rot_im;
    end
    s2_ant_q <= s1_ant_q;
    s2_pos_q <= s1_pos_q;
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < 2; k++) begin
      a_re_q[k] <= round_rot(prod_q[k][0] - prod_q[k][1]);
      a_im_q[k] <= round_rot(prod_q[k][2] + prod_q[k][3]);
      b_re_q[k] <= round_rot(prod_q[k][4] + prod_q[k][5]);
      b_im_q[k] <= round_rot(prod_q[k][6] - prod_q[k][7]);
    end
    s3_ant_q <= s2_ant_q;
    s3_pos_q <= s2_pos_q;
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < 2; k++) begin
      h2_re_q[k] <= SumW'(a_re_q[k]) + SumW'(b_re_q[k]);
      h2_im_q[k] <= SumW'(a_im_q[k]) + SumW'(b_im_q[k]);
      d2_re_q[k] <= SumW'(a_re_q[k]) - SumW'(b_re_q[k]);
      d2_im_q[k] <= SumW'(a_im_q[k]) - SumW'(b_im_q[k]);
    end
    s4_ant_q <= s3_ant_q;
    s4_pos_q <= s3_pos_q;
  end

  // stored estimate and power sums
  always_ff @(posedge clk_i) begin
    if (s4_valid_q) begin
      for (int k = 0; k < 2; k++) begin
        h_q[s4_ant_q][{s4_pos_q, 1'(k)}] <= {half_sat(h2_im_q[k]), half_sat(h2_re_q[k])};
      end
    end
    for (int k = 0; k < 2; k++) begin
      square_q[4*k]   <= SquareW'(h2_re_q[k] * h2_re_q[k]);
      square_q[4*k+1] <= SquareW'(h2_im_q[k] * h2_im_q[k]);
      square_q[4*k+2] <= SquareW'(d2_re_q[k] * d2_re_q[k]);
      square_q[4*k+3] <= SquareW'(d2_im_q[k] * d2_im_q[k]);
    end
    if (clear_i) begin
      signal_q <= '0;
      noise_q  <= '0;
    end else if (s5_valid_q) begin
      signal_q <= signal_q + PowerW'(square_q[0]) + PowerW'(square_q[1])
          + PowerW'(square_q[4]) + PowerW'(square_q[5]);
      noise_q <= noise_q + PowerW'(square_q[2]) + PowerW'(square_q[3])
          + PowerW'(square_q[6]) + PowerW'(square_q[7]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= '0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
      s5_valid_q <= 1'b0;
    end else if (clear_i) begin
      s1_valid_q <= '0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
      s5_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= in_valid_i && in_slot_i[0];
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
      s4_valid_q <= s3_valid_q;
      s5_valid_q <= s4_valid_q;
    end
  end

  for (genvar a = 0; a < NumAnt; a++) begin : g_ant
    for (genvar j = 0; j < Pilots; j++) begin : g_pilot
      assign h_o[a][j] = h_q[a][j];
    end
  end
  assign signal_sum_o = signal_q;
  assign noise_sum_o  = noise_q;

  // assertions
  a_pilot_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !s4_valid_q || s4_pos_q < 5'(Pilots / 2))
  else $error("pilot index out of range");

endmodule
