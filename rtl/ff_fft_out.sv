module ff_fft_out #(
    parameter int unsigned NumClients = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic test_mode_i,
    input logic valid_i,
    input ff_fft_pkg::ff_fft_lanes_t data_i,
    input ff_fft_pkg::ff_fft_ctrl_t ctrl_i,
    input logic launch_i,
    input ff_fft_pkg::ff_fft_info_t info_i,
    output logic move_o,
    output logic [NumClients-1:0] out_valid_o,
    input logic [NumClients-1:0] out_ready_i,
    output ff_pkg::ff_fft_beat_t out_beat_o,
    output logic busy_o,
    output logic active_o
);

  import ff_fft_pkg::*;

  localparam int unsigned Lanes = ff_pkg::FftLanes;
  localparam int unsigned Slots = 2;
  localparam int unsigned AddrW = FftSlotBeatW;
  localparam int unsigned Depth = Slots * ff_pkg::FftBeats;
  localparam int unsigned WordW = 2 * ff_pkg::FftSampleW;
  localparam int unsigned InfoDepth = 4;
  localparam int unsigned InfoPtrW = 2;
  localparam int unsigned FifoDepth = 3;
  localparam int unsigned FifoPtrW = 2;
  localparam int unsigned FifoCountW = 2;
  localparam ff_fft_beat_index_t LastBeat = ff_fft_beat_index_t'(ff_pkg::FftBeats - 1);

  typedef struct packed {
    ff_pkg::ff_fft_beat_t  beat;
    logic [FftClientW-1:0] client;
  } entry_t;

  // frame information from launch to the first write
  ff_fft_info_t info_mem[InfoDepth];
  logic [InfoPtrW-1:0] info_wptr;
  logic [InfoPtrW-1:0] info_rptr;
  logic [InfoPtrW:0] info_count;
  logic info_pop;

  // buffer slots
  logic write_slot;
  logic [Slots-1:0] slot_busy;
  logic [Slots-1:0] slot_full;
  ff_fft_info_t [Slots-1:0] slot_info;
  logic write_en;
  logic first_beat;
  ff_pkg::ff_iq16_t [Lanes-1:0] swapped;
  logic [FftLaneW-1:0] write_rotate;
  logic [Lanes-1:0][WordW-1:0] ram_wdata;
  logic [Lanes-1:0][AddrW-1:0] ram_waddr;
  logic [Lanes-1:0][WordW-1:0] ram_rdata;
  logic ram_clk;
  logic ram_en;

  // natural-order reads
  logic read_slot;
  ff_fft_beat_index_t read_beat;
  logic read_issue;
  logic fifo_space;
  logic read_pending;
  ff_fft_beat_index_t pending_beat;
  ff_fft_info_t pending_info;
  entry_t fifo_in;
  ff_fft_lanes_t read_lanes;

  // output fifo
  entry_t fifo_mem[FifoDepth];
  logic [FifoPtrW-1:0] fifo_wptr;
  logic [FifoPtrW-1:0] fifo_rptr;
  logic [FifoCountW-1:0] fifo_count;
  logic fifo_clk;
  logic pop;
  entry_t head;

  // stall only when a frame arrives and its slot is still taken
  assign first_beat = valid_i && ctrl_i.beat == '0;
  assign move_o = !(first_beat && slot_busy[write_slot]);
  assign write_en = move_o && valid_i;
  assign info_pop = write_en && first_beat;

  // frame information fifo
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      info_wptr  <= '0;
      info_rptr  <= '0;
      info_count <= '0;
      for (int entry = 0; entry < InfoDepth; entry++) begin
        info_mem[entry] <= '0;
      end
    end else begin
      if (launch_i) begin
        info_mem[info_wptr] <= info_i;
        info_wptr <= info_wptr + 1'b1;
      end
      if (info_pop) begin
        info_rptr <= info_rptr + 1'b1;
      end
      info_count <= info_count + (InfoPtrW + 1)'(launch_i) - (InfoPtrW + 1)'(info_pop);
    end
  end

  // slot state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_slot <= 1'b0;
      slot_busy  <= '0;
      slot_full  <= '0;
      slot_info  <= '0;
    end else begin
      if (info_pop) begin
        slot_busy[write_slot] <= 1'b1;
        slot_info[write_slot] <= info_mem[info_rptr];
      end
      if (write_en && ctrl_i.beat == LastBeat) begin
        slot_full[write_slot] <= 1'b1;
        write_slot <= !write_slot;
      end
      if (read_issue && read_beat == LastBeat) begin
        slot_busy[read_slot] <= 1'b0;
        slot_full[read_slot] <= 1'b0;
      end
    end
  end

  // bin k in bank (k[7:5] ^ k[2:0]) at word k[7:3], with k5, k6 and k7 in lane bits 0, 2 and 1
  assign write_rotate = ctrl_i.beat[FftLaneW-1:0];

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_swap
    assign swapped[lane] = swap_iq(data_i[lane], ctrl_i.inverse);
  end

  for (genvar bank = 0; bank < Lanes; bank++) begin : g_bank
    logic [FftLaneW-1:0] high_bins;
    logic [FftLaneW-1:0] lane;

    assign high_bins = FftLaneW'(bank) ^ write_rotate;
    assign lane = {high_bins[1], high_bins[2], high_bins[0]};
    assign ram_wdata[bank] = swapped[lane];
    assign ram_waddr[bank] = {write_slot, high_bins, ctrl_i.beat[4], ctrl_i.beat[3]};

    ff_ram_1r1w #(
        .Depth(Depth),
        .Width(WordW)
    ) u_ram (
        .clk_i(ram_clk),
        .we_i(write_en),
        .waddr_i(ram_waddr[bank]),
        .wdata_i(ram_wdata[bank]),
        .re_i(read_issue),
        .raddr_i({read_slot, read_beat}),
        .rdata_o(ram_rdata[bank])
    );
  end

  assign ram_en = write_en || read_issue;

  ff_clock_gate u_ram_gate (
      .clk_i(clk_i),
      .en_i(ram_en),
      .test_mode_i(test_mode_i),
      .clk_o(ram_clk)
  );

  // reads run ahead of the client by at most the fifo depth
  assign fifo_space = (FifoCountW + 1)'(fifo_count) + (FifoCountW + 1)'(read_pending)
      < (FifoCountW + 1)'(FifoDepth);
  assign read_issue = slot_full[read_slot] && fifo_space;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_slot <= 1'b0;
      read_beat <= '0;
      read_pending <= 1'b0;
      pending_beat <= '0;
      pending_info <= '0;
    end else begin
      read_pending <= read_issue;
      if (read_issue) begin
        pending_beat <= read_beat;
        pending_info <= slot_info[read_slot];
        read_beat <= read_beat + 1'b1;
        if (read_beat == LastBeat) begin
          read_slot <= !read_slot;
        end
      end
    end
  end

  always_comb begin
    fifo_in.client = pending_info.client;
    fifo_in.beat.tag = pending_info.tag;
    fifo_in.beat.inverse = pending_info.inverse;
    fifo_in.beat.exp = pending_info.exp;
    fifo_in.beat.last = pending_beat == LastBeat;
    fifo_in.beat.data = read_lanes;
  end

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_read_lane
    assign read_lanes[lane] = ram_rdata[FftLaneW'(lane)^pending_beat[FftBeatW-1:FftBeatW-FftLaneW]];
  end

  // output fifo
  ff_clock_gate u_fifo_gate (
      .clk_i(clk_i),
      .en_i(read_pending),
      .test_mode_i(test_mode_i),
      .clk_o(fifo_clk)
  );

  always_ff @(posedge fifo_clk) begin
    fifo_mem[fifo_wptr] <= fifo_in;
  end

  assign head = fifo_mem[fifo_rptr];
  assign pop  = |(out_valid_o & out_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_wptr  <= '0;
      fifo_rptr  <= '0;
      fifo_count <= '0;
    end else begin
      if (read_pending) begin
        fifo_wptr <= (fifo_wptr == FifoPtrW'(FifoDepth - 1)) ? '0 : fifo_wptr + 1'b1;
      end
      if (pop) begin
        fifo_rptr <= (fifo_rptr == FifoPtrW'(FifoDepth - 1)) ? '0 : fifo_rptr + 1'b1;
      end
      fifo_count <= fifo_count + FifoCountW'(read_pending) - FifoCountW'(pop);
    end
  end

  always_comb begin
    for (int client = 0; client < NumClients; client++) begin
      out_valid_o[client] = (fifo_count != '0) && head.client == FftClientW'(client);
    end
  end

  assign out_beat_o = head.beat;

  assign busy_o = valid_i || (info_count != '0) || (|slot_busy) || read_pending
      || (fifo_count != '0);
  assign active_o = ram_en || read_pending;

  // assertions
`ifndef __ICARUS__
  logic out_stalled;

  assign out_stalled = |(out_valid_o & ~out_ready_i);

  a_shift_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i |-> ctrl_i.shift <= ff_fft_shift_t'(FftMaxShift));

  a_info_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      launch_i && !info_pop |-> info_count < (InfoPtrW + 1)'(InfoDepth));

  a_info_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) info_pop |-> info_count != '0);

  a_fifo_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_pending && !pop |-> fifo_count < FifoCountW'(FifoDepth));

  a_fifo_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> fifo_count != '0);

  a_valid_one_client :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (out_valid_o & (out_valid_o - 1'b1)) == '0);

  // a stalled output keeps its beat until the client takes it
  a_output_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_stalled |=> $stable(out_valid_o));

  a_output_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_stalled |=> $stable(out_beat_o));

  a_write_allocated_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_en && !first_beat |-> slot_busy[write_slot] && !slot_full[write_slot]);

  a_read_not_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_issue && write_en |-> read_slot != write_slot);
`endif

endmodule
