module ff_demod #(
    parameter ff_pkg::ff_cfg_t Cfg = ff_pkg::FfCfgBuild,
    parameter type sync_res_t = ff_pkg::ff_sync_res_t,
    parameter type demod_res_t = ff_pkg::ff_demod_res_t,
    parameter type rd_req_t = ff_pkg::ff_ring_rd_req_t,
    parameter type rd_beat_t = ff_pkg::ff_ring_rd_beat_t,
    parameter type fft_beat_t = ff_pkg::ff_fft_beat_t,
    parameter type rebuf_req_t = ff_pkg::ff_rebuf_req_t
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  ff_pkg::ff_job_par_t          job_i,
    input  ff_pkg::ff_thresholds_t       thr_i,
    input  logic                         sync_valid_i,
    output logic                         sync_ready_o,
    input  sync_res_t                    sync_i,
    output logic                         rd_req_valid_o,
    input  logic                         rd_req_ready_i,
    output rd_req_t                      rd_req_o,
    input  logic                         rd_valid_i,
    output logic                         rd_ready_o,
    input  rd_beat_t                     rd_beat_i,
    output logic                         fft_in_valid_o,
    input  logic                         fft_in_ready_i,
    output fft_beat_t                    fft_in_beat_o,
    input  logic                         fft_out_valid_i,
    output logic                         fft_out_ready_o,
    input  fft_beat_t                    fft_out_beat_i,
    output logic                         release_valid_o,
    output ff_pkg::ff_slot_t             release_slot_o,
    output logic                         rebuf_wr_valid_o,
    output rebuf_req_t                   rebuf_wr_o,
    output logic                         res_valid_o,
    input  logic                         res_ready_i,
    output demod_res_t                   res_o,
    input  logic                   [2:0] rebuf_free_i,
    input  ff_pkg::ff_slot_mask_t        kill_i,
    output logic                         idle_o
);

  import ff_pkg::*;

  localparam int unsigned NumAnt = cfg_num_ant(Cfg);
  localparam int unsigned AntBits = (NumAnt > 1) ? 1 : 0;
  localparam int unsigned NumFrames = 4 * NumAnt;
  localparam int unsigned Lanes = WordSamples;
  localparam int unsigned SampleW = 12;
  localparam int unsigned AlignW = RingSampleW + 16;
  localparam int unsigned SymbolStride = 274;
  localparam int unsigned MaxAdvance = 18;
  localparam int unsigned SsbSpan = 1077;
  localparam int unsigned ChunkWords = 8;
  localparam int unsigned FifoDepth = 16;
  localparam int unsigned CreditW = 6;
  localparam int unsigned ProbeW = 4;
  localparam int unsigned FlushCycles = 15;
  localparam int unsigned FlushW = 4;
  localparam int unsigned EpochW = 3;
  localparam int unsigned SumW = 23;
  localparam int unsigned EnergyW = 38;
  localparam int unsigned RssiW = 32;
  localparam int unsigned SquareW = 2 * RingSampleW;
  localparam int unsigned LevelW = 15;

  typedef struct packed {
    logic frame;
    logic [1:0] symbol;
    logic ant;
    logic [4:0] beat;
    logic last;
  } stream_meta_t;

  typedef struct packed {
    logic last;
    logic [1:0] symbol;
    logic ant;
    logic [Lanes-1:0][SampleW-1:0] re;
    logic [Lanes-1:0][SampleW-1:0] im;
  } fifo_entry_t;

  typedef enum logic [2:0] {
    DmIdle,
    DmRun,
    DmMetric,
    DmOutput,
    DmFlush
  } dm_state_e;

  typedef enum logic [2:0] {
    ReqIdle,
    ReqProbe,
    ReqFirst,
    ReqFrame,
    ReqDone
  } req_state_e;

  typedef enum logic [1:0] {
    RxProbe,
    RxFirst,
    RxFrame,
    RxDone
  } rx_state_e;

  dm_state_e state_q;
  req_state_e req_state_q;
  sync_res_t sync_q;
  logic [4:0] advance_q;
  ff_phase_t phase_step_q;
  logic [EpochW-1:0] epoch_q;
  ff_rebuf_t buffer_q;
  logic held_killed;
  logic accept;

  assign held_killed = (state_q == DmRun || state_q == DmMetric || state_q == DmOutput)
                    && kill_i[sync_q.cand.slot];

  // RE buffer ownership
  logic [NumReBufs-1:0] busy_q;
  ff_slot_t buffer_slot_q[NumReBufs];
  ff_rebuf_t next_buffer_q;
  logic flush_busy;
  logic pad_active;

  assign sync_ready_o = state_q == DmIdle && !busy_q[next_buffer_q] && !pad_active;
  assign accept       = sync_valid_i && sync_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q        <= '0;
      next_buffer_q <= '0;
      for (int b = 0; b < NumReBufs; b++) begin
        buffer_slot_q[b] <= '0;
      end
    end else begin
      for (int b = 0; b < NumReBufs; b++) begin
        if (rebuf_free_i[b] || kill_i[buffer_slot_q[b]]) begin
          busy_q[b] <= 1'b0;
        end
      end
      if (accept) begin
        busy_q[next_buffer_q] <= 1'b1;
        buffer_slot_q[next_buffer_q] <= sync_i.cand.slot;
        next_buffer_q <= (next_buffer_q == ff_rebuf_t'(NumReBufs - 1)) ? '0 : next_buffer_q + 1'b1;
      end
    end
  end

  // window geometry
  ff_sidx_t window_start;
  ff_sidx_t symbol_start[4];
  logic [7:0] symbol_words[4];
  logic [23:0] first_block;
  logic [23:0] last_block;
  logic [ProbeW-1:0] num_probes;
  logic [2:0] symbol_offset[4];

  assign window_start = sync_q.fine_timing - ff_sidx_t'(advance_q);
  assign first_block  = window_start[SampleIndexW-1:BlockLenW];
  assign last_block   = 24'((window_start + ff_sidx_t'(SsbSpan)) >> BlockLenW);
  assign num_probes   = ProbeW'(last_block - first_block + 24'd1);

  always_comb begin
    for (int l = 0; l < 4; l++) begin
      symbol_start[l]  = window_start + ff_sidx_t'(SymbolStride * l);
      symbol_offset[l] = symbol_start[l][2:0];
      symbol_words[l]  = (symbol_offset[l] == '0) ? 8'd32 : 8'd33;
    end
  end

  // read requests
  logic [ProbeW-1:0] probe_req_q;
  logic [1:0] first_req_q;
  logic [3:0] frame_req_q;
  logic [7:0] frame_word_q;
  logic [CreditW-1:0] credits_q;
  logic [1:0] frame_req_symbol;
  logic [7:0] chunk_words;
  logic req_fire;

  assign frame_req_symbol = 2'(frame_req_q >> AntBits);
  assign chunk_words = (symbol_words[frame_req_symbol] - frame_word_q > 8'(ChunkWords))
                     ? 8'(ChunkWords) : symbol_words[frame_req_symbol] - frame_word_q;

  always_comb begin
    rd_req_o       = '0;
    rd_req_o.slot  = sync_q.cand.slot;
    rd_req_valid_o = 1'b0;
    case (state_q == DmRun ? req_state_q : ReqIdle)
      ReqProbe: begin
        rd_req_valid_o = !held_killed;
        rd_req_o.words = 8'd1;
        if (probe_req_q == '0) begin
          rd_req_o.start = {window_start[SampleIndexW-1:3], 3'b000};
        end else begin
          rd_req_o.start = {first_block + 24'(probe_req_q), 8'h00};
        end
      end
      ReqFirst: begin
        rd_req_valid_o = !held_killed;
        rd_req_o.words = symbol_words[first_req_q];
        rd_req_o.start = {symbol_start[first_req_q][SampleIndexW-1:3], 3'b000};
      end
      ReqFrame: begin
        rd_req_valid_o = !held_killed && credits_q >= CreditW'(chunk_words);
        rd_req_o.words = chunk_words;
        rd_req_o.start = {symbol_start[frame_req_symbol][SampleIndexW-1:3], 3'b000}
                       + SampleIndexW'({frame_word_q, 3'b000});
      end
      default: begin
      end
    endcase
  end

  assign req_fire = rd_req_valid_o && rd_req_ready_i;


  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_state_q  <= ReqIdle;
      probe_req_q  <= '0;
      first_req_q  <= '0;
      frame_req_q  <= '0;
      frame_word_q <= '0;
    end else if (held_killed) begin
      req_state_q <= ReqIdle;
    end else if (accept) begin
      req_state_q  <= ReqProbe;
      probe_req_q  <= '0;
      first_req_q  <= '0;
      frame_req_q  <= '0;
      frame_word_q <= '0;
    end else if (req_fire) begin
      case (req_state_q)
        ReqProbe: begin
          probe_req_q <= probe_req_q + ProbeW'(1);
          if (probe_req_q + ProbeW'(1) == num_probes) begin
            req_state_q <= ReqFirst;
          end
        end
        ReqFirst: begin
          first_req_q <= first_req_q + 2'd1;
          if (first_req_q == 2'd3) begin
            req_state_q <= ReqFrame;
          end
        end
        ReqFrame: begin
          if (frame_word_q + chunk_words == symbol_words[frame_req_symbol]) begin
            frame_word_q <= '0;
            frame_req_q  <= frame_req_q + 4'd1;
            if (frame_req_q == 4'(NumFrames - 1)) begin
              req_state_q <= ReqDone;
            end
          end else begin
            frame_word_q <= frame_word_q + chunk_words;
          end
        end
        default: begin
        end
      endcase
    end
  end

  // returned beats
  rx_state_e rx_state_q;
  logic [ProbeW-1:0] probe_rx_q;
  logic [3:0] stream_q;
  logic [7:0] word_rx_q;
  ff_bexp_t exp_max_q;
  logic beat_fire;
  logic [1:0] rx_symbol;
  logic rx_ant;
  logic rx_last_word;
  logic release_q;

  assign rd_ready_o = 1'b1;
  assign beat_fire    = rd_valid_i && state_q == DmRun && !held_killed && rd_beat_i.slot == sync_q.cand.slot;
  assign rx_symbol = (rx_state_q == RxFrame) ? 2'(stream_q >> AntBits) : stream_q[1:0];
  assign rx_ant = (rx_state_q == RxFrame && NumAnt > 1) ? stream_q[0] : 1'b0;
  assign rx_last_word = word_rx_q + 8'd1 == symbol_words[rx_symbol];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_state_q <= RxProbe;
      probe_rx_q <= '0;
      stream_q   <= '0;
      word_rx_q  <= '0;
      exp_max_q  <= '0;
      release_q  <= 1'b0;
    end else begin
      release_q <= 1'b0;
      if (accept) begin
        rx_state_q <= RxProbe;
        probe_rx_q <= '0;
        stream_q   <= '0;
        word_rx_q  <= '0;
        exp_max_q  <= '0;
      end else if (beat_fire) begin
        case (rx_state_q)
          RxProbe: begin
            probe_rx_q <= probe_rx_q + ProbeW'(1);
            if (rd_beat_i.exp[0] > exp_max_q) begin
              exp_max_q <= rd_beat_i.exp[0];
            end
            if (probe_rx_q + ProbeW'(1) == num_probes) begin
              rx_state_q <= RxFirst;
            end
          end
          RxFirst, RxFrame: begin
            word_rx_q <= rx_last_word ? '0 : word_rx_q + 8'd1;
            if (rx_last_word) begin
              if (rx_state_q == RxFirst && stream_q == 4'd3) begin
                rx_state_q <= RxFrame;
                stream_q   <= '0;
              end else if (rx_state_q == RxFrame && stream_q == 4'(NumFrames - 1)) begin
                rx_state_q <= RxDone;
                release_q  <= 1'b1;
              end else begin
                stream_q <= stream_q + 4'd1;
              end
            end
          end
          default: begin
          end
        endcase
      end
    end
  end

  assign release_valid_o = release_q;
  assign release_slot_o  = sync_q.cand.slot;

  // exponent alignment
  function automatic logic signed [RingSampleW-1:0] align(logic signed [RingSampleW-1:0] value,
                                                          logic [BlockExpW-1:0] shift);
    logic signed [AlignW-1:0] wide;
    wide = AlignW'(value);
    if (shift != '0) begin
      wide = wide + (AlignW'(1) << (shift - 1));
    end
    return RingSampleW'(wide >>> shift);
  endfunction

  logic align_valid_q;
  logic align_frame_q;
  logic [1:0] align_symbol_q;
  logic align_ant_q;
  logic [7:0] align_word_q;
  logic signed [RingSampleW-1:0] align_re_q[NumAnt][Lanes];
  logic signed [RingSampleW-1:0] align_im_q[NumAnt][Lanes];

  for (genvar a = 0; a < NumAnt; a++) begin : g_align_ant
    for (genvar i = 0; i < Lanes; i++) begin : g_align_lane
      logic [BlockExpW-1:0] shift;

      assign shift = exp_max_q - rd_beat_i.exp[i];

      always_ff @(posedge clk_i) begin
        align_re_q[a][i] <= align(rd_beat_i.sample[a][i].re, shift);
        align_im_q[a][i] <= align(rd_beat_i.sample[a][i].im, shift);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    align_frame_q  <= rx_state_q == RxFrame;
    align_symbol_q <= rx_symbol;
    align_ant_q    <= rx_ant;
    align_word_q   <= word_rx_q;
  end

  // realignment to 32 beats starting at the window start of the symbol
  logic [2:0] align_offset;
  logic realign_emit;
  logic signed [RingSampleW-1:0] prev_re_q[NumAnt][Lanes];
  logic signed [RingSampleW-1:0] prev_im_q[NumAnt][Lanes];
  logic realign_valid_q;
  stream_meta_t realign_meta_q;
  ff_sidx_t realign_index_q;
  ff_iq10_t [NumAnt-1:0][Lanes-1:0] realign_sample_q;
  logic [4:0] realign_beat;

  assign align_offset = symbol_offset[align_symbol_q];
  assign realign_emit = align_valid_q && (align_offset == '0 || align_word_q != '0);
  assign realign_beat = (align_offset == '0) ? 5'(align_word_q) : 5'(align_word_q - 8'd1);

  always_ff @(posedge clk_i) begin
    if (align_valid_q) begin
      for (int a = 0; a < NumAnt; a++) begin
        for (int i = 0; i < Lanes; i++) begin
          prev_re_q[a][i] <= align_re_q[a][i];
          prev_im_q[a][i] <= align_im_q[a][i];
        end
      end
    end
    realign_meta_q.frame  <= align_frame_q;
    realign_meta_q.symbol <= align_symbol_q;
    realign_meta_q.ant    <= align_ant_q;
    realign_meta_q.beat   <= realign_beat;
    realign_meta_q.last   <= realign_beat == 5'd31;
    realign_index_q       <= symbol_start[align_symbol_q] + SampleIndexW'({realign_beat, 3'b000});
  end

  // lane i takes sample i + offset of the previous and current words
  for (genvar a = 0; a < NumAnt; a++) begin : g_realign_ant
    for (genvar i = 0; i < Lanes; i++) begin : g_realign_lane
      logic [3:0] pick;
      logic signed [RingSampleW-1:0] pick_re;
      logic signed [RingSampleW-1:0] pick_im;

      assign pick = (align_offset == '0) ? 4'(i + Lanes) : 4'(i) + 4'(align_offset);

      always_comb begin
        if (pick[3]) begin
          pick_re = align_re_q[a][pick[2:0]];
          pick_im = align_im_q[a][pick[2:0]];
        end else begin
          pick_re = prev_re_q[a][pick[2:0]];
          pick_im = prev_im_q[a][pick[2:0]];
        end
      end

      always_ff @(posedge clk_i) begin
        realign_sample_q[a][i].re <= pick_re;
        realign_sample_q[a][i].im <= pick_im;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      align_valid_q   <= 1'b0;
      realign_valid_q <= 1'b0;
    end else begin
      align_valid_q   <= beat_fire && (rx_state_q == RxFirst || rx_state_q == RxFrame);
      realign_valid_q <= realign_emit && state_q == DmRun && !held_killed;
    end
  end

  // derotation by the CFO, phase zero at the fine timing
  logic rot_valid;
  logic signed [NumAnt-1:0][Lanes-1:0][SampleW-1:0] rot_re;
  logic signed [NumAnt-1:0][Lanes-1:0][SampleW-1:0] rot_im;
  stream_meta_t rot_meta;

  ff_fine_sync_rotator #(
      .NumAnt(NumAnt),
      .meta_t(stream_meta_t)
  ) u_rotator (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (realign_valid_q),
      .index_i (realign_index_q),
      .ref_i   (sync_q.fine_timing),
      .cfo_i   (sync_q.cfo),
      .sample_i(realign_sample_q),
      .meta_i  (realign_meta_q),
      .valid_o (rot_valid),
      .re_o    (rot_re),
      .im_o    (rot_im),
      .meta_o  (rot_meta)
  );

  // shift counts of the FFT engine, from the first read
  function automatic logic [LevelW-1:0] level(logic signed [SampleW-1:0] value);
    logic signed [15:0] scaled;
    scaled = 16'(value) <<< 3;
    return scaled[15] ? LevelW'(~scaled) : LevelW'(scaled);
  endfunction

  function automatic logic [3:0] shift_count(logic [LevelW-1:0] bits);
    logic [3:0] count;
    count = '0;
    for (int b = 6; b < LevelW; b++) begin
      if (bits[b]) begin
        count = 4'(b - 5);
      end
    end
    return count;
  endfunction

  logic [LevelW-1:0] level_q[NumAnt];
  logic [3:0] fft_shift_q[4][NumAnt];
  logic [3:0] max_shift_q;

  logic [LevelW-1:0] beat_level[NumAnt];

  for (genvar a = 0; a < NumAnt; a++) begin : g_level
    logic [LevelW-1:0] level_or;

    always_comb begin
      level_or = '0;
      for (int i = 0; i < Lanes; i++) begin
        level_or = level_or | level(rot_re[a][i]) | level(rot_im[a][i]);
      end
    end

    assign beat_level[a] = level_or;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int a = 0; a < NumAnt; a++) begin
        level_q[a] <= '0;
        for (int l = 0; l < 4; l++) begin
          fft_shift_q[l][a] <= '0;
        end
      end
    end else if (rot_valid && !rot_meta.frame) begin
      for (int a = 0; a < NumAnt; a++) begin
        if (rot_meta.last) begin
          level_q[a] <= '0;
          fft_shift_q[rot_meta.symbol][a] <= shift_count(level_q[a] | beat_level[a]);
        end else begin
          level_q[a] <= (rot_meta.beat == '0) ? beat_level[a] : level_q[a] | beat_level[a];
        end
      end
    end
  end

  always_comb begin
    max_shift_q = '0;
    for (int l = 0; l < 4; l++) begin
      for (int a = 0; a < NumAnt; a++) begin
        if (fft_shift_q[l][a] > max_shift_q) begin
          max_shift_q = fft_shift_q[l][a];
        end
      end
    end
  end

  // RSSI energy over the frame reads
  logic [SquareW:0] square_q[Lanes];
  logic square_valid_q;
  logic [RssiW-1:0] rssi_q;
  logic [RssiW-1:0] rssi_beat;

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < Lanes; i++) begin
      logic signed [RingSampleW-1:0] sample_re;
      logic signed [RingSampleW-1:0] sample_im;
      sample_re = realign_meta_q.ant ? realign_sample_q[NumAnt-1][i].re : realign_sample_q[0][i].re;
      sample_im = realign_meta_q.ant ? realign_sample_q[NumAnt-1][i].im : realign_sample_q[0][i].im;
      square_q[i] <= (SquareW + 1)'(unsigned'(SquareW'(sample_re) * SquareW'(sample_re)))
                   + (SquareW + 1)'(unsigned'(SquareW'(sample_im) * SquareW'(sample_im)));
    end
  end

  always_comb begin
    rssi_beat = '0;
    for (int i = 0; i < Lanes; i++) begin
      rssi_beat = rssi_beat + RssiW'(square_q[i]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      square_valid_q <= 1'b0;
      rssi_q         <= '0;
    end else begin
      square_valid_q <= realign_valid_q && realign_meta_q.frame;
      if (accept) begin
        rssi_q <= '0;
      end else if (square_valid_q) begin
        rssi_q <= rssi_q + rssi_beat;
      end
    end
  end

  // frame FIFO in front of the FFT engine
  fifo_entry_t fifo_in;
  fifo_entry_t fifo_out;
  logic fifo_in_ready;
  logic fifo_out_valid;
  logic fifo_pop;
  logic fifo_flush;
  logic [$clog2(FifoDepth+1)-1:0] fifo_count;

  logic [Lanes-1:0][SampleW-1:0] fifo_in_re;
  logic [Lanes-1:0][SampleW-1:0] fifo_in_im;

  for (genvar i = 0; i < Lanes; i++) begin : g_fifo_in
    assign fifo_in_re[i] = rot_meta.ant ? rot_re[NumAnt-1][i] : rot_re[0][i];
    assign fifo_in_im[i] = rot_meta.ant ? rot_im[NumAnt-1][i] : rot_im[0][i];
  end
  assign fifo_in.re     = fifo_in_re;
  assign fifo_in.im     = fifo_in_im;
  assign fifo_in.last   = rot_meta.last;
  assign fifo_in.symbol = rot_meta.symbol;
  assign fifo_in.ant    = rot_meta.ant;
  assign fifo_flush     = held_killed;

  ff_fifo #(
      .T    (fifo_entry_t),
      .Depth(FifoDepth)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (fifo_flush),
      .in_valid_i (rot_valid && rot_meta.frame && state_q == DmRun),
      .in_ready_o (fifo_in_ready),
      .in_data_i  (fifo_in),
      .out_valid_o(fifo_out_valid),
      .out_ready_i(fifo_pop),
      .out_data_o (fifo_out),
      .count_o    (fifo_count)
  );

  // credits for frame words, one per FIFO entry
  logic frame_word_dropped;

  assign frame_word_dropped = align_valid_q && align_frame_q && !realign_emit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_q <= CreditW'(FifoDepth);
    end else if (accept || held_killed) begin
      credits_q <= CreditW'(FifoDepth);
    end else begin
      credits_q <= credits_q
                 - ((req_fire && req_state_q == ReqFrame) ? CreditW'(chunk_words) : '0)
                 + (fifo_pop ? CreditW'(1) : '0)
                 + (frame_word_dropped ? CreditW'(1) : '0);
    end
  end

  // FFT input, zero beats finish a frame cut short by a kill
  logic [4:0] fft_in_beat_q;
  logic [FftTagW-1:0] pad_tag_q;
  logic pad_q;
  logic fft_in_fire;
  logic offer_wait_q;
  fft_beat_t offer_beat_q;
  fft_beat_t live_beat;
  logic [Lanes-1:0][2*FftSampleW-1:0] fft_data;

  for (genvar i = 0; i < Lanes; i++) begin : g_fft_data
    assign fft_data[i] = {
      FftSampleW'($signed(fifo_out.im[i])) <<< 3, FftSampleW'($signed(fifo_out.re[i])) <<< 3
    };
  end

  // A beat offered and not yet taken is presented from its copy until the engine takes
  // it, because a kill flushes the FIFO behind it while the PSS search holds the engine.
  assign pad_active     = pad_q;
  assign fft_in_valid_o = offer_wait_q || pad_q ||
                          (fifo_out_valid && state_q == DmRun && !held_killed);
  assign fft_in_fire    = fft_in_valid_o && fft_in_ready_i;
  assign fifo_pop       = fifo_out_valid && fft_in_ready_i && !pad_q && state_q == DmRun;

  always_comb begin
    live_beat         = '0;
    live_beat.inverse = 1'b0;
    live_beat.exp     = ff_fexp_t'(exp_max_q);
    if (pad_q) begin
      live_beat.tag  = pad_tag_q;
      live_beat.last = fft_in_beat_q == 5'd31;
    end else begin
      live_beat.tag  = {epoch_q, fifo_out.symbol, fifo_out.ant};
      live_beat.last = fifo_out.last;
      live_beat.data = fft_data;
    end
  end

  assign fft_in_beat_o = offer_wait_q ? offer_beat_q : live_beat;

  always_ff @(posedge clk_i) begin
    if (fft_in_valid_o && !fft_in_ready_i) begin
      offer_beat_q <= fft_in_beat_o;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fft_in_beat_q <= '0;
      pad_q         <= 1'b0;
      pad_tag_q     <= '0;
      offer_wait_q  <= 1'b0;
    end else begin
      offer_wait_q <= fft_in_valid_o && !fft_in_ready_i;
      if (fft_in_fire) begin
        fft_in_beat_q <= fft_in_beat_q + 5'd1;
        pad_tag_q     <= fft_in_beat_o.tag;
        if (pad_q && fft_in_beat_q == 5'd31) begin
          pad_q <= 1'b0;
        end
      end
      if (held_killed && (fft_in_beat_q != '0 || offer_wait_q) &&
          !(fft_in_fire && fft_in_beat_o.last)) begin
        pad_q <= 1'b1;
      end
    end
  end

  // spectra
  logic [4:0] fft_out_beat_q;
  logic [3:0] frames_out_q;
  logic [4:0] frames_in_flight_q;
  logic spectrum_valid;
  logic [EpochW-1:0] out_epoch;
  logic [FftTagW-1:0] out_tag;
  ff_fexp_t re_exp;
  logic extract_busy;
  logic signed [NumAnt-1:0][SumW-1:0] pss_sum_re;
  logic signed [NumAnt-1:0][SumW-1:0] pss_sum_im;
  logic [NumAnt-1:0][EnergyW-1:0] pss_energy;

  assign fft_out_ready_o = 1'b1;
  assign out_tag         = fft_out_beat_i.tag;
  assign out_epoch       = out_tag[FftTagW-1-:EpochW];
  assign spectrum_valid  = fft_out_valid_i && state_q == DmRun && out_epoch == epoch_q;
  assign re_exp          = ff_fexp_t'(exp_max_q) + ff_fexp_t'(max_shift_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fft_out_beat_q     <= '0;
      frames_out_q       <= '0;
      frames_in_flight_q <= '0;
    end else begin
      if (fft_out_valid_i) begin
        fft_out_beat_q <= fft_out_beat_i.last ? '0 : fft_out_beat_q + 5'd1;
      end
      if (accept) begin
        frames_out_q <= '0;
      end else if (spectrum_valid && fft_out_beat_i.last) begin
        frames_out_q <= frames_out_q + 4'd1;
      end
      frames_in_flight_q <= frames_in_flight_q
                          + ((fft_in_fire && fft_in_beat_o.last) ? 5'd1 : 5'd0)
                          - ((fft_out_valid_i && fft_out_beat_i.last) ? 5'd1 : 5'd0);
    end
  end

  ff_demod_extract #(
      .NumAnt  (NumAnt),
      .wr_req_t(rebuf_req_t)
  ) u_extract (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (accept),
      .flush_i     (held_killed),
      .valid_i     (spectrum_valid),
      .data_i      (fft_out_beat_i.data),
      .beat_i      (fft_out_beat_q),
      .symbol_i    (out_tag[2:1]),
      .ant_i       (out_tag[0]),
      .exp_i       (fft_out_beat_i.exp),
      .re_exp_i    (re_exp),
      .advance_i   (advance_q),
      .phase_step_i(phase_step_q),
      .nid2_i      (sync_q.cand.nid2),
      .buffer_i    (buffer_q),
      .wr_valid_o  (rebuf_wr_valid_o),
      .wr_o        (rebuf_wr_o),
      .pss_sum_re_o(pss_sum_re),
      .pss_sum_im_o(pss_sum_im),
      .pss_energy_o(pss_energy),
      .busy_o      (extract_busy)
  );

  // PSS metric
  logic metric_start;
  logic metric_done;
  logic [15:0] metric;

  assign metric_start = state_q == DmRun && frames_out_q == 4'(NumFrames) && !extract_busy
                     && !spectrum_valid;

  ff_demod_metric #(
      .NumAnt(NumAnt)
  ) u_metric (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .start_i (metric_start),
      .sum_re_i(pss_sum_re),
      .sum_im_i(pss_sum_im),
      .energy_i(pss_energy),
      .done_o  (metric_done),
      .metric_o(metric)
  );

  // main control
  logic [FlushW-1:0] flush_q;
  logic res_valid_q;
  demod_res_t res_q;
  logic idle_q;
  logic metric_seen_q;

  assign flush_busy = state_q == DmFlush;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= DmIdle;
      sync_q        <= '0;
      advance_q     <= '0;
      phase_step_q  <= '0;
      epoch_q       <= '0;
      buffer_q      <= '0;
      flush_q       <= '0;
      res_valid_q   <= 1'b0;
      res_q         <= '0;
      metric_seen_q <= 1'b0;
    end else if (held_killed) begin
      state_q     <= DmFlush;
      flush_q     <= '0;
      res_valid_q <= 1'b0;
    end else begin
      case (state_q)
        DmIdle: begin
          if (accept) begin
            state_q <= DmRun;
            sync_q <= sync_i;
            advance_q <= (thr_i.fft_advance > 5'(MaxAdvance)) ? 5'(MaxAdvance) : thr_i.fft_advance;
            phase_step_q <= job_i.symbol_phase_step;
            epoch_q <= epoch_q + EpochW'(1);
            buffer_q <= next_buffer_q;
            metric_seen_q <= 1'b0;
          end
        end
        DmRun: begin
          if (metric_start) begin
            state_q <= DmMetric;
          end
        end
        DmMetric: begin
          metric_seen_q <= 1'b1;
          if (metric_done && metric_seen_q) begin
            state_q           <= DmOutput;
            res_valid_q       <= 1'b1;
            res_q.sync        <= sync_q;
            res_q.rebuf       <= buffer_q;
            res_q.re_exp      <= re_exp;
            res_q.pss_metric  <= metric;
            res_q.rssi_energy <= rssi_q;
            res_q.rssi_exp    <= exp_max_q;
          end
        end
        DmOutput: begin
          if (res_ready_i) begin
            state_q     <= DmIdle;
            res_valid_q <= 1'b0;
          end
        end
        default: begin
          flush_q <= flush_q + FlushW'(1);
          if (flush_q == FlushW'(FlushCycles)) begin
            state_q <= DmIdle;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q <= 1'b1;
    end else begin
      idle_q <= state_q == DmIdle && !accept && !pad_q && frames_in_flight_q == '0 && !fifo_out_valid;
    end
  end

  assign res_valid_o = res_valid_q;
  assign res_o       = res_q;
  assign idle_o      = idle_q;

  // unused inputs
  logic unused;
  assign unused = ^{thr_i, job_i, fifo_count, flush_busy, rd_beat_i.last, fft_out_beat_i.inverse};

  // assertions
  // Fine sync withdraws a result whose slot is killed, which can happen while this clock
  // is stopped, so the check only covers a result of the same slot that stays offered.
  a_sync_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(
      sync_valid_i && !sync_ready_o
  ) || !sync_valid_i || (sync_i.cand.slot != $past(
      sync_i.cand.slot
  )) || $stable(
      sync_i
  ))
  else $error("fine sync result changed before it was accepted");

  a_res_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(
      res_valid_o && !res_ready_i && !held_killed
  ) || (res_valid_o && $stable(
      res_o
  )))
  else $error("result withdrawn or changed before it was taken");

  a_req_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(
      rd_req_valid_o && !rd_req_ready_i && !held_killed
  ) || (rd_req_valid_o && $stable(
      rd_req_o
  )))
  else $error("ring request withdrawn or changed before it was taken");

  a_fft_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(
      fft_in_valid_o && !fft_in_ready_i
  ) || (fft_in_valid_o && $stable(
      fft_in_beat_o
  )))
  else $error("FFT beat withdrawn or changed before it was taken");

  a_fifo_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(rot_valid && rot_meta.frame && state_q == DmRun) || fifo_in_ready)
  else $error("frame FIFO overflow, credits broken");

  a_free_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (rebuf_free_i & ~busy_q) == '0)
  else $error("free pulse for a buffer that is not busy");

  a_write_own_buffer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !rebuf_wr_valid_o || busy_q[rebuf_wr_o.buffer])
  else $error("write to a buffer that the demodulator does not hold");

  a_probe_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(state_q == DmRun) || (num_probes != '0 && num_probes <= ProbeW'(8)))
  else $error("SSB spans more blocks than the probe counter allows");

endmodule
