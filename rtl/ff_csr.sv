module ff_csr #(
    parameter ff_pkg::ff_cfg_t Cfg = ff_pkg::FfCfgBuild,
    parameter type apb_req_t = ff_pkg::ff_apb_req_t,
    parameter type apb_rsp_t = ff_pkg::ff_apb_rsp_t
) (
    input  logic                                          clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertions sample the reset, no flop takes it as data
    input  logic                                          rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  apb_req_t                                      apb_req_i,
    output apb_rsp_t                                      apb_rsp_o,
    output ff_pkg::ff_csr_ctrl_t                          ctrl_o,
    input  ff_pkg::ff_csr_stat_t                          stat_i,
    input  logic                 [                   5:0] ssb_index_i,
    output logic                 [ff_pkg::SsbOffsetW-1:0] ssb_offset_o,
    output logic                                          irq_o
);

  import ff_pkg::*;
  import ff_regs_pkg::*;

  localparam int unsigned TableLen = cfg_ssb_table_len(Cfg);
  localparam int unsigned TableIndexW = $clog2(TableLen);
  localparam int unsigned WordW = RegAddrW - 2;
  localparam int unsigned TableWordW = $clog2(SsbTableLenFull);
  localparam int unsigned CountW = 32;

  // event counters
  localparam int unsigned CounterBeatDrop = 0;
  localparam int unsigned CounterSaturation = 1;
  localparam int unsigned CounterOverrun = 2;
  localparam int unsigned CounterBusError = 3;
  localparam int unsigned NumCounters = 4;
  localparam ff_reg_data_t [NumCounters-1:0] CounterReset = {
    CntBusErrorReset, CntOverrunReset, CntSaturationReset, CntBeatDropReset
  };

  typedef logic [WordW-1:0] word_t;
  typedef logic [CountW-1:0] count_t;

  function automatic count_t count_add(count_t value, logic [3:0] increment);
    logic [CountW:0] sum;
    sum = {1'b0, value} + (CountW + 1)'(increment);
    return sum[CountW] ? '1 : sum[CountW-1:0];
  endfunction

  function automatic ff_ring_index_t ring_next(ff_ring_index_t index, logic [RingSizeW-1:0] size);
    logic [RingSizeW-1:0] next;
    next = {1'b0, index} + 1'b1;
    return (next == size) ? '0 : next[RingIndexW-1:0];
  endfunction

  // a firmware write of an index wins over a same-cycle advance
  function automatic ff_ring_index_t index_next(ff_ring_index_t index, logic [RingSizeW-1:0] size,
                                                logic advance, logic write, ff_ring_index_t value);
    if (write) begin
      return value;
    end
    return advance ? ring_next(index, size) : index;
  endfunction

  function automatic logic size_bad(ff_reg_data_t value);
    return (value < RingSizeMin) || (value > RingSizeMax);
  endfunction

  // register state
  logic ready_q;
  logic write_q;
  logic error_q;
  word_t word_q;
  ff_reg_data_t rdata_q;

  logic enable_q;
  logic abort_q;
  logic [AxiAddrW-1:JobBaseLoAddrShift] job_base_q;
  logic [RingSizeW-1:0] job_size_q;
  ff_ring_index_t job_pi_q;
  ff_ring_index_t job_ci_q;
  logic [AxiAddrW-1:ResBaseLoAddrShift] res_base_q;
  logic [RingSizeW-1:0] res_size_q;
  ff_ring_index_t res_pi_q;
  ff_ring_index_t res_ci_q;
  logic [AxiAddrW-1:SoftBaseLoAddrShift] soft_base_q;
  logic [IrqCauses-1:0] irq_status_q;
  logic [IrqCauses-1:0] irq_enable_q;
  logic irq_q;
  count_t [NumCounters-1:0] counter;
  ff_gate_mask_t cg_override_q;
  count_t active_cycles_q;
  count_t total_cycles_q;
  logic [TimebaseHiBitsWidth-1:0] timebase_hi_q;
  logic [ThrPssQualityMinWidth-1:0] thr_pss_quality_q;
  logic [ThrSssMinWidth-1:0] thr_sss_q;
  logic [ThrDmrsMinWidth-1:0] thr_dmrs_q;
  logic [FineSyncPeakFractionWidth-1:0] peak_fraction_q;
  logic [FineSyncHalfRangeWidth-1:0] half_range_q;
  logic [FineSyncFftAdvanceWidth-1:0] fft_advance_q;
  logic [IngressHeadroomWidth-1:0] headroom_q;
  logic [SearchCfarThresholdWidth-1:0] cfar_q;
  logic [SearchDispatchThresholdWidth-1:0] dispatch_q;
  logic [SearchDominanceRatioWidth-1:0] dominance_q;
  logic [SearchMergeToleranceWidth-1:0] merge_q;
  logic [SsbTableStartWidth-1:0] ssb_table_q[TableLen];

  // setup phase decode
  ff_reg_addr_t addr;
  ff_reg_data_t wdata;
  logic setup;
  logic access;
  logic write;
  logic known;
  logic read_only;
  logic locked;
  logic out_of_range;
  logic decode_error;
  logic table_hit;
  logic [TableWordW-1:0] table_index;
  ff_reg_data_t read_value;
  ff_reg_data_t build_value;
  ff_reg_data_t status_value;
  ff_reg_data_t raw_value;

  assign addr = apb_req_i.paddr;
  assign wdata = apb_req_i.pwdata;
  assign setup = apb_req_i.psel && !apb_req_i.penable;
  assign access = apb_req_i.psel && apb_req_i.penable;
  assign write = apb_req_i.pwrite;
  assign table_hit = (addr[RegAddrW-1:TableWordW+2] == SsbTableOffset[RegAddrW-1:TableWordW+2]) &&
      (addr[1:0] == 2'b00);
  assign table_index = addr[TableWordW+1:2];

  always_comb begin
    build_value = '0;
    build_value[BuildRx2Shift] = cfg_rx2(Cfg);
    build_value[BuildFr2Shift] = cfg_fr2(Cfg);
    build_value[BuildTrackShift] = cfg_track(Cfg);
    build_value[BuildTableLenShift+:BuildTableLenWidth] = BuildTableLenWidth'(TableLen);
    build_value[BuildMinorShift+:BuildMinorWidth] = BuildMinorWidth'(BuildMinorValue);
    build_value[BuildMajorShift+:BuildMajorWidth] = BuildMajorWidth'(BuildMajorValue);

    status_value = '0;
    status_value[StatusActiveShift] = stat_i.active;
    status_value[StatusPrefetchedShift] = stat_i.prefetched;
    status_value[StatusFatalShift] = stat_i.fatal;
    status_value[StatusResultWaitShift] = stat_i.result_wait;
    status_value[StatusIdleShift] = stat_i.idle;
    status_value[StatusJobIdShift+:StatusJobIdWidth] = stat_i.active_job_id;

    raw_value = '0;
    raw_value[IrqResultFullShift] = stat_i.result_wait;
    raw_value[IrqJobEmptyShift] = enable_q && stat_i.idle && stat_i.job_ring_empty;
    raw_value[IrqFatalShift] = stat_i.fatal;
  end

  always_comb begin
    known = 1'b1;
    read_only = 1'b0;
    locked = 1'b0;
    out_of_range = 1'b0;
    read_value = '0;
    case (addr)
      IdOffset: begin
        read_value = IdReset;
        read_only  = 1'b1;
      end
      BuildOffset: begin
        read_value = build_value;
        read_only  = 1'b1;
      end
      CtrlOffset: begin
        read_value[CtrlEnableShift] = enable_q;
      end
      StatusOffset: begin
        read_value = status_value;
        read_only  = 1'b1;
      end
      JobBaseLoOffset: begin
        read_value[31:JobBaseLoAddrShift] = job_base_q[31:JobBaseLoAddrShift];
        locked = 1'b1;
      end
      JobBaseHiOffset: begin
        read_value[JobBaseHiAddrWidth-1:0] = job_base_q[AxiAddrW-1:32];
        locked = 1'b1;
      end
      JobSizeOffset: begin
        read_value[RingSizeW-1:0] = job_size_q;
        locked = 1'b1;
        out_of_range = size_bad(wdata);
      end
      JobPiOffset: begin
        read_value[RingIndexW-1:0] = job_pi_q;
        out_of_range = wdata >= 32'(job_size_q);
      end
      JobCiOffset: begin
        read_value[RingIndexW-1:0] = job_ci_q;
        locked = 1'b1;
        out_of_range = wdata >= 32'(job_size_q);
      end
      ResBaseLoOffset: begin
        read_value[31:ResBaseLoAddrShift] = res_base_q[31:ResBaseLoAddrShift];
        locked = 1'b1;
      end
      ResBaseHiOffset: begin
        read_value[ResBaseHiAddrWidth-1:0] = res_base_q[AxiAddrW-1:32];
        locked = 1'b1;
      end
      ResSizeOffset: begin
        read_value[RingSizeW-1:0] = res_size_q;
        locked = 1'b1;
        out_of_range = size_bad(wdata);
      end
      ResPiOffset: begin
        read_value[RingIndexW-1:0] = res_pi_q;
        locked = 1'b1;
        out_of_range = wdata >= 32'(res_size_q);
      end
      ResCiOffset: begin
        read_value[RingIndexW-1:0] = res_ci_q;
        out_of_range = wdata >= 32'(res_size_q);
      end
      SoftBaseLoOffset: begin
        read_value[31:SoftBaseLoAddrShift] = soft_base_q[31:SoftBaseLoAddrShift];
        locked = 1'b1;
      end
      SoftBaseHiOffset: begin
        read_value[SoftBaseHiAddrWidth-1:0] = soft_base_q[AxiAddrW-1:32];
        locked = 1'b1;
      end
      IrqStatusOffset: read_value[IrqCauses-1:0] = irq_status_q;
      IrqEnableOffset: read_value[IrqCauses-1:0] = irq_enable_q;
      IrqRawOffset: begin
        read_value = raw_value;
        read_only  = 1'b1;
      end
      CntBeatDropOffset: read_value = counter[CounterBeatDrop];
      CntSaturationOffset: read_value = counter[CounterSaturation];
      CntOverrunOffset: read_value = counter[CounterOverrun];
      CntBusErrorOffset: read_value = counter[CounterBusError];
      CgOverrideOffset: read_value[NumGates-1:0] = cg_override_q;
      CgStatusOffset: begin
        read_value[NumGates-1:0] = stat_i.gate_status;
        read_only = 1'b1;
      end
      ActiveCyclesOffset: read_value = active_cycles_q;
      TotalCyclesOffset: begin
        read_value = total_cycles_q;
        read_only  = 1'b1;
      end
      TimebaseLoOffset: begin
        read_value = stat_i.timebase[31:0];
        read_only  = 1'b1;
      end
      TimebaseHiOffset: begin
        read_value[TimebaseHiBitsWidth-1:0] = timebase_hi_q;
        read_only = 1'b1;
      end
      ThrPssQualityOffset: read_value[ThrPssQualityMinWidth-1:0] = thr_pss_quality_q;
      ThrSssOffset: read_value[ThrSssMinWidth-1:0] = thr_sss_q;
      ThrDmrsOffset: read_value[ThrDmrsMinWidth-1:0] = thr_dmrs_q;
      FineSyncOffset: begin
        read_value[FineSyncPeakFractionShift+:FineSyncPeakFractionWidth] = peak_fraction_q;
        read_value[FineSyncHalfRangeShift+:FineSyncHalfRangeWidth] = half_range_q;
        read_value[FineSyncFftAdvanceShift+:FineSyncFftAdvanceWidth] = fft_advance_q;
      end
      IngressOffset: read_value[IngressHeadroomWidth-1:0] = headroom_q;
      SearchCfarOffset: read_value[SearchCfarThresholdWidth-1:0] = cfar_q;
      SearchDispatchOffset: read_value[SearchDispatchThresholdWidth-1:0] = dispatch_q;
      SearchDominanceOffset: read_value[SearchDominanceRatioWidth-1:0] = dominance_q;
      SearchMergeOffset: read_value[SearchMergeToleranceWidth-1:0] = merge_q;
      default: begin
        if (table_hit && (32'(table_index) < TableLen)) begin
          read_value[SsbTableStartWidth-1:0] = ssb_table_q[table_index[TableIndexW-1:0]];
        end else begin
          known = 1'b0;
        end
      end
    endcase
  end

  assign decode_error = !known || (write && (read_only || (apb_req_i.pstrb != '1) ||
      (locked && (enable_q || stat_i.active)) || out_of_range));

  // every transfer is decoded in its setup phase and completes without wait states
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
      write_q <= 1'b0;
      error_q <= 1'b0;
      word_q  <= '0;
      rdata_q <= '0;
    end else begin
      ready_q <= 1'b1;
      if (setup) begin
        write_q <= write && !decode_error;
        error_q <= decode_error;
        word_q  <= addr[RegAddrW-1:2];
        rdata_q <= (write || decode_error) ? '0 : read_value;
      end
    end
  end

  always_comb begin
    apb_rsp_o = '0;
    apb_rsp_o.pready = ready_q;
    apb_rsp_o.prdata = rdata_q;
    apb_rsp_o.pslverr = error_q && access;
  end

  // write strobes
  logic do_write;
  logic write_ctrl;
  logic write_irq_status;
  logic write_active_cycles;
  logic write_job_ci;
  logic write_res_pi;
  logic write_table;

  assign do_write = access && write_q;
  assign write_ctrl = do_write && ({word_q, 2'b00} == CtrlOffset);
  assign write_irq_status = do_write && ({word_q, 2'b00} == IrqStatusOffset);
  assign write_active_cycles = do_write && ({word_q, 2'b00} == ActiveCyclesOffset);
  assign write_job_ci = do_write && ({word_q, 2'b00} == JobCiOffset);
  assign write_res_pi = do_write && ({word_q, 2'b00} == ResPiOffset);
  assign write_table = do_write &&
      (word_q[WordW-1:TableWordW] == SsbTableOffset[RegAddrW-1:TableWordW+2]);

  // interrupt causes, an event wins over a same-cycle clear
  logic [IrqCauses-1:0] irq_events;
  logic [IrqCauses-1:0] irq_status_next;
  logic [IrqCauses-1:0] irq_enable_next;

  always_comb begin
    irq_events = '0;
    irq_events[IrqJobDoneShift] = stat_i.ev_job_done;
    irq_events[IrqCellShift] = stat_i.ev_cell;
    irq_events[IrqResultFullShift] = stat_i.ev_result_full;
    irq_events[IrqJobEmptyShift] = stat_i.ev_job_empty;
    irq_events[IrqBeatDropShift] = stat_i.ev_beat_drop;
    irq_events[IrqOverrunShift] = stat_i.ev_overrun;
    irq_events[IrqBusErrorShift] = stat_i.ev_bus_error;
    irq_events[IrqFatalShift] = stat_i.ev_fatal;
    irq_events[IrqSaturationShift] = stat_i.ev_saturation;
    irq_events[IrqJobRejectedShift] = stat_i.ev_job_rejected;

    irq_status_next = irq_status_q;
    if (write_irq_status) begin
      irq_status_next = irq_status_q & ~apb_req_i.pwdata[IrqCauses-1:0];
    end
    irq_status_next = irq_status_next | irq_events;

    irq_enable_next = irq_enable_q;
    if (do_write && ({word_q, 2'b00} == IrqEnableOffset)) begin
      irq_enable_next = apb_req_i.pwdata[IrqCauses-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= IrqStatusReset[IrqCauses-1:0];
      irq_enable_q <= IrqEnableReset[IrqCauses-1:0];
      irq_q <= 1'b0;
    end else begin
      irq_status_q <= irq_status_next;
      irq_enable_q <= irq_enable_next;
      irq_q <= |(irq_status_next & irq_enable_next);
    end
  end

  assign irq_o = irq_q;

  // control and ring registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q    <= CtrlReset[CtrlEnableShift];
      abort_q     <= 1'b0;
      job_base_q  <= '0;
      job_size_q  <= JobSizeReset[RingSizeW-1:0];
      job_pi_q    <= JobPiReset[RingIndexW-1:0];
      job_ci_q    <= JobCiReset[RingIndexW-1:0];
      res_base_q  <= '0;
      res_size_q  <= ResSizeReset[RingSizeW-1:0];
      res_pi_q    <= ResPiReset[RingIndexW-1:0];
      res_ci_q    <= ResCiReset[RingIndexW-1:0];
      soft_base_q <= '0;
    end else begin
      abort_q <= write_ctrl && apb_req_i.pwdata[CtrlAbortShift];
      if (write_ctrl) begin
        enable_q <= apb_req_i.pwdata[CtrlEnableShift];
      end

      if (do_write) begin
        case ({
          word_q, 2'b00
        })
          JobBaseLoOffset:
          job_base_q[31:JobBaseLoAddrShift] <= apb_req_i.pwdata[31:JobBaseLoAddrShift];
          JobBaseHiOffset: job_base_q[AxiAddrW-1:32] <= apb_req_i.pwdata[JobBaseHiAddrWidth-1:0];
          JobSizeOffset: job_size_q <= apb_req_i.pwdata[RingSizeW-1:0];
          JobPiOffset: job_pi_q <= apb_req_i.pwdata[RingIndexW-1:0];
          ResBaseLoOffset:
          res_base_q[31:ResBaseLoAddrShift] <= apb_req_i.pwdata[31:ResBaseLoAddrShift];
          ResBaseHiOffset: res_base_q[AxiAddrW-1:32] <= apb_req_i.pwdata[ResBaseHiAddrWidth-1:0];
          ResSizeOffset: res_size_q <= apb_req_i.pwdata[RingSizeW-1:0];
          ResCiOffset: res_ci_q <= apb_req_i.pwdata[RingIndexW-1:0];
          SoftBaseLoOffset:
          soft_base_q[31:SoftBaseLoAddrShift] <= apb_req_i.pwdata[31:SoftBaseLoAddrShift];
          SoftBaseHiOffset: soft_base_q[AxiAddrW-1:32] <= apb_req_i.pwdata[SoftBaseHiAddrWidth-1:0];
          default: ;
        endcase
      end

      job_ci_q <= index_next(
          job_ci_q,
          job_size_q,
          stat_i.job_ci_advance,
          write_job_ci,
          apb_req_i.pwdata[RingIndexW-1:0]
      );
      res_pi_q <= index_next(
          res_pi_q,
          res_size_q,
          stat_i.res_pi_advance,
          write_res_pi,
          apb_req_i.pwdata[RingIndexW-1:0]
      );
    end
  end

  // event counters, a same-cycle increment survives a clear
  logic [NumCounters-1:0] counter_clear;
  logic [NumCounters-1:0][3:0] counter_increment;

  assign counter_clear[CounterBeatDrop] = do_write && ({word_q, 2'b00} == CntBeatDropOffset);
  assign counter_clear[CounterSaturation] = do_write && ({word_q, 2'b00} == CntSaturationOffset);
  assign counter_clear[CounterOverrun] = do_write && ({word_q, 2'b00} == CntOverrunOffset);
  assign counter_clear[CounterBusError] = do_write && ({word_q, 2'b00} == CntBusErrorOffset);

  assign counter_increment[CounterBeatDrop] = 4'(stat_i.ev_beat_drop);
  assign counter_increment[CounterSaturation] = 4'(stat_i.saturation_count);
  assign counter_increment[CounterOverrun] = stat_i.overrun_count;
  assign counter_increment[CounterBusError] = 4'(stat_i.inc_bus_error);

  for (genvar k = 0; k < NumCounters; k++) begin : g_counter
    count_t count_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q <= CounterReset[k];
      end else begin
        count_q <= count_add(counter_clear[k] ? '0 : count_q, counter_increment[k]);
      end
    end

    assign counter[k] = count_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_cycles_q <= ActiveCyclesReset;
      total_cycles_q  <= TotalCyclesReset;
    end else begin
      active_cycles_q <= count_add(
          write_active_cycles ? '0 : active_cycles_q, 4'(stat_i.datapath_active)
      );
      total_cycles_q <= count_add(write_active_cycles ? '0 : total_cycles_q, 4'd1);
    end
  end

  // timebase capture, the upper bits are taken with the lower ones
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timebase_hi_q <= TimebaseHiReset[TimebaseHiBitsWidth-1:0];
    end else if (setup && !write && (addr == TimebaseLoOffset)) begin
      timebase_hi_q <= stat_i.timebase[TimebaseW-1:32];
    end
  end

  // tuning registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cg_override_q <= CgOverrideReset[NumGates-1:0];
      thr_pss_quality_q <= ThrPssQualityReset[ThrPssQualityMinWidth-1:0];
      thr_sss_q <= ThrSssReset[ThrSssMinWidth-1:0];
      thr_dmrs_q <= ThrDmrsReset[ThrDmrsMinWidth-1:0];
      peak_fraction_q <= FineSyncReset[FineSyncPeakFractionShift+:FineSyncPeakFractionWidth];
      half_range_q <= FineSyncReset[FineSyncHalfRangeShift+:FineSyncHalfRangeWidth];
      fft_advance_q <= FineSyncReset[FineSyncFftAdvanceShift+:FineSyncFftAdvanceWidth];
      headroom_q <= IngressReset[IngressHeadroomWidth-1:0];
      cfar_q <= SearchCfarReset[SearchCfarThresholdWidth-1:0];
      dispatch_q <= SearchDispatchReset[SearchDispatchThresholdWidth-1:0];
      dominance_q <= SearchDominanceReset[SearchDominanceRatioWidth-1:0];
      merge_q <= SearchMergeReset[SearchMergeToleranceWidth-1:0];
    end else if (do_write) begin
      case ({
        word_q, 2'b00
      })
        CgOverrideOffset: cg_override_q <= apb_req_i.pwdata[NumGates-1:0];
        ThrPssQualityOffset: thr_pss_quality_q <= apb_req_i.pwdata[ThrPssQualityMinWidth-1:0];
        ThrSssOffset: thr_sss_q <= apb_req_i.pwdata[ThrSssMinWidth-1:0];
        ThrDmrsOffset: thr_dmrs_q <= apb_req_i.pwdata[ThrDmrsMinWidth-1:0];
        FineSyncOffset: begin
          peak_fraction_q <= apb_req_i.pwdata[FineSyncPeakFractionShift+:FineSyncPeakFractionWidth];
          half_range_q <= apb_req_i.pwdata[FineSyncHalfRangeShift+:FineSyncHalfRangeWidth];
          fft_advance_q <= apb_req_i.pwdata[FineSyncFftAdvanceShift+:FineSyncFftAdvanceWidth];
        end
        IngressOffset: headroom_q <= apb_req_i.pwdata[IngressHeadroomWidth-1:0];
        SearchCfarOffset: cfar_q <= apb_req_i.pwdata[SearchCfarThresholdWidth-1:0];
        SearchDispatchOffset: dispatch_q <= apb_req_i.pwdata[SearchDispatchThresholdWidth-1:0];
        SearchDominanceOffset: dominance_q <= apb_req_i.pwdata[SearchDominanceRatioWidth-1:0];
        SearchMergeOffset: merge_q <= apb_req_i.pwdata[SearchMergeToleranceWidth-1:0];
        default: ;
      endcase
    end
  end

  // SSB index table
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < TableLen; i++) begin
        ssb_table_q[i] <= SsbTableReset[SsbTableStartWidth-1:0];
      end
    end else if (write_table) begin
      ssb_table_q[word_q[TableIndexW-1:0]] <= apb_req_i.pwdata[SsbTableStartWidth-1:0];
    end
  end

  assign ssb_offset_o = ssb_table_q[ssb_index_i[TableIndexW-1:0]];

  if (TableIndexW < 6) begin : g_short_table
    logic unused_index_high;
    assign unused_index_high = ^ssb_index_i[5:TableIndexW];
  end

  // outputs to the block
  always_comb begin
    ctrl_o = '0;
    ctrl_o.enable = enable_q;
    ctrl_o.abort = abort_q;
    ctrl_o.job_base = {job_base_q, {JobBaseLoAddrShift{1'b0}}};
    ctrl_o.job_size = job_size_q;
    ctrl_o.job_pi = job_pi_q;
    ctrl_o.job_ci = job_ci_q;
    ctrl_o.res_base = {res_base_q, {ResBaseLoAddrShift{1'b0}}};
    ctrl_o.res_size = res_size_q;
    ctrl_o.res_pi = res_pi_q;
    ctrl_o.res_ci = res_ci_q;
    ctrl_o.soft_base = {soft_base_q, {SoftBaseLoAddrShift{1'b0}}};
    ctrl_o.thresholds.pss_quality_min = thr_pss_quality_q;
    ctrl_o.thresholds.sss_metric_min = thr_sss_q;
    ctrl_o.thresholds.dmrs_metric_min = thr_dmrs_q;
    ctrl_o.thresholds.fine_peak_fraction = peak_fraction_q;
    ctrl_o.thresholds.fine_half_range = half_range_q;
    ctrl_o.thresholds.fft_advance = fft_advance_q;
    ctrl_o.thresholds.exp_headroom = headroom_q;
    ctrl_o.cg_override = cg_override_q;
    ctrl_o.search_cfar = cfar_q;
    ctrl_o.search_dispatch = dispatch_q;
    ctrl_o.search_dominance = dominance_q;
    ctrl_o.search_merge = merge_q;
  end

  logic unused_apb;
  assign unused_apb = ^{apb_req_i.pprot, wdata};

  // assertions
  logic job_ci_in_ring;
  logic res_pi_in_ring;

  assign job_ci_in_ring = {1'b0, job_ci_q} < job_size_q;
  assign res_pi_in_ring = {1'b0, res_pi_q} < res_size_q;

  a_no_wait_states :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !access || apb_rsp_o.pready);

  a_access_after_setup :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !access || $past(setup));

  a_error_reads_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !apb_rsp_o.pslverr || rdata_q == '0);

  // firmware may shrink a ring below its indices while the block is stopped,
  // so only the block's own advances are checked
  a_irq_from_causes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) irq_q == |(irq_status_q & irq_enable_q));

  // Icarus 13 cannot parse an implication and checks no concurrent assertion
`ifndef __ICARUS__
  // firmware may shrink a ring below its indices while the block is stopped,
  // so only the block's own advances are checked
  a_job_ci_stays_in_ring :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_ci_in_ring && stat_i.job_ci_advance |=> job_ci_in_ring);

  a_res_pi_stays_in_ring :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      res_pi_in_ring && stat_i.res_pi_advance |=> res_pi_in_ring);
`endif

endmodule
