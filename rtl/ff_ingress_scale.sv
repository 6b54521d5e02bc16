module ff_ingress_scale #(
    parameter int unsigned NumAnt = 2,
    parameter type meta_t = logic [7:0]
) (
    input  logic                                  clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertions sample the reset, no flop takes it as data
    input  logic                                  rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                                  valid_i,
    input  ff_ingress_pkg::ff_iq18_t [NumAnt-1:0] data_i,
    input  ff_pkg::ff_bexp_t                      exp_i,
    input  meta_t                                 meta_i,
    output logic                                  valid_o,
    output ff_pkg::ff_iq10_t         [NumAnt-1:0] mantissa_o,
    output meta_t                                 meta_o,
    output logic                     [       1:0] saturated_o,
    output ff_pkg::ff_clip_t                      clip_o,
    output logic                                  busy_o
);

  import ff_ingress_pkg::*;

  localparam int unsigned ShiftW = ChainW + 1;
  localparam int unsigned MantissaW = ff_pkg::RingSampleW;
  localparam logic signed [ShiftW-1:0] MantissaMax = ShiftW'((1 << (MantissaW - 1)) - 1);
  localparam logic signed [ShiftW-1:0] MantissaMin = -ShiftW'(1 << (MantissaW - 1));
  localparam int unsigned ExcessW = ShiftW - (MantissaW - 1);
  localparam ff_pkg::ff_clip_t ClipMax = '1;

  typedef logic signed [ShiftW-1:0] shift_t;
  typedef logic [ExcessW-1:0] excess_t;

  typedef struct packed {
    shift_t im;
    shift_t re;
  } shift_iq_t;

  function automatic logic signed [MantissaW-1:0] clamp(shift_t value);
    if (value > MantissaMax) begin
      return MantissaMax[MantissaW-1:0];
    end else if (value < MantissaMin) begin
      return MantissaMin[MantissaW-1:0];
    end
    return value[MantissaW-1:0];
  endfunction

  function automatic logic out_of_range(shift_t value);
    return value > MantissaMax || value < MantissaMin;
  endfunction

  // twice the value shifted by the exponent keeps the rounding bit
  function automatic shift_iq_t shift(ff_iq18_t value, ff_pkg::ff_bexp_t exp);
    shift_iq_t result;
    result.re = (shift_t'(value.re) <<< 1) >>> exp;
    result.im = (shift_t'(value.im) <<< 1) >>> exp;
    return result;
  endfunction

  function automatic shift_iq_t round_half(shift_iq_t value);
    shift_iq_t result;
    result.re = (value.re + shift_t'(1)) >>> 1;
    result.im = (value.im + shift_t'(1)) >>> 1;
    return result;
  endfunction

  function automatic ff_pkg::ff_iq10_t clamp_iq(shift_iq_t value);
    ff_pkg::ff_iq10_t result;
    result.re = clamp(value.re);
    result.im = clamp(value.im);
    return result;
  endfunction

  function automatic logic clamped(shift_iq_t value);
    return out_of_range(value.re) || out_of_range(value.im);
  endfunction

  // Magnitude bits above the mantissa. A negative value is inverted rather than negated, which
  // gives -m - 1 and needs no adder.
  function automatic excess_t excess(shift_t value);
    return value[ShiftW-1:MantissaW-1] ^ {ExcessW{value[ShiftW-1]}};
  endfunction

  function automatic excess_t excess_iq(shift_iq_t value);
    return excess(value.re) | excess(value.im);
  endfunction

  // bit length, saturating at the widest depth
  function automatic ff_pkg::ff_clip_t depth(excess_t value);
    ff_pkg::ff_clip_t result;
    result = '0;
    for (int unsigned b = 0; b < ExcessW; b++) begin
      if (value[b]) begin
        result = (b + 1 < ClipMax) ? ff_pkg::ff_clip_t'(b + 1) : ClipMax;
      end
    end
    return result;
  endfunction

  // per-antenna registers are unpacked, Icarus mishandles a packed dimension of one
  logic shift_valid_q;
  logic out_valid_q;
  shift_iq_t shift_q[NumAnt];
  meta_t shift_meta_q;
  meta_t out_meta_q;
  ff_pkg::ff_iq10_t out_q[NumAnt];
  logic [1:0] saturated_q;
  ff_pkg::ff_clip_t clip_q;
  logic [NumAnt-1:0] clamp_flag;
  logic [1:0] clamp_count;
  excess_t ant_excess[NumAnt];
  excess_t all_excess;

  always_comb begin
    clamp_count = '0;
    for (int a = 0; a < NumAnt; a++) begin
      clamp_count = clamp_count + 2'(clamp_flag[a]);
    end
  end

  // the bit length of the OR is the largest bit length of the components
  always_comb begin
    all_excess = '0;
    for (int a = 0; a < NumAnt; a++) begin
      all_excess = all_excess | ant_excess[a];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shift_valid_q <= 1'b0;
      out_valid_q   <= 1'b0;
      saturated_q   <= '0;
      clip_q        <= '0;
    end else begin
      shift_valid_q <= valid_i;
      out_valid_q   <= shift_valid_q;
      if (shift_valid_q) begin
        saturated_q <= clamp_count;
        clip_q      <= depth(all_excess);
      end else begin
        saturated_q <= '0;
        clip_q      <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      shift_meta_q <= meta_i;
    end
    if (shift_valid_q) begin
      out_meta_q <= shift_meta_q;
    end
  end

  for (genvar a = 0; a < NumAnt; a++) begin : g_ant
    shift_iq_t rounded;

    always_ff @(posedge clk_i) begin
      if (valid_i) begin
        shift_q[a] <= shift(data_i[a], exp_i);
      end
    end

    assign rounded       = round_half(shift_q[a]);
    assign clamp_flag[a] = clamped(rounded);
    assign ant_excess[a] = excess_iq(rounded);

    always_ff @(posedge clk_i) begin
      if (shift_valid_q) begin
        out_q[a] <= clamp_iq(rounded);
      end
    end

    assign mantissa_o[a] = out_q[a];
  end

  assign valid_o     = out_valid_q;
  assign meta_o      = out_meta_q;
  assign saturated_o = saturated_q;
  assign clip_o      = clip_q;
  assign busy_o      = shift_valid_q || out_valid_q;

  // assertions
  a_saturated_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) saturated_o <= 2'(NumAnt))
  else $error("more saturated samples than antennas");

  a_clip_saturated :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (clip_o != '0) == (saturated_o != '0))
  else $error("clip depth and saturation disagree");

  // Icarus 13 cannot parse an implication and checks no concurrent assertion
`ifndef __ICARUS__
  a_saturated_with_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) saturated_o != '0 |-> valid_o)
  else $error("saturation counted without an output");
`endif

endmodule
