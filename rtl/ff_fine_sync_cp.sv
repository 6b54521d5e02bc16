module ff_fine_sync_cp #(
    parameter int unsigned NumAnt = 2,
    localparam int unsigned Lanes = ff_pkg::WordSamples,
    localparam int unsigned SampleW = 12,
    localparam int unsigned RelW = 12,
    localparam int unsigned SumW = 32
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic                                             clear_i,
    input  logic                                             valid_i,
    input  logic                                             cp_mode_i,
    input  logic                                             first_i,
    input  logic                                             last_i,
    input  logic signed [  RelW-1:0]                         rel_i,
    input  logic signed [NumAnt-1:0][Lanes-1:0][SampleW-1:0] re_i,
    input  logic signed [NumAnt-1:0][Lanes-1:0][SampleW-1:0] im_i,
    output logic                                             done_o,
    output logic        [  SumW-1:0]                         energy_o,
    output logic signed [  SumW-1:0]                         zcp_re_o,
    output logic signed [  SumW-1:0]                         zcp_im_o
);

  localparam int unsigned CpLen = 18;
  localparam int unsigned SymbolLen = 274;
  localparam int unsigned UsefulLen = 256;
  localparam int unsigned EnergyLen = 256;
  localparam int unsigned LastSymbol = 3;
  localparam int unsigned ProductW = 2 * SampleW;
  localparam int unsigned LaneW = ProductW + 1;
  localparam int unsigned AntSumW = LaneW + 3;

  typedef logic signed [SampleW-1:0] sample_t;
  typedef logic signed [RelW-1:0] rel_t;

  sample_t in_re[NumAnt][Lanes];
  sample_t in_im[NumAnt][Lanes];

  for (genvar a = 0; a < NumAnt; a++) begin : g_in_ant
    for (genvar i = 0; i < Lanes; i++) begin : g_in_lane
      assign in_re[a][i] = re_i[a][i];
      assign in_im[a][i] = im_i[a][i];
    end
  end

  // symbol tracking, offset of lane 0 from the current CP start
  rel_t offset_q;
  logic [2:0] symbol_q;
  rel_t offset_cur;
  logic [2:0] symbol_cur;

  assign offset_cur = first_i ? rel_i : offset_q;
  assign symbol_cur = first_i ? 3'd0 : symbol_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offset_q <= '0;
      symbol_q <= '0;
    end else if (valid_i && cp_mode_i) begin
      if (offset_cur + rel_t'(Lanes) >= rel_t'(SymbolLen)) begin
        offset_q <= offset_cur + rel_t'(Lanes) - rel_t'(SymbolLen);
        symbol_q <= symbol_cur + 3'd1;
      end else begin
        offset_q <= offset_cur + rel_t'(Lanes);
        symbol_q <= symbol_cur;
      end
    end
  end

  // CP samples of the current symbol
  sample_t store_re_q[NumAnt][CpLen];
  sample_t store_im_q[NumAnt][CpLen];

  // Each entry compares its own index. Written with the lane's position as
  // the index, the synthesis front end left entries 16 and 17 unwritten.
  always_ff @(posedge clk_i) begin
    if (valid_i && cp_mode_i) begin
      for (int i = 0; i < Lanes; i++) begin
        rel_t position;
        rel_t next;
        logic in_cp;
        logic in_next;
        position = offset_cur + rel_t'(i);
        next     = position - rel_t'(SymbolLen);
        in_cp    = position >= 0 && position < rel_t'(CpLen) && symbol_cur <= 3'(LastSymbol);
        in_next  = next >= 0 && next < rel_t'(CpLen) && symbol_cur < 3'(LastSymbol);
        for (int e = 0; e < CpLen; e++) begin
          if ((in_cp && position == rel_t'(e)) || (!in_cp && in_next && next == rel_t'(e))) begin
            for (int a = 0; a < NumAnt; a++) begin
              store_re_q[a][e] <= in_re[a][i];
              store_im_q[a][e] <= in_im[a][i];
            end
          end
        end
      end
    end
  end

  // stage 1, operands
  logic stage1_valid_q;
  logic stage1_cp_q;
  logic stage1_last_q;
  logic [Lanes-1:0] lane_on_q;
  sample_t a_re_q[NumAnt][Lanes];
  sample_t a_im_q[NumAnt][Lanes];
  sample_t b_re_q[NumAnt][Lanes];
  sample_t b_im_q[NumAnt][Lanes];

  always_ff @(posedge clk_i) begin
    stage1_cp_q   <= cp_mode_i;
    stage1_last_q <= last_i;
    for (int i = 0; i < Lanes; i++) begin
      rel_t position;
      rel_t tail;
      logic is_tail;
      logic is_energy;
      logic [4:0] slot;
      position  = offset_cur + rel_t'(i);
      tail      = position - rel_t'(UsefulLen);
      is_tail   = tail >= 0 && tail < rel_t'(CpLen) && symbol_cur <= 3'(LastSymbol);
      slot      = is_tail ? tail[4:0] : 5'd0;
      is_energy = rel_i + rel_t'(i) >= 0 && rel_i + rel_t'(i) < rel_t'(EnergyLen);
      lane_on_q[i] <= valid_i && (cp_mode_i ? is_tail : is_energy);
      for (int a = 0; a < NumAnt; a++) begin
        b_re_q[a][i] <= in_re[a][i];
        b_im_q[a][i] <= in_im[a][i];
        if (cp_mode_i) begin
          a_re_q[a][i] <= store_re_q[a][slot];
          a_im_q[a][i] <= store_im_q[a][slot];
        end else begin
          a_re_q[a][i] <= in_re[a][i];
          a_im_q[a][i] <= in_im[a][i];
        end
      end
    end
  end

  // stage 2, products of conj(a) and b
  logic stage2_valid_q;
  logic stage2_cp_q;
  logic stage2_last_q;
  logic signed [ProductW-1:0] rr_q[NumAnt][Lanes];
  logic signed [ProductW-1:0] ii_q[NumAnt][Lanes];
  logic signed [ProductW-1:0] ri_q[NumAnt][Lanes];
  logic signed [ProductW-1:0] ir_q[NumAnt][Lanes];

  always_ff @(posedge clk_i) begin
    stage2_cp_q   <= stage1_cp_q;
    stage2_last_q <= stage1_last_q;
    for (int a = 0; a < NumAnt; a++) begin
      for (int i = 0; i < Lanes; i++) begin
        if (lane_on_q[i]) begin
          rr_q[a][i] <= a_re_q[a][i] * b_re_q[a][i];
          ii_q[a][i] <= a_im_q[a][i] * b_im_q[a][i];
          ri_q[a][i] <= a_re_q[a][i] * b_im_q[a][i];
          ir_q[a][i] <= a_im_q[a][i] * b_re_q[a][i];
        end else begin
          rr_q[a][i] <= '0;
          ii_q[a][i] <= '0;
          ri_q[a][i] <= '0;
          ir_q[a][i] <= '0;
        end
      end
    end
  end

  // stage 3, complex product per lane
  logic stage3_valid_q;
  logic stage3_cp_q;
  logic stage3_last_q;
  logic signed [LaneW-1:0] lane_re_q[NumAnt][Lanes];
  logic signed [LaneW-1:0] lane_im_q[NumAnt][Lanes];

  always_ff @(posedge clk_i) begin
    stage3_cp_q   <= stage2_cp_q;
    stage3_last_q <= stage2_last_q;
    for (int a = 0; a < NumAnt; a++) begin
      for (int i = 0; i < Lanes; i++) begin
        lane_re_q[a][i] <= LaneW'(rr_q[a][i]) + LaneW'(ii_q[a][i]);
        lane_im_q[a][i] <= LaneW'(ri_q[a][i]) - LaneW'(ir_q[a][i]);
      end
    end
  end

  // stage 4, sum over the lanes of each antenna
  logic stage4_valid_q;
  logic stage4_cp_q;
  logic stage4_last_q;
  logic signed [AntSumW-1:0] ant_re_q[NumAnt];
  logic signed [AntSumW-1:0] ant_im_q[NumAnt];

  always_ff @(posedge clk_i) begin
    stage4_cp_q   <= stage3_cp_q;
    stage4_last_q <= stage3_last_q;
    for (int a = 0; a < NumAnt; a++) begin
      logic signed [AntSumW-1:0] sum_re;
      logic signed [AntSumW-1:0] sum_im;
      sum_re = '0;
      sum_im = '0;
      for (int i = 0; i < Lanes; i++) begin
        sum_re = sum_re + AntSumW'(lane_re_q[a][i]);
        sum_im = sum_im + AntSumW'(lane_im_q[a][i]);
      end
      ant_re_q[a] <= sum_re;
      ant_im_q[a] <= sum_im;
    end
  end

  // stage 5, accumulate over the candidate
  logic [SumW-1:0] energy_q;
  logic signed [SumW-1:0] zcp_re_q;
  logic signed [SumW-1:0] zcp_im_q;
  logic done_q;
  logic signed [SumW-1:0] beat_re;
  logic signed [SumW-1:0] beat_im;

  always_comb begin
    beat_re = '0;
    beat_im = '0;
    for (int a = 0; a < NumAnt; a++) begin
      beat_re = beat_re + SumW'(ant_re_q[a]);
      beat_im = beat_im + SumW'(ant_im_q[a]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage1_valid_q <= 1'b0;
      stage2_valid_q <= 1'b0;
      stage3_valid_q <= 1'b0;
      stage4_valid_q <= 1'b0;
      done_q         <= 1'b0;
      energy_q       <= '0;
      zcp_re_q       <= '0;
      zcp_im_q       <= '0;
    end else begin
      stage1_valid_q <= valid_i;
      stage2_valid_q <= stage1_valid_q;
      stage3_valid_q <= stage2_valid_q;
      stage4_valid_q <= stage3_valid_q;
      done_q         <= stage4_valid_q && stage4_last_q;
      if (clear_i) begin
        energy_q <= '0;
        zcp_re_q <= '0;
        zcp_im_q <= '0;
      end else if (stage4_valid_q && stage4_cp_q) begin
        zcp_re_q <= zcp_re_q + beat_re;
        zcp_im_q <= zcp_im_q + beat_im;
      end else if (stage4_valid_q) begin
        energy_q <= energy_q + beat_re;
      end
    end
  end

  assign done_o   = done_q;
  assign energy_o = energy_q;
  assign zcp_re_o = zcp_re_q;
  assign zcp_im_o = zcp_im_q;

  // assertions
`ifndef __ICARUS__
  a_clear_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      clear_i |-> !(valid_i || stage1_valid_q || stage2_valid_q || stage3_valid_q || stage4_valid_q))
  else $error("accumulators cleared with data in flight");

  a_cp_first_offset :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i && cp_mode_i && first_i |-> rel_i <= 0 && rel_i > -rel_t'(Lanes))
  else $error("CP pass does not start in the word of the first CP sample");
`endif

endmodule
