module ff_sss_prod #(
    parameter  int unsigned TagW = 1,
    localparam int unsigned ZW   = 34
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                word_valid_i,
    input  logic             [     1:0]         word_kind_i,
    input  logic                                word_last_i,
    input  logic             [TagW-1:0]         word_tag_i,
    input  ff_pkg::ff_iq16_t [     7:0]         word_i,
    output logic                                pair_valid_o,
    output logic             [     1:0]         pair_index_o,
    output logic             [TagW-1:0]         pair_tag_o,
    output logic signed      [     1:0][ZW-1:0] pair_re_o,
    output logic signed      [     1:0][ZW-1:0] pair_im_o
);

  localparam int unsigned ProdW = 32;
  localparam int unsigned AntZW = 33;
  localparam int unsigned WordRes = 8;
  localparam int unsigned PairsPerWord = 4;
  localparam int unsigned NumAnt = 2;

  // word kinds in arrival order
  localparam logic [1:0] KindY0 = 2'd0;
  localparam logic [1:0] KindH0 = 2'd1;
  localparam logic [1:0] KindY1 = 2'd2;
  localparam logic [1:0] KindH1 = 2'd3;

  typedef ff_pkg::ff_iq16_t [WordRes-1:0] word_t;

  word_t y0_q;
  word_t h0_q;
  word_t y1_q;
  word_t masked;
  word_t y_cur_q[NumAnt];
  word_t h_cur_q[NumAnt];
  word_t y_word;
  word_t h_word;
  ff_pkg::ff_iq16_t y_elem;
  ff_pkg::ff_iq16_t h_elem;
  logic signed [15:0] y_re[NumAnt][2];
  logic signed [15:0] y_im[NumAnt][2];
  logic signed [15:0] h_re[NumAnt][2];
  logic signed [15:0] h_im[NumAnt][2];
  logic cur_valid_q;
  logic [1:0] cur_pair_q;
  logic [TagW-1:0] cur_tag_q;

  logic signed [ProdW-1:0] prod_q[NumAnt][2][4];
  logic mult_valid_q;
  logic [1:0] mult_pair_q;
  logic [TagW-1:0] mult_tag_q;

  logic signed [AntZW-1:0] ant_re_q[NumAnt][2];
  logic signed [AntZW-1:0] ant_im_q[NumAnt][2];
  logic ant_valid_q;
  logic [1:0] ant_pair_q;
  logic [TagW-1:0] ant_tag_q;

  logic out_valid_q;
  logic [1:0] out_pair_q;
  logic [TagW-1:0] out_tag_q;
  logic signed [1:0][ZW-1:0] out_re_q;
  logic signed [1:0][ZW-1:0] out_im_q;

  // subcarrier 127 does not belong to the sequence
  always_comb begin
    masked = word_i;
    if (word_last_i) begin
      masked[WordRes-1] = '0;
    end
  end

  // gather the four words of a group
  always_ff @(posedge clk_i) begin
    if (word_valid_i && word_kind_i == KindY0) begin
      y0_q <= masked;
    end
    if (word_valid_i && word_kind_i == KindH0) begin
      h0_q <= masked;
    end
    if (word_valid_i && word_kind_i == KindY1) begin
      y1_q <= masked;
    end
    if (word_valid_i && word_kind_i == KindH1) begin
      y_cur_q[0] <= y0_q;
      h_cur_q[0] <= h0_q;
      y_cur_q[1] <= y1_q;
      h_cur_q[1] <= masked;
      cur_tag_q  <= word_tag_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
      cur_pair_q  <= '0;
    end else begin
      if (word_valid_i && word_kind_i == KindH1) begin
        cur_valid_q <= 1'b1;
        cur_pair_q  <= '0;
      end else if (cur_valid_q) begin
        cur_pair_q  <= cur_pair_q + 2'd1;
        cur_valid_q <= cur_pair_q != 2'(PairsPerWord - 1);
      end
    end
  end

  // products of two subcarriers and both antennas
  always_comb begin
    for (int a = 0; a < NumAnt; a++) begin
      y_word = y_cur_q[a];
      h_word = h_cur_q[a];
      for (int s = 0; s < 2; s++) begin
        y_elem = y_word[{cur_pair_q, 1'(s)}];
        h_elem = h_word[{cur_pair_q, 1'(s)}];
        y_re[a][s] = y_elem.re;
        y_im[a][s] = y_elem.im;
        h_re[a][s] = h_elem.re;
        h_im[a][s] = h_elem.im;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int a = 0; a < NumAnt; a++) begin
      for (int s = 0; s < 2; s++) begin
        prod_q[a][s][0] <= y_re[a][s] * h_re[a][s];
        prod_q[a][s][1] <= y_im[a][s] * h_im[a][s];
        prod_q[a][s][2] <= y_im[a][s] * h_re[a][s];
        prod_q[a][s][3] <= y_re[a][s] * h_im[a][s];
      end
    end
    mult_pair_q <= cur_pair_q;
    mult_tag_q  <= cur_tag_q;
  end

  // y times conj(h) per antenna
  always_ff @(posedge clk_i) begin
    for (int a = 0; a < NumAnt; a++) begin
      for (int s = 0; s < 2; s++) begin
        ant_re_q[a][s] <= AntZW'(prod_q[a][s][0]) + AntZW'(prod_q[a][s][1]);
        ant_im_q[a][s] <= AntZW'(prod_q[a][s][2]) - AntZW'(prod_q[a][s][3]);
      end
    end
    ant_pair_q <= mult_pair_q;
    ant_tag_q  <= mult_tag_q;
  end

  // antenna sum
  always_ff @(posedge clk_i) begin
    for (int s = 0; s < 2; s++) begin
      out_re_q[s] <= ZW'(ant_re_q[0][s]) + ZW'(ant_re_q[1][s]);
      out_im_q[s] <= ZW'(ant_im_q[0][s]) + ZW'(ant_im_q[1][s]);
    end
    out_pair_q <= ant_pair_q;
    out_tag_q  <= ant_tag_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mult_valid_q <= 1'b0;
      ant_valid_q  <= 1'b0;
      out_valid_q  <= 1'b0;
    end else begin
      mult_valid_q <= cur_valid_q;
      ant_valid_q  <= mult_valid_q;
      out_valid_q  <= ant_valid_q;
    end
  end

  assign pair_valid_o = out_valid_q;
  assign pair_index_o = out_pair_q;
  assign pair_tag_o   = out_tag_q;
  assign pair_re_o    = out_re_q;
  assign pair_im_o    = out_im_q;

  // assertions
  a_group_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(word_valid_i && word_kind_i == KindH1) || !cur_valid_q
      || cur_pair_q == 2'(PairsPerWord - 1))
  else $error("a new group arrived before the previous one was used");

endmodule
