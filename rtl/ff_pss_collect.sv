module ff_pss_collect #(
    parameter ff_pkg::ff_cfg_t Cfg = ff_pkg::FfCfgBuild,
    parameter type in_sample_t = ff_pkg::ff_search_sample_t,
    parameter type entry_t = ff_pss_pkg::ff_pss_block_entry_t,
    localparam int unsigned NumAnt = ff_pkg::cfg_num_ant(Cfg),
    localparam int unsigned WordW = NumAnt * ff_pkg::WordSamples * 2 * ff_pkg::RingSampleW
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   run_i,
    input  logic                   sample_valid_i,
    input  in_sample_t             sample_i,
    output logic                   ram_we_o,
    output logic       [      5:0] ram_waddr_o,
    output logic       [WordW-1:0] ram_wdata_o,
    output logic                   block_valid_o,
    input  logic                   block_pop_i,
    output entry_t                 block_o,
    output logic                   overflow_o,
    output logic                   busy_o
);

  import ff_pss_pkg::*;

  localparam int unsigned Lanes = ff_pkg::WordSamples;
  localparam int unsigned LaneW = $clog2(Lanes);
  localparam int unsigned QueueDepth = 3;
  localparam int unsigned QueueCountW = $clog2(QueueDepth + 1);
  localparam int unsigned MaxPending = 3;
  localparam int unsigned SampleW = 2 * ff_pkg::RingSampleW;
  localparam logic [BlockSampleW-1:0] LastSample = '1;
  localparam int unsigned MaxBlockLoss = BlockSamples * (ClipUnit - 1);

  // input register
  logic in_valid_q;
  logic run_q;
  ff_pkg::ff_sidx_t in_index_q;
  ff_pkg::ff_bexp_t in_exp_q;
  ff_pkg::ff_clip_t in_clip_q;
  logic [NumAnt-1:0][SampleW-1:0] in_sample_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
      run_q      <= 1'b0;
    end else begin
      in_valid_q <= sample_valid_i && run_i;
      run_q      <= run_i;
    end
  end

  // Icarus selects the wrong bits from a slice of a packed array member, so
  // the member is copied to a plain vector first.
  logic [ff_pkg::MaxAnt-1:0][SampleW-1:0] all_samples;

  assign all_samples = sample_i.sample;

  always_ff @(posedge clk_i) begin
    if (sample_valid_i && run_i) begin
      in_index_q  <= sample_i.index;
      in_exp_q    <= sample_i.exp;
      in_clip_q   <= sample_i.clip;
      in_sample_q <= all_samples[NumAnt-1:0];
    end
  end

  // block tracking
  logic have_prev_q;
  logic collecting_q;
  logic history_q;
  logic complete_q;
  ff_pkg::ff_sidx_t prev_index_q;
  ff_pkg::ff_bexp_t block_exp_q;
  ff_pkg::ff_bexp_t prev_exp_q;
  ff_pss_clip_loss_t block_loss_q;
  ff_pss_clip_loss_t prev_loss_q;
  ff_pss_clip_loss_t sample_loss;
  ff_pss_clip_loss_t block_loss;
  ff_pss_clips_t block_clips_q;
  ff_pss_clips_t prev_clips_q;
  ff_pss_clips_t block_clips;

  ff_pss_block_t in_block;
  logic [BlockSampleW-1:0] in_offset;
  logic contiguous;
  logic block_start;
  logic block_end;
  logic room;
  logic start_ok;
  logic collect_next;
  logic queue_push;
  logic queue_ready;
  logic [QueueCountW-1:0] queue_count;
  entry_t queue_in;
  ff_pss_block_t head_distance;

  assign in_block = in_index_q[ff_pkg::SampleIndexW-1:BlockSampleW];
  assign in_offset = in_index_q[BlockSampleW-1:0];
  assign contiguous = have_prev_q && (in_index_q == prev_index_q + 1'b1);
  assign block_start = in_offset == '0;
  assign block_end = in_offset == LastSample;

  // Writing block c overwrites block c - 4, which the oldest waiting block
  // may still need as its own half or as the history of block c - 3.
  assign head_distance = in_block - block_o.block;
  assign room = !block_valid_o || (head_distance < ff_pss_block_t'(MaxPending));
  assign start_ok = block_start && room;

  always_comb begin
    collect_next = collecting_q && contiguous;
    if (block_start) begin
      collect_next = room;
    end
  end

  assign queue_push = in_valid_q && collect_next && block_end && history_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      have_prev_q  <= 1'b0;
      collecting_q <= 1'b0;
      history_q    <= 1'b0;
      complete_q   <= 1'b0;
      overflow_o   <= 1'b0;
    end else begin
      overflow_o <= in_valid_q && block_start && !room;
      if (!run_q) begin
        have_prev_q  <= 1'b0;
        collecting_q <= 1'b0;
        history_q    <= 1'b0;
        complete_q   <= 1'b0;
      end else if (in_valid_q) begin
        have_prev_q  <= 1'b1;
        collecting_q <= collect_next;
        if (start_ok) begin
          history_q <= contiguous && complete_q;
        end
        complete_q <= collect_next && block_end;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_q) begin
      prev_index_q <= in_index_q;
      if (start_ok) begin
        block_exp_q <= in_exp_q;
      end
      if (collect_next) begin
        block_loss_q  <= block_loss;
        block_clips_q <= block_clips;
      end
      if (collect_next && block_end) begin
        prev_exp_q   <= block_start ? in_exp_q : block_exp_q;
        prev_loss_q  <= block_loss;
        prev_clips_q <= block_clips;
      end
    end
  end

  // clip loss of the block so far, this sample included
  assign sample_loss = ff_pss_clip_loss_t'(sample_clip_loss(in_clip_q));
  assign block_loss  = (block_start ? '0 : block_loss_q) + sample_loss;

  // The fields shift in from the top, so sample n sits in field n once the block is
  // complete. A new block clears the register to keep the loss and the fields equal.
  assign block_clips = {in_clip_q, block_start ? '0 : block_clips_q[BlockSamples-1:1]};

  // word gather, written one cycle after its eighth sample
  logic [Lanes-1:0][NumAnt-1:0][SampleW-1:0] gather_q;
  logic write_q;
  logic [5:0] write_addr_q;
  logic push_q;
  entry_t push_entry_q;

  always_ff @(posedge clk_i) begin
    if (in_valid_q && collect_next) begin
      gather_q[in_offset[LaneW-1:0]] <= in_sample_q;
    end
    if (in_valid_q) begin
      write_addr_q <= {in_block[SlotW-1:0], in_offset[BlockSampleW-1:LaneW]};
    end
  end

  assign queue_in.block = in_block;
  assign queue_in.exp_prev = prev_exp_q;
  assign queue_in.exp_cur = block_exp_q;
  assign queue_in.clip.loss_prev = prev_loss_q;
  assign queue_in.clip.prev = prev_clips_q;
  assign queue_in.clip.cur = block_clips;

  always_ff @(posedge clk_i) begin
    if (queue_push) begin
      push_entry_q <= queue_in;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= 1'b0;
      push_q  <= 1'b0;
    end else begin
      write_q <= in_valid_q && collect_next && (in_offset[LaneW-1:0] == '1);
      push_q  <= queue_push;
    end
  end

  for (genvar ant = 0; ant < NumAnt; ant++) begin : g_ant
    for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
      assign ram_wdata_o[(ant*Lanes+lane)*SampleW+:SampleW] = gather_q[lane][ant];
    end
  end

  assign ram_we_o = write_q;
  assign ram_waddr_o = write_addr_q;

  // waiting blocks
  ff_fifo #(
      .T    (entry_t),
      .Depth(QueueDepth)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (push_q),
      .in_ready_o (queue_ready),
      .in_data_i  (push_entry_q),
      .out_valid_o(block_valid_o),
      .out_ready_i(block_pop_i),
      .out_data_o (block_o),
      .count_o    (queue_count)
  );

  assign busy_o = in_valid_q || write_q || push_q || block_valid_o;

  logic unused;

  assign unused = ^{all_samples, queue_count};

  // assertions
`ifndef __ICARUS__
  a_queue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_q |-> queue_ready)
  else $error("block queue overflow");

  a_block_exp_constant :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_q && collecting_q && contiguous && !block_start |-> in_exp_q == block_exp_q)
  else $error("block exponent changed within a block");

  int unsigned block_fields_loss;
  int unsigned history_fields_loss;

  assign block_fields_loss   = fields_loss(block_clips_q);
  assign history_fields_loss = fields_loss(push_entry_q.clip.prev);

  a_block_loss_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      collecting_q |-> block_loss_q <= ff_pss_clip_loss_t'(MaxBlockLoss))
  else $error("clip loss beyond a full block");

  a_block_loss_fields :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      collecting_q |-> block_fields_loss == int'(block_loss_q))
  else $error("clip fields of the block disagree with its loss");

  a_history_loss_fields :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push_q |-> history_fields_loss == int'(push_entry_q.clip.loss_prev)
      && push_entry_q.clip.loss_prev <= ff_pss_clip_loss_t'(MaxBlockLoss))
  else $error("clip fields of the history block disagree with its loss");

  a_pop_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) block_pop_i |-> block_valid_o)
  else $error("block popped from an empty queue");
`endif

endmodule
