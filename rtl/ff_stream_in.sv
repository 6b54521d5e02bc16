module ff_stream_in #(
    parameter ff_pkg::ff_cfg_t Cfg = ff_pkg::FfCfgBuild,
    parameter type axis_req_t = ff_pkg::ff_axis_req_t,
    parameter type axis_rsp_t = ff_pkg::ff_axis_rsp_t,
    localparam int unsigned TdataW = ff_pkg::cfg_tdata_width(Cfg)
) (
    input  logic                          clk_i,
    // verilator lint_off SYNCASYNCNET
    // tready is the internal reset itself, so it rises on the same edge as the logic behind it
    input  logic                          rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  axis_req_t                     s_axis_req_i,
    output axis_rsp_t                     s_axis_rsp_o,
    output logic                          beat_valid_o,
    output logic             [TdataW-1:0] beat_data_o,
    output ff_pkg::ff_time_t              beat_index_o,
    output ff_pkg::ff_time_t              timebase_o
);

  localparam ff_pkg::ff_time_t SamplesPerBeat = ff_pkg::ff_time_t'(2);

  logic                          accept;
  logic                          beat_valid_q;
  logic             [TdataW-1:0] beat_data_q;
  ff_pkg::ff_time_t              beat_index_q;
  ff_pkg::ff_time_t              timebase_q;

  assign accept = s_axis_req_i.tvalid && rst_ni;

  always_comb begin
    s_axis_rsp_o = '0;
    s_axis_rsp_o.tready = rst_ni;
  end

  // beat register and timebase
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
      beat_index_q <= '0;
      timebase_q   <= '0;
    end else begin
      beat_valid_q <= accept;
      if (accept) begin
        beat_index_q <= timebase_q;
        timebase_q   <= timebase_q + SamplesPerBeat;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      beat_data_q <= s_axis_req_i.tdata;
    end
  end

  assign beat_valid_o = beat_valid_q;
  assign beat_data_o  = beat_data_q;
  assign beat_index_o = beat_index_q;
  assign timebase_o   = timebase_q;

  // assertions
  a_tdata_width :
  assert property (@(posedge clk_i) $bits(s_axis_req_i.tdata) == TdataW)
  else $error("tdata width does not match the build");

  a_timebase_even :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !timebase_q[0])
  else $error("timebase must count whole beats");

  // Icarus 13 cannot parse an implication and checks no concurrent assertion
`ifndef __ICARUS__
  a_index_follows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_valid_q |-> timebase_q == beat_index_q + SamplesPerBeat)
  else $error("beat index and timebase disagree");
`endif

endmodule
