module ff_ingress_bfp #(
    parameter int unsigned NumAnt = 2
) (
    input  logic                                         clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertions sample the reset, no flop takes it as data
    input  logic                                         rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                            [       2:0] dec_stages_i,
    input  logic                            [       2:0] headroom_i,
    input  ff_pkg::ff_bexp_t                             exp_floor_i,
    input  logic                                         valid_i,
    input  ff_ingress_pkg::ff_iq18_t        [NumAnt-1:0] data_i,
    input  ff_ingress_pkg::ff_chain_idx_t                index_i,
    input  ff_ingress_pkg::ff_chain_flags_t              flags_i,
    output logic                                         valid_o,
    output ff_ingress_pkg::ff_iq18_t        [NumAnt-1:0] data_o,
    output ff_ingress_pkg::ff_bfp_meta_t                 meta_o,
    output logic                                         busy_o
);

  import ff_ingress_pkg::*;

  localparam int unsigned MagW = ChainW;
  localparam int unsigned LengthW = $clog2(MagW + 1);
  localparam int unsigned BlockW = ff_pkg::SampleIndexW - ff_pkg::BlockLenW;
  localparam int unsigned MantissaBits = ff_pkg::RingSampleW - 1;
  localparam int unsigned ExpMax = (1 << ff_pkg::BlockExpW) - 1;
  localparam int unsigned ComponentCount = 2 * NumAnt;

  typedef logic [MagW-1:0] mag_t;
  typedef logic [ff_pkg::SampleIndexW:0] ssb_index_t;
  typedef logic [BlockW-1:0] block_t;

  typedef enum logic [1:0] {
    ModeWarm    = 2'd0,
    ModeMeasure = 2'd1,
    ModeEmit    = 2'd2
  } mode_e;

  function automatic mag_t magnitude(ff_chain_word_t value);
    return value[ChainW-1] ? mag_t'(-value) : mag_t'(value);
  endfunction

  function automatic logic [LengthW-1:0] bit_length(mag_t value);
    logic [LengthW-1:0] length;
    length = '0;
    for (int i = 0; i < MagW; i++) begin
      if (value[i]) begin
        length = LengthW'(i + 1);
      end
    end
    return length;
  endfunction

  function automatic ff_pkg::ff_bexp_t choose_exp(mag_t peak, logic [2:0] headroom,
                                                  ff_pkg::ff_bexp_t floor_exp);
    logic [LengthW:0] wanted;
    ff_pkg::ff_bexp_t exp;
    wanted = (LengthW + 1)'(bit_length(peak)) + (LengthW + 1)'(headroom);
    if (wanted <= (LengthW + 1)'(MantissaBits)) begin
      exp = '0;
    end else if (wanted - (LengthW + 1)'(MantissaBits) >= (LengthW + 1)'(ExpMax)) begin
      exp = ff_pkg::ff_bexp_t'(ExpMax);
    end else begin
      exp = ff_pkg::ff_bexp_t'(wanted - (LengthW + 1)'(MantissaBits));
    end
    return (exp > floor_exp) ? exp : floor_exp;
  endfunction

  // stage 1: index and magnitudes
  logic                                  mag_valid_q;
  ff_iq18_t         [        NumAnt-1:0] mag_data_q;
  ssb_index_t                            mag_index_q;
  ff_chain_flags_t                       mag_flags_q;
  mag_t             [ComponentCount-1:0] mag_q;

  // stage 2: peak measure
  logic                                  peak_valid_q;
  ff_iq18_t         [        NumAnt-1:0] peak_data_q;
  ssb_index_t                            peak_index_q;
  ff_chain_flags_t                       peak_flags_q;
  mag_t                                  measure_q;

  // stage 3: decision
  mode_e                                 mode_q;
  mode_e                                 mode_next;
  mode_e                                 mode_in;
  block_t                                block_q;
  block_t                                block_next;
  block_t                                sample_block;
  mag_t                                  peak_q;
  mag_t                                  peak_next;
  mag_t                                  peak_raised;
  ff_pkg::ff_bexp_t                      exp_q;
  ff_pkg::ff_bexp_t                      exp_next;
  ff_pkg::ff_bexp_t                      next_exp_q;
  logic                                  emit;
  logic                                  clean_start;
  logic                                  out_valid_q;
  ff_iq18_t         [        NumAnt-1:0] out_data_q;
  ff_bfp_meta_t                          out_meta_q;
  logic             [               1:0] since_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mag_valid_q  <= 1'b0;
      peak_valid_q <= 1'b0;
      out_valid_q  <= 1'b0;
    end else begin
      mag_valid_q  <= valid_i;
      peak_valid_q <= mag_valid_q;
      out_valid_q  <= peak_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      mag_data_q  <= data_i;
      mag_index_q <= ssb_index_t'(index_i >> dec_stages_i);
      mag_flags_q <= flags_i;
    end
  end

  for (genvar a = 0; a < NumAnt; a++) begin : g_magnitude
    ff_iq18_t x;

    assign x = data_i[a];

    always_ff @(posedge clk_i) begin
      if (valid_i) begin
        mag_q[2*a]   <= magnitude(x.re);
        mag_q[2*a+1] <= magnitude(x.im);
      end
    end
  end

  mag_t largest;

  always_comb begin
    largest = '0;
    for (int c = 0; c < ComponentCount; c++) begin
      if (mag_q[c] > largest) begin
        largest = mag_q[c];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (mag_valid_q) begin
      measure_q    <= largest;
      peak_data_q  <= mag_data_q;
      peak_index_q <= mag_index_q;
      peak_flags_q <= mag_flags_q;
    end
  end

  // block exponent decision
  assign sample_block = peak_index_q[ff_pkg::BlockLenW+:BlockW];
  assign mode_in      = mode_e'(peak_flags_q.start ? ModeWarm : mode_q);
  assign peak_raised  = (measure_q > peak_q) ? measure_q : peak_q;
  assign clean_start  = !peak_flags_q.dirty && peak_index_q[ff_pkg::BlockLenW-1:0] == '0;

  always_comb begin
    mode_next  = mode_in;
    block_next = block_q;
    peak_next  = peak_q;
    exp_next   = exp_q;
    emit       = 1'b0;
    if (mode_in == ModeEmit) begin
      emit = 1'b1;
      if (sample_block != block_q) begin
        exp_next   = next_exp_q;
        block_next = sample_block;
        peak_next  = measure_q;
      end else begin
        peak_next = peak_raised;
      end
    end else if (mode_in == ModeMeasure && !peak_flags_q.dirty && !peak_flags_q.fresh) begin
      if (sample_block == block_q) begin
        peak_next = peak_raised;
      end else begin
        mode_next  = ModeEmit;
        exp_next   = next_exp_q;
        block_next = sample_block;
        peak_next  = measure_q;
        emit       = 1'b1;
      end
    end else if (clean_start) begin
      mode_next  = ModeMeasure;
      block_next = sample_block;
      peak_next  = measure_q;
    end else begin
      mode_next = ModeWarm;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q     <= ModeWarm;
      block_q    <= '0;
      peak_q     <= '0;
      exp_q      <= '0;
      next_exp_q <= '0;
      since_q    <= '0;
    end else begin
      if (peak_valid_q) begin
        mode_q  <= mode_next;
        block_q <= block_next;
        peak_q  <= peak_next;
        exp_q   <= exp_next;
      end
      next_exp_q <= choose_exp(peak_q, headroom_i, exp_floor_i);
      since_q    <= peak_valid_q ? 2'd0 : ((since_q == 2'd3) ? since_q : since_q + 1'b1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (peak_valid_q) begin
      out_data_q           <= peak_data_q;
      out_meta_q.ssb_index <= peak_index_q;
      out_meta_q.emit      <= emit;
      out_meta_q.bad       <= peak_flags_q.dirty || peak_flags_q.fresh;
      out_meta_q.exp       <= exp_next;
    end
  end

  assign valid_o = out_valid_q;
  assign data_o  = out_data_q;
  assign meta_o  = out_meta_q;
  assign busy_o  = mag_valid_q || peak_valid_q || out_valid_q;

  // assertions
  a_mode_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mode_q != 2'd3)
  else $error("illegal block floating point mode");

  // Icarus 13 cannot parse an implication and checks no concurrent assertion
`ifndef __ICARUS__
  a_exp_settled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      peak_valid_q && sample_block != block_q |-> since_q >= 2'd1)
  else $error("new block before the exponent of the last one settled");

  a_emit_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> !$isunknown(meta_o.emit))
  else $error("emit flag unknown");
`endif

endmodule
