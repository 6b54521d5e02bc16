module ff_dma_soft (
    input  logic                                                   clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertions sample the reset, no flop takes it as data
    input  logic                                                   rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                                                   awake_i,
    input  logic                                                   start_i,
    input  ff_pkg::ff_addr_t                                       start_addr_i,
    input  logic                       [ff_dma_pkg::WriteTagW-1:0] start_tag_i,
    input  ff_pkg::ff_slot_t                                       start_slot_i,
    input  logic                                                   abandon_i,
    input  ff_pkg::ff_slot_mask_t                                  kill_i,
    input  logic                                                   discard_i,
    output logic                                                   idle_o,
    output logic                                                   sent_o,
    output logic                                                   issue_o,
    output logic                       [ff_dma_pkg::WriteTagW-1:0] issue_tag_o,
    input  logic                                                   soft_valid_i,
    output logic                                                   soft_ready_o,
    input  ff_pkg::ff_soft_beat_t                                  soft_i,
    output logic                                                   cmd_valid_o,
    input  logic                                                   cmd_ready_i,
    output ff_dma_pkg::ff_mgr_wr_cmd_t                             cmd_o,
    output logic                                                   data_valid_o,
    input  logic                                                   data_ready_i,
    output ff_dma_pkg::ff_mgr_data_t                               data_o
);

  import ff_pkg::*;
  import ff_dma_pkg::*;

  localparam int unsigned SlotShift = $clog2(SoftSlotBytes);
  localparam int unsigned BurstShift = $clog2(SoftBurstBeats * AxiBeatBytes);
  localparam logic [SoftBeatCountW-1:0] TotalBeats = SoftBeatCountW'(SoftBeats);
  localparam logic [SoftBurstW-1:0] AllBursts = SoftBurstW'(SoftBursts);
  localparam logic [AxiLenW-1:0] FullLen = AxiLenW'(SoftBurstBeats - 1);
  localparam int unsigned TailBeats = SoftBeats - (SoftBursts - 1) * SoftBurstBeats;
  localparam logic [AxiLenW-1:0] TailLen = AxiLenW'(TailBeats - 1);

  typedef logic [SoftBeatCountW-1:0] beat_count_t;

  // owner state
  logic active_q;
  logic live_q;
  logic cmd_pending_q;
  ff_slot_t slot_q;
  logic [WriteTagW-1:0] tag_q;
  logic [AxiAddrW-1:SlotShift] base_q;
  beat_count_t received_q;
  beat_count_t sent_q;
  logic [SoftBurstW-1:0] bursts_q;
  logic drain_q;
  ff_slot_t drain_slot_q;

  beat_count_t owed;
  logic stop;
  logic accepting;
  logic take;
  logic push;
  logic send;
  logic finish;
  logic drain_start;
  logic want_cmd;
  logic [1:0] burst_index;

  // skid buffer of converted beats
  logic skid_in_ready;
  logic skid_valid;
  ff_mgr_data_t skid_in;
  ff_mgr_data_t skid_out;
  logic [1:0] skid_count;

  // every 6-bit value becomes one sign-extended byte, value 0 in the lowest byte
  for (genvar i = 0; i < SoftBitsPerBeat; i++) begin : g_extend
    assign skid_in[8*i+:8] = 8'(signed'(soft_i.value[i]));
  end

  assign owed = (bursts_q == AllBursts) ? TotalBeats : beat_count_t'({bursts_q, 4'b0000});
  assign stop = active_q && live_q && (abandon_i || kill_i[slot_q]);
  assign accepting = active_q && live_q && !drain_q && (received_q != TotalBeats) && skid_in_ready;
  assign soft_ready_o = awake_i && (discard_i || drain_q || accepting);
  assign take = soft_valid_i && soft_ready_o;
  assign push = take && accepting && !discard_i && !stop;

  // a stream that lost its owner to an error keeps coming and is read to its last beat
  assign drain_start = stop && !kill_i[slot_q] && (received_q != TotalBeats) &&
      !(take && soft_i.last);

  assign burst_index = bursts_q[1:0];
  assign want_cmd = active_q && live_q && !stop && !cmd_pending_q && (bursts_q != AllBursts) &&
      (received_q > beat_count_t'({bursts_q, 4'b0000}));

  assign send = data_valid_o && data_ready_i;
  assign finish = active_q && !cmd_pending_q && (live_q ?
      ((bursts_q == AllBursts) && (sent_q == TotalBeats)) : (sent_q == owed));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      live_q <= 1'b0;
      cmd_pending_q <= 1'b0;
      slot_q <= '0;
      tag_q <= '0;
      base_q <= '0;
      received_q <= '0;
      sent_q <= '0;
      bursts_q <= '0;
      drain_q <= 1'b0;
      drain_slot_q <= '0;
    end else begin
      if (start_i) begin
        active_q <= 1'b1;
        live_q <= 1'b1;
        slot_q <= start_slot_i;
        tag_q <= start_tag_i;
        base_q <= start_addr_i[AxiAddrW-1:SlotShift];
        received_q <= '0;
        sent_q <= '0;
        bursts_q <= '0;
      end else if (finish) begin
        active_q <= 1'b0;
      end

      if (stop) begin
        live_q <= 1'b0;
      end
      if (push) begin
        received_q <= received_q + 1'b1;
      end
      if (send) begin
        sent_q <= sent_q + 1'b1;
      end

      if (want_cmd) begin
        cmd_pending_q <= 1'b1;
      end else if (cmd_valid_o && cmd_ready_i) begin
        cmd_pending_q <= 1'b0;
      end
      if (cmd_valid_o && cmd_ready_i) begin
        bursts_q <= bursts_q + 1'b1;
      end

      if (drain_start) begin
        drain_q <= 1'b1;
        drain_slot_q <= slot_q;
      end else if (drain_q && ((take && soft_i.last) || kill_i[drain_slot_q])) begin
        drain_q <= 1'b0;
      end
    end
  end

  // Beats left in the skid buffer when an owner dies still fill its issued bursts, and the rest
  // of those bursts is padded with zeros, because an issued burst must carry all its beats.
  ff_fifo #(
      .T(ff_mgr_data_t),
      .Depth(2)
  ) u_skid (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(finish && !live_q),
      .in_valid_i(push),
      .in_ready_o(skid_in_ready),
      .in_data_i(skid_in),
      .out_valid_o(skid_valid),
      .out_ready_i(data_ready_i && active_q && (sent_q != owed)),
      .out_data_o(skid_out),
      .count_o(skid_count)
  );

  assign cmd_valid_o = cmd_pending_q;
  assign cmd_o.addr = {base_q, burst_index, {BurstShift{1'b0}}};
  assign cmd_o.len = (bursts_q == AllBursts - 1'b1) ? TailLen : FullLen;
  assign cmd_o.tag = tag_q;
  assign data_valid_o = active_q && (sent_q != owed) && (skid_valid || !live_q);
  assign data_o = skid_valid ? skid_out : '0;

  assign idle_o = !active_q;
  assign sent_o = send && live_q && (sent_q == TotalBeats - 1'b1);
  assign issue_o = cmd_valid_o && cmd_ready_i;
  assign issue_tag_o = tag_q;

  logic unused_start_low;
  assign unused_start_low = ^{start_addr_i[SlotShift-1:0], skid_count};

  // assertions
  logic soft_stall;
  logic cmd_stall;
  logic data_stall;

  assign soft_stall = soft_valid_i && !soft_ready_o;
  assign cmd_stall  = cmd_valid_o && !cmd_ready_i;
  assign data_stall = data_valid_o && !data_ready_i;

  a_start_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !start_i || !active_q);

  a_last_on_final_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !push || (soft_i.last == (received_q == TotalBeats - 1'b1)));

  a_sent_within_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !active_q || sent_q <= owed);

  a_owner_beats_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) received_q <= TotalBeats);

  // Icarus 13 cannot parse an implication and checks no concurrent assertion
`ifndef __ICARUS__
  a_soft_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      soft_stall && (kill_i == '0) |=> soft_valid_i || (kill_i != '0));

  a_cmd_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_stall |=> cmd_valid_o);

  a_cmd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_stall |=> $stable(cmd_o));

  a_data_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) data_stall |=> data_valid_o);

  a_data_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) data_stall |=> $stable(data_o));
`endif

endmodule
