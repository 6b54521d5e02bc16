module ff_fft_in #(
    parameter int unsigned NumClients = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic test_mode_i,
    input logic [NumClients-1:0] in_valid_i,
    output logic [NumClients-1:0] in_ready_o,
    input ff_pkg::ff_fft_beat_t [NumClients-1:0] in_beat_i,
    input logic move_i,
    output logic valid_o,
    output ff_fft_pkg::ff_fft_lanes_t data_o,
    output ff_fft_pkg::ff_fft_ctrl_t ctrl_o,
    output logic launch_o,
    output ff_fft_pkg::ff_fft_info_t info_o,
    output logic busy_o,
    output logic active_o
);

  import ff_fft_pkg::*;

  localparam int unsigned Lanes = ff_pkg::FftLanes;
  localparam int unsigned Slots = 2;
  localparam int unsigned AddrW = FftSlotBeatW;
  localparam int unsigned Depth = Slots * ff_pkg::FftBeats;
  localparam int unsigned WordW = 2 * ff_pkg::FftSampleW;
  localparam int unsigned ExpSumW = ff_pkg::FrameExpW + 1;
  localparam ff_fft_beat_index_t LastBeat = ff_fft_beat_index_t'(ff_pkg::FftBeats - 1);
  localparam logic [ExpSumW-1:0] MaxExp = ExpSumW'((1 << ff_pkg::FrameExpW) - 1);

  // receive state
  logic accepting;
  logic recv_active;
  logic [FftClientW-1:0] recv_client;
  ff_fft_beat_index_t recv_beat;
  logic write_slot;
  logic [NumClients-1:0] grant;
  logic [FftClientW-1:0] grant_client;
  logic [FftClientW-1:0] fire_client;
  logic fire;
  ff_pkg::ff_fft_beat_t fire_beat;

  // input register
  logic accept_clk;
  logic in_valid_q;
  ff_pkg::ff_fft_beat_t in_beat_q;
  ff_fft_lanes_t in_data;
  ff_fft_beat_index_t in_index_q;
  logic in_slot_q;
  logic [FftClientW-1:0] in_client_q;

  // frame measurement and slots
  logic [Slots-1:0] slot_free;
  ff_fft_peak_t beat_peak;
  ff_fft_peak_t peak_q;
  ff_fft_peak_t frame_peak;
  logic [Slots-1:0] slot_full;
  logic [Slots-1:0][ff_pkg::FftTagW-1:0] slot_tag;
  logic [Slots-1:0][FftClientW-1:0] slot_client;
  ff_pkg::ff_fexp_t [Slots-1:0] slot_exp;
  logic [Slots-1:0] slot_inverse;
  ff_fft_shift_t [Slots-1:0] slot_shift;
  ff_fft_norm_t [Slots-1:0] slot_norm;
  ff_fft_scale_t frame_scale_next;

  // read side
  logic read_slot;
  ff_fft_beat_index_t read_beat;
  logic read_issue;
  logic read_valid;
  ff_fft_ctrl_t read_ctrl;
  ff_fft_norm_t read_norm;
  ff_pkg::ff_iq16_t [Lanes-1:0] read_data;
  ff_pkg::ff_iq16_t [Lanes-1:0] scaled_data;
  logic [Lanes-1:0] scale_exact;
  logic launch_clk;
  logic launch_en;
  logic ram_clk;
  logic ram_en;
  logic [ExpSumW-1:0] exp_sum;
  logic [Lanes-1:0][WordW-1:0] ram_wdata;
  logic [Lanes-1:0][AddrW-1:0] ram_raddr;
  logic [Lanes-1:0][WordW-1:0] ram_rdata;
  logic [FftLaneW-1:0] write_rotate;
  logic [FftLaneW-1:0] read_rotate;
  logic [FftLaneW-1:0] data_rotate;

  // frame arbitration, lowest client index first
  always_comb begin
    grant = '0;
    grant_client = '0;
    for (int client = NumClients - 1; client >= 0; client--) begin
      if (in_valid_i[client]) begin
        grant = '0;
        grant[client] = 1'b1;
        grant_client = FftClientW'(client);
      end
    end
  end

  always_comb begin
    for (int client = 0; client < NumClients; client++) begin
      if (!accepting || !slot_free[write_slot]) begin
        in_ready_o[client] = 1'b0;
      end else if (recv_active) begin
        in_ready_o[client] = recv_client == FftClientW'(client);
      end else begin
        in_ready_o[client] = grant[client];
      end
    end
  end

  assign fire = |(in_valid_i & in_ready_o);
  assign fire_client = recv_active ? recv_client : grant_client;
  assign fire_beat = in_beat_i[fire_client];

  // ready rises on the first edge after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepting <= 1'b0;
    end else begin
      accepting <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recv_active <= 1'b0;
      recv_client <= '0;
      recv_beat   <= '0;
      write_slot  <= 1'b0;
    end else if (fire) begin
      recv_beat   <= recv_beat + 1'b1;
      recv_client <= fire_client;
      recv_active <= recv_beat != LastBeat;
      if (recv_beat == LastBeat) begin
        write_slot <= !write_slot;
      end
    end
  end

  // input register
  ff_clock_gate u_accept_gate (
      .clk_i(clk_i),
      .en_i(fire),
      .test_mode_i(test_mode_i),
      .clk_o(accept_clk)
  );

  always_ff @(posedge accept_clk) begin
    in_beat_q   <= fire_beat;
    in_index_q  <= recv_beat;
    in_slot_q   <= write_slot;
    in_client_q <= fire_client;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= fire;
    end
  end

  // peak of the frame
  assign in_data = in_beat_q.data;

  always_comb begin
    beat_peak = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      beat_peak |= magnitude(in_data[lane].re) | magnitude(in_data[lane].im);
    end
  end

  assign frame_peak = (in_index_q == '0) ? beat_peak : (peak_q | beat_peak);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peak_q <= '0;
    end else if (in_valid_q) begin
      peak_q <= frame_peak;
    end
  end

  assign frame_scale_next = frame_scale(frame_peak, in_beat_q.exp);

  // slots
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_full <= '0;
      slot_tag <= '0;
      slot_client <= '0;
      slot_exp <= '0;
      slot_inverse <= '0;
      slot_shift <= '0;
      slot_norm <= '0;
    end else begin
      if (in_valid_q && in_index_q == LastBeat) begin
        slot_full[in_slot_q] <= 1'b1;
        slot_tag[in_slot_q] <= in_beat_q.tag;
        slot_client[in_slot_q] <= in_client_q;
        slot_exp[in_slot_q] <= in_beat_q.exp;
        slot_inverse[in_slot_q] <= in_beat_q.inverse;
        slot_shift[in_slot_q] <= frame_scale_next.shift;
        slot_norm[in_slot_q] <= frame_scale_next.norm;
      end
      if (read_issue && read_beat == LastBeat) begin
        slot_full[read_slot] <= 1'b0;
      end
    end
  end

  // read in transform order
  assign read_issue = move_i && slot_full[read_slot];

  // a slot takes the next frame in the cycle of its last read because accepted beats are
  // written a cycle later
  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      slot_free[slot] = !slot_full[slot]
          || (read_issue && read_beat == LastBeat && read_slot == 1'(slot));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_slot <= 1'b0;
      read_beat <= '0;
      read_valid <= 1'b0;
      valid_o <= 1'b0;
    end else if (move_i) begin
      read_valid <= slot_full[read_slot];
      valid_o <= read_valid;
      if (read_issue) begin
        read_beat <= read_beat + 1'b1;
        if (read_beat == LastBeat) begin
          read_slot <= !read_slot;
        end
      end
    end
  end

  // launch
  assign exp_sum = ExpSumW'(slot_exp[read_slot]) + ExpSumW'(slot_shift[read_slot])
      - ExpSumW'(slot_norm[read_slot]);
  assign launch_o = read_issue && read_beat == '0;
  assign info_o.tag = slot_tag[read_slot];
  assign info_o.client = slot_client[read_slot];
  assign info_o.exp = (exp_sum > MaxExp) ? '1 : exp_sum[ff_pkg::FrameExpW-1:0];
  assign info_o.inverse = slot_inverse[read_slot];

  // buffer banks, sample n in bank (n[7:5] ^ n[2:0]) at word n[7:3]
  assign write_rotate = in_index_q[FftBeatW-1:FftBeatW-FftLaneW];
  assign read_rotate = {read_beat[2], read_beat[3], read_beat[4]};

  assign ram_en = in_valid_q || read_issue;

  ff_clock_gate u_ram_gate (
      .clk_i(clk_i),
      .en_i(ram_en),
      .test_mode_i(test_mode_i),
      .clk_o(ram_clk)
  );

  for (genvar bank = 0; bank < Lanes; bank++) begin : g_bank
    logic [FftLaneW-1:0] read_lane;

    assign ram_wdata[bank] = in_data[FftLaneW'(bank)^write_rotate];
    assign read_lane = FftLaneW'(bank) ^ read_rotate;
    assign ram_raddr[bank] = {read_slot, read_lane, read_beat[0], read_beat[1]};

    ff_ram_1r1w #(
        .Depth(Depth),
        .Width(WordW)
    ) u_ram (
        .clk_i(ram_clk),
        .we_i(in_valid_q),
        .waddr_i({in_slot_q, in_index_q}),
        .wdata_i(ram_wdata[bank]),
        .re_i(read_issue),
        .raddr_i(ram_raddr[bank]),
        .rdata_o(ram_rdata[bank])
    );
  end

  // read register, back to lanes, swapped for an inverse and normalized
  assign launch_en = move_i && (slot_full[read_slot] || read_valid);

  ff_clock_gate u_launch_gate (
      .clk_i(clk_i),
      .en_i(launch_en),
      .test_mode_i(test_mode_i),
      .clk_o(launch_clk)
  );

  assign data_rotate = {read_ctrl.beat[2], read_ctrl.beat[3], read_ctrl.beat[4]};

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_read_lane
    assign read_data[lane] = swap_iq(ram_rdata[FftLaneW'(lane)^data_rotate], read_ctrl.inverse);
    assign scaled_data[lane] = scale_up(read_data[lane], read_norm);
    assign scale_exact[lane] = (scaled_data[lane].re >>> read_norm) == read_data[lane].re
        && (scaled_data[lane].im >>> read_norm) == read_data[lane].im;
  end

  always_ff @(posedge launch_clk) begin
    read_ctrl.beat <= read_beat;
    read_ctrl.shift <= slot_shift[read_slot];
    read_ctrl.inverse <= slot_inverse[read_slot];
    read_norm <= slot_norm[read_slot];
    ctrl_o <= read_ctrl;
    for (int lane = 0; lane < Lanes; lane++) begin
      data_o[lane] <= scaled_data[lane];
    end
  end

  assign busy_o   = recv_active || in_valid_q || (|slot_full) || read_valid || valid_o;
  assign active_o = fire || ram_en || launch_en;

  // assertions
`ifndef __ICARUS__
  // The stall flags are formed outside the client loop, because Verilator samples a net
  // declared inside a generate loop too late for the antecedent of |=>.
  logic [NumClients-1:0] stalled;

  assign stalled = in_valid_i & ~in_ready_o;

  for (genvar c = 0; c < NumClients; c++) begin : g_client_checks
    a_valid_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni) stalled[c] |=> in_valid_i[c]);

    a_beat_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni) stalled[c] |=> $stable(in_beat_i[c]));
  end

  a_ready_one_client :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (in_ready_o & (in_ready_o - 1'b1)) == '0);

  a_last_on_beat_31 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_q |-> in_beat_q.last == (in_index_q == LastBeat));

  a_frame_fields_constant :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fire && recv_beat != '0 |-> fire_beat.tag == in_beat_q.tag
      && fire_beat.inverse == in_beat_q.inverse && fire_beat.exp == in_beat_q.exp);

  a_write_free_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_q |-> !slot_full[in_slot_q]);

  a_exponent_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) launch_o |-> exp_sum <= MaxExp);

  a_exponent_not_negative :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      launch_o |-> ExpSumW'(slot_exp[read_slot]) + ExpSumW'(slot_shift[read_slot])
      >= ExpSumW'(slot_norm[read_slot]));

  a_normalized_level :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_q && in_index_q == LastBeat |-> frame_scale_next.norm <= FftNormW'(FftNormLevel));

  a_scale_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) move_i && read_valid |-> &scale_exact);

  a_clients_supported :
  assert property (@(posedge clk_i) NumClients >= 1 && NumClients <= (1 << FftClientW));
`endif

endmodule
