module ff_pss_result #(
    parameter ff_pkg::ff_cfg_t Cfg = ff_pkg::FfCfgBuild,
    parameter type beat_t = ff_pkg::ff_fft_beat_t,
    parameter type result_t = ff_pss_pkg::ff_pss_out_t,
    localparam int unsigned NumAnt = ff_pkg::cfg_num_ant(Cfg),
    localparam int unsigned AntBits = (NumAnt > 1) ? 1 : 0,
    localparam int unsigned SpecAddrW = 5 + AntBits
) (
    input  logic                                                       clk_i,
    input  logic                                                       rst_ni,
    input  logic                                                       fft_out_valid_i,
    output logic                                                       fft_out_ready_o,
    input  beat_t                                                      fft_out_beat_i,
    output logic                                                       spec_we_o,
    output logic                           [       SpecAddrW-1:0]      spec_waddr_o,
    output ff_pkg::ff_iq16_t               [ff_pkg::FftLanes-1:0]      spec_wdata_o,
    output logic                           [          NumAnt-1:0]      spec_ready_o,
    output ff_pkg::ff_fexp_t               [          NumAnt-1:0]      spec_exp_o,
    output logic                           [          NumAnt-1:0][3:0] spec_shift_o,
    input  logic                                                       spec_clear_i,
    input  logic                                                       info_valid_i,
    input  ff_pss_pkg::ff_pss_block_info_t                             info_i,
    output logic                                                       out_valid_o,
    input  logic                                                       out_ready_i,
    output result_t                                                    out_o,
    output logic                                                       busy_o
);

  import ff_pss_pkg::*;

  localparam int unsigned Lanes = ff_pkg::FftLanes;
  localparam int unsigned BeatW = $clog2(ff_pkg::FftBeats);
  localparam int unsigned PeakW = ff_pkg::FftSampleW - 1;
  localparam int unsigned PeakLenW = $clog2(PeakW + 1);
  localparam int unsigned ShiftW = 4;
  localparam int unsigned EntryW = PowerW + HypW;
  localparam int unsigned BestAddrW = Nid2W + GroupW;
  localparam int unsigned BestDepth = NumNid2 * LagGroups;
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam int unsigned InfoDepth = 2;
  localparam int unsigned LastAnt = NumAnt - 1;
  localparam int unsigned LastHyp = NumHyp - 1;
  localparam int unsigned LastNid2 = NumNid2 - 1;
  localparam logic [BeatW-1:0] LastBeat = '1;
  localparam logic [GroupW-1:0] LastGroup = '1;

  typedef struct packed {
    ff_pss_hyp_t   hyp;
    ff_pss_power_t power;
  } entry_t;

  function automatic ff_pss_exp_t exp_max(ff_pss_exp_t a, ff_pss_exp_t b);
    return (a > b) ? a : b;
  endfunction

  // ones-complement magnitude of every component, ORed
  function automatic logic [PeakW-1:0] beat_peak(ff_pkg::ff_iq16_t [Lanes-1:0] data);
    logic [PeakW-1:0] peak;
    peak = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      peak |= data[lane].re[ff_pkg::FftSampleW-1] ? ~data[lane].re[PeakW-1:0] : data[lane].re[PeakW-1:0];
      peak |= data[lane].im[ff_pkg::FftSampleW-1] ? ~data[lane].im[PeakW-1:0] : data[lane].im[PeakW-1:0];
    end
    return peak;
  endfunction

  function automatic logic [ShiftW-1:0] product_shift(logic [PeakW-1:0] peak);
    logic [PeakLenW-1:0] length;
    length = '0;
    for (int bit_index = 0; bit_index < PeakW; bit_index++) begin
      if (peak[bit_index]) begin
        length = PeakLenW'(bit_index + 1);
      end
    end
    return (length > PeakLenW'(ProductShiftBias)) ? ShiftW'(length - PeakLenW'(ProductShiftBias)) : '0;
  endfunction

  // acceptance
  logic live_q;
  logic [BeatW-1:0] beat_q;
  ff_pss_tag_t tag;
  logic lag_beat;
  logic last_ant;
  logic combine;
  logic stall;
  logic accept;
  logic frame_done;
  logic [NumNid2-1:0] full_q;

  assign tag = fft_out_beat_i.tag;
  assign lag_beat = !beat_q[BeatW-1];
  assign last_ant = tag.antenna == 1'(LastAnt);
  assign combine = fft_out_beat_i.inverse && last_ant;

  // a region still waiting to be read out holds the engine
  assign stall = combine && lag_beat && full_q[tag.nid2];
  assign fft_out_ready_o = live_q && !stall;
  assign accept = fft_out_valid_i && fft_out_ready_o;
  assign frame_done = accept && (beat_q == LastBeat);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
      beat_q <= '0;
    end else begin
      live_q <= 1'b1;
      if (accept) begin
        beat_q <= beat_q + 1'b1;
      end
    end
  end

  // forward results into the spectrum buffer
  logic [PeakW-1:0] peak_q;
  logic [PeakW-1:0] peak_next;
  logic spec_we_q;
  logic spec_done_q;
  logic spec_ant_q;
  logic [SpecAddrW-1:0] spec_waddr_q;
  ff_pkg::ff_iq16_t [Lanes-1:0] spec_wdata_q;
  logic forward_accept;

  assign forward_accept = accept && !fft_out_beat_i.inverse;
  assign peak_next = ((beat_q == '0) ? '0 : peak_q) | beat_peak(fft_out_beat_i.data);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spec_we_q   <= 1'b0;
      spec_done_q <= 1'b0;
    end else begin
      spec_we_q   <= forward_accept;
      spec_done_q <= forward_accept && (beat_q == LastBeat);
    end
  end

  always_ff @(posedge clk_i) begin
    if (forward_accept) begin
      peak_q       <= peak_next;
      spec_ant_q   <= tag.antenna;
      spec_wdata_q <= fft_out_beat_i.data;
      if (NumAnt > 1) begin
        spec_waddr_q <= SpecAddrW'({tag.antenna, beat_q});
      end else begin
        spec_waddr_q <= SpecAddrW'(beat_q);
      end
    end
  end

  assign spec_we_o = spec_we_q;
  assign spec_waddr_o = spec_waddr_q;
  assign spec_wdata_o = spec_wdata_q;

  for (genvar ant = 0; ant < NumAnt; ant++) begin : g_spec_state
    logic ready_q;
    ff_pkg::ff_fexp_t exp_q;
    logic [ShiftW-1:0] shift_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ready_q <= 1'b0;
      end else if (spec_clear_i) begin
        ready_q <= 1'b0;
      end else if (spec_done_q && spec_ant_q == 1'(ant)) begin
        ready_q <= 1'b1;
      end
    end

    always_ff @(posedge clk_i) begin
      if (forward_accept && beat_q == LastBeat && tag.antenna == 1'(ant)) begin
        exp_q   <= fft_out_beat_i.exp;
        shift_q <= product_shift(peak_next);
      end
    end

    assign spec_ready_o[ant] = ready_q;
    assign spec_exp_o[ant]   = exp_q;
    assign spec_shift_o[ant] = shift_q;
  end

  // exponents of the inverse frames
  ff_pss_exp_t stored_exp_q;
  ff_pss_exp_t run_exp_q;
  ff_pss_exp_t frame_exp;
  ff_pss_exp_t hyp_exp;
  ff_pss_exp_t new_exp;
  logic lag_valid;
  logic store;

  assign frame_exp = fft_out_beat_i.exp;
  assign store = fft_out_beat_i.inverse && !last_ant;
  assign hyp_exp = (NumAnt > 1) ? exp_max(stored_exp_q, frame_exp) : frame_exp;
  assign new_exp = (tag.hyp == '0) ? hyp_exp : exp_max(run_exp_q, hyp_exp);
  assign lag_valid = accept && fft_out_beat_i.inverse && lag_beat;

  always_ff @(posedge clk_i) begin
    if (accept && store) begin
      stored_exp_q <= frame_exp;
    end
    if (frame_done && combine) begin
      run_exp_q <= new_exp;
    end
  end

  // power pipeline
  logic best_re;
  logic [BestAddrW-1:0] best_raddr;
  logic [Lanes*EntryW-1:0] best_rdata;
  logic best_we;
  logic [BestAddrW-1:0] best_waddr;
  logic [Lanes*EntryW-1:0] best_wdata;
  logic lag_busy;

  ff_pss_lag #(
      .Cfg(Cfg)
  ) u_lag (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .valid_i       (lag_valid),
      .group_i       (beat_q[GroupW-1:0]),
      .nid2_i        (tag.nid2),
      .hyp_i         (tag.hyp),
      .store_i       (store),
      .combine_i     (combine),
      .align_stored_i(hyp_exp - stored_exp_q),
      .align_own_i   (hyp_exp - frame_exp),
      .align_new_i   (new_exp - hyp_exp),
      .align_old_i   (new_exp - run_exp_q),
      .lag_i         (fft_out_beat_i.data),
      .best_re_o     (best_re),
      .best_raddr_o  (best_raddr),
      .best_rdata_i  (best_rdata),
      .best_we_o     (best_we),
      .best_waddr_o  (best_waddr),
      .best_wdata_o  (best_wdata),
      .busy_o        (lag_busy)
  );

  // finished regions
  logic region_done;
  logic info_valid;
  logic info_ready;
  ff_pkg::ff_sidx_t info_index;
  logic [$clog2(InfoDepth+1)-1:0] info_count;
  ff_pss_exp_t [NumNid2-1:0] region_exp_q;
  ff_pkg::ff_sidx_t [NumNid2-1:0] region_index_q;
  logic readout_done;
  ff_pss_nid2_t read_nid2_q;

  assign region_done = frame_done && combine && (tag.hyp == HypW'(LastHyp));

  ff_fifo #(
      .T    (ff_pkg::ff_sidx_t),
      .Depth(InfoDepth)
  ) u_info (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (info_valid_i),
      .in_ready_o (info_ready),
      .in_data_i  (info_i.index),
      .out_valid_o(info_valid),
      .out_ready_i(region_done && tag.nid2 == Nid2W'(LastNid2)),
      .out_data_o (info_index),
      .count_o    (info_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_q <= '0;
    end else begin
      for (int nid2 = 0; nid2 < NumNid2; nid2++) begin
        if (region_done && tag.nid2 == Nid2W'(nid2)) begin
          full_q[nid2] <= 1'b1;
        end else if (readout_done && read_nid2_q == Nid2W'(nid2)) begin
          full_q[nid2] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (region_done) begin
      region_exp_q[tag.nid2]   <= new_exp;
      region_index_q[tag.nid2] <= info_index;
    end
  end

  // readout in the cycles the power pipeline leaves free
  logic [GroupW-1:0] read_group_q;
  logic read_pending_q;
  ff_pss_nid2_t pending_nid2_q;
  logic [GroupW-1:0] pending_group_q;
  logic read_issue;
  logic out_ready_fifo;
  logic [OutCountW-1:0] out_count;
  result_t out_entry;
  entry_t [Lanes-1:0] read_entry;

  assign read_issue = full_q[read_nid2_q] && !best_re
      && (OutCountW'(out_count) + OutCountW'(read_pending_q) < OutCountW'(OutDepth));
  assign readout_done = read_issue && (read_group_q == LastGroup);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_nid2_q    <= '0;
      read_group_q   <= '0;
      read_pending_q <= 1'b0;
    end else begin
      read_pending_q <= read_issue;
      if (read_issue) begin
        read_group_q <= read_group_q + 1'b1;
        if (readout_done) begin
          read_nid2_q <= (read_nid2_q == Nid2W'(LastNid2)) ? '0 : read_nid2_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_issue) begin
      pending_nid2_q  <= read_nid2_q;
      pending_group_q <= read_group_q;
    end
  end

  // clip loss of the lag windows, one group per read
  ff_pss_clip_loss_t [LagsPerBeat-1:0] window_loss;

  ff_pss_window_loss u_window_loss (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .block_valid_i(info_valid_i),
      .block_clip_i (info_i.clip),
      .write_i      (region_done),
      .write_nid2_i (tag.nid2),
      .read_i       (read_issue),
      .read_nid2_i  (read_nid2_q),
      .read_group_i (read_group_q),
      .loss_o       (window_loss)
  );

  ff_ram_1r1w #(
      .Depth(BestDepth),
      .Width(Lanes * EntryW)
  ) u_best (
      .clk_i  (clk_i),
      .we_i   (best_we),
      .waddr_i(best_waddr),
      .wdata_i(best_wdata),
      .re_i   (best_re || read_issue),
      .raddr_i(best_re ? best_raddr : {read_nid2_q, read_group_q}),
      .rdata_o(best_rdata)
  );

  assign read_entry = best_rdata;

  ff_pss_power_t [Lanes-1:0] read_power;
  ff_pss_hyp_t   [Lanes-1:0] read_hyp;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_read
    assign read_power[lane] = read_entry[lane].power;
    assign read_hyp[lane]   = read_entry[lane].hyp;
  end

  always_comb begin
    out_entry = '0;
    out_entry.index = region_index_q[pending_nid2_q];
    out_entry.nid2 = pending_nid2_q;
    out_entry.group = pending_group_q;
    out_entry.last = pending_group_q == LastGroup;
    out_entry.clip_loss = window_loss;
    out_entry.exp = region_exp_q[pending_nid2_q];
    out_entry.power = read_power;
    out_entry.hyp = read_hyp;
  end

  ff_fifo #(
      .T    (result_t),
      .Depth(OutDepth)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (read_pending_q),
      .in_ready_o (out_ready_fifo),
      .in_data_i  (out_entry),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_o),
      .count_o    (out_count)
  );

  assign busy_o = spec_we_q || lag_busy || (|full_q) || read_pending_q || out_valid_o || info_valid;

  logic unused;

  assign unused = ^{info_count, fft_out_beat_i.last};

  // assertions
`ifndef __ICARUS__
  a_info_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) info_valid_i |-> info_ready)
  else $error("block information queue overflow");

  a_info_present :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      region_done && tag.nid2 == Nid2W'(LastNid2) |-> info_valid)
  else $error("region finished without its block");

  a_out_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_pending_q |-> out_ready_fifo)
  else $error("output FIFO overflow");

  a_no_write_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      best_we |-> !full_q[best_waddr[BestAddrW-1-:Nid2W]])
  else $error("region written while it waits to be read out");

  a_last_on_beat31 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept |-> fft_out_beat_i.last == (beat_q == LastBeat))
  else $error("engine frame boundary out of step");

  a_nid2_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept && fft_out_beat_i.inverse |-> tag.nid2 <= Nid2W'(LastNid2) && tag.hyp <= HypW'(LastHyp))
  else $error("inverse frame tag out of range");
`endif

endmodule
