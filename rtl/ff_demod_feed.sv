module ff_demod_feed #(
    parameter int unsigned NumAnt = 2,
    parameter int unsigned FifoDepth = 16,
    parameter int unsigned EpochW = 3,
    parameter type beat_t = ff_pkg::ff_fft_beat_t,
    localparam int unsigned Lanes = ff_pkg::WordSamples,
    localparam int unsigned SampleW = 12,
    localparam int unsigned BeatW = 5,
    localparam int unsigned ShiftW = 4
) (
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    input  logic                                                  flush_i,
    input  logic                                                  run_i,
    input  logic             [EpochW-1:0]                         epoch_i,
    input  ff_pkg::ff_bexp_t                                      exp_max_i,
    input  logic                                                  valid_i,
    input  logic                                                  frame_i,
    input  logic             [       1:0]                         symbol_i,
    input  logic                                                  ant_i,
    input  logic             [ BeatW-1:0]                         beat_i,
    input  logic                                                  last_i,
    input  logic signed      [NumAnt-1:0][Lanes-1:0][SampleW-1:0] re_i,
    input  logic signed      [NumAnt-1:0][Lanes-1:0][SampleW-1:0] im_i,
    output logic                                                  fft_in_valid_o,
    input  logic                                                  fft_in_ready_i,
    output beat_t                                                 fft_in_beat_o,
    output logic                                                  fifo_pop_o,
    output logic                                                  fifo_valid_o,
    output logic                                                  pad_o,
    output logic             [ShiftW-1:0]                         max_shift_o
);

  import ff_pkg::*;

  localparam int unsigned Symbols = 4;
  localparam int unsigned LevelW = 15;

  typedef struct packed {
    logic last;
    logic [1:0] symbol;
    logic ant;
    logic [Lanes-1:0][SampleW-1:0] re;
    logic [Lanes-1:0][SampleW-1:0] im;
  } fifo_entry_t;

  // shift counts of the FFT engine, from the first read
  function automatic logic [LevelW-1:0] level(logic signed [SampleW-1:0] value);
    logic signed [15:0] scaled;
    scaled = 16'(value) <<< 3;
    return scaled[15] ? LevelW'(~scaled) : LevelW'(scaled);
  endfunction

  function automatic logic [ShiftW-1:0] shift_count(logic [LevelW-1:0] bits);
    logic [ShiftW-1:0] count;
    count = '0;
    for (int b = 6; b < LevelW; b++) begin
      if (bits[b]) begin
        count = ShiftW'(b - 5);
      end
    end
    return count;
  endfunction

  logic [LevelW-1:0] level_q[NumAnt];
  logic [ShiftW-1:0] fft_shift_q[Symbols][NumAnt];
  logic [ShiftW-1:0] max_shift_q;

  logic [LevelW-1:0] beat_level[NumAnt];

  for (genvar a = 0; a < NumAnt; a++) begin : g_level
    logic [LevelW-1:0] level_or;

    always_comb begin
      level_or = '0;
      for (int i = 0; i < Lanes; i++) begin
        level_or = level_or | level(re_i[a][i]) | level(im_i[a][i]);
      end
    end

    assign beat_level[a] = level_or;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int a = 0; a < NumAnt; a++) begin
        level_q[a] <= '0;
        for (int l = 0; l < Symbols; l++) begin
          fft_shift_q[l][a] <= '0;
        end
      end
    end else if (valid_i && !frame_i) begin
      for (int a = 0; a < NumAnt; a++) begin
        if (last_i) begin
          level_q[a] <= '0;
          fft_shift_q[symbol_i][a] <= shift_count(level_q[a] | beat_level[a]);
        end else begin
          level_q[a] <= (beat_i == '0) ? beat_level[a] : level_q[a] | beat_level[a];
        end
      end
    end
  end

  always_comb begin
    max_shift_q = '0;
    for (int l = 0; l < Symbols; l++) begin
      for (int a = 0; a < NumAnt; a++) begin
        if (fft_shift_q[l][a] > max_shift_q) begin
          max_shift_q = fft_shift_q[l][a];
        end
      end
    end
  end

  // frame FIFO in front of the FFT engine
  fifo_entry_t fifo_in;
  fifo_entry_t fifo_out;
  logic fifo_in_valid;
  logic fifo_in_ready;
  logic fifo_out_valid;
  logic fifo_pop;
  logic [$clog2(FifoDepth+1)-1:0] fifo_count;

  logic [Lanes-1:0][SampleW-1:0] fifo_in_re;
  logic [Lanes-1:0][SampleW-1:0] fifo_in_im;

  for (genvar i = 0; i < Lanes; i++) begin : g_fifo_in
    assign fifo_in_re[i] = ant_i ? re_i[NumAnt-1][i] : re_i[0][i];
    assign fifo_in_im[i] = ant_i ? im_i[NumAnt-1][i] : im_i[0][i];
  end
  assign fifo_in.re     = fifo_in_re;
  assign fifo_in.im     = fifo_in_im;
  assign fifo_in.last   = last_i;
  assign fifo_in.symbol = symbol_i;
  assign fifo_in.ant    = ant_i;
  assign fifo_in_valid  = valid_i && frame_i && run_i;

  ff_fifo #(
      .T    (fifo_entry_t),
      .Depth(FifoDepth)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (fifo_in_valid),
      .in_ready_o (fifo_in_ready),
      .in_data_i  (fifo_in),
      .out_valid_o(fifo_out_valid),
      .out_ready_i(fifo_pop),
      .out_data_o (fifo_out),
      .count_o    (fifo_count)
  );

  // FFT input, zero beats finish a frame cut short by a kill
  logic [BeatW-1:0] fft_in_beat_q;
  logic [FftTagW-1:0] pad_tag_q;
  logic pad_q;
  logic fft_in_fire;
  logic offer_wait_q;
  beat_t offer_beat_q;
  beat_t live_beat;
  logic [Lanes-1:0][2*FftSampleW-1:0] fft_data;

  for (genvar i = 0; i < Lanes; i++) begin : g_fft_data
    assign fft_data[i] = {
      FftSampleW'($signed(fifo_out.im[i])) <<< 3, FftSampleW'($signed(fifo_out.re[i])) <<< 3
    };
  end

  // A beat offered and not yet taken is presented from its copy until the engine takes
  // it, because a kill flushes the FIFO behind it while the PSS search holds the engine.
  assign fft_in_valid_o = offer_wait_q || pad_q || (fifo_out_valid && run_i && !flush_i);
  assign fft_in_fire    = fft_in_valid_o && fft_in_ready_i;
  assign fifo_pop       = fifo_out_valid && fft_in_ready_i && !pad_q && run_i;

  always_comb begin
    live_beat         = '0;
    live_beat.inverse = 1'b0;
    live_beat.exp     = ff_fexp_t'(exp_max_i);
    if (pad_q) begin
      live_beat.tag  = pad_tag_q;
      live_beat.last = fft_in_beat_q == 5'd31;
    end else begin
      live_beat.tag  = {epoch_i, fifo_out.symbol, fifo_out.ant};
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
      if (flush_i && (fft_in_beat_q != '0 || offer_wait_q) &&
          !(fft_in_fire && fft_in_beat_o.last)) begin
        pad_q <= 1'b1;
      end
    end
  end

  assign fifo_pop_o   = fifo_pop;
  assign fifo_valid_o = fifo_out_valid;
  assign pad_o        = pad_q;
  assign max_shift_o  = max_shift_q;

  // unused outputs
  logic unused;
  assign unused = ^{fifo_count};

  // assertions
`ifndef __ICARUS__
  logic fft_stalled;

  assign fft_stalled = fft_in_valid_o && !fft_in_ready_i;

  a_fft_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fft_stalled |=> fft_in_valid_o)
  else $error("FFT beat withdrawn before it was taken");

  a_fft_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fft_stalled |=> $stable(fft_in_beat_o))
  else $error("FFT beat changed before it was taken");

  a_fifo_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fifo_in_valid |-> fifo_in_ready)
  else $error("frame FIFO overflow, credits broken");
`endif

endmodule
