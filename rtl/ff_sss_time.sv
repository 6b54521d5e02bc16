module ff_sss_time #(
    parameter  ff_pkg::ff_cfg_t Cfg  = ff_pkg::FfCfgBuild,
    localparam int unsigned     LagW = 8
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        flush_i,
    input  logic                        start_i,
    input  logic             [     9:0] nid_i,
    input  logic             [     7:0] fraction_i,
    input  logic                        block_i,
    output logic                        rebuf_valid_o,
    output logic             [     7:0] rebuf_addr_o,
    input  ff_pkg::ff_iq16_t [     7:0] rebuf_rdata_i,
    output logic                        busy_o,
    output logic                        done_o,
    output logic signed      [LagW-1:0] lag_o
);

  localparam bit Rx2 = ff_pkg::cfg_rx2(Cfg);
  localparam int unsigned NumAnt = Rx2 ? 2 : 1;
  localparam int unsigned Lanes = 16;
  localparam int unsigned Positions = 16;
  localparam int unsigned PosW = 4;
  localparam int unsigned Pairs = 64;
  localparam int unsigned PairW = 6;
  localparam int unsigned SeqSteps = 16;
  localparam int unsigned SeqCountW = 5;
  localparam int unsigned ProfilePasses = 9;
  localparam int unsigned AllPasses = 11;
  localparam int unsigned EnergyPasses = 4;
  localparam int unsigned PassW = 4;
  localparam int unsigned Sweeps = 12;
  localparam int unsigned SweepW = 4;
  localparam int unsigned FifoDepth = 2;
  localparam int unsigned ReadLatency = 2;
  localparam int unsigned SssWord = 39;
  localparam int unsigned AntOffset = 128;
  localparam int unsigned InW = 16;
  localparam int unsigned MagW = InW - 1;
  localparam int unsigned ShiftW = 3;
  localparam int unsigned NarrowBits = 11;
  localparam int unsigned RoundW = InW + 1;
  localparam int unsigned YW = 13;
  localparam int unsigned AccW = 23;
  localparam int unsigned EnergySqW = 23;
  localparam int unsigned EnergyW = 32;
  localparam int unsigned GapCycles = 7;
  localparam int unsigned GapW = 3;
  localparam int signed FirstLag = -67;

  typedef ff_pkg::ff_iq16_t [7:0] word_t;
  typedef logic signed [LagW-1:0] lag_t;
  typedef logic signed [YW-1:0] y_t;

  typedef enum logic [1:0] {
    StIdle,
    StScan,
    StProfile,
    StRefine
  } state_e;

  state_e state_q;
  logic refine_go;
  lag_t refine_base;
  logic span_busy;
  logic span_done;

  // sequence of the reported cell, eight bits per cycle
  logic seq_step;
  logic seq_ready;
  logic [7:0] seq_bits;
  logic [SeqCountW-1:0] seq_count_q;
  logic [8*SeqSteps-1:0] seq_q;

  assign seq_ready = seq_count_q == SeqCountW'(SeqSteps);
  assign seq_step  = state_q != StIdle && !start_i && seq_count_q < SeqCountW'(SeqSteps - 1);

  ff_dmrs_sss u_seq (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .load_i  (start_i),
      .nid_i   (nid_i),
      .step_i  (seq_step),
      .negate_o(seq_bits)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_count_q <= '0;
    end else if (start_i || flush_i) begin
      seq_count_q <= '0;
    end else if (state_q != StIdle && !seq_ready) begin
      seq_count_q <= seq_count_q + SeqCountW'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q != StIdle && !seq_ready) begin
      seq_q[{seq_count_q[PosW-1:0], 3'b000}+:8] <= seq_bits;
    end
  end

  // reads of the SSS words: a scan sweep, nine profile passes and two refine passes
  logic [SweepW-1:0] rd_sweep_q;
  logic [PosW-1:0] rd_pos_q;
  logic rd_ant_q;
  logic rd_last_ant;
  logic rd_issue;
  logic [1:0] ahead_q;
  logic [ReadLatency-1:0] rd_valid_q;
  logic [ReadLatency-1:0] rd_ant_tag_q;
  logic pop;

  assign rd_last_ant = !Rx2 || rd_ant_q;
  assign rd_issue = state_q != StIdle && rd_sweep_q != SweepW'(Sweeps) && !block_i
      && (rd_ant_q || ahead_q != 2'(FifoDepth));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_sweep_q <= '0;
      rd_pos_q   <= '0;
      rd_ant_q   <= 1'b0;
      ahead_q    <= '0;
      rd_valid_q <= '0;
    end else if (start_i || flush_i) begin
      rd_sweep_q <= '0;
      rd_pos_q   <= '0;
      rd_ant_q   <= 1'b0;
      ahead_q    <= '0;
      rd_valid_q <= '0;
    end else begin
      rd_valid_q <= {rd_valid_q[0], rd_issue};
      ahead_q    <= ahead_q + 2'(rd_issue && !rd_ant_q) - 2'(pop);
      if (rd_issue) begin
        rd_ant_q <= !rd_last_ant;
        if (rd_last_ant) begin
          rd_pos_q <= rd_pos_q + PosW'(1);
          if (rd_pos_q == PosW'(Positions - 1)) begin
            rd_sweep_q <= rd_sweep_q + SweepW'(1);
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    rd_ant_tag_q <= {rd_ant_tag_q[0], rd_ant_q};
  end

  assign rebuf_valid_o = rd_issue;
  assign rebuf_addr_o  = 8'(SssWord) + 8'(rd_pos_q) + (rd_ant_q ? 8'(AntOffset) : 8'd0);

  // one word buffer per antenna
  logic [NumAnt-1:0] head_valid;
  logic [NumAnt-1:0] push_lost;
  word_t head[NumAnt];
  logic heads_ready;

  for (genvar a = 0; a < NumAnt; a++) begin : g_buffer
    logic push;
    logic push_ready;
    logic [1:0] count;
    logic unused_count;

    assign push = rd_valid_q[ReadLatency-1] && rd_ant_tag_q[ReadLatency-1] == 1'(a);
    assign push_lost[a] = push && !push_ready;
    assign unused_count = ^count;

    ff_fifo #(
        .T    (word_t),
        .Depth(FifoDepth)
    ) u_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (start_i || flush_i),
        .in_valid_i (push),
        .in_ready_o (push_ready),
        .in_data_i  (rebuf_rdata_i),
        .out_valid_o(head_valid[a]),
        .out_ready_i(pop),
        .out_data_o (head[a]),
        .count_o    (count)
    );
  end

  assign heads_ready = &head_valid;

  // consumer: one position per cycle in the scan, one subcarrier pair per cycle in a pass
  logic [PairW-1:0] pair_q;
  logic [PassW-1:0] pass_q;
  logic [GapW-1:0] gap_q;
  lag_t base_q;
  logic [MagW-1:0] magnitude_q;
  logic [MagW-1:0] word_magnitude;
  logic [ShiftW-1:0] shift_q;
  logic scan_pop;
  logic scan_end;
  logic serial_busy;
  logic pass_open;
  logic beat;
  logic pass_end;
  logic signed [InW-1:0] y_re[NumAnt][2];
  logic signed [InW-1:0] y_im[NumAnt][2];

  function automatic logic [MagW-1:0] magnitude(logic signed [InW-1:0] value);
    return value[MagW-1:0] ^ {MagW{value[InW-1]}};
  endfunction

  function automatic logic [ShiftW-1:0] shift_of(logic [MagW-1:0] bits);
    logic [ShiftW-1:0] excess;
    excess = '0;
    for (int unsigned b = NarrowBits; b < MagW; b++) begin
      if (bits[b]) begin
        excess = ShiftW'(b + 1 - NarrowBits);
      end
    end
    return excess;
  endfunction

  logic [MagW-1:0] ant_magnitude[NumAnt];

  always_comb begin
    word_magnitude = '0;
    for (int a = 0; a < NumAnt; a++) begin
      word_magnitude = word_magnitude | ant_magnitude[a];
    end
  end

  for (genvar a = 0; a < NumAnt; a++) begin : g_pair
    logic [$bits(word_t)-1:0] bits;
    logic [2*InW-1:0] first;
    logic [2*InW-1:0] second;

    assign bits = head[a];

    // subcarrier 127 does not belong to the sequence
    always_comb begin
      ant_magnitude[a] = '0;
      for (int e = 0; e < 8; e++) begin
        if (!(pair_q[PosW-1:0] == PosW'(Positions - 1) && e == 7)) begin
          ant_magnitude[a] = ant_magnitude[a] | magnitude(bits[e*2*InW+:InW]) |
              magnitude(bits[e*2*InW+InW+:InW]);
        end
      end
    end

    assign first = bits[{pair_q[1:0], 1'b0}*2*InW+:2*InW];
    assign second = bits[{pair_q[1:0], 1'b1}*2*InW+:2*InW];
    assign y_re[a][0] = first[InW-1:0];
    assign y_im[a][0] = first[2*InW-1:InW];
    assign y_re[a][1] = (pair_q == PairW'(Pairs - 1)) ? '0 : second[InW-1:0];
    assign y_im[a][1] = (pair_q == PairW'(Pairs - 1)) ? '0 : second[2*InW-1:InW];
  end

  assign scan_pop = state_q == StScan && heads_ready;
  assign scan_end = scan_pop && pair_q[PosW-1:0] == PosW'(Positions - 1);
  assign pass_open = (state_q == StProfile && pass_q < PassW'(ProfilePasses))
      || (state_q == StRefine && pass_q < PassW'(AllPasses));
  assign beat = pass_open && gap_q == '0 && !serial_busy && heads_ready && seq_ready;
  assign pass_end = beat && pair_q == PairW'(Pairs - 1);
  assign pop = scan_pop || (beat && pair_q[1:0] == 2'b11);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_q      <= '0;
      pass_q      <= '0;
      gap_q       <= '0;
      base_q      <= '0;
      magnitude_q <= '0;
      shift_q     <= '0;
    end else if (start_i || flush_i) begin
      pair_q      <= '0;
      pass_q      <= '0;
      gap_q       <= '0;
      base_q      <= lag_t'(FirstLag);
      magnitude_q <= '0;
      shift_q     <= '0;
    end else begin
      if (gap_q != '0) begin
        gap_q <= gap_q - GapW'(1);
      end
      if (scan_pop) begin
        magnitude_q <= magnitude_q | word_magnitude;
        pair_q      <= scan_end ? '0 : pair_q + PairW'(1);
      end
      if (scan_end) begin
        shift_q <= shift_of(magnitude_q | word_magnitude);
      end
      if (beat) begin
        pair_q <= pair_q + PairW'(1);
      end
      if (pass_end) begin
        pass_q <= pass_q + PassW'(1);
        gap_q  <= GapW'(GapCycles);
        base_q <= base_q + lag_t'(Lanes);
      end
      if (refine_go) begin
        base_q <= refine_base;
      end
    end
  end

  // narrowing to within 2^11
  logic p1_valid_q;
  logic p1_first_q;
  logic p1_last_q;
  logic [PassW-1:0] p1_pass_q;
  lag_t p1_base_q;
  logic [1:0] p1_negate_q;
  logic signed [NumAnt-1:0][1:0][YW-1:0] p1_re_q;
  logic signed [NumAnt-1:0][1:0][YW-1:0] p1_im_q;

  // the shift leaves every value within 13 bits, so the upper bits are sign copies
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic y_t narrow(logic signed [InW-1:0] value, logic [ShiftW-1:0] shift);
    logic signed [RoundW-1:0] rounded;
    if (shift == '0) begin
      rounded = RoundW'(value);
    end else begin
      rounded = (RoundW'(value) + (RoundW'(1) <<< (shift - ShiftW'(1)))) >>> shift;
    end
    return y_t'(rounded);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_valid_q <= 1'b0;
    end else if (start_i || flush_i) begin
      p1_valid_q <= 1'b0;
    end else begin
      p1_valid_q <= beat;
    end
  end

  always_ff @(posedge clk_i) begin
    p1_first_q  <= pair_q == '0;
    p1_last_q   <= pair_q == PairW'(Pairs - 1);
    p1_pass_q   <= pass_q;
    p1_base_q   <= base_q;
    p1_negate_q <= seq_q[{pair_q, 1'b0}+:2];
  end

  for (genvar a = 0; a < NumAnt; a++) begin : g_narrow_ant
    for (genvar s = 0; s < 2; s++) begin : g_narrow_sub
      always_ff @(posedge clk_i) begin
        p1_re_q[a][s] <= narrow(y_re[a][s], shift_q);
        p1_im_q[a][s] <= narrow(y_im[a][s], shift_q);
      end
    end
  end

  // lanes
  logic lanes_last;
  logic [Lanes*NumAnt*AccW-1:0] acc_re;
  logic [Lanes*NumAnt*AccW-1:0] acc_im;

  ff_sss_lanes #(
      .NumAnt(NumAnt),
      .Lanes (Lanes)
  ) u_lanes (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .flush_i (start_i || flush_i),
      .beat_i  (p1_valid_q),
      .first_i (p1_first_q),
      .last_i  (p1_last_q),
      .base_i  (p1_base_q),
      .negate_i(p1_negate_q),
      .y_re_i  (p1_re_q),
      .y_im_i  (p1_im_q),
      .last_o  (lanes_last),
      .acc_re_o(acc_re),
      .acc_im_o(acc_im)
  );

  // energy over passes 0 to 3, one antenna and one component each
  logic energy_valid_q;
  logic sum_valid_q;
  logic [EnergySqW-1:0] energy_square_q[2];
  logic [EnergySqW:0] energy_sum_q;
  logic [EnergyW-1:0] energy_q;
  y_t energy_value[2];

  for (genvar s = 0; s < 2; s++) begin : g_energy
    y_t first_ant;
    y_t second_ant;

    assign first_ant = p1_pass_q[0] ? p1_im_q[0][s] : p1_re_q[0][s];
    if (Rx2) begin : g_rx2
      assign second_ant = p1_pass_q[0] ? p1_im_q[NumAnt-1][s] : p1_re_q[NumAnt-1][s];
    end else begin : g_rx1
      assign second_ant = '0;
    end
    assign energy_value[s] = p1_pass_q[1] ? second_ant : first_ant;
  end

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < 2; s++) begin
      energy_square_q[s] <= EnergySqW'(energy_value[s] * energy_value[s]);
    end
    energy_sum_q <= (EnergySqW + 1)'(energy_square_q[0]) + (EnergySqW + 1)'(energy_square_q[1]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      energy_valid_q <= 1'b0;
      sum_valid_q    <= 1'b0;
      energy_q       <= '0;
    end else if (start_i || flush_i) begin
      energy_valid_q <= 1'b0;
      sum_valid_q    <= 1'b0;
      energy_q       <= '0;
    end else begin
      energy_valid_q <= p1_valid_q && p1_pass_q < PassW'(EnergyPasses);
      sum_valid_q    <= energy_valid_q;
      if (sum_valid_q) begin
        energy_q <= energy_q + EnergyW'(energy_sum_q);
      end
    end
  end

  // serial stage, threshold and first path
  lag_t done_base_q;
  logic [PassW-1:0] done_pass_q;
  logic done_refine;
  logic done_final;

  assign serial_busy = lanes_last || span_busy;
  assign done_refine = done_pass_q >= PassW'(ProfilePasses);
  assign done_final  = done_pass_q == PassW'(ProfilePasses - 1)
      || done_pass_q == PassW'(AllPasses - 1);

  always_ff @(posedge clk_i) begin
    if (pass_end) begin
      done_base_q <= base_q;
      done_pass_q <= pass_q;
    end
  end

  ff_sss_span #(
      .NumAnt(NumAnt),
      .Lanes (Lanes)
  ) u_span (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(flush_i),
      .start_i(start_i),
      .fraction_i(fraction_i),
      .pass_end_i(lanes_last),
      .pass_base_i(done_base_q),
      .pass_refine_i(done_refine),
      .pass_final_i(done_final),
      .acc_re_i(acc_re),
      .acc_im_i(acc_im),
      .energy_i(energy_q),
      .busy_o(span_busy),
      .refine_o(refine_go),
      .refine_base_o(refine_base),
      .done_o(span_done),
      .lag_o(lag_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
    end else if (flush_i) begin
      state_q <= StIdle;
    end else if (start_i) begin
      state_q <= StScan;
    end else if (scan_end) begin
      state_q <= StProfile;
    end else if (refine_go) begin
      state_q <= StRefine;
    end else if (span_done) begin
      state_q <= StIdle;
    end
  end

  assign busy_o = state_q != StIdle;
  assign done_o = span_done;

  // assertions
  a_push_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_lost == '0)
  else $error("SSS word arrived at a full buffer");

  a_no_read_when_blocked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(rebuf_valid_o && block_i))
  else $error("timing read in a correlator read cycle");

  a_ahead_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ahead_q <= 2'(FifoDepth))
  else $error("more positions read ahead than the buffers hold");

  a_refine_after_profile :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !refine_go || state_q == StProfile)
  else $error("threshold outside the profile");

endmodule
