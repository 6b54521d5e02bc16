module ff_demod_read #(
    parameter int unsigned NumAnt = 2,
    parameter int unsigned FifoDepth = 16,
    parameter type req_t = ff_pkg::ff_ring_rd_req_t,
    localparam int unsigned Symbols = 4,
    localparam int unsigned WordsW = 8
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       clear_i,
    input  logic                                       flush_i,
    input  logic                                       run_i,
    input  ff_pkg::ff_slot_t                           slot_i,
    input  ff_pkg::ff_sidx_t                           window_start_i,
    input  ff_pkg::ff_sidx_t [Symbols-1:0]             symbol_base_i,
    input  logic             [Symbols-1:0][WordsW-1:0] symbol_words_i,
    output logic                                       rd_req_valid_o,
    input  logic                                       rd_req_ready_i,
    output req_t                                       rd_req_o,
    input  logic                                       rd_valid_i,
    input  ff_pkg::ff_slot_t                           rd_slot_i,
    input  ff_pkg::ff_bexp_t                           rd_exp_i,
    input  logic                                       fifo_pop_i,
    input  logic                                       word_dropped_i,
    output logic                                       data_valid_o,
    output logic                                       frame_o,
    output logic             [        1:0]             symbol_o,
    output logic                                       ant_o,
    output logic             [ WordsW-1:0]             word_o,
    output ff_pkg::ff_bexp_t                           exp_max_o,
    output logic                                       release_o
);

  import ff_pkg::*;

  localparam int unsigned AntBits = (NumAnt > 1) ? 1 : 0;
  localparam int unsigned NumFrames = 4 * NumAnt;
  localparam int unsigned SsbSpan = 1077;
  localparam int unsigned ChunkWords = 8;
  localparam int unsigned CreditW = 6;
  localparam int unsigned ProbeW = 4;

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

  // probe geometry
  logic [23:0] first_block;
  logic [23:0] last_block;
  logic [ProbeW-1:0] num_probes;

  assign first_block = window_start_i[SampleIndexW-1:BlockLenW];
  assign last_block  = 24'((window_start_i + ff_sidx_t'(SsbSpan)) >> BlockLenW);
  assign num_probes  = ProbeW'(last_block - first_block + 24'd1);

  // exponent probes
  req_state_e req_state_q;
  rx_state_e rx_state_q;
  logic req_fire;
  logic beat_fire;
  logic probe_req_fire;
  logic probe_beat_fire;
  ff_sidx_t probe_start;
  logic probe_req_last;
  logic probe_beat_last;
  ff_bexp_t exp_max;

  assign probe_req_fire  = req_fire && req_state_q == ReqProbe;
  assign probe_beat_fire = beat_fire && rx_state_q == RxProbe;

  ff_exponent_probe #(
      .ProbeW(ProbeW)
  ) u_probe (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .flush_i      (flush_i),
      .window_base_i({window_start_i[SampleIndexW-1:3], 3'b000}),
      .first_block_i(first_block),
      .num_probes_i (num_probes),
      .req_fire_i   (probe_req_fire),
      .beat_fire_i  (probe_beat_fire),
      .beat_exp_i   (rd_exp_i),
      .req_start_o  (probe_start),
      .req_last_o   (probe_req_last),
      .beat_last_o  (probe_beat_last),
      .exp_max_o    (exp_max)
  );

  // read requests
  logic [1:0] first_req_q;
  logic [3:0] frame_req_q;
  logic [WordsW-1:0] frame_word_q;
  logic [CreditW-1:0] credits_q;
  logic [1:0] frame_req_symbol;
  logic [WordsW-1:0] chunk_words;

  assign frame_req_symbol = 2'(frame_req_q >> AntBits);
  assign chunk_words = (symbol_words_i[frame_req_symbol] - frame_word_q > WordsW'(ChunkWords))
                     ? WordsW'(ChunkWords) : symbol_words_i[frame_req_symbol] - frame_word_q;

  always_comb begin
    rd_req_o       = '0;
    rd_req_o.slot  = slot_i;
    rd_req_valid_o = 1'b0;
    case (run_i ? req_state_q : ReqIdle)
      ReqProbe: begin
        rd_req_valid_o = !flush_i;
        rd_req_o.words = 8'd1;
        rd_req_o.start = probe_start;
      end
      ReqFirst: begin
        rd_req_valid_o = !flush_i;
        rd_req_o.words = symbol_words_i[first_req_q];
        rd_req_o.start = symbol_base_i[first_req_q];
      end
      ReqFrame: begin
        rd_req_valid_o = !flush_i && credits_q >= CreditW'(chunk_words);
        rd_req_o.words = chunk_words;
        rd_req_o.start = symbol_base_i[frame_req_symbol] + SampleIndexW'({frame_word_q, 3'b000});
      end
      default: begin
      end
    endcase
  end

  assign req_fire = rd_req_valid_o && rd_req_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_state_q  <= ReqIdle;
      first_req_q  <= '0;
      frame_req_q  <= '0;
      frame_word_q <= '0;
    end else if (flush_i) begin
      req_state_q <= ReqIdle;
    end else if (clear_i) begin
      req_state_q  <= ReqProbe;
      first_req_q  <= '0;
      frame_req_q  <= '0;
      frame_word_q <= '0;
    end else if (req_fire) begin
      case (req_state_q)
        ReqProbe: begin
          if (probe_req_last) begin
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
          if (frame_word_q + chunk_words == symbol_words_i[frame_req_symbol]) begin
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

  // credits for frame words, one per FIFO entry
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_q <= CreditW'(FifoDepth);
    end else if (clear_i || flush_i) begin
      credits_q <= CreditW'(FifoDepth);
    end else begin
      credits_q <= credits_q
                 - ((req_fire && req_state_q == ReqFrame) ? CreditW'(chunk_words) : '0)
                 + (fifo_pop_i ? CreditW'(1) : '0)
                 + (word_dropped_i ? CreditW'(1) : '0);
    end
  end

  // returned beats
  logic [3:0] stream_q;
  logic [WordsW-1:0] word_rx_q;
  logic [1:0] rx_symbol;
  logic rx_last_word;
  logic release_q;

  assign beat_fire = rd_valid_i && run_i && !flush_i && rd_slot_i == slot_i;
  assign rx_symbol = (rx_state_q == RxFrame) ? 2'(stream_q >> AntBits) : stream_q[1:0];
  assign rx_last_word = word_rx_q + WordsW'(1) == symbol_words_i[rx_symbol];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_state_q <= RxProbe;
      stream_q   <= '0;
      word_rx_q  <= '0;
      release_q  <= 1'b0;
    end else begin
      release_q <= 1'b0;
      if (clear_i) begin
        rx_state_q <= RxProbe;
        stream_q   <= '0;
        word_rx_q  <= '0;
      end else if (beat_fire) begin
        case (rx_state_q)
          RxProbe: begin
            if (probe_beat_last) begin
              rx_state_q <= RxFirst;
            end
          end
          RxFirst, RxFrame: begin
            word_rx_q <= rx_last_word ? '0 : word_rx_q + WordsW'(1);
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

  assign data_valid_o = beat_fire && (rx_state_q == RxFirst || rx_state_q == RxFrame);
  assign frame_o      = rx_state_q == RxFrame;
  assign symbol_o     = rx_symbol;
  assign ant_o        = (rx_state_q == RxFrame && NumAnt > 1) ? stream_q[0] : 1'b0;
  assign word_o       = word_rx_q;
  assign exp_max_o    = exp_max;
  assign release_o    = release_q;

  // assertions
`ifndef __ICARUS__
  logic req_stalled;

  assign req_stalled = rd_req_valid_o && !rd_req_ready_i && !flush_i;

  // a kill in the next cycle withdraws the request, which the ring's arbiter has not recorded
  a_req_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_stalled |=> rd_req_valid_o || flush_i)
  else $error("ring request withdrawn before it was taken");

  a_req_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_stalled |=> $stable(rd_req_o))
  else $error("ring request changed before it was taken");

  a_probe_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      run_i |-> num_probes != '0 && num_probes <= ProbeW'(8))
  else $error("SSB spans more blocks than the probe counter allows");
`endif

endmodule
