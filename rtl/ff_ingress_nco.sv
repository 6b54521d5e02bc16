module ff_ingress_nco #(
    parameter int unsigned NumAnt = 2
) (
    input  logic                                         clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertions sample the reset, no flop takes it as data
    input  logic                                         rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                            [      31:0] nco_step_i,
    input  logic                                         valid_i,
    input  ff_pkg::ff_iq16_t                [NumAnt-1:0] data_i,
    input  ff_ingress_pkg::ff_chain_idx_t                index_i,
    input  ff_ingress_pkg::ff_chain_flags_t              flags_i,
    output logic                                         valid_o,
    output ff_ingress_pkg::ff_iq18_t        [NumAnt-1:0] data_o,
    output ff_ingress_pkg::ff_chain_idx_t                index_o,
    output ff_ingress_pkg::ff_chain_flags_t              flags_o,
    output logic                                         busy_o
);

  import ff_ingress_pkg::*;

  localparam int unsigned Stages = 7;
  localparam int unsigned TableIndexW = ff_ingress_nco_pkg::NcoPhaseBits;
  localparam int unsigned QuarterW = TableIndexW - 2;
  localparam int unsigned TrigW = 16;
  localparam int unsigned ProductW = 2 * TrigW;
  localparam int unsigned SumW = ProductW + 1;
  localparam int unsigned RoundShift = 15;
  localparam logic signed [SumW-1:0] RoundHalf = SumW'(1) <<< (RoundShift - 1);
  localparam logic signed [SumW-1:0] MaxMagnitude = SumW'(1) <<< 16;

  typedef logic signed [TrigW-1:0] trig_t;
  typedef logic signed [ProductW-1:0] product_t;
  typedef logic signed [SumW-1:0] sum_t;

  logic [Stages-1:0] valid_q;

  // phase products
  logic [15:0] phase_low_q;
  logic [15:0] phase_cross_a_q;
  logic [15:0] phase_cross_b_q;
  logic [TableIndexW-1:0] table_index_q;

  // quarter table reads
  logic [1:0] quadrant_q;
  logic [ff_ingress_nco_pkg::NcoAmpW-1:0] quarter_a_q;
  logic [ff_ingress_nco_pkg::NcoAmpW-1:0] quarter_b_q;
  trig_t cos_q;
  trig_t sin_q;

  // samples waiting for their phase
  // the antenna dimension stays the only packed one, because Icarus mishandles a packed
  // dimension of one under another
  localparam int unsigned SampleDelay = 4;
  ff_pkg::ff_iq16_t [NumAnt-1:0] sample_q[SampleDelay];
  ff_chain_idx_t [Stages-1:0] index_q;
  ff_chain_flags_t [Stages-1:0] flags_q;

  // products and sums
  product_t [NumAnt-1:0] re_cos_q;
  product_t [NumAnt-1:0] im_sin_q;
  product_t [NumAnt-1:0] re_sin_q;
  product_t [NumAnt-1:0] im_cos_q;
  sum_t [NumAnt-1:0] re_sum_q;
  sum_t [NumAnt-1:0] im_sum_q;
  ff_iq18_t [NumAnt-1:0] out_q;

  logic [QuarterW-1:0] table_offset;
  logic [QuarterW:0] index_a;
  logic [QuarterW:0] index_b;
  // verilator lint_off UNUSEDSIGNAL
  // the low phase bits only carry into the table index
  logic [15:0] phase_high;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], valid_i};
    end
  end

  // phase of the absolute index, bits 31:22 only
  always_ff @(posedge clk_i) begin
    phase_low_q     <= 16'((32'(nco_step_i[15:0]) * 32'(index_i[15:0])) >> 16);
    phase_cross_a_q <= 16'(nco_step_i[31:16] * index_i[15:0]);
    phase_cross_b_q <= 16'(nco_step_i[15:0] * index_i[31:16]);
  end

  assign phase_high = phase_low_q + phase_cross_a_q + phase_cross_b_q;

  always_ff @(posedge clk_i) begin
    table_index_q <= phase_high[15-:TableIndexW];
  end

  // quarter-wave lookup
  assign table_offset = table_index_q[QuarterW-1:0];
  assign index_a = {1'b0, table_offset};
  assign index_b = (QuarterW + 1)'(1 << QuarterW) - index_a;

  always_ff @(posedge clk_i) begin
    quadrant_q  <= table_index_q[TableIndexW-1-:2];
    quarter_a_q <= ff_ingress_nco_pkg::nco_quarter_cos(index_a);
    quarter_b_q <= ff_ingress_nco_pkg::nco_quarter_cos(index_b);
  end

  always_ff @(posedge clk_i) begin
    case (quadrant_q)
      2'd0: begin
        cos_q <= trig_t'(quarter_a_q);
        sin_q <= trig_t'(quarter_b_q);
      end
      2'd1: begin
        cos_q <= -trig_t'(quarter_b_q);
        sin_q <= trig_t'(quarter_a_q);
      end
      2'd2: begin
        cos_q <= -trig_t'(quarter_a_q);
        sin_q <= -trig_t'(quarter_b_q);
      end
      default: begin
        cos_q <= trig_t'(quarter_b_q);
        sin_q <= -trig_t'(quarter_a_q);
      end
    endcase
  end

  // sideband
  always_ff @(posedge clk_i) begin
    sample_q[0] <= data_i;
    for (int i = 1; i < SampleDelay; i++) begin
      sample_q[i] <= sample_q[i-1];
    end
    index_q <= {index_q[Stages-2:0], index_i};
    flags_q <= {flags_q[Stages-2:0], flags_i};
  end

  // complex multiply, rounded half up to the input scale
  for (genvar a = 0; a < NumAnt; a++) begin : g_ant
    ff_pkg::ff_iq16_t x;

    assign x = sample_q[SampleDelay-1][a];

    always_ff @(posedge clk_i) begin
      re_cos_q[a] <= x.re * cos_q;
      im_sin_q[a] <= x.im * sin_q;
      re_sin_q[a] <= x.re * sin_q;
      im_cos_q[a] <= x.im * cos_q;
    end

    always_ff @(posedge clk_i) begin
      re_sum_q[a] <= sum_t'(re_cos_q[a]) - sum_t'(im_sin_q[a]) + RoundHalf;
      im_sum_q[a] <= sum_t'(re_sin_q[a]) + sum_t'(im_cos_q[a]) + RoundHalf;
    end

    always_ff @(posedge clk_i) begin
      out_q[a].re <= ChainW'(re_sum_q[a] >>> RoundShift);
      out_q[a].im <= ChainW'(im_sum_q[a] >>> RoundShift);
    end
  end

  assign valid_o = valid_q[Stages-1];
  assign data_o  = out_q;
  assign index_o = index_q[Stages-1];
  assign flags_o = flags_q[Stages-1];
  assign busy_o  = |valid_q;

  // assertions
  // Icarus 13 cannot parse an implication and checks no concurrent assertion
`ifndef __ICARUS__
  a_flags_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> !$isunknown(flags_o))
  else $error("nco output flags unknown");

  for (genvar a = 0; a < NumAnt; a++) begin : g_range_check
    sum_t re_rounded;
    sum_t im_rounded;

    assign re_rounded = re_sum_q[a] >>> RoundShift;
    assign im_rounded = im_sum_q[a] >>> RoundShift;

    a_sum_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        valid_q[Stages-2] |-> re_rounded <= MaxMagnitude && re_rounded >= -MaxMagnitude &&
        im_rounded <= MaxMagnitude && im_rounded >= -MaxMagnitude)
    else $error("nco output beyond 2^16");
  end
`endif

endmodule
