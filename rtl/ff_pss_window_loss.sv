module ff_pss_window_loss (
    input  logic                                                         clk_i,
    input  logic                                                         rst_ni,
    input  logic                                                         block_valid_i,
    input  ff_pss_pkg::ff_pss_frame_clip_t                               block_clip_i,
    input  logic                                                         write_i,
    input  ff_pss_pkg::ff_pss_nid2_t                                     write_nid2_i,
    input  logic                                                         read_i,
    input  ff_pss_pkg::ff_pss_nid2_t                                     read_nid2_i,
    input  logic                           [     ff_pss_pkg::GroupW-1:0] read_group_i,
    output ff_pss_pkg::ff_pss_clip_loss_t  [ff_pss_pkg::LagsPerBeat-1:0] loss_o
);

  import ff_pss_pkg::*;

  localparam int unsigned BlockDepth = 2;
  localparam int unsigned LastNid2 = NumNid2 - 1;
  localparam logic [GroupW-1:0] LastGroup = '1;
  localparam int unsigned ClipW = ff_pkg::ClipW;
  localparam int unsigned GroupClipW = LagsPerBeat * ClipW;
  localparam int unsigned SampleLossW = $clog2(ClipUnit);
  localparam int unsigned ChangeW = SampleLossW + 1 + $clog2(LagsPerBeat);
  localparam int unsigned MaxBlockLoss = BlockSamples * (ClipUnit - 1);

  typedef ff_pkg::ff_clip_t [LagsPerBeat-1:0] group_clips_t;

  // Clip loss entering less the loss leaving the window over the lowest lanes of
  // a group. The sum is a balanced tree, so that with the base of the group it can
  // be built as carry-save adders ending in one carry-propagate adder.
  function automatic ff_pss_clip_loss_t window_change(group_clips_t entering, group_clips_t leaving,
                                                      int unsigned lanes);
    logic [LagsPerBeat-1:0][ChangeW-1:0] lane_change;
    logic [LagsPerBeat/2-1:0][ChangeW-1:0] pair_change;
    logic [LagsPerBeat/4-1:0][ChangeW-1:0] quad_change;
    logic [ChangeW-1:0] change;
    for (int unsigned lane = 0; lane < LagsPerBeat; lane++) begin
      lane_change[lane] = '0;
      if (lane < lanes) begin
        lane_change[lane] = ChangeW'(sample_clip_loss(entering[lane])) -
            ChangeW'(sample_clip_loss(leaving[lane]));
      end
    end
    for (int unsigned pair = 0; pair < LagsPerBeat / 2; pair++) begin
      pair_change[pair] = lane_change[2*pair] + lane_change[2*pair+1];
    end
    for (int unsigned quad = 0; quad < LagsPerBeat / 4; quad++) begin
      quad_change[quad] = pair_change[2*quad] + pair_change[2*quad+1];
    end
    change = quad_change[0] + quad_change[1];
    return ClipLossW'($signed(change));
  endfunction

  // blocks waiting for their regions
  logic block_ready;
  logic block_valid;
  logic block_pop;
  ff_pss_frame_clip_t block_clip;
  logic [$clog2(BlockDepth+1)-1:0] block_count;

  assign block_pop = write_i && write_nid2_i == Nid2W'(LastNid2);

  ff_fifo #(
      .T    (ff_pss_frame_clip_t),
      .Depth(BlockDepth)
  ) u_block (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (block_valid_i),
      .in_ready_o (block_ready),
      .in_data_i  (block_clip_i),
      .out_valid_o(block_valid),
      .out_ready_i(block_pop),
      .out_data_o (block_clip),
      .count_o    (block_count)
  );

  // finished regions
  ff_pss_frame_clip_t [NumNid2-1:0] region_clip_q;

  always_ff @(posedge clk_i) begin
    if (write_i) begin
      region_clip_q[write_nid2_i] <= block_clip;
    end
  end

  // group read
  logic pending_q;
  logic [GroupW-1:0] pending_group_q;
  ff_pss_clip_loss_t pending_first_q;
  group_clips_t pending_prev_q;
  group_clips_t pending_cur_q;
  ff_pss_frame_clip_t read_clip;
  logic [BlockSamples*ClipW-1:0] read_prev;
  logic [BlockSamples*ClipW-1:0] read_cur;

  // Icarus takes no variable part select of a struct member, so the fields are
  // copied to plain vectors first.
  assign read_clip = region_clip_q[read_nid2_i];
  assign read_prev = read_clip.prev;
  assign read_cur  = read_clip.cur;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
    end else begin
      pending_q <= read_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_i) begin
      pending_group_q <= read_group_i;
      pending_first_q <= read_clip.loss_prev;
      pending_prev_q  <= read_prev[read_group_i*GroupClipW+:GroupClipW];
      pending_cur_q   <= read_cur[read_group_i*GroupClipW+:GroupClipW];
    end
  end

  // clip loss of the lag windows
  ff_pss_clip_loss_t loss_base;
  ff_pss_clip_loss_t loss_next_q;
  ff_pss_clip_loss_t [LagsPerBeat:0] window_loss;

  // The window of lag l holds samples l to 127 of the first block and 0 to l - 1
  // of the second. The sums wrap in 14 bits, which is exact because each lies
  // within 0 to 16,256.
  assign loss_base = (pending_group_q == '0) ? pending_first_q : loss_next_q;

  for (genvar lane = 0; lane <= LagsPerBeat; lane++) begin : g_window_loss
    assign window_loss[lane] = loss_base + window_change(pending_cur_q, pending_prev_q, lane);
  end

  always_ff @(posedge clk_i) begin
    if (pending_q) begin
      loss_next_q <= window_loss[LagsPerBeat];
    end
  end

  assign loss_o = window_loss[LagsPerBeat-1:0];

  logic unused;

  assign unused = ^{block_count};

  // assertions
`ifndef __ICARUS__
  a_block_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) block_valid_i |-> block_ready)
  else $error("clip field queue overflow");

  a_block_present :
  assert property (@(posedge clk_i) disable iff (!rst_ni) block_pop |-> block_valid)
  else $error("region finished without the clip fields of its block");

  for (genvar lane = 0; lane < LagsPerBeat; lane++) begin : g_loss_range
    a_loss_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pending_q |-> loss_o[lane] <= ff_pss_clip_loss_t'(MaxBlockLoss))
    else $error("clip loss beyond a full lag window");
  end

  int unsigned second_block_loss;

  assign second_block_loss = fields_loss(read_clip.cur);

  // verilog_format: off
  a_loss_second_block :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_i && read_group_i == LastGroup |=>
      int'(window_loss[LagsPerBeat]) == $past(second_block_loss))
  else $error("window loss past the last lag disagrees with the second block");
  // verilog_format: on
`endif

endmodule
