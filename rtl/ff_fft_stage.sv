module ff_fft_stage #(
    parameter int unsigned Stage = 0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic test_mode_i,
    input logic move_i,
    input logic valid_i,
    input ff_fft_pkg::ff_fft_lanes_t data_i,
    input ff_fft_pkg::ff_fft_ctrl_t ctrl_i,
    output logic valid_o,
    output ff_fft_pkg::ff_fft_lanes_t data_o,
    output ff_fft_pkg::ff_fft_ctrl_t ctrl_o,
    output logic busy_o,
    output logic active_o
);

  import ff_fft_pkg::*;

  // where each stage finds its index bits in lanes and beats
  localparam bit HasPre = Stage >= 2;
  localparam bit HasMid = Stage >= 1;
  localparam bit HasTwiddle = Stage <= 2;
  localparam int unsigned PreTimeBit = (Stage == 3) ? 3 : 1;
  localparam int unsigned PreLaneBit = (Stage == 3) ? 2 : 1;
  localparam int unsigned MidTimeBit = (Stage == 1) ? 0 : (Stage == 2) ? 2 : 4;
  localparam int unsigned MidLaneBit = (Stage == 1) ? 2 : (Stage == 2) ? 0 : 1;
  localparam int unsigned FirstLaneBit = (Stage == 1) ? 0 : (Stage == 2) ? 1 : 2;
  localparam int unsigned SecondLaneBit = (Stage == 1) ? 2 : (Stage == 2) ? 0 : 1;

  logic first_valid;
  ff_fft_lanes_t first_data;
  ff_fft_ctrl_t first_ctrl;
  logic first_valid_q;
  ff_fft_lanes_t first_out;
  ff_fft_ctrl_t first_out_ctrl;
  logic second_valid;
  ff_fft_lanes_t second_data;
  ff_fft_ctrl_t second_ctrl;
  logic second_valid_q;
  ff_fft_lanes_t second_out;
  ff_fft_ctrl_t second_out_ctrl;
  logic [FftTwiddleDelay-1:0] twiddle_valid;
  logic core_en;
  logic core_clk;
  logic pre_en;
  logic mid_en;
  logic pre_busy;
  logic mid_busy;
  logic tail_busy;

  // commutator ahead of the first rank
  ff_fft_reorder #(
      .Bypass (!HasPre),
      .TimeBit(PreTimeBit),
      .LaneBit(PreLaneBit)
  ) u_pre (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .test_mode_i(test_mode_i),
      .move_i     (move_i),
      .valid_i    (valid_i),
      .data_i     (data_i),
      .ctrl_i     (ctrl_i),
      .valid_o    (first_valid),
      .data_o     (first_data),
      .ctrl_o     (first_ctrl),
      .busy_o     (pre_busy),
      .en_o       (pre_en)
  );

  // first rank, bf2i
  ff_fft_butterfly #(
      .Rank(2 * Stage + 1),
      .LaneBit(FirstLaneBit),
      .Rotate(1'b0),
      .RotateBit(0)
  ) u_first (
      .clk_i  (core_clk),
      .rst_ni (rst_ni),
      .valid_i(first_valid),
      .data_i (first_data),
      .ctrl_i (first_ctrl),
      .data_o (first_out),
      .ctrl_o (first_out_ctrl)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_valid_q <= 1'b0;
    end else if (move_i) begin
      first_valid_q <= first_valid;
    end
  end

  // commutator between the ranks
  ff_fft_reorder #(
      .Bypass (!HasMid),
      .TimeBit(MidTimeBit),
      .LaneBit(MidLaneBit)
  ) u_mid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .test_mode_i(test_mode_i),
      .move_i     (move_i),
      .valid_i    (first_valid_q),
      .data_i     (first_out),
      .ctrl_i     (first_out_ctrl),
      .valid_o    (second_valid),
      .data_o     (second_data),
      .ctrl_o     (second_ctrl),
      .busy_o     (mid_busy),
      .en_o       (mid_en)
  );

  // second rank, bf2ii with the -j rotation
  ff_fft_butterfly #(
      .Rank(2 * Stage + 2),
      .LaneBit(SecondLaneBit),
      .Rotate(1'b1),
      .RotateBit(FirstLaneBit)
  ) u_second (
      .clk_i  (core_clk),
      .rst_ni (rst_ni),
      .valid_i(second_valid),
      .data_i (second_data),
      .ctrl_i (second_ctrl),
      .data_o (second_out),
      .ctrl_o (second_out_ctrl)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      second_valid_q <= 1'b0;
    end else if (move_i) begin
      second_valid_q <= second_valid;
    end
  end

  // twiddle multiply
  if (HasTwiddle) begin : g_twiddle
    logic [FftTwiddleDelay-1:0] valid_line;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_line <= '0;
      end else if (move_i) begin
        valid_line <= FftTwiddleDelay'({valid_line, second_valid_q});
      end
    end

    assign twiddle_valid = {valid_line[FftTwiddleDelay-2:0], second_valid_q};
    assign tail_busy = |valid_line;
    assign valid_o = valid_line[FftTwiddleDelay-1];

    ff_fft_twiddle #(
        .Stage(Stage)
    ) u_twiddle (
        .clk_i  (core_clk),
        .rst_ni (rst_ni),
        .valid_i(valid_line[FftTwiddleDelay-2]),
        .data_i (second_out),
        .ctrl_i (second_out_ctrl),
        .data_o (data_o),
        .ctrl_o (ctrl_o)
    );
  end else begin : g_no_twiddle
    assign twiddle_valid = '0;
    assign tail_busy = 1'b0;
    assign valid_o = second_valid_q;
    assign data_o = second_out;
    assign ctrl_o = second_out_ctrl;
  end

  // gate for the butterfly and multiplier registers
  assign core_en = move_i && (first_valid || second_valid || (|twiddle_valid));

  ff_clock_gate u_core_gate (
      .clk_i(clk_i),
      .en_i(core_en),
      .test_mode_i(test_mode_i),
      .clk_o(core_clk)
  );

  assign busy_o   = pre_busy || first_valid_q || mid_busy || second_valid_q || tail_busy;
  assign active_o = pre_en || mid_en || core_en;

  // assertions
  // beats leave in frame order without gaps, whatever the stage latency
`ifndef __ICARUS__
  // verilog_format: off
  a_output_contiguous :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      move_i && valid_o && ctrl_o.beat != '1 |=> valid_o && ctrl_o.beat == $past(ctrl_o.beat) + 1'b1);
  // verilog_format: on

  a_output_frame_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      move_i && !valid_o ##1 valid_o |-> ctrl_o.beat == '0);
`endif

endmodule
