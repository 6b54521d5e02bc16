module ff_dmrs_eq #(
    localparam int unsigned ValW   = 16,
    localparam int unsigned RotW   = 19,
    localparam int unsigned Pilots = 60,
    localparam int unsigned SoftW  = 6
) (
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    input  logic                                               flush_i,
    input  logic        [ 1:0]                                 v_i,
    input  logic        [ 1:0][  RotW-1:0]                     rot_i,
    input  logic signed [ 6:0]                                 scale_shift_i,
    input  logic        [15:0]                                 scale_recip_i,
    input  logic        [ 1:0][Pilots-1:0][     1:0][ValW-1:0] h_i,
    input  logic                                               in_valid_i,
    input  logic        [ 1:0]                                 in_sym_i,
    input  logic                                               in_ant_i,
    input  logic        [ 4:0]                                 in_pos_i,
    input  logic        [ 7:0][       1:0][ValW-1:0]           in_word_i,
    output logic                                               out_valid_o,
    output logic        [ 1:0][ SoftW-1:0]                     out_soft_o
);

  localparam int unsigned NumAnt = 2;
  localparam int unsigned WordRes = 8;
  localparam int unsigned IndexW = 6;
  localparam int unsigned SubW = 8;
  localparam int unsigned InterpW = ValW + 3;
  localparam int unsigned ProdW = 2 * ValW;
  localparam int unsigned CombW = ProdW + 2;
  localparam int unsigned NarrowShift = 12;
  localparam int unsigned NarrowW = CombW - NarrowShift;
  localparam int unsigned RotProdW = NarrowW + RotW;
  localparam int unsigned RotShift = 14;
  localparam int unsigned ScaledW = 15;
  localparam int unsigned ScaleFrac = 22;
  localparam int unsigned ScaleLimit = 8192;
  localparam int unsigned WideW = NarrowW + 32;
  localparam int unsigned SoftProdW = ScaledW + 16;
  localparam int signed SoftMax = 31;
  localparam int unsigned LastPilot = Pilots - 1;
  localparam int unsigned LastPilotSub = 236;
  localparam int unsigned Stages = 8;

  typedef logic signed [ValW-1:0] val_t;
  typedef logic [1:0][ValW-1:0] cval_t;
  typedef logic signed [NarrowW-1:0] narrow_t;
  typedef logic signed [ScaledW-1:0] scaled_t;

  function automatic scaled_t scale(narrow_t value, logic signed [6:0] left);
    logic signed [WideW-1:0] wide;
    if (left >= 0) begin
      wide = WideW'(value) <<< left;
    end else begin
      wide = WideW'(value) >>> (-left);
    end
    if (wide > $signed(WideW'(ScaleLimit))) begin
      return scaled_t'(ScaleLimit);
    end else if (wide < -$signed(WideW'(ScaleLimit))) begin
      return -scaled_t'(ScaleLimit);
    end
    return scaled_t'(wide);
  endfunction

  function automatic logic [SoftW-1:0] to_soft(logic signed [SoftProdW:0] product);
    logic signed [SoftProdW:0] value;
    value = (product + (SoftProdW + 1)'(1 << (ScaleFrac - 1))) >>> ScaleFrac;
    if (value > $signed((SoftProdW + 1)'(SoftMax))) begin
      return SoftW'(SoftMax);
    end else if (value < -$signed((SoftProdW + 1)'(SoftMax))) begin
      return SoftW'(-SoftMax);
    end
    return SoftW'(value);
  endfunction

  // word hold and element walk
  cval_t ant0_q[WordRes];
  cval_t word_q[NumAnt][WordRes];
  logic [Stages:1] stage_valid_q;
  logic walk_q;
  logic [2:0] elem_q;
  logic [1:0] sym_q;
  logic [4:0] pos_q;
  logic [1:0] v;

  assign v = v_i;

  always_ff @(posedge clk_i) begin
    for (int e = 0; e < WordRes; e++) begin
      if (in_valid_i && !in_ant_i) begin
        ant0_q[e] <= in_word_i[e];
      end
      if (in_valid_i && in_ant_i) begin
        word_q[0][e] <= ant0_q[e];
        word_q[1][e] <= in_word_i[e];
      end
    end
    if (in_valid_i && in_ant_i) begin
      sym_q <= in_sym_i;
      pos_q <= in_pos_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_q <= 1'b0;
      elem_q <= '0;
    end else if (flush_i) begin
      walk_q <= 1'b0;
      elem_q <= '0;
    end else if (in_valid_i && in_ant_i) begin
      walk_q <= 1'b1;
      elem_q <= '0;
    end else if (walk_q) begin
      elem_q <= elem_q + 3'd1;
      walk_q <= elem_q != 3'(WordRes - 1);
    end
  end

  // stage 1, pilot neighbours of the element
  logic [SubW-1:0] sub;
  logic [SubW-1:0] offset;
  logic below;
  logic above;
  logic data_elem;
  logic [IndexW-1:0] left_index;
  logic [IndexW-1:0] right_index;
  logic [1:0] delta;

  assign sub       = {pos_q, elem_q};
  assign offset    = sub - SubW'(v);
  assign below     = sub < SubW'(v);
  assign above     = sub > SubW'(LastPilotSub) + SubW'(v);
  assign data_elem = elem_q[1:0] != v;

  always_comb begin
    if (below) begin
      left_index  = '0;
      right_index = '0;
      delta       = '0;
    end else if (above) begin
      left_index  = IndexW'(LastPilot);
      right_index = IndexW'(LastPilot);
      delta       = '0;
    end else begin
      left_index  = offset[SubW-1:2];
      right_index = offset[SubW-1:2] + IndexW'(1);
      delta       = offset[1:0];
    end
  end

  logic [1:0] s1_sym_q;
  logic [1:0] s1_delta_q;
  cval_t s1_y_q[NumAnt];
  cval_t s1_left_q[NumAnt];
  cval_t s1_right_q[NumAnt];

  for (genvar a = 0; a < NumAnt; a++) begin : g_pick
    logic [Pilots-1:0][1:0][ValW-1:0] h_ant;

    assign h_ant = h_i[a];

    always_ff @(posedge clk_i) begin
      s1_y_q[a]     <= word_q[a][elem_q];
      s1_left_q[a]  <= h_ant[left_index];
      s1_right_q[a] <= h_ant[right_index];
    end
  end

  always_ff @(posedge clk_i) begin
    s1_delta_q <= delta;
    s1_sym_q   <= sym_q;
  end

  // stage 2, linear interpolation
  logic signed [InterpW-1:0] interp_re[NumAnt];
  logic signed [InterpW-1:0] interp_im[NumAnt];
  val_t s2_h_re_q[NumAnt];
  val_t s2_h_im_q[NumAnt];
  cval_t s2_y_q[NumAnt];
  logic [1:0] s2_sym_q;

  always_comb begin
    for (int a = 0; a < NumAnt; a++) begin
      interp_re[a] = InterpW'($signed(s1_left_q[a][0])) * $signed({1'b0, 3'd4 - 3'(s1_delta_q)}) +
          InterpW'($signed(s1_right_q[a][0])) * $signed({1'b0, 1'b0, s1_delta_q}) + InterpW'(2);
      interp_im[a] = InterpW'($signed(s1_left_q[a][1])) * $signed({1'b0, 3'd4 - 3'(s1_delta_q)}) +
          InterpW'($signed(s1_right_q[a][1])) * $signed({1'b0, 1'b0, s1_delta_q}) + InterpW'(2);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int a = 0; a < NumAnt; a++) begin
      s2_h_re_q[a] <= val_t'(interp_re[a] >>> 2);
      s2_h_im_q[a] <= val_t'(interp_im[a] >>> 2);
      s2_y_q[a]    <= s1_y_q[a];
    end
    s2_sym_q <= s1_sym_q;
  end

  // stage 3, conj(H) y per antenna
  logic signed [ProdW-1:0] s3_prod_q[NumAnt][4];
  logic [1:0] s3_sym_q;

  always_ff @(posedge clk_i) begin
    for (int a = 0; a < NumAnt; a++) begin
      s3_prod_q[a][0] <= s2_h_re_q[a] * $signed(s2_y_q[a][0]);
      s3_prod_q[a][1] <= s2_h_im_q[a] * $signed(s2_y_q[a][1]);
      s3_prod_q[a][2] <= s2_h_re_q[a] * $signed(s2_y_q[a][1]);
      s3_prod_q[a][3] <= s2_h_im_q[a] * $signed(s2_y_q[a][0]);
    end
    s3_sym_q <= s2_sym_q;
  end

  // stage 4, antenna sum narrowed
  logic signed [CombW-1:0] comb_re;
  logic signed [CombW-1:0] comb_im;
  narrow_t s4_re_q;
  narrow_t s4_im_q;
  logic [1:0] s4_sym_q;

  assign comb_re = CombW'(s3_prod_q[0][0]) + CombW'(s3_prod_q[0][1]) + CombW'(s3_prod_q[1][0])
      + CombW'(s3_prod_q[1][1]) + CombW'(1 << (NarrowShift - 1));
  assign comb_im = CombW'(s3_prod_q[0][2]) - CombW'(s3_prod_q[0][3]) + CombW'(s3_prod_q[1][2])
      - CombW'(s3_prod_q[1][3]) + CombW'(1 << (NarrowShift - 1));

  always_ff @(posedge clk_i) begin
    s4_re_q  <= narrow_t'(comb_re >>> NarrowShift);
    s4_im_q  <= narrow_t'(comb_im >>> NarrowShift);
    s4_sym_q <= s3_sym_q;
  end

  // stage 5 and 6, phase of symbols 1 and 3
  logic signed [RotW-1:0] rot_re;
  logic signed [RotW-1:0] rot_im;
  logic signed [RotProdW-1:0] s5_prod_q[4];
  narrow_t s5_re_q;
  narrow_t s5_im_q;
  logic [1:0] s5_sym_q;
  logic signed [RotProdW:0] rotated_re;
  logic signed [RotProdW:0] rotated_im;
  narrow_t s6_re_q;
  narrow_t s6_im_q;

  assign rot_re = $signed(rot_i[0]);
  assign rot_im = $signed(rot_i[1]);

  always_ff @(posedge clk_i) begin
    s5_prod_q[0] <= s4_re_q * rot_re;
    s5_prod_q[1] <= s4_im_q * rot_im;
    s5_prod_q[2] <= s4_re_q * rot_im;
    s5_prod_q[3] <= s4_im_q * rot_re;
    s5_re_q      <= s4_re_q;
    s5_im_q      <= s4_im_q;
    s5_sym_q     <= s4_sym_q;
  end

  // symbol 1 takes w, symbol 3 takes conj(w)
  always_comb begin
    if (s5_sym_q == 2'd1) begin
      rotated_re = (RotProdW + 1)'(s5_prod_q[0]) - (RotProdW + 1)'(s5_prod_q[1]);
      rotated_im = (RotProdW + 1)'(s5_prod_q[2]) + (RotProdW + 1)'(s5_prod_q[3]);
    end else begin
      rotated_re = (RotProdW + 1)'(s5_prod_q[0]) + (RotProdW + 1)'(s5_prod_q[1]);
      rotated_im = (RotProdW + 1)'(s5_prod_q[3]) - (RotProdW + 1)'(s5_prod_q[2]);
    end
    rotated_re = (rotated_re + (RotProdW + 1)'(1 << (RotShift - 1))) >>> RotShift;
    rotated_im = (rotated_im + (RotProdW + 1)'(1 << (RotShift - 1))) >>> RotShift;
  end

  always_ff @(posedge clk_i) begin
    if (s5_sym_q == 2'd2) begin
      s6_re_q <= s5_re_q;
      s6_im_q <= s5_im_q;
    end else begin
      s6_re_q <= narrow_t'(rotated_re);
      s6_im_q <= narrow_t'(rotated_im);
    end
  end

  // stage 7 and 8, scaling to 6 bits
  scaled_t s7_re_q;
  scaled_t s7_im_q;
  logic signed [SoftProdW:0] s8_re_q;
  logic signed [SoftProdW:0] s8_im_q;
  logic [1:0][SoftW-1:0] out_q;
  logic out_valid_q;

  always_ff @(posedge clk_i) begin
    s7_re_q <= scale(s6_re_q, scale_shift_i);
    s7_im_q <= scale(s6_im_q, scale_shift_i);
    s8_re_q <= s7_re_q * $signed({1'b0, scale_recip_i});
    s8_im_q <= s7_im_q * $signed({1'b0, scale_recip_i});
    out_q   <= {to_soft(s8_im_q), to_soft(s8_re_q)};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
      out_valid_q   <= 1'b0;
    end else if (flush_i) begin
      stage_valid_q <= '0;
      out_valid_q   <= 1'b0;
    end else begin
      stage_valid_q <= {stage_valid_q[Stages-1:1], walk_q && data_elem};
      out_valid_q   <= stage_valid_q[Stages];
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_soft_o  = out_q;

  // assertions
  a_walk_done_before_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(in_valid_i && in_ant_i && walk_q && elem_q != 3'(WordRes - 1)))
  else $error("next data word before the previous word was walked");

endmodule
