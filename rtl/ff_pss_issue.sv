module ff_pss_issue #(
    parameter ff_pkg::ff_cfg_t Cfg = ff_pkg::FfCfgBuild,
    parameter type beat_t = ff_pkg::ff_fft_beat_t,
    parameter type entry_t = ff_pss_pkg::ff_pss_block_entry_t,
    localparam int unsigned NumAnt = ff_pkg::cfg_num_ant(Cfg),
    localparam int unsigned AntBits = (NumAnt > 1) ? 1 : 0,
    localparam int unsigned SpecAddrW = 5 + AntBits,
    localparam int unsigned WordW = NumAnt * ff_pkg::WordSamples * 2 * ff_pkg::RingSampleW
) (
    input  logic                                                                 clk_i,
    input  logic                                                                 rst_ni,
    input  logic                                                                 block_valid_i,
    input  entry_t                                                               block_i,
    output logic                                                                 block_pop_o,
    output logic                                                                 sram_re_o,
    output logic                           [                 5:0]                sram_raddr_o,
    input  logic                           [           WordW-1:0]                sram_rdata_i,
    output logic                                                                 spec_re_o,
    output logic                           [ff_pkg::FftLanes-1:0][SpecAddrW-1:0] spec_raddr_o,
    input  ff_pkg::ff_iq16_t               [ff_pkg::FftLanes-1:0]                spec_rdata_i,
    input  logic                           [          NumAnt-1:0]                spec_ready_i,
    input  ff_pkg::ff_fexp_t               [          NumAnt-1:0]                spec_exp_i,
    input  logic                           [          NumAnt-1:0][          3:0] spec_shift_i,
    output logic                                                                 spec_clear_o,
    output logic                                                                 info_valid_o,
    output ff_pss_pkg::ff_pss_block_info_t                                       info_o,
    output logic                                                                 beat_valid_o,
    input  logic                                                                 beat_ready_i,
    output beat_t                                                                beat_o,
    output logic                                                                 busy_o
);

  import ff_pss_pkg::*;

  localparam int unsigned Lanes = ff_pkg::FftLanes;
  localparam int unsigned LaneW = $clog2(Lanes);
  localparam int unsigned BeatW = $clog2(ff_pkg::FftBeats);
  localparam int unsigned SampleW = ff_pkg::RingSampleW;
  localparam int unsigned AlignW = SampleW + 1;
  localparam int unsigned WordSel = BeatW - 1;
  localparam int unsigned ProductW = ff_pkg::FftSampleW + TableW;
  localparam int unsigned SumW = ProductW + 1;
  localparam int unsigned ShiftW = 4;
  localparam int unsigned FifoDepth = 8;
  localparam int unsigned CreditW = $clog2(FifoDepth + 1);
  localparam int unsigned LastAnt = NumAnt - 1;
  localparam int unsigned LastHyp = NumHyp - 1;
  localparam int unsigned LastNid2 = NumNid2 - 1;
  localparam logic [BeatW-1:0] LastBeat = '1;

  typedef logic signed [ProductW-1:0] product_t;
  typedef logic signed [SumW-1:0] sum_t;
  typedef logic signed [AlignW-1:0] align_t;
  typedef logic signed [ff_pkg::FftSampleW-1:0] word_t;

  typedef struct packed {
    logic forward;
    logic [BeatW-1:0] beat;
    ff_pss_tag_t tag;
    ff_pkg::ff_fexp_t exp;
    logic [ShiftW-1:0] align;
    logic [ShiftW-1:0] round;
    logic ant;
  } ctrl_t;

  // frame counters
  logic active_q;
  logic forward_q;
  logic ant_q;
  ff_pss_nid2_t nid2_q;
  ff_pss_hyp_t hyp_q;
  logic [BeatW-1:0] beat_q;
  logic [SlotW-1:0] slot_q;
  ff_pkg::ff_bexp_t exp_prev_q;
  ff_pkg::ff_bexp_t exp_cur_q;
  logic [CreditW-1:0] outstanding_q;

  logic start;
  logic go;
  logic frame_end;
  logic last_ant;
  logic block_end;
  logic pop;
  logic ant_ready;
  ff_pkg::ff_fexp_t ant_exp;
  logic [ShiftW-1:0] ant_shift;

  assign start = !active_q && block_valid_i;
  assign go = active_q && (outstanding_q < CreditW'(FifoDepth)) && (forward_q || ant_ready);
  assign frame_end = go && (beat_q == LastBeat);
  assign last_ant = ant_q == 1'(LastAnt);
  assign block_end = frame_end && !forward_q && last_ant && (hyp_q == HypW'(LastHyp))
      && (nid2_q == Nid2W'(LastNid2));
  assign block_pop_o = frame_end && forward_q && last_ant;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q  <= 1'b0;
      forward_q <= 1'b0;
      ant_q     <= '0;
      nid2_q    <= '0;
      hyp_q     <= '0;
      beat_q    <= '0;
    end else if (start) begin
      active_q  <= 1'b1;
      forward_q <= 1'b1;
      ant_q     <= '0;
      nid2_q    <= '0;
      hyp_q     <= '0;
      beat_q    <= '0;
    end else if (go) begin
      beat_q <= beat_q + 1'b1;
      if (frame_end) begin
        ant_q <= !last_ant;
        if (forward_q) begin
          forward_q <= !last_ant;
        end else if (last_ant) begin
          hyp_q <= (hyp_q == HypW'(LastHyp)) ? '0 : hyp_q + 1'b1;
          if (hyp_q == HypW'(LastHyp)) begin
            nid2_q <= nid2_q + 1'b1;
          end
        end
        if (block_end) begin
          active_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      slot_q     <= block_i.block[SlotW-1:0];
      exp_prev_q <= block_i.exp_prev;
      exp_cur_q  <= block_i.exp_cur;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spec_clear_o <= 1'b0;
      info_valid_o <= 1'b0;
    end else begin
      spec_clear_o <= start;
      info_valid_o <= start;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      info_o.index <= {block_i.block - 1'b1, BlockSampleW'(0)};
      info_o.clip  <= block_i.clip;
    end
  end

  // per-antenna spectrum state
  if (NumAnt > 1) begin : g_ant_sel
    assign ant_ready = spec_ready_i[ant_q];
    assign ant_exp   = spec_exp_i[ant_q];
    assign ant_shift = spec_shift_i[ant_q];
  end else begin : g_ant_one
    assign ant_ready = spec_ready_i[0];
    assign ant_exp   = spec_exp_i[0];
    assign ant_shift = spec_shift_i[0];
  end

  // read requests
  ff_pkg::ff_bexp_t frame_exp;
  logic [ShiftW-1:0] align_prev;
  logic [ShiftW-1:0] align_cur;
  logic [SlotW-1:0] slot_block;

  assign frame_exp = (exp_prev_q > exp_cur_q) ? exp_prev_q : exp_cur_q;
  assign align_prev = frame_exp - exp_prev_q;
  assign align_cur = frame_exp - exp_cur_q;
  assign slot_block = beat_q[WordSel] ? slot_q : slot_q - 1'b1;

  assign sram_re_o = go && forward_q;
  assign sram_raddr_o = {slot_block, beat_q[WordSel-1:0]};
  assign spec_re_o = go && !forward_q;

  for (genvar bank = 0; bank < Lanes; bank++) begin : g_bank_addr
    logic [BeatW-1:0] word;

    always_comb begin
      word = beat_q;
      if (hyp_q > HypW'(CenterHyp) && 4'(bank) < 4'(hyp_q) - 4'(CenterHyp)) begin
        word = beat_q + 1'b1;
      end else if (hyp_q < HypW'(CenterHyp) && 4'(bank) >= 4'(Lanes - CenterHyp) + 4'(hyp_q)) begin
        word = beat_q - 1'b1;
      end
    end

    if (NumAnt > 1) begin : g_ant
      assign spec_raddr_o[bank] = {ant_q, word};
    end else begin : g_single
      assign spec_raddr_o[bank] = word;
    end
  end

  // stage 1: requests in flight, table looked up
  logic valid1_q;
  ctrl_t ctrl1_q;
  ff_iq12_t [Lanes-1:0] table1_q;
  ctrl_t ctrl0;

  always_comb begin
    ctrl0 = '0;
    ctrl0.forward = forward_q;
    ctrl0.beat = beat_q;
    ctrl0.tag.antenna = ant_q;
    ctrl0.tag.nid2 = forward_q ? '0 : nid2_q;
    ctrl0.tag.hyp = forward_q ? '0 : hyp_q;
    ctrl0.align = beat_q[WordSel] ? align_cur : align_prev;
    ctrl0.ant = ant_q;
    if (forward_q) begin
      ctrl0.exp   = ff_pkg::ff_fexp_t'(frame_exp);
      ctrl0.round = '0;
    end else begin
      ctrl0.exp   = ant_exp + ff_pkg::ff_fexp_t'(ant_shift);
      ctrl0.round = ant_shift;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid1_q <= 1'b0;
    end else begin
      valid1_q <= go;
    end
  end

  always_ff @(posedge clk_i) begin
    if (go) begin
      ctrl1_q <= ctrl0;
      for (int lane = 0; lane < Lanes; lane++) begin
        table1_q[lane] <= ff_pss_spectra_pkg::spectrum(3'(lane), nid2_q, beat_q);
      end
    end
  end

  // stage 2: samples aligned, bins rotated
  logic valid2_q;
  ctrl_t ctrl2_q;
  ff_iq12_t [Lanes-1:0] table2_q;
  ff_pkg::ff_iq16_t [Lanes-1:0] bin2_q;
  align_t [Lanes-1:0] align_re2_q;
  align_t [Lanes-1:0] align_im2_q;
  ff_pkg::ff_iq10_t [Lanes-1:0] ant_word;

  // antenna a, lane i of a ring word in bits 20 (8a + i) upward
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_word
    localparam int unsigned IqW = 2 * SampleW;
    if (NumAnt > 1) begin : g_sel
      assign ant_word[lane] = ctrl1_q.ant ? sram_rdata_i[(Lanes+lane)*IqW+:IqW] : sram_rdata_i[lane*IqW+:IqW];
    end else begin : g_one
      assign ant_word[lane] = sram_rdata_i[lane*IqW+:IqW];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid2_q <= 1'b0;
    end else begin
      valid2_q <= valid1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid1_q) begin
      ctrl2_q  <= ctrl1_q;
      table2_q <= table1_q;
      for (int lane = 0; lane < Lanes; lane++) begin
        bin2_q[lane] <= spec_rdata_i[LaneW'(lane+Lanes-CenterHyp+int'(ctrl1_q.tag.hyp))];
        align_re2_q[lane] <= align_t'({ant_word[lane].re, 1'b0}) >>> ctrl1_q.align;
        align_im2_q[lane] <= align_t'({ant_word[lane].im, 1'b0}) >>> ctrl1_q.align;
      end
    end
  end

  // stage 3: products, or the rounded and scaled samples of a forward frame
  logic valid3_q;
  ctrl_t ctrl3_q;
  product_t [Lanes-1:0] rr3_q;
  product_t [Lanes-1:0] ii3_q;
  product_t [Lanes-1:0] ri3_q;
  product_t [Lanes-1:0] ir3_q;

  function automatic product_t forward_value(align_t value);
    align_t rounded;
    rounded = (value + align_t'(1)) >>> 1;
    return product_t'(rounded) <<< ForwardGainShift;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid3_q <= 1'b0;
    end else begin
      valid3_q <= valid2_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid2_q) begin
      ctrl3_q <= ctrl2_q;
      for (int lane = 0; lane < Lanes; lane++) begin
        if (ctrl2_q.forward) begin
          rr3_q[lane] <= forward_value($signed(align_re2_q[lane]));
          ii3_q[lane] <= '0;
          ri3_q[lane] <= forward_value($signed(align_im2_q[lane]));
          ir3_q[lane] <= '0;
        end else begin
          rr3_q[lane] <= $signed(bin2_q[lane].re) * $signed(table2_q[lane].re);
          ii3_q[lane] <= $signed(bin2_q[lane].im) * $signed(table2_q[lane].im);
          ri3_q[lane] <= $signed(bin2_q[lane].re) * $signed(table2_q[lane].im);
          ir3_q[lane] <= $signed(bin2_q[lane].im) * $signed(table2_q[lane].re);
        end
      end
    end
  end

  // stage 4: complex sums
  logic valid4_q;
  ctrl_t ctrl4_q;
  sum_t [Lanes-1:0] re4_q;
  sum_t [Lanes-1:0] im4_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid4_q <= 1'b0;
    end else begin
      valid4_q <= valid3_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid3_q) begin
      ctrl4_q <= ctrl3_q;
      for (int lane = 0; lane < Lanes; lane++) begin
        re4_q[lane] <= sum_t'($signed(rr3_q[lane])) - sum_t'($signed(ii3_q[lane]));
        im4_q[lane] <= sum_t'($signed(ri3_q[lane])) + sum_t'($signed(ir3_q[lane]));
      end
    end
  end

  // stage 5: rounding increment
  logic valid5_q;
  ctrl_t ctrl5_q;
  sum_t [Lanes-1:0] re5_q;
  sum_t [Lanes-1:0] im5_q;
  sum_t round_add;

  assign round_add = (ctrl4_q.round == '0) ? '0 : sum_t'(1) <<< (ctrl4_q.round - 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid5_q <= 1'b0;
    end else begin
      valid5_q <= valid4_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid4_q) begin
      ctrl5_q <= ctrl4_q;
      for (int lane = 0; lane < Lanes; lane++) begin
        re5_q[lane] <= $signed(re4_q[lane]) + round_add;
        im5_q[lane] <= $signed(im4_q[lane]) + round_add;
      end
    end
  end

  // stage 6: shift and saturate into the FIFO
  function automatic word_t sat_word(sum_t value);
    if (value > sum_t'(32767)) begin
      return word_t'(32767);
    end
    if (value < sum_t'(-32768)) begin
      return word_t'(-32768);
    end
    return value[ff_pkg::FftSampleW-1:0];
  endfunction

  beat_t beat6;
  ff_pkg::ff_iq16_t [Lanes-1:0] data6;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_narrow
    assign data6[lane].re = sat_word($signed(re5_q[lane]) >>> ctrl5_q.round);
    assign data6[lane].im = sat_word($signed(im5_q[lane]) >>> ctrl5_q.round);
  end

  always_comb begin
    beat6 = '0;
    beat6.tag = ctrl5_q.tag;
    beat6.inverse = !ctrl5_q.forward;
    beat6.exp = ctrl5_q.exp;
    beat6.last = ctrl5_q.beat == LastBeat;
    beat6.data = data6;
  end

  logic  valid6_q;
  beat_t beat6_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid6_q <= 1'b0;
    end else begin
      valid6_q <= valid5_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid5_q) begin
      beat6_q <= beat6;
    end
  end

  // output FIFO with credit for every beat in the pipeline
  logic fifo_ready;
  logic [CreditW-1:0] fifo_count;

  assign pop = beat_valid_o && beat_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + CreditW'(go) - CreditW'(pop);
    end
  end

  ff_fifo #(
      .T    (beat_t),
      .Depth(FifoDepth)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (valid6_q),
      .in_ready_o (fifo_ready),
      .in_data_i  (beat6_q),
      .out_valid_o(beat_valid_o),
      .out_ready_i(beat_ready_i),
      .out_data_o (beat_o),
      .count_o    (fifo_count)
  );

  assign busy_o = active_q || (outstanding_q != '0);

  logic unused;

  assign unused = ^{fifo_count, ctrl5_q.align, ctrl5_q.ant};

  // assertions
`ifndef __ICARUS__
  a_fifo_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid6_q |-> fifo_ready)
  else $error("issue FIFO overflow");

  a_spectrum_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) spec_re_o |-> ant_ready)
  else $error("spectrum read before it is complete");

  a_frame_exp :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      go && !forward_q |-> ctrl0.exp <= ff_pkg::ff_fexp_t'(MaxFrameExp))
  else $error("inverse frame exponent too large for the engine");

  a_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) outstanding_q <= CreditW'(FifoDepth))
  else $error("issue credit out of range");

  a_no_start_without_block :
  assert property (@(posedge clk_i) disable iff (!rst_ni) block_pop_o |-> block_valid_i)
  else $error("block popped while none waits");
`endif

endmodule
