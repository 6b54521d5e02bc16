module ff_seq_track (
    input  logic                            clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertions sample the reset, no flop takes it as data
    input  logic                            rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                            start_i,
    input  logic                            track_start_i,
    input  ff_seq_pkg::ff_seq_desc_t        desc_i,
    input  logic                     [ 5:0] half_range_i,
    input  logic                            terminate_i,
    input  ff_pkg::ff_time_t                timebase_i,
    output logic                     [ 5:0] ssb_index_o,
    input  logic                     [19:0] ssb_offset_i,
    output logic                            create_valid_o,
    input  logic                            create_ready_i,
    output ff_pkg::ff_cand_t                create_cand_o,
    input  ff_pkg::ff_slot_mask_t           created_i,
    input  ff_pkg::ff_slot_mask_t           stale_i,
    input  ff_pkg::ff_slot_mask_t           ended_i,
    input  ff_pkg::ff_slot_mask_t           reported_i,
    input  logic                            sync_snoop_valid_i,
    input  ff_pkg::ff_sync_res_t            sync_snoop_i,
    output logic                            done_o,
    output ff_seq_pkg::ff_count_t           skipped_o
);

  import ff_pkg::*;
  import ff_seq_pkg::*;

  localparam int unsigned NumCells = MaxTrackCells;
  localparam int unsigned CellW = 3;
  localparam int unsigned WideW = TimebaseW;
  localparam int unsigned LowW = 32;
  localparam int unsigned HighW = WideW - LowW;
  localparam int unsigned HalfW = 6;
  localparam int unsigned LeadW = 9;
  localparam int unsigned ResidueW = 6;

  typedef enum logic [2:0] {
    CellDone,
    CellCalc,
    CellWait,
    CellOpen,
    CellBusy
  } cell_state_e;

  typedef enum logic [3:0] {
    EngIdle,
    EngOffset,
    EngBase,
    EngAlign,
    EngMeas,
    EngError,
    EngDrift,
    EngAdvance,
    EngNext,
    EngIndex,
    EngSpan,
    EngStart
  } eng_state_e;

  typedef logic [WideW-1:0] wide_t;

  // job constants
  logic [HalfW-1:0] half_q;
  logic [LowW-1:0] warmup_net_q;
  logic [LowW-1:0] open_span_q;
  logic [LowW-1:0] open_setup_q;
  logic [LowW-1:0] setup_span_q;
  logic [LowW-1:0] setup_q;
  logic [LowW-1:0] lead_span;
  logic [LowW-1:0] tail_span;

  // cell state
  cell_state_e state_q[NumCells];
  logic [NumCells-1:0] init_q;
  logic [NumCells-1:0] reported_q;
  logic [NumCells-1:0] prev_reported_q;
  logic [NumCells-1:0] snooped_q;
  logic [NumPeriodsW-1:0] remaining_q[NumCells];
  logic [DriftW-1:0] drift_q[NumCells];
  wide_t expect_q[NumCells];
  wide_t open_time_q[NumCells];
  ff_sidx_t coarse_q[NumCells];
  ff_sidx_t fine_q[NumCells];
  logic [NidW-1:0] nid_q[NumCells];
  logic [SsbIndexW-1:0] index_q[NumCells];
  logic [CellCfoW-1:0] cfo_q[NumCells];

  // period ends of this cycle
  logic [NumCells-1:0] period_end;
  logic [NumCells-1:0] period_reported;

  // engine
  eng_state_e eng_q;
  eng_state_e eng_next;
  logic [CellW-1:0] cell_q;
  logic [NumCells-1:0] calc_pending;
  logic [CellW-1:0] calc_pick;
  logic [SsbIndexW-1:0] table_index_q;
  logic [SsbOffsetW-1:0] offset_q;
  logic [LowW-1:0] meas_q;
  logic signed [LowW-1:0] error_q;
  logic signed [LowW-1:0] advance_q;
  logic [ResidueW-1:0] residue_q;
  logic [LeadW-1:0] lead_q;
  logic [LowW-1:0] delta_q;
  logic signed [LowW-1:0] drift_sum;
  logic signed [DriftW-1:0] drift_new;

  // grid engine
  ff_seq_grid_req_t grid_req;
  ff_seq_grid_rsp_t grid;
  ff_sidx_t index_word;
  logic [BlockLenW-1:0] first_in_block;

  // open time compare
  logic [NumCells-1:0] reached;
  logic [NumCells-1:0] late;

  // open requests
  logic [NumCells-1:0] open_ready;
  logic open_any;
  logic [CellW-1:0] open_pick;
  logic open_load;
  logic open_skip;
  logic create_valid_q;
  ff_cand_t create_q;
  ff_cand_t pick_cand;
  ff_count_t skipped_q;

  // job constants
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      half_q <= '0;
    end else if (track_start_i) begin
      half_q <= half_range_i;
    end
  end

  // The warm-up counts from the nominal block start 256 b 2^D, which lies
  // G(D) after the input sample that SSB-rate sample 256 b represents.
  always_ff @(posedge clk_i) begin
    if (grid.settling) begin
      warmup_net_q <= grid.warmup - grid.delay;
      open_span_q  <= warmup_net_q + LowW'(OpenMargin);
      open_setup_q <= warmup_net_q + LowW'(OpenMargin + SetupMargin);
      setup_span_q <= LowW'(WindowLead + BlockLen) + LowW'(half_q);
      setup_q      <= (setup_span_q << grid.dec) + open_setup_q;
    end
  end

  assign lead_span = LowW'(WindowLead) + LowW'(half_q);
  assign tail_span = LowW'(WindowTail) + LowW'(half_q);

  // sums of the schedule, and the alignment of a first period past the bound
  always_comb begin
    grid_req       = '0;
    grid_req.add   = 1'b1;
    grid_req.align = eng_q == EngAlign;
    grid_req.stay  = !terminate_i;
    grid_req.a     = expect_q[cell_q];
    grid_req.base  = expect_q[cell_q];
    grid_req.setup = setup_q;
    case (eng_q)
      EngBase: begin
        grid_req.b = WideW'(offset_q) << grid.dec;
      end
      EngNext: begin
        grid_req.b = {{HighW{advance_q[LowW-1]}}, advance_q};
      end
      EngIndex: begin
        grid_req.b = WideW'(grid.delay);
      end
      EngStart: begin
        grid_req.b   = WideW'(delta_q);
        grid_req.sub = 1'b1;
      end
      default: begin
        grid_req.add = 1'b0;
      end
    endcase
  end

  ff_seq_grid u_grid (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (track_start_i),
      .par_i     (desc_i.par),
      .timebase_i(timebase_i),
      .req_i     (grid_req),
      .rsp_o     (grid)
  );

  // SSB-rate index of the expected timing plus the group delay, and the
  // offset of the window's first sample within its block
  assign index_word = LowW'(grid.total >> grid.dec);
  assign first_in_block = index_word[BlockLenW-1:0] - lead_span[BlockLenW-1:0];

  // engine
  always_comb begin
    calc_pending = '0;
    calc_pick = '0;
    for (int c = NumCells - 1; c >= 0; c--) begin
      calc_pending[c] = state_q[c] == CellCalc;
      if (calc_pending[c]) begin
        calc_pick = CellW'(c);
      end
    end
  end

  always_comb begin
    drift_sum = LowW'($signed(drift_q[cell_q])) + (error_q >>> 2);
    if (!(reported_q[cell_q] && prev_reported_q[cell_q])) begin
      drift_new = drift_q[cell_q];
    end else if (drift_sum > 63) begin
      drift_new = 7'sd63;
    end else if (drift_sum < -63) begin
      drift_new = -7'sd63;
    end else begin
      drift_new = drift_sum[DriftW-1:0];
    end
  end

  always_comb begin
    eng_next = eng_q;
    case (eng_q)
      EngIdle: begin
        if ((calc_pending != '0) && !grid.settling) begin
          if (init_q[calc_pick]) begin
            eng_next = EngOffset;
          end else if (reported_q[calc_pick]) begin
            eng_next = EngMeas;
          end else begin
            eng_next = EngDrift;
          end
        end
      end
      EngOffset: eng_next = EngBase;
      EngBase: begin
        if (grid.done) begin
          eng_next = EngAlign;
        end
      end
      EngAlign: begin
        if (grid.aligned) begin
          eng_next = EngIndex;
        end
      end
      EngMeas: eng_next = EngError;
      EngError: eng_next = EngDrift;
      EngDrift: eng_next = EngAdvance;
      EngAdvance: eng_next = EngNext;
      EngNext: begin
        if (grid.done) begin
          eng_next = EngIndex;
        end
      end
      EngIndex: begin
        if (grid.done) begin
          eng_next = EngSpan;
        end
      end
      EngSpan: eng_next = EngStart;
      EngStart: begin
        if (grid.done) begin
          eng_next = EngIdle;
        end
      end
      default: eng_next = EngIdle;
    endcase
    if (terminate_i) begin
      eng_next = EngIdle;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eng_q         <= EngIdle;
      cell_q        <= '0;
      table_index_q <= '0;
    end else begin
      eng_q <= eng_next;
      if (eng_q == EngIdle) begin
        cell_q        <= calc_pick;
        table_index_q <= index_q[calc_pick];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    case (eng_q)
      EngOffset:  offset_q <= ssb_offset_i;
      EngMeas:    meas_q <= (fine_q[cell_q] << grid.dec) - grid.delay;
      EngError:   error_q <= meas_q - expect_q[cell_q][LowW-1:0];
      EngDrift:   advance_q <= (reported_q[cell_q] ? error_q : '0) + grid.period;
      EngAdvance: advance_q <= advance_q + LowW'($signed(drift_q[cell_q]));
      EngIndex: begin
        if (grid.done) begin
          residue_q <= ResidueW'(grid.total[LowW-1:0] & ((LowW'(1) << grid.dec) - LowW'(1)));
          lead_q    <= LeadW'(lead_span) + LeadW'(first_in_block);
        end
      end
      EngSpan:    delta_q <= ((LowW'(lead_q) << grid.dec) | LowW'(residue_q)) + open_span_q;
      default: begin
      end
    endcase
  end

  // open time against the timebase
  for (genvar c = 0; c < NumCells; c++) begin : g_open_time
    ff_seq_reach #(
        .Margin(OpenMargin)
    ) u_reach (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .sample_i  (state_q[c] == CellWait),
        .timebase_i(timebase_i),
        .time_i    (open_time_q[c]),
        .reached_o (reached[c]),
        .late_o    (late[c])
    );
  end

  // open requests, lowest cell first
  always_comb begin
    open_ready = '0;
    open_pick  = '0;
    for (int c = NumCells - 1; c >= 0; c--) begin
      open_ready[c] = reached[c] && (state_q[c] == CellWait);
      if (open_ready[c]) begin
        open_pick = CellW'(c);
      end
    end
  end

  assign open_any  = (open_ready != '0) && !terminate_i && (!create_valid_q || create_ready_i);
  assign open_skip = open_any && late[open_pick];
  assign open_load = open_any && !late[open_pick];

  always_comb begin
    pick_cand = '0;
    pick_cand.slot = SlotW'(open_pick);
    pick_cand.tracking = 1'b1;
    pick_cand.nid_known = 1'b1;
    pick_cand.nid = nid_q[open_pick];
    pick_cand.nid2 = nid_mod3(nid_q[open_pick]);
    pick_cand.ssb_index_known = 1'b1;
    pick_cand.ssb_index = index_q[open_pick];
    pick_cand.window_first = coarse_q[open_pick] - lead_span;
    pick_cand.window_last = coarse_q[open_pick] + tail_span;
    pick_cand.coarse_timing = coarse_q[open_pick];
    pick_cand.coarse_cfo = CfoW'($signed(cfo_q[open_pick]));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      create_valid_q <= 1'b0;
    end else if (terminate_i) begin
      create_valid_q <= 1'b0;
    end else if (!create_valid_q || create_ready_i) begin
      create_valid_q <= open_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (open_load) begin
      create_q <= pick_cand;
    end
  end

  // period ends
  always_comb begin
    for (int unsigned c = 0; c < NumCells; c++) begin
      period_end[c] = ((state_q[c] == CellBusy) && ended_i[c]) ||
          ((state_q[c] == CellOpen) && stale_i[c]) ||
          (open_skip && (open_pick == CellW'(c)));
      period_reported[c] = (state_q[c] == CellBusy) && reported_i[c];
    end
  end

  // cell state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < NumCells; c++) begin
        state_q[c] <= CellDone;
      end
      for (int unsigned c = 0; c < NumCells; c++) begin
        remaining_q[c] <= '0;
        drift_q[c]     <= '0;
      end
      init_q          <= '0;
      reported_q      <= '0;
      prev_reported_q <= '0;
      snooped_q       <= '0;
    end else if (track_start_i) begin
      for (int unsigned c = 0; c < NumCells; c++) begin
        if (NumCellsW'(c) < desc_i.num_cells) begin
          state_q[c] <= CellCalc;
        end else begin
          state_q[c] <= CellDone;
        end
        remaining_q[c] <= desc_i.num_periods;
        drift_q[c]     <= '0;
      end
      init_q          <= '1;
      reported_q      <= '0;
      prev_reported_q <= '0;
      snooped_q       <= '0;
    end else begin
      for (int unsigned c = 0; c < NumCells; c++) begin
        case (state_q[c])
          CellCalc: begin
            if (terminate_i) begin
              state_q[c] <= CellDone;
            end else if ((eng_q == EngStart) && grid.done && (cell_q == CellW'(c))) begin
              state_q[c] <= CellWait;
              init_q[c]  <= 1'b0;
            end
          end
          CellWait: begin
            if (terminate_i) begin
              state_q[c] <= CellDone;
            end else if (open_load && (open_pick == CellW'(c))) begin
              state_q[c] <= CellOpen;
            end
          end
          CellOpen: begin
            if (created_i[c]) begin
              state_q[c] <= CellBusy;
            end else if (terminate_i && create_valid_q && (create_q.slot == SlotW'(c))) begin
              state_q[c] <= CellDone;
            end
          end
          default: begin
          end
        endcase
        if (period_end[c]) begin
          reported_q[c]  <= period_reported[c];
          remaining_q[c] <= remaining_q[c] - NumPeriodsW'(1);
          if ((remaining_q[c] == NumPeriodsW'(1)) || terminate_i) begin
            state_q[c] <= CellDone;
          end else begin
            state_q[c] <= CellCalc;
          end
        end
        if ((eng_q == EngDrift) && (cell_q == CellW'(c))) begin
          drift_q[c] <= drift_new;
          prev_reported_q[c] <= reported_q[c];
        end
        if (created_i[c]) begin
          snooped_q[c] <= 1'b0;
        end else if (sync_snoop_valid_i && (sync_snoop_i.cand.slot == SlotW'(c))) begin
          snooped_q[c] <= 1'b1;
        end
      end
    end
  end

  for (genvar c = 0; c < NumCells; c++) begin : g_cell
    // the table index reaches ssb_index_o before the first job
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        index_q[c] <= '0;
      end else if (track_start_i) begin
        index_q[c] <= desc_i.cells[c].ssb_index;
      end
    end

    always_ff @(posedge clk_i) begin
      if (track_start_i) begin
        nid_q[c]    <= desc_i.cells[c].nid;
        cfo_q[c]    <= desc_i.cells[c].cfo;
        expect_q[c] <= desc_i.cells[c].half_frame;
      end else if ((cell_q == CellW'(c)) && ((grid.done && ((eng_q == EngBase) ||
                                                            (eng_q == EngNext))) ||
                                              (grid.aligned && grid.moved))) begin
        expect_q[c] <= grid.total;
      end
      if ((eng_q == EngIndex) && grid.done && (cell_q == CellW'(c))) begin
        coarse_q[c] <= index_word;
      end
      if ((eng_q == EngStart) && grid.done && (cell_q == CellW'(c))) begin
        open_time_q[c] <= grid.total;
      end
      if (sync_snoop_valid_i && (sync_snoop_i.cand.slot == SlotW'(c))) begin
        fine_q[c] <= sync_snoop_i.fine_timing;
      end
    end
  end

  // skipped occurrences
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skipped_q <= '0;
    end else if (start_i) begin
      skipped_q <= '0;
    end else if ((stale_i != '0) || open_skip) begin
      skipped_q <= count_add(skipped_q, 4'(stale_i != '0) + 4'(open_skip));
    end
  end

  // outputs
  assign ssb_index_o = table_index_q;
  assign create_valid_o = create_valid_q;
  assign create_cand_o = create_q;
  assign skipped_o = skipped_q;

  always_comb begin
    done_o = !track_start_i;
    for (int unsigned c = 0; c < NumCells; c++) begin
      done_o = done_o && (state_q[c] == CellDone);
    end
  end

  logic unused;
  assign unused = ^{desc_i.status, desc_i.index, desc_i.raster_count, desc_i.raster_nco_step,
                    desc_i.raster_phase_step, desc_i.window_offset, desc_i.window_length,
                    desc_i.start, desc_i.cells_wanted, sync_snoop_i.cfo, sync_snoop_i.pss_quality};

  // assertions
  logic [NumCells-1:0] cell_busy;
  logic [NumCells-1:0] cell_open;

  always_comb begin
    for (int unsigned c = 0; c < NumCells; c++) begin
      cell_busy[c] = state_q[c] == CellBusy;
      cell_open[c] = state_q[c] == CellOpen;
    end
  end

  a_answer_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((created_i | stale_i) & ~cell_open) == '0)
  else $error("window answer for a cell that did not ask");

  a_end_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (ended_i & ~cell_busy) == '0)
  else $error("candidate end for a cell without a candidate");

  a_report_measured :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (reported_i & ~snooped_q) == '0)
  else $error("reported candidate without a fine timing");

  // Icarus 13 cannot parse an implication and checks no concurrent assertion
`ifndef __ICARUS__
  logic create_stall;

  assign create_stall = create_valid_o && !create_ready_i && !terminate_i;

  a_create_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) create_stall |=> create_valid_o)
  else $error("window request withdrawn");

  a_create_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) create_stall |=> $stable(create_cand_o))
  else $error("window request changed");
`endif

endmodule
