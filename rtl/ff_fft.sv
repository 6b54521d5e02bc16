module ff_fft #(
    parameter int unsigned NumClients = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic test_mode_i,
    input logic [NumClients-1:0] in_valid_i,
    output logic [NumClients-1:0] in_ready_o,
    input ff_pkg::ff_fft_beat_t [NumClients-1:0] in_beat_i,
    output logic [NumClients-1:0] out_valid_o,
    input logic [NumClients-1:0] out_ready_i,
    output ff_pkg::ff_fft_beat_t out_beat_o,
    output logic idle_o,
    output logic active_o
);

  import ff_fft_pkg::*;

  localparam int unsigned Stages = 4;

  logic move;
  logic launch;
  ff_fft_info_t launch_info;
  logic [Stages:0] stage_valid;
  ff_fft_lanes_t [Stages:0] stage_data;
  ff_fft_ctrl_t [Stages:0] stage_ctrl;
  logic [Stages-1:0] stage_busy;
  logic [Stages-1:0] stage_active;
  logic in_busy;
  logic in_active;
  logic out_busy;
  logic out_active;
  logic idle_q;

  ff_fft_in #(
      .NumClients(NumClients)
  ) u_in (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .test_mode_i(test_mode_i),
      .in_valid_i(in_valid_i),
      .in_ready_o(in_ready_o),
      .in_beat_i(in_beat_i),
      .move_i(move),
      .valid_o(stage_valid[0]),
      .data_o(stage_data[0]),
      .ctrl_o(stage_ctrl[0]),
      .launch_o(launch),
      .info_o(launch_info),
      .busy_o(in_busy),
      .active_o(in_active)
  );

  for (genvar stage = 0; stage < Stages; stage++) begin : g_stage
    ff_fft_stage #(
        .Stage(stage)
    ) u_stage (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .test_mode_i(test_mode_i),
        .move_i(move),
        .valid_i(stage_valid[stage]),
        .data_i(stage_data[stage]),
        .ctrl_i(stage_ctrl[stage]),
        .valid_o(stage_valid[stage+1]),
        .data_o(stage_data[stage+1]),
        .ctrl_o(stage_ctrl[stage+1]),
        .busy_o(stage_busy[stage]),
        .active_o(stage_active[stage])
    );
  end

  ff_fft_out #(
      .NumClients(NumClients)
  ) u_out (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .test_mode_i(test_mode_i),
      .valid_i(stage_valid[Stages]),
      .data_i(stage_data[Stages]),
      .ctrl_i(stage_ctrl[Stages]),
      .launch_i(launch),
      .info_i(launch_info),
      .move_o(move),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_beat_o(out_beat_o),
      .busy_o(out_busy),
      .active_o(out_active)
  );

  // idle is reported one cycle late, never early
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q <= 1'b1;
    end else begin
      idle_q <= !(in_busy || (|stage_busy) || out_busy || (|(in_valid_i & in_ready_o)));
    end
  end

  assign idle_o   = idle_q;
  assign active_o = in_active || (|stage_active) || out_active;

  // assertions
`ifndef __ICARUS__
  a_idle_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) idle_o |-> out_valid_o == '0);

  a_active_while_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (|stage_valid) && move |-> active_o);
`endif

endmodule
