module ff_exponent_probe #(
    parameter  int unsigned ProbeW = 4,
    localparam int unsigned BlockW = ff_pkg::SampleIndexW - ff_pkg::BlockLenW
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          clear_i,
    input  logic                          flush_i,
    input  ff_pkg::ff_sidx_t              window_base_i,
    input  logic             [BlockW-1:0] first_block_i,
    input  logic             [ProbeW-1:0] num_probes_i,
    input  logic                          req_fire_i,
    input  logic                          beat_fire_i,
    input  ff_pkg::ff_bexp_t              beat_exp_i,
    output ff_pkg::ff_sidx_t              req_start_o,
    output logic                          req_last_o,
    output logic                          beat_last_o,
    output ff_pkg::ff_bexp_t              exp_max_o
);

  import ff_pkg::*;

  // requests, the window start and then one word per following block
  logic [ProbeW-1:0] req_count_q;

  assign req_start_o = (req_count_q == '0) ? window_base_i
                                           : {first_block_i + BlockW'(req_count_q), {BlockLenW{1'b0}}};
  assign req_last_o = req_count_q + ProbeW'(1) == num_probes_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_count_q <= '0;
    end else if (clear_i && !flush_i) begin
      req_count_q <= '0;
    end else if (req_fire_i) begin
      req_count_q <= req_count_q + ProbeW'(1);
    end
  end

  // returned beats and the largest exponent
  logic [ProbeW-1:0] beat_count_q;
  ff_bexp_t exp_max_q;

  assign beat_last_o = beat_count_q + ProbeW'(1) == num_probes_i;
  assign exp_max_o   = exp_max_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_count_q <= '0;
      exp_max_q    <= '0;
    end else if (clear_i) begin
      beat_count_q <= '0;
      exp_max_q    <= '0;
    end else if (beat_fire_i) begin
      beat_count_q <= beat_count_q + ProbeW'(1);
      if (beat_exp_i > exp_max_q) begin
        exp_max_q <= beat_exp_i;
      end
    end
  end

  // assertions
`ifndef __ICARUS__
  a_quiet_in_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i |-> !req_fire_i && !beat_fire_i)
  else $error("probe request or beat taken during a flush");
`endif

endmodule
