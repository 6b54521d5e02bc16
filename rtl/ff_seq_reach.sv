module ff_seq_reach #(
    parameter int unsigned Margin = 0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             sample_i,
    input  ff_pkg::ff_time_t timebase_i,
    input  ff_pkg::ff_time_t time_i,
    output logic             reached_o,
    output logic             late_o
);

  import ff_pkg::*;

  localparam int unsigned LowW = 32;
  localparam int unsigned HighW = TimebaseW - LowW;

  logic sampled_q;
  logic [HighW-1:0] now_high_q;
  logic [LowW:0] low_q;
  logic [HighW-1:0] high;
  logic reached_q;
  logic late_q;

  // low word and its borrow
  always_ff @(posedge clk_i) begin
    if (sample_i) begin
      now_high_q <= timebase_i[TimebaseW-1:LowW];
      low_q      <= {1'b0, timebase_i[LowW-1:0]} - {1'b0, time_i[LowW-1:0]};
    end
  end

  // high word, whose sign tells whether the time has been reached
  assign high = now_high_q - time_i[TimebaseW-1:LowW] - HighW'(low_q[LowW]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sampled_q <= 1'b0;
      reached_q <= 1'b0;
      late_q    <= 1'b0;
    end else begin
      sampled_q <= sample_i;
      reached_q <= sampled_q && sample_i && !high[HighW-1];
      late_q    <= (high != '0) || (low_q[LowW-1:0] > LowW'(Margin));
    end
  end

  assign reached_o = reached_q;
  assign late_o    = late_q;

endmodule
