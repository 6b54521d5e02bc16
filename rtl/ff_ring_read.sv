module ff_ring_read #(
    parameter int unsigned NumAnt = 2,
    parameter int unsigned NumClients = 2
) (
    input logic clk_i,
    input logic rst_ni,
    // clients, 0 first
    input logic [NumClients-1:0] req_valid_i,
    output logic [NumClients-1:0] req_ready_o,
    input ff_pkg::ff_ring_rd_req_t [NumClients-1:0] req_i,
    output logic [NumClients-1:0] beat_valid_o,
    input logic [NumClients-1:0] beat_ready_i,
    output ff_pkg::ff_ring_rd_beat_t beat_o,
    // window state
    input ff_pkg::ff_slot_mask_t alive_i,
    input ff_pkg::ff_slot_mask_t cancel_i,
    input logic write_busy_i,
    input logic written_i,
    input ff_pkg::ff_sidx_t write_index_i,
    input ff_pkg::ff_bexp_t [ff_pkg::RingBlocks-1:0] slot_exp_i,
    // banks, 0 even words, 1 odd words
    output logic [1:0] ram_req_o,
    output logic [1:0][ff_ring_pkg::BankAddrW-1:0] ram_addr_o,
    input ff_ring_pkg::ff_ring_word_t [NumAnt-1:0][1:0] ram_rdata_i,
    output logic busy_o
);

  import ff_ring_pkg::*;

  localparam int unsigned Lanes = ff_pkg::WordSamples;
  localparam int unsigned FifoDepth = 4;
  localparam int unsigned CountW = $clog2(FifoDepth + 1);
  localparam int unsigned ClientW = (NumClients > 1) ? $clog2(NumClients) : 1;

  typedef struct packed {
    logic [ClientW-1:0] client;
    ff_pkg::ff_ring_rd_beat_t beat;
  } entry_t;

  // request in progress
  logic active_q;
  logic [ClientW-1:0] client_q;
  ff_pkg::ff_slot_t slot_q;
  ff_pkg::ff_sidx_t next_q;
  logic [7:0] left_q;

  // read in flight
  logic r1_valid_q;
  ff_pkg::ff_sidx_t r1_start_q;
  logic r1_last_q;
  logic r1_odd_q;
  ff_pkg::ff_slot_t r1_slot_q;
  logic [ClientW-1:0] r1_client_q;

  logic fifo_in_ready;
  logic fifo_out_valid;
  logic fifo_pop;
  logic fifo_push;
  logic fifo_flush;
  entry_t fifo_in;
  entry_t head;
  logic [CountW-1:0] fifo_count;

  logic idle_ok;
  logic take;
  logic [ClientW-1:0] grant;
  logic stop;
  logic issue;
  logic [BankAddrW:0] word;
  logic aligned;

  // arbitration, client 0 first, one request at a time
  assign idle_ok = !active_q && !r1_valid_q && fifo_count == '0 && !fifo_out_valid;

  always_comb begin
    grant = '0;
    for (int c = NumClients - 1; c >= 0; c--) begin
      if (req_valid_i[c]) begin
        grant = ClientW'(c);
      end
    end
  end

  always_comb begin
    req_ready_o = '0;
    if (idle_ok) begin
      req_ready_o[grant] = 1'b1;
    end
  end

  assign take = idle_ok && |req_valid_i;

  // issue one word pair per cycle, writes first
  assign stop = active_q && (!alive_i[slot_q] || cancel_i[slot_q]);
  assign issue = active_q && !stop && !write_busy_i &&
      (32'(fifo_count) + 32'(r1_valid_q) + 1 <= FifoDepth);
  assign word = next_q[BankAddrW+3:3];
  assign aligned = next_q[2:0] == '0;

  always_comb begin
    ram_req_o  = '0;
    ram_addr_o = '0;
    if (issue) begin
      ram_req_o[word[0]]   = 1'b1;
      ram_addr_o[word[0]]  = word[BankAddrW:1];
      ram_req_o[!word[0]]  = !aligned;
      ram_addr_o[!word[0]] = word[BankAddrW:1] + BankAddrW'(word[0]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q   <= 1'b0;
      client_q   <= '0;
      slot_q     <= '0;
      next_q     <= '0;
      left_q     <= '0;
      r1_valid_q <= 1'b0;
    end else begin
      r1_valid_q <= issue;
      if (take) begin
        active_q <= req_i[grant].words != '0;
        client_q <= grant;
        slot_q   <= req_i[grant].slot;
        next_q   <= req_i[grant].start;
        left_q   <= req_i[grant].words;
      end else if (stop) begin
        active_q <= 1'b0;
      end else if (issue) begin
        active_q <= left_q != 8'd1;
        next_q   <= next_q + ff_pkg::ff_sidx_t'(Lanes);
        left_q   <= left_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      r1_start_q  <= next_q;
      r1_last_q   <= left_q == 8'd1;
      r1_odd_q    <= word[0];
      r1_slot_q   <= slot_q;
      r1_client_q <= client_q;
    end
  end

  // eight consecutive samples from the two words, each with its block exponent
  // verilator lint_off UNUSEDSIGNAL
  // the slot is the low part of the block number
  ff_block_t first_block;
  // verilator lint_on UNUSEDSIGNAL
  logic [ff_pkg::RingBlocksW-1:0] first_slot;
  logic [ff_pkg::RingBlocksW-1:0] second_slot;
  ff_pkg::ff_bexp_t [Lanes-1:0] lane_exp;
  ff_pkg::ff_iq10_t [ff_pkg::MaxAnt-1:0][Lanes-1:0] lane_sample;

  assign first_block = block_of(r1_start_q);
  assign first_slot  = first_block[ff_pkg::RingBlocksW-1:0];
  assign second_slot = first_slot + 1'b1;

  for (genvar j = 0; j < Lanes; j++) begin : g_exp
    logic [ff_pkg::BlockLenW:0] position;

    assign position = {1'b0, r1_start_q[ff_pkg::BlockLenW-1:0]} + (ff_pkg::BlockLenW + 1)'(j);
    assign lane_exp[j] = position[ff_pkg::BlockLenW] ? slot_exp_i[second_slot] :
        slot_exp_i[first_slot];
  end

  for (genvar a = 0; a < ff_pkg::MaxAnt; a++) begin : g_ant
    if (a < NumAnt) begin : g_used
      logic [2*WordW-1:0] pair;

      assign pair = r1_odd_q ? {ram_rdata_i[a][0], ram_rdata_i[a][1]} :
                               {ram_rdata_i[a][1], ram_rdata_i[a][0]};

      for (genvar j = 0; j < Lanes; j++) begin : g_lane
        assign lane_sample[a][j] = pair[(32'(r1_start_q[2:0])+j)*LaneW+:LaneW];
      end
    end else begin : g_absent
      assign lane_sample[a] = '0;
    end
  end

  always_comb begin
    fifo_in.client      = r1_client_q;
    fifo_in.beat.slot   = r1_slot_q;
    fifo_in.beat.last   = r1_last_q;
    fifo_in.beat.exp    = lane_exp;
    fifo_in.beat.sample = lane_sample;
  end

  assign fifo_push  = r1_valid_q && !cancel_i[r1_slot_q];
  assign fifo_flush = cancel_i[slot_q];
  assign fifo_pop   = fifo_out_valid && beat_ready_i[head.client];

  ff_fifo #(
      .T    (entry_t),
      .Depth(FifoDepth)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (fifo_flush),
      .in_valid_i (fifo_push),
      .in_ready_o (fifo_in_ready),
      .in_data_i  (fifo_in),
      .out_valid_o(fifo_out_valid),
      .out_ready_i(fifo_pop),
      .out_data_o (head),
      .count_o    (fifo_count)
  );

  always_comb begin
    beat_valid_o = '0;
    beat_valid_o[head.client] = fifo_out_valid;
  end

  assign beat_o = head.beat;
  assign busy_o = active_q || r1_valid_q || fifo_out_valid;

  // assertions
  // yosys reads these in the ring proof and takes no implication, so each is one expression
  logic issue_written;
  logic [NumClients-1:0] beat_stall;

  assign issue_written = written_i && !index_before(
      write_index_i, next_q + ff_pkg::ff_sidx_t'(Lanes)
  );
  assign beat_stall = beat_valid_o & ~beat_ready_i & {NumClients{!fifo_flush}};

  a_push_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !fifo_push || fifo_in_ready)
  else $error("read beat without room in the output FIFO");

  a_read_behind_write_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !issue || issue_written)
  else $error("read reaches past the write index");

  a_read_held_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !issue || alive_i[slot_q])
  else $error("read of a window that is not open");

  a_no_write_collision :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(issue && write_busy_i))
  else $error("read issued in a write cycle");

  for (genvar c = 0; c < NumClients; c++) begin : g_handshake
    // verilog_format: off
    a_beat_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !$past(beat_stall[c]) || (beat_valid_o[c] && beat_o == $past(beat_o)))
    else $error("read beat changed while stalled");
    // verilog_format: on
  end

endmodule
