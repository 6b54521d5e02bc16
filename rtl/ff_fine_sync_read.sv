module ff_fine_sync_read #(
    parameter int unsigned NumAnt = 2,
    parameter type req_t = ff_pkg::ff_ring_rd_req_t,
    parameter type beat_t = ff_pkg::ff_ring_rd_beat_t,
    localparam int unsigned Lanes = ff_pkg::WordSamples,
    localparam int unsigned ProbeW = 4,
    localparam int unsigned PassW = 5,
    localparam int unsigned WordW = 6,
    localparam int unsigned RelW = 12
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     clear_i,
    input  logic                                     flush_i,
    input  logic                                     active_i,
    input  ff_pkg::ff_slot_t                         slot_i,
    input  ff_pkg::ff_sidx_t                         window_base_i,
    input  logic             [      23:0]            first_block_i,
    input  logic             [ProbeW-1:0]            num_probes_i,
    input  ff_pkg::ff_sidx_t                         coarse_timing_i,
    input  ff_pkg::ff_sidx_t                         pass_start_i,
    input  logic             [ PassW-1:0]            num_passes_i,
    input  logic             [ PassW-1:0]            energy_pass_i,
    input  ff_pkg::ff_sidx_t                         peak_timing_i,
    input  logic                                     power_done_i,
    output logic                                     rd_req_valid_o,
    input  logic                                     rd_req_ready_i,
    output req_t                                     rd_req_o,
    input  logic                                     rd_valid_i,
    input  beat_t                                    rd_beat_i,
    output logic                                     valid_o,
    output ff_pkg::ff_sidx_t                         index_o,
    output logic                                     cp_o,
    output logic                                     energy_o,
    output logic                                     first_o,
    output logic                                     last_o,
    output logic             [ WordW-1:0]            word_o,
    output logic signed      [  RelW-1:0]            rel_o,
    output ff_pkg::ff_iq10_t [NumAnt-1:0][Lanes-1:0] sample_o
);

  import ff_pkg::*;

  localparam int unsigned PassWords = 34;
  localparam int unsigned CpLen = 18;
  localparam int unsigned SsbLen = 1096;

  typedef enum logic [2:0] {
    ReqIdle,
    ReqProbe,
    ReqPass,
    ReqWaitCp,
    ReqCp,
    ReqDone
  } req_state_e;

  typedef enum logic [1:0] {
    RxProbe,
    RxPass,
    RxCp,
    RxDone
  } rx_state_e;

  req_state_e req_state_q;
  rx_state_e rx_state_q;
  logic req_fire;
  logic beat_fire;

  // exponent probes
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
      .window_base_i(window_base_i),
      .first_block_i(first_block_i),
      .num_probes_i (num_probes_i),
      .req_fire_i   (probe_req_fire),
      .beat_fire_i  (probe_beat_fire),
      .beat_exp_i   (rd_beat_i.exp[0]),
      .req_start_o  (probe_start),
      .req_last_o   (probe_req_last),
      .beat_last_o  (probe_beat_last),
      .exp_max_o    (exp_max)
  );

  // CP read at the peak lag
  ff_sidx_t cp_origin;
  ff_sidx_t cp_start;
  logic [7:0] cp_words;

  assign cp_origin = peak_timing_i - ff_sidx_t'(CpLen);
  assign cp_start  = {cp_origin[SampleIndexW-1:3], 3'b000};
  assign cp_words  = 8'((11'(cp_origin[2:0]) + 11'(SsbLen) + 11'd7) >> 3);

  // read requests
  logic [PassW-1:0] pass_req_q;

  always_comb begin
    rd_req_o       = '0;
    rd_req_o.slot  = slot_i;
    rd_req_valid_o = 1'b0;
    case (req_state_q)
      ReqProbe: begin
        rd_req_valid_o = !flush_i;
        rd_req_o.words = 8'd1;
        rd_req_o.start = probe_start;
      end
      ReqPass: begin
        rd_req_valid_o = !flush_i;
        rd_req_o.words = 8'(PassWords);
        rd_req_o.start = pass_start_i + SampleIndexW'({pass_req_q, 3'b000});
      end
      ReqCp: begin
        rd_req_valid_o = !flush_i;
        rd_req_o.words = cp_words;
        rd_req_o.start = cp_start;
      end
      default: begin
      end
    endcase
  end

  assign req_fire = rd_req_valid_o && rd_req_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_state_q <= ReqIdle;
      pass_req_q  <= '0;
    end else if (flush_i) begin
      req_state_q <= ReqIdle;
    end else if (clear_i) begin
      req_state_q <= ReqProbe;
      pass_req_q  <= '0;
    end else begin
      case (req_state_q)
        ReqProbe: begin
          if (req_fire && probe_req_last) begin
            req_state_q <= ReqPass;
          end
        end
        ReqPass: begin
          if (req_fire) begin
            pass_req_q <= pass_req_q + PassW'(1);
            if (pass_req_q + PassW'(1) == num_passes_i) begin
              req_state_q <= ReqWaitCp;
            end
          end
        end
        ReqWaitCp: begin
          if (power_done_i) begin
            req_state_q <= ReqCp;
          end
        end
        ReqCp: begin
          if (req_fire) begin
            req_state_q <= ReqDone;
          end
        end
        default: begin
        end
      endcase
    end
  end

  // returned beats
  logic [PassW-1:0] pass_rx_q;
  logic [7:0] beat_rx_q;
  logic beat_last_of_pass;
  logic beat_last_of_cp;

  assign beat_fire = rd_valid_i && active_i && !flush_i && rd_beat_i.slot == slot_i;
  assign beat_last_of_pass = beat_rx_q == 8'(PassWords - 1);
  assign beat_last_of_cp = beat_rx_q + 8'd1 == cp_words;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_state_q <= RxProbe;
      pass_rx_q  <= '0;
      beat_rx_q  <= '0;
    end else if (clear_i) begin
      rx_state_q <= RxProbe;
      pass_rx_q  <= '0;
      beat_rx_q  <= '0;
    end else if (beat_fire) begin
      case (rx_state_q)
        RxProbe: begin
          if (probe_beat_last) begin
            rx_state_q <= RxPass;
          end
        end
        RxPass: begin
          beat_rx_q <= beat_last_of_pass ? '0 : beat_rx_q + 8'd1;
          if (beat_last_of_pass) begin
            pass_rx_q <= pass_rx_q + PassW'(1);
            if (pass_rx_q + PassW'(1) == num_passes_i) begin
              rx_state_q <= RxCp;
            end
          end
        end
        RxCp: begin
          beat_rx_q <= beat_rx_q + 8'd1;
          if (beat_last_of_cp) begin
            rx_state_q <= RxDone;
          end
        end
        default: begin
        end
      endcase
    end
  end

  // exponent alignment
  logic align_valid_q;
  ff_sidx_t align_index_q;
  logic align_cp_q;
  logic align_energy_q;
  logic align_first_q;
  logic align_last_q;
  logic [WordW-1:0] align_word_q;
  logic signed [RelW-1:0] align_rel_q;
  ff_iq10_t [NumAnt-1:0][Lanes-1:0] align_sample;
  ff_iq10_t [NumAnt-1:0][Lanes-1:0] beat_sample;
  logic beat_data;
  ff_sidx_t beat_index;
  logic beat_energy;
  logic beat_last;
  logic [WordW-1:0] beat_word;
  logic signed [RelW-1:0] beat_rel;

  always_comb begin
    beat_energy = 1'b0;
    beat_word   = '0;
    if (rx_state_q == RxCp) begin
      beat_index = cp_start + SampleIndexW'({beat_rx_q, 3'b000});
      beat_last  = beat_last_of_cp;
      beat_rel   = RelW'(beat_index - cp_origin);
    end else begin
      beat_index = pass_start_i + SampleIndexW'({pass_rx_q, 3'b000})
                 + SampleIndexW'({beat_rx_q, 3'b000});
      beat_energy = pass_rx_q == energy_pass_i;
      beat_last = beat_last_of_pass;
      beat_word = WordW'(beat_rx_q);
      beat_rel = RelW'(beat_index - coarse_timing_i);
    end
  end

  always_ff @(posedge clk_i) begin
    align_index_q  <= beat_index;
    align_cp_q     <= rx_state_q == RxCp;
    align_energy_q <= beat_energy;
    align_first_q  <= beat_rx_q == '0;
    align_last_q   <= beat_last;
    align_word_q   <= beat_word;
    align_rel_q    <= beat_rel;
  end

  // Icarus maps a slice of the beat type wrongly, so the antennas are taken one by one.
  for (genvar a = 0; a < NumAnt; a++) begin : g_beat_ant
    assign beat_sample[a] = rd_beat_i.sample[a];
  end

  assign beat_data = beat_fire && (rx_state_q == RxPass || rx_state_q == RxCp);

  ff_exponent_align #(
      .NumAnt(NumAnt)
  ) u_align (
      .clk_i    (clk_i),
      .exp_max_i(exp_max),
      .exp_i    (rd_beat_i.exp),
      .sample_i (beat_sample),
      .sample_o (align_sample)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      align_valid_q <= 1'b0;
    end else begin
      align_valid_q <= beat_data;
    end
  end

  assign valid_o  = align_valid_q;
  assign index_o  = align_index_q;
  assign cp_o     = align_cp_q;
  assign energy_o = align_energy_q;
  assign first_o  = align_first_q;
  assign last_o   = align_last_q;
  assign word_o   = align_word_q;
  assign rel_o    = align_rel_q;
  assign sample_o = align_sample;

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

  a_exponent_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_fire && rx_state_q != RxProbe
      |-> rd_beat_i.exp[0] <= exp_max && rd_beat_i.exp[Lanes-1] <= exp_max)
  else $error("ring beat exponent above the window maximum");

  a_beat_ends_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_fire && rx_state_q == RxPass |-> rd_beat_i.last == beat_last_of_pass)
  else $error("ring beat count disagrees with the last flag");
`endif

endmodule
