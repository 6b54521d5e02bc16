module ff_dmrs_pack #(
    parameter type beat_t = ff_pkg::ff_soft_beat_t,
    parameter int unsigned SoftW = ff_pkg::SoftBitW,
    parameter int unsigned SoftPerBeat = ff_pkg::SoftBitsPerBeat,
    parameter int unsigned NumBeats = ff_pkg::SoftBeats,
    parameter int unsigned ValuesPerPosition = 12
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   clear_i,
    input  logic                   issue_i,
    input  logic                   in_valid_i,
    input  logic  [1:0][SoftW-1:0] in_soft_i,
    input  logic                   out_enable_i,
    output logic                   out_valid_o,
    input  logic                   out_ready_i,
    output beat_t                  out_o,
    output logic                   credit_ok_o,
    output logic                   done_o
);

  localparam int unsigned FifoDepth = 4;
  localparam int unsigned CreditW = 8;
  localparam int unsigned CountW = 4;
  localparam int unsigned BeatW = 6;

  logic [CreditW-1:0] credit_q;
  logic [CountW-1:0] pack_count_q;
  logic [BeatW-1:0] beat_count_q;
  logic [SoftPerBeat-1:0][SoftW-1:0] pack_q;
  logic [SoftPerBeat-1:0][SoftW-1:0] pack_next;
  beat_t push_beat;
  logic push_valid;
  logic fifo_ready;
  logic fifo_valid;
  logic fifo_pop;
  logic [2:0] fifo_count;
  logic unused;

  // a position is issued only when the fifo has room for all of its values
  assign credit_ok_o = 32'(credit_q) + ValuesPerPosition <= FifoDepth * SoftPerBeat;

  // values enter at the top and move down, so the first of a beat ends in value[0]
  assign pack_next   = {in_soft_i, pack_q[SoftPerBeat-1:2]};

  always_comb begin
    push_beat       = '0;
    push_beat.value = pack_next;
    push_beat.last  = beat_count_q == BeatW'(NumBeats - 1);
  end

  assign push_valid = in_valid_i && pack_count_q == CountW'(SoftPerBeat - 2) && !clear_i;
  assign fifo_pop   = fifo_valid && out_ready_i && out_enable_i;

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      pack_q <= pack_next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q     <= '0;
      pack_count_q <= '0;
      beat_count_q <= '0;
    end else if (clear_i) begin
      credit_q     <= '0;
      pack_count_q <= '0;
      beat_count_q <= '0;
    end else begin
      credit_q <= credit_q + (issue_i ? CreditW'(ValuesPerPosition) : '0)
          - (fifo_pop ? CreditW'(SoftPerBeat) : '0);
      if (in_valid_i) begin
        pack_count_q <= pack_count_q + CountW'(2);
      end
      if (push_valid) begin
        beat_count_q <= beat_count_q + BeatW'(1);
      end
    end
  end

  ff_fifo #(
      .T    (beat_t),
      .Depth(FifoDepth)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear_i),
      .in_valid_i (push_valid),
      .in_ready_o (fifo_ready),
      .in_data_i  (push_beat),
      .out_valid_o(fifo_valid),
      .out_ready_i(out_ready_i && out_enable_i),
      .out_data_o (out_o),
      .count_o    (fifo_count)
  );

  assign out_valid_o = fifo_valid && out_enable_i;
  assign done_o      = beat_count_q == BeatW'(NumBeats) && fifo_count == '0;
  assign unused      = ^{pack_q[1:0], fifo_ready};

  // assertions
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !push_valid || fifo_ready)
  else $error("soft-bit beat pushed into a full fifo");

  a_beat_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_count_q <= BeatW'(NumBeats))
  else $error("more than 54 soft-bit beats");

  a_last_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(push_valid && push_beat.last) || beat_count_q == BeatW'(NumBeats - 1))
  else $error("last flag on the wrong beat");

endmodule
