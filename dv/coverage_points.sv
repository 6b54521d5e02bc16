module ff_cover_points;
  import ff_pkg::*;
  import ff_regs_pkg::*;

  localparam ff_cfg_t Cfg = FfCfgBuild;
  localparam bit Rx2 = cfg_rx2(Cfg);
  localparam bit HasTrack = cfg_track(Cfg);
  localparam bit HasFr2 = cfg_fr2(Cfg);
  localparam int unsigned TableLen = cfg_ssb_table_len(Cfg);

  // the last SSB sample lies 256 + 3 x (18 + 256) - 1 SSB-rate samples after the PSS useful-part start
  localparam int unsigned SsbLastOffset = 1077;
  localparam int signed QuarterSubcarrier = 1024;

  logic clk;
  logic port_rst_n;
  logic rst_n;
  ff_job_par_t job;
  ff_csr_stat_t stat;
  ff_csr_ctrl_t ctrl;
  logic [9:0] irq_events;
  ff_axi_req_t axi_req;
  ff_axi_rsp_t axi_rsp;

  assign clk = ff_tb_top.clk;
  assign port_rst_n = ff_tb_top.rst_n;
  assign rst_n = ff_tb_top.u_dut.rst_n;
  assign job = ff_tb_top.u_dut.job;
  assign stat = ff_tb_top.u_dut.stat;
  assign ctrl = ff_tb_top.u_dut.ctrl;
  assign irq_events = ff_tb_top.u_dut.u_csr.irq_events;
  assign axi_req = ff_tb_top.axi_req;
  assign axi_rsp = ff_tb_top.axi_rsp;

  // numerologies
  logic tracked_cell;

  assign tracked_cell = Rx2 && irq_events[IrqCellShift] && (job.job_type == JobTracking);

  c_track_15k_rx2 : cover property (@(posedge clk) disable iff (!rst_n) tracked_cell && (job.scs == Scs15));
  c_track_30k_rx2 : cover property (@(posedge clk) disable iff (!rst_n) tracked_cell && (job.scs == Scs30));
  c_track_120k_rx2 : cover property (@(posedge clk) disable iff (!rst_n) tracked_cell && (job.scs == Scs120));
  c_track_240k_rx2 : cover property (@(posedge clk) disable iff (!rst_n) tracked_cell && (job.scs == Scs240));

  // records as built
  logic record_take;
  logic signed [31:0] record_cfo;
  logic [7:0] ssb_end;

  assign record_take = ff_tb_top.u_dut.u_dma.u_build.meas_take && ff_tb_top.u_dut.u_dma.u_build.keep;
  assign record_cfo = ff_tb_top.u_dut.u_dma.u_build.fields.cfo;
  assign ssb_end = 8'(ff_tb_top.u_dut.u_dma.u_build.sync.fine_timing + SsbLastOffset);

  function automatic logic near(input logic signed [31:0] value, input int signed target);
    return (value > target - QuarterSubcarrier) && (value < target + QuarterSubcarrier);
  endfunction

  c_cfo_plus_quarter : cover property (@(posedge clk) disable iff (!rst_n)
      record_take && near(record_cfo, QuarterSubcarrier));
  c_cfo_minus_quarter : cover property (@(posedge clk) disable iff (!rst_n)
      record_take && near(record_cfo, -QuarterSubcarrier));
  c_cfo_plus_five_quarters : cover property (@(posedge clk) disable iff (!rst_n)
      record_take && near(record_cfo, 5 * QuarterSubcarrier));
  c_cfo_minus_five_quarters : cover property (@(posedge clk) disable iff (!rst_n)
      record_take && near(record_cfo, -5 * QuarterSubcarrier));

  c_ssb_end_first_quarter : cover property (@(posedge clk) disable iff (!rst_n)
      record_take && (ssb_end < 8'd64));
  c_ssb_end_middle_quarter : cover property (@(posedge clk) disable iff (!rst_n)
      record_take && (ssb_end >= 8'd96) && (ssb_end < 8'd160));
  c_ssb_end_last_quarter : cover property (@(posedge clk) disable iff (!rst_n)
      record_take && (ssb_end >= 8'd192));

  // candidates
  ff_slot_mask_t waiting;

  assign waiting = ff_tb_top.u_dut.u_seq.u_slots.live_q & ff_tb_top.u_dut.u_seq.u_slots.complete_q;

  c_four_queued : cover property (@(posedge clk) disable iff (!rst_n) $countones(waiting) >= 4);
  c_tracked_failure : cover property (@(posedge clk) disable iff (!rst_n)
      (ff_tb_top.u_dut.u_seq.u_slots.failed_now != '0) && (job.job_type == JobTracking));

  // rings
  logic job_empty_seen_q;
  logic result_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_empty_seen_q <= 1'b0;
      result_wait_q    <= 1'b0;
    end else begin
      if (irq_events[IrqJobEmptyShift]) job_empty_seen_q <= 1'b1;
      result_wait_q <= stat.result_wait;
    end
  end

  c_job_ring_wrap : cover property (@(posedge clk) disable iff (!rst_n)
      stat.job_ci_advance && (RingSizeW'(ctrl.job_ci) == ctrl.job_size - 1'b1));
  c_job_ring_refilled : cover property (@(posedge clk) disable iff (!rst_n)
      job_empty_seen_q && ff_tb_top.u_dut.u_seq.u_job.start);
  c_result_ring_full : cover property (@(posedge clk) disable iff (!rst_n) irq_events[IrqResultFullShift]);
  c_result_ring_drained : cover property (@(posedge clk) disable iff (!rst_n)
      result_wait_q && !stat.result_wait);

  // descriptor decode
  logic decode;
  ff_descriptor_t desc;
  logic is_initial;
  logic is_neighbour;
  logic is_tracking;
  logic [3:0] num_cells;
  logic cell_reserved;
  logic cell_index_high;
  logic reserved;
  logic malformed;
  logic rejected;

  assign decode = ff_tb_top.u_dut.u_seq.u_job.desc_take && ff_tb_top.u_dut.u_seq.u_job.desc_keep &&
      !ff_tb_top.u_dut.u_seq.u_job.desc_error_i;
  assign desc = ff_tb_top.u_dut.u_seq.u_job.desc_i;
  assign is_initial = ff_tb_top.u_dut.u_seq.u_job.is_initial;
  assign is_neighbour = ff_tb_top.u_dut.u_seq.u_job.is_neighbour;
  assign is_tracking = ff_tb_top.u_dut.u_seq.u_job.is_tracking;
  assign num_cells = desc[6][3:0];
  assign malformed = ff_tb_top.u_dut.u_seq.u_job.malformed;
  assign rejected = decode && !malformed && ff_tb_top.u_dut.u_seq.u_job.unsupported;

  always_comb begin
    cell_reserved   = 1'b0;
    cell_index_high = 1'b0;
    for (int unsigned c = 0; c < MaxTrackCells; c++) begin
      if (c < num_cells) begin
        cell_reserved = cell_reserved || (desc[8+3*c][15:10] != '0) || (desc[8+3*c][31:22] != '0);
        cell_index_high = cell_index_high || (32'(desc[8+3*c][21:16]) >= TableLen);
      end
    end
  end

  assign reserved = ff_tb_top.u_dut.u_seq.u_job.common_reserved ||
      (is_tracking && ((desc[6][31:4] != '0) || (desc[7] != '0) || cell_reserved)) ||
      (is_initial && ff_tb_top.u_dut.u_seq.u_job.initial_reserved) ||
      (is_neighbour && ff_tb_top.u_dut.u_seq.u_job.neighbour_reserved);

  c_malformed_job_type : cover property (@(posedge clk) disable iff (!rst_n)
      decode && !(is_initial || is_neighbour || is_tracking));
  c_malformed_reserved : cover property (@(posedge clk) disable iff (!rst_n) decode && reserved);
  c_malformed_scs : cover property (@(posedge clk) disable iff (!rst_n)
      decode && ((desc[1][2:0] == 3'd2) || (desc[1][2:0] >= 3'd5)));
  c_malformed_dec_stages : cover property (@(posedge clk) disable iff (!rst_n)
      decode && (desc[1][6:4] == 3'd7));
  c_malformed_lmax : cover property (@(posedge clk) disable iff (!rst_n)
      decode && (desc[1][9:8] == 2'd3));
  c_malformed_period : cover property (@(posedge clk) disable iff (!rst_n)
      decode && (desc[1][12:10] >= 3'd6));
  c_malformed_num_periods : cover property (@(posedge clk) disable iff (!rst_n)
      decode && (desc[1][31:24] == '0));
  c_malformed_no_cells : cover property (@(posedge clk) disable iff (!rst_n)
      decode && is_tracking && (num_cells == '0));
  c_malformed_too_many_cells : cover property (@(posedge clk) disable iff (!rst_n)
      decode && is_tracking && (num_cells > 4'(MaxTrackCells)));
  c_malformed_raster_count : cover property (@(posedge clk) disable iff (!rst_n)
      decode && is_initial && (desc[6][15:0] == '0));
  c_malformed_ssb_index : cover property (@(posedge clk) disable iff (!rst_n)
      decode && is_tracking && cell_index_high);
  c_malformed_window_length : cover property (@(posedge clk) disable iff (!rst_n)
      decode && is_neighbour && (desc[7][23:0] == '0));

  c_unsupported_tracking : cover property (@(posedge clk) disable iff (!rst_n)
      rejected && is_tracking && !HasTrack);
  c_unsupported_fr2 : cover property (@(posedge clk) disable iff (!rst_n)
      rejected && ((desc[1][2:0] == 3'(Scs120)) || (desc[1][2:0] == 3'(Scs240))) && !HasFr2);

  // AXI manager port
  logic read_in_burst_q;
  int unsigned writes_owed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_in_burst_q <= 1'b0;
      writes_owed_q   <= 0;
    end else begin
      if (axi_rsp.r_valid && axi_req.r_ready) read_in_burst_q <= !axi_rsp.r.last;
      case ({axi_req.w_valid && axi_rsp.w_ready && axi_req.w.last, axi_rsp.b_valid && axi_req.b_ready})
        2'b10: writes_owed_q <= writes_owed_q + 1;
        2'b01: writes_owed_q <= writes_owed_q - 1;
        default: ;
      endcase
    end
  end

  c_aw_stall : cover property (@(posedge clk) disable iff (!rst_n) axi_req.aw_valid && !axi_rsp.aw_ready);
  c_w_stall : cover property (@(posedge clk) disable iff (!rst_n) axi_req.w_valid && !axi_rsp.w_ready);
  c_ar_stall : cover property (@(posedge clk) disable iff (!rst_n) axi_req.ar_valid && !axi_rsp.ar_ready);

  // the memory withholds B only when told to, and returns a read burst back to back otherwise
  c_b_withheld : cover property (@(posedge clk) disable iff (!rst_n)
      (writes_owed_q != 0) && !axi_rsp.b_valid && (ff_tb_top.u_mem.b_valid_percent < 100));
  c_r_withheld : cover property (@(posedge clk) disable iff (!rst_n) read_in_burst_q && !axi_rsp.r_valid);

  c_r_slverr : cover property (@(posedge clk) disable iff (!rst_n)
      axi_rsp.r_valid && axi_req.r_ready && (axi_rsp.r.resp == AxiRespSlverr));
  c_r_decerr : cover property (@(posedge clk) disable iff (!rst_n)
      axi_rsp.r_valid && axi_req.r_ready && (axi_rsp.r.resp == AxiRespDecerr));
  c_b_slverr : cover property (@(posedge clk) disable iff (!rst_n)
      axi_rsp.b_valid && axi_req.b_ready && (axi_rsp.b.resp == AxiRespSlverr));
  c_b_decerr : cover property (@(posedge clk) disable iff (!rst_n)
      axi_rsp.b_valid && axi_req.b_ready && (axi_rsp.b.resp == AxiRespDecerr));

  // stream bursts
  int unsigned burst_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_q <= 0;
    end else if (ff_tb_top.axis_req.tvalid && ff_tb_top.axis_rsp.tready) begin
      burst_q <= burst_q + 1;
    end else begin
      burst_q <= 0;
    end
  end

  c_stream_burst_8 : cover property (@(posedge clk) disable iff (!rst_n) burst_q == 8);
  c_stream_burst_64 : cover property (@(posedge clk) disable iff (!rst_n) burst_q == 64);

  // abort and enable
  logic enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
    end else begin
      enable_q <= ctrl.enable;
    end
  end

  c_abort_in_flight : cover property (@(posedge clk) disable iff (!rst_n)
      ctrl.abort && stat.active && (ff_tb_top.u_dut.u_seq.u_slots.live_q != '0));
  c_abort_no_job : cover property (@(posedge clk) disable iff (!rst_n) ctrl.abort && !stat.active);
  c_enable_clear_prefetched : cover property (@(posedge clk) disable iff (!rst_n)
      enable_q && !ctrl.enable && stat.prefetched);

  // hard reset, sampled on the port so that the cycles of the reset itself count
  logic busy_q = 1'b0;
  logic block_rst_n_q = 1'b0;

  always @(posedge clk) begin
    busy_q <= port_rst_n && stat.active && stat.prefetched;
    block_rst_n_q <= rst_n;
  end

  c_reset_busy : cover property (@(posedge clk) !port_rst_n && busy_q);
  c_access_after_reset : cover property (@(posedge clk) rst_n && !block_rst_n_q && ff_tb_top.apb_req.psel);

  // interrupt causes
  c_irq_job_done : cover property (@(posedge clk) disable iff (!rst_n) irq_events[IrqJobDoneShift]);
  c_irq_cell : cover property (@(posedge clk) disable iff (!rst_n) irq_events[IrqCellShift]);
  c_irq_result_full : cover property (@(posedge clk) disable iff (!rst_n) irq_events[IrqResultFullShift]);
  c_irq_job_empty : cover property (@(posedge clk) disable iff (!rst_n) irq_events[IrqJobEmptyShift]);
  c_irq_beat_drop : cover property (@(posedge clk) disable iff (!rst_n) irq_events[IrqBeatDropShift]);
  c_irq_overrun : cover property (@(posedge clk) disable iff (!rst_n) irq_events[IrqOverrunShift]);
  c_irq_bus_error : cover property (@(posedge clk) disable iff (!rst_n) irq_events[IrqBusErrorShift]);
  c_irq_fatal : cover property (@(posedge clk) disable iff (!rst_n) irq_events[IrqFatalShift]);
  c_irq_saturation : cover property (@(posedge clk) disable iff (!rst_n) irq_events[IrqSaturationShift]);
  c_irq_job_rejected : cover property (@(posedge clk) disable iff (!rst_n) irq_events[IrqJobRejectedShift]);

endmodule

bind ff_tb_top ff_cover_points u_cover_points ();
