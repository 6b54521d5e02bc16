module ff_ingress #(
    parameter ff_pkg::ff_cfg_t Cfg = ff_pkg::FfCfgBuild,
    localparam int unsigned TdataW = ff_pkg::cfg_tdata_width(Cfg)
) (
    input  logic                                   clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertions sample the reset, no flop takes it as data
    input  logic                                   rst_ni,
    // verilator lint_on SYNCASYNCNET
    // verilator lint_off UNUSEDSIGNAL
    // only dec_stages, nco_step and exp_floor concern the ingress
    input  ff_pkg::ff_job_par_t                    job_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                      [       2:0] headroom_i,
    input  logic                                   run_i,
    input  logic                                   beat_valid_i,
    input  logic                      [TdataW-1:0] beat_data_i,
    // verilator lint_off UNUSEDSIGNAL
    // the chain keeps 39 index bits, enough for the SSB-rate index at every decimation
    input  ff_pkg::ff_time_t                       beat_index_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                                   sample_valid_o,
    output ff_pkg::ff_ssb_sample_t                 sample_o,
    output logic                                   search_valid_o,
    output ff_pkg::ff_search_sample_t              search_o,
    output logic                                   drop_o,
    output logic                      [       2:0] saturation_count_o,
    output logic                                   idle_o
);

  import ff_ingress_pkg::*;

  localparam int unsigned NumAnt = ff_pkg::cfg_num_ant(Cfg);
  localparam int unsigned FifoDepth = 8;
  localparam int unsigned FifoCountW = $clog2(FifoDepth + 1);
  localparam int unsigned SinceW = 4;
  localparam int unsigned AntBits = 64;
  localparam int unsigned SampleBits = 32;
  localparam logic [SinceW-1:0] SinceMax = '1;
  localparam ff_pkg::ff_time_t SamplesPerBeat = ff_pkg::ff_time_t'(2);

  typedef struct packed {
    logic [TdataW-1:0] data;
    ff_chain_idx_t index;
    logic fresh;
    logic start;
  } beat_t;

  typedef struct packed {
    ff_pkg::ff_sidx_t index;
    ff_pkg::ff_bexp_t exp;
    logic bad;
  } ssb_meta_t;

  typedef struct packed {
    ff_pkg::ff_sidx_t index;
    ff_pkg::ff_bexp_t exp;
  } search_meta_t;

  typedef struct packed {
    logic [ff_pkg::SampleIndexW:0] ssb_index;
    logic emit;
    ff_pkg::ff_bexp_t exp;
  } search_hb_meta_t;

  logic [2:0] dec_stages;
  logic [FifoCountW-1:0] fifo_count;
  logic [SinceW-1:0] since_q;

  assign dec_stages = job_i.dec_stages;

  // input FIFO writer
  logic accept;
  logic push;
  logic drop;
  logic fifo_in_ready;
  logic awake_q;
  logic stopped_q;
  logic overload_q;
  logic drained;
  ff_pkg::ff_time_t expected_q;
  logic drop_q;
  beat_t beat_in;

  // The beat after a drop is fresh and waits for the gap guard, which the reader cannot make up
  // at the job's rate. Once a beat is dropped, every beat is dropped until the FIFO is empty and
  // the guard has passed, so the guard is paid once per overload and the next beat is read at once.
  assign drained = fifo_count == '0 && since_q >= SinceW'(GuardCycles - 1);

  // the FIFO takes no beat in the first cycle after reset
  assign accept = beat_valid_i && run_i && awake_q;
  assign push = accept && fifo_in_ready && (!overload_q || drained);
  assign drop = accept && !push;

  always_comb begin
    beat_in.data  = beat_data_i;
    beat_in.index = beat_index_i[ChainIndexW-1:0];
    beat_in.start = stopped_q;
    beat_in.fresh = stopped_q || beat_index_i != expected_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awake_q    <= 1'b0;
      stopped_q  <= 1'b1;
      overload_q <= 1'b0;
      expected_q <= '0;
      drop_q     <= 1'b0;
    end else begin
      awake_q <= 1'b1;
      drop_q  <= drop;
      if (!run_i) begin
        stopped_q <= 1'b1;
      end else if (push) begin
        stopped_q <= 1'b0;
      end
      if (!run_i) begin
        overload_q <= 1'b0;
      end else if (drop) begin
        overload_q <= 1'b1;
      end else if (drained) begin
        overload_q <= 1'b0;
      end
      if (push) begin
        expected_q <= beat_index_i + SamplesPerBeat;
      end
    end
  end

  // input FIFO
  logic  fifo_out_valid;
  logic  pop;
  beat_t head;

  ff_fifo #(
      .T    (beat_t),
      .Depth(FifoDepth)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (push),
      .in_ready_o (fifo_in_ready),
      .in_data_i  (beat_in),
      .out_valid_o(fifo_out_valid),
      .out_ready_i(pop),
      .out_data_o (head),
      .count_o    (fifo_count)
  );

  // reader: pacing, gap guard and serialization
  logic [SinceW-1:0] interval;
  logic [SinceW-1:0] spacing;
  logic second_pending_q;
  logic [SinceW-1:0] second_wait_q;
  ff_pkg::ff_iq16_t [NumAnt-1:0] second_data_q;
  ff_chain_idx_t second_index_q;
  logic nco_in_valid_q;
  ff_pkg::ff_iq16_t [NumAnt-1:0] nco_in_data_q;
  ff_chain_idx_t nco_in_index_q;
  ff_chain_flags_t nco_in_flags_q;
  logic second_due;

  assign interval = read_interval(dec_stages);
  assign spacing = sample_spacing(dec_stages);
  assign pop        = fifo_out_valid && since_q >= interval &&
      (!head.fresh || since_q >= SinceW'(GuardCycles));
  assign second_due = second_pending_q && second_wait_q == SinceW'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_q          <= SinceMax;
      second_pending_q <= 1'b0;
      second_wait_q    <= '0;
      nco_in_valid_q   <= 1'b0;
    end else begin
      if (pop) begin
        since_q <= SinceW'(1);
      end else if (since_q != SinceMax) begin
        since_q <= since_q + 1'b1;
      end
      nco_in_valid_q <= pop || second_due;
      if (pop) begin
        second_pending_q <= 1'b1;
        second_wait_q    <= spacing;
      end else if (second_pending_q) begin
        second_pending_q <= !second_due;
        second_wait_q    <= second_wait_q - 1'b1;
      end
    end
  end

  ff_pkg::ff_iq16_t [NumAnt-1:0] head_first;
  ff_pkg::ff_iq16_t [NumAnt-1:0] head_second;

  for (genvar a = 0; a < NumAnt; a++) begin : g_unpack
    assign head_first[a]  = head.data[a*AntBits+:SampleBits];
    assign head_second[a] = head.data[a*AntBits+SampleBits+:SampleBits];
  end

  always_ff @(posedge clk_i) begin
    if (pop) begin
      nco_in_data_q        <= head_first;
      second_data_q        <= head_second;
      nco_in_index_q       <= head.index;
      nco_in_flags_q.fresh <= head.fresh;
      nco_in_flags_q.start <= head.start;
      nco_in_flags_q.dirty <= 1'b0;
      second_index_q       <= head.index + ChainIndexW'(1);
    end else if (second_due) begin
      nco_in_data_q  <= second_data_q;
      nco_in_index_q <= second_index_q;
      nco_in_flags_q <= '0;
    end
  end

  // NCO
  logic nco_valid;
  ff_iq18_t [NumAnt-1:0] nco_data;
  ff_chain_idx_t nco_index;
  ff_chain_flags_t nco_flags;
  logic nco_busy;

  ff_ingress_nco #(
      .NumAnt(NumAnt)
  ) u_nco (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .nco_step_i(job_i.nco_step),
      .valid_i   (nco_in_valid_q),
      .data_i    (nco_in_data_q),
      .index_i   (nco_in_index_q),
      .flags_i   (nco_in_flags_q),
      .valid_o   (nco_valid),
      .data_o    (nco_data),
      .index_o   (nco_index),
      .flags_o   (nco_flags),
      .busy_o    (nco_busy)
  );

  // halfband chain, position 6 down to 1
  logic [NumHbStages:1] hb_in_valid;
  logic [NumHbStages:1] hb_keep;
  ff_iq18_t [NumAnt-1:0] hb_in_data[NumHbStages+1];
  ff_chain_idx_t [NumHbStages:1] hb_in_index;
  ff_chain_flags_t [NumHbStages:1] hb_in_flags;
  logic [NumHbStages:1] hb_valid;
  ff_iq18_t [NumAnt-1:0] hb_data[NumHbStages+1];
  ff_chain_idx_t [NumHbStages:1] hb_index;
  ff_chain_flags_t [NumHbStages:1] hb_flags;
  logic [NumHbStages:1] hb_busy;

  for (genvar p = 1; p <= NumHbStages; p++) begin : g_stage
    localparam int unsigned Taps = (p == 1) ? ff_ingress_hb_pkg::HbLongTaps :
        ((p == 2) ? ff_ingress_hb_pkg::HbMidTaps : ff_ingress_hb_pkg::HbShortTaps);
    localparam int unsigned Lanes = (p == 1) ? 3 : ((p == 2) ? 2 : 1);
    localparam int unsigned CoefSet = (p == 1) ? 0 : ((p == 2) ? 1 : 2);
    logic from_nco;
    logic [2:0] keep_bit;

    assign from_nco = dec_stages == 3'(p);
    assign keep_bit = dec_stages - 3'(p);

    if (p == NumHbStages) begin : g_first
      assign hb_in_valid[p] = from_nco && nco_valid;
      assign hb_in_data[p]  = nco_data;
      assign hb_in_index[p] = nco_index;
      assign hb_in_flags[p] = nco_flags;
    end else begin : g_inner
      logic from_stage;

      assign from_stage     = dec_stages > 3'(p);
      assign hb_in_valid[p] = from_nco ? nco_valid : (from_stage && hb_valid[p+1]);
      assign hb_in_data[p]  = from_nco ? nco_data : hb_data[p+1];
      assign hb_in_index[p] = from_nco ? nco_index : hb_index[p+1];
      assign hb_in_flags[p] = from_nco ? nco_flags : hb_flags[p+1];
    end

    assign hb_keep[p] = !hb_in_index[p][6'(keep_bit)];

    ff_halfband #(
        .NumAnt (NumAnt),
        .Taps   (Taps),
        .Lanes  (Lanes),
        .CoefSet(CoefSet),
        .meta_t (ff_chain_idx_t)
    ) u_halfband (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(hb_in_valid[p]),
        .keep_i (hb_keep[p]),
        .data_i (hb_in_data[p]),
        .meta_i (hb_in_index[p]),
        .flags_i(hb_in_flags[p]),
        .valid_o(hb_valid[p]),
        .data_o (hb_data[p]),
        .meta_o (hb_index[p]),
        .flags_o(hb_flags[p]),
        .busy_o (hb_busy[p])
    );
  end

  // block floating point decision
  logic chain_valid;
  ff_iq18_t [NumAnt-1:0] chain_data;
  ff_chain_idx_t chain_index;
  ff_chain_flags_t chain_flags;
  logic bfp_valid;
  ff_iq18_t [NumAnt-1:0] bfp_data;
  ff_bfp_meta_t bfp_meta;
  logic bfp_busy;

  assign chain_valid = (dec_stages == '0) ? nco_valid : hb_valid[1];
  assign chain_data  = (dec_stages == '0) ? nco_data : hb_data[1];
  assign chain_index = (dec_stages == '0) ? nco_index : hb_index[1];
  assign chain_flags = (dec_stages == '0) ? nco_flags : hb_flags[1];

  ff_ingress_bfp #(
      .NumAnt(NumAnt)
  ) u_bfp (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .dec_stages_i(dec_stages),
      .headroom_i  (headroom_i),
      .exp_floor_i (job_i.exp_floor),
      .valid_i     (chain_valid),
      .data_i      (chain_data),
      .index_i     (chain_index),
      .flags_i     (chain_flags),
      .valid_o     (bfp_valid),
      .data_o      (bfp_data),
      .meta_o      (bfp_meta),
      .busy_o      (bfp_busy)
  );

  // SSB-rate output
  ssb_meta_t ssb_meta_in;
  ssb_meta_t ssb_meta;
  logic ssb_valid;
  ff_pkg::ff_iq10_t [NumAnt-1:0] ssb_mantissa;
  logic [1:0] ssb_saturated;
  // verilator lint_off UNUSEDSIGNAL
  // SSB-rate samples carry no clip depth
  ff_pkg::ff_clip_t ssb_clip;
  // verilator lint_on UNUSEDSIGNAL
  logic ssb_busy;

  always_comb begin
    ssb_meta_in.index = bfp_meta.ssb_index[ff_pkg::SampleIndexW-1:0];
    ssb_meta_in.exp   = bfp_meta.exp;
    ssb_meta_in.bad   = bfp_meta.bad;
  end

  ff_ingress_scale #(
      .NumAnt(NumAnt),
      .meta_t(ssb_meta_t)
  ) u_ssb_scale (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (bfp_valid && bfp_meta.emit),
      .data_i     (bfp_data),
      .exp_i      (bfp_meta.exp),
      .meta_i     (ssb_meta_in),
      .valid_o    (ssb_valid),
      .mantissa_o (ssb_mantissa),
      .meta_o     (ssb_meta),
      .saturated_o(ssb_saturated),
      .clip_o     (ssb_clip),
      .busy_o     (ssb_busy)
  );

  // search stage
  logic search_hb_valid;
  ff_iq18_t [NumAnt-1:0] search_hb_data;
  search_hb_meta_t search_hb_meta_in;
  search_hb_meta_t search_hb_meta;
  // verilator lint_off UNUSEDSIGNAL
  // search-rate samples carry no bad flag, so the dirty output of their stage is dropped
  ff_chain_flags_t search_hb_flags;
  // verilator lint_on UNUSEDSIGNAL
  logic search_hb_busy;
  search_meta_t search_meta_in;
  search_meta_t search_meta;
  logic search_valid;
  ff_pkg::ff_iq10_t [NumAnt-1:0] search_mantissa;
  logic [1:0] search_saturated;
  ff_pkg::ff_clip_t search_clip;
  logic search_busy;

  always_comb begin
    search_hb_meta_in.ssb_index = bfp_meta.ssb_index;
    search_hb_meta_in.emit      = bfp_meta.emit;
    search_hb_meta_in.exp       = bfp_meta.exp;
  end

  ff_halfband #(
      .NumAnt (NumAnt),
      .Taps   (ff_ingress_hb_pkg::HbLongTaps),
      .Lanes  (2),
      .CoefSet(0),
      .meta_t (search_hb_meta_t)
  ) u_search_halfband (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(bfp_valid),
      .keep_i (!bfp_meta.ssb_index[0]),
      .data_i (bfp_data),
      .meta_i (search_hb_meta_in),
      .flags_i('0),
      .valid_o(search_hb_valid),
      .data_o (search_hb_data),
      .meta_o (search_hb_meta),
      .flags_o(search_hb_flags),
      .busy_o (search_hb_busy)
  );

  always_comb begin
    search_meta_in.index = search_hb_meta.ssb_index[ff_pkg::SampleIndexW:1];
    search_meta_in.exp   = search_hb_meta.exp;
  end

  ff_ingress_scale #(
      .NumAnt(NumAnt),
      .meta_t(search_meta_t)
  ) u_search_scale (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (search_hb_valid && search_hb_meta.emit),
      .data_i     (search_hb_data),
      .exp_i      (search_hb_meta.exp),
      .meta_i     (search_meta_in),
      .valid_o    (search_valid),
      .mantissa_o (search_mantissa),
      .meta_o     (search_meta),
      .saturated_o(search_saturated),
      .clip_o     (search_clip),
      .busy_o     (search_busy)
  );

  // outputs
  ff_pkg::ff_iq10_t [ff_pkg::MaxAnt-1:0] ssb_lanes;
  ff_pkg::ff_iq10_t [ff_pkg::MaxAnt-1:0] search_lanes;

  for (genvar a = 0; a < ff_pkg::MaxAnt; a++) begin : g_lanes
    if (a < NumAnt) begin : g_used
      assign ssb_lanes[a]    = ssb_mantissa[a];
      assign search_lanes[a] = search_mantissa[a];
    end else begin : g_absent
      assign ssb_lanes[a]    = '0;
      assign search_lanes[a] = '0;
    end
  end

  always_comb begin
    sample_o.index  = ssb_meta.index;
    sample_o.exp    = ssb_meta.exp;
    sample_o.bad    = ssb_meta.bad;
    sample_o.sample = ssb_lanes;
    search_o.index  = search_meta.index;
    search_o.exp    = search_meta.exp;
    search_o.clip   = search_clip;
    search_o.sample = search_lanes;
  end

  assign sample_valid_o     = ssb_valid;
  assign search_valid_o     = search_valid;
  assign saturation_count_o = 3'(ssb_saturated) + 3'(search_saturated);
  assign drop_o             = drop_q;

  // idle
  logic idle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q <= 1'b1;
    end else begin
      idle_q <= !run_i && !fifo_out_valid && fifo_count == '0 && !second_pending_q &&
          !nco_in_valid_q && !nco_busy && hb_busy == '0 && !bfp_busy && !ssb_busy &&
          !search_hb_busy && !search_busy;
    end
  end

  assign idle_o = idle_q;

  // assertions
  a_dec_stages_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !run_i || dec_stages <= 3'(MaxDecStages))
  else $error("decimation beyond six stages");

  // Icarus 13 cannot parse an implication and checks no concurrent assertion
`ifndef __ICARUS__
  a_drop_only_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      drop |-> overload_q || fifo_count == FifoCountW'(FifoDepth))
  else $error("beat dropped while the FIFO had room");

  a_no_beat_lost :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drop |=> drop_q)
  else $error("accepted beat neither written nor dropped");

  a_overload_after_drop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drop |=> overload_q)
  else $error("drop without an overload");

  a_overload_drops :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push && overload_q |-> drained)
  else $error("beat written before the FIFO drained from an overload");

  a_overload_read_at_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push && overload_q |=> pop)
  else $error("first beat after an overload waited in the FIFO");

  a_overload_fresh :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push && overload_q |-> beat_in.fresh)
  else $error("first beat after an overload not marked fresh");

  // A run's samples must leave with the parameters they entered with. The
  // clock of this unit stops in the cycle it becomes idle, so the next edge
  // that this check sees can belong to a later job, whose parameters may
  // differ. The sequencer's own check covers the run request on the free clock.
  // verilog_format: off
  a_job_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !idle_o |=> idle_o ||
        ($stable(job_i.dec_stages) && $stable(job_i.nco_step) && $stable(job_i.exp_floor)))
  else $error("job parameters changed while the ingress ran or drained");
  // verilog_format: on

  a_serializer_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> !second_pending_q || second_due)
  else $error("beat read before the previous second sample left");

  a_search_flags_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      search_hb_valid |-> !search_hb_flags.fresh && !search_hb_flags.start)
  else $error("search stage flagged a gap it was never given");

  a_ssb_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sample_valid_o |=> !sample_valid_o)
  else $error("SSB-rate samples in consecutive cycles");

  a_idle_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      idle_o |-> !sample_valid_o && !search_valid_o)
  else $error("output while idle");

  a_search_clip_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) search_o.clip != '0 |-> search_valid_o)
  else $error("search clip depth without a sample");
`endif

endmodule
