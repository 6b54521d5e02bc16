module ff_fft_commutator #(
    parameter int unsigned TimeBit = 0,
    parameter int unsigned LaneBit = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic valid_i,
    input ff_fft_pkg::ff_fft_lanes_t data_i,
    input ff_fft_pkg::ff_fft_ctrl_t ctrl_i,
    output ff_fft_pkg::ff_fft_lanes_t data_o,
    output ff_fft_pkg::ff_fft_ctrl_t ctrl_o
);

  import ff_fft_pkg::*;

  localparam int unsigned Delay = 1 << TimeBit;
  localparam int unsigned Pairs = ff_pkg::FftLanes / 2;
  localparam int unsigned LowMask = (1 << LaneBit) - 1;

  typedef ff_pkg::ff_iq16_t [Pairs-1:0] half_t;

  half_t early[Delay];
  half_t late[Delay];
  ff_fft_ctrl_t ctrl_line[Delay];
  half_t lower_in;
  half_t late_in;
  logic swap;

  // beats with the time bit set trade their upper half with the delayed lower half
  assign swap = valid_i && ctrl_i.beat[TimeBit];

  for (genvar pair = 0; pair < Pairs; pair++) begin : g_pair
    localparam int unsigned Upper = ((pair >> LaneBit) << (LaneBit + 1)) | (pair & LowMask);
    localparam int unsigned Lower = Upper | (1 << LaneBit);

    assign lower_in[pair] = data_i[Lower];
    assign late_in[pair]  = swap ? early[Delay-1][pair] : data_i[Upper];
    assign data_o[Lower]  = swap ? data_i[Upper] : early[Delay-1][pair];
    assign data_o[Upper]  = late[Delay-1][pair];
  end

  // delay lines
  always_ff @(posedge clk_i) begin
    early[0] <= lower_in;
    late[0] <= late_in;
    ctrl_line[0] <= ctrl_i;
    for (int unsigned stage = 1; stage < Delay; stage++) begin
      early[stage] <= early[stage-1];
      late[stage] <= late[stage-1];
      ctrl_line[stage] <= ctrl_line[stage-1];
    end
  end

  assign ctrl_o = ctrl_line[Delay-1];

  // assertions
  // the swap timing relies on the beats of a frame arriving on consecutive edges
`ifndef __ICARUS__
  // verilog_format: off
  a_frame_contiguous :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i && ctrl_i.beat != '0 |-> $past(valid_i) && $past(ctrl_i.beat) == ctrl_i.beat - 1'b1);
  // verilog_format: on
`endif

endmodule
