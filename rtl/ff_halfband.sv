module ff_halfband #(
    parameter int unsigned NumAnt = 2,
    parameter int unsigned Taps = 2,
    parameter int unsigned Lanes = 1,
    parameter int unsigned CoefSet = 0,
    parameter type meta_t = logic [7:0]
) (
    input  logic                                         clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertions sample the reset, no flop takes it as data
    input  logic                                         rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                                         valid_i,
    input  logic                                         keep_i,
    input  ff_ingress_pkg::ff_iq18_t        [NumAnt-1:0] data_i,
    input  meta_t                                        meta_i,
    input  ff_ingress_pkg::ff_chain_flags_t              flags_i,
    output logic                                         valid_o,
    output ff_ingress_pkg::ff_iq18_t        [NumAnt-1:0] data_o,
    output meta_t                                        meta_o,
    output ff_ingress_pkg::ff_chain_flags_t              flags_o,
    output logic                                         busy_o
);

  import ff_ingress_pkg::*;

  localparam int unsigned Cycles = (Taps + Lanes - 1) / Lanes;
  localparam int unsigned CycleW = (Cycles > 1) ? $clog2(Cycles) : 1;
  localparam int unsigned Span = 4 * Taps - 1;
  localparam int unsigned CountW = $clog2(Span + 1);
  localparam int unsigned CoefW = ff_ingress_hb_pkg::HbCoefW;
  localparam int unsigned PairW = ChainW + 1;
  localparam int unsigned ProductW = PairW + CoefW;
  localparam int unsigned AccW = 36;
  localparam int unsigned CenterShift = 15;
  localparam int unsigned OutShift = 16;
  localparam int unsigned TreeTerms = 4;
  localparam logic signed [AccW-1:0] OutMax = AccW'((1 << (ChainW - 1)) - 1);
  localparam logic signed [AccW-1:0] OutMin = -AccW'(1 << (ChainW - 1));

  typedef logic signed [PairW-1:0] pair_t;
  typedef logic signed [CoefW-1:0] coef_t;
  typedef logic signed [ProductW-1:0] product_t;
  typedef logic signed [AccW-1:0] acc_t;

  typedef struct packed {
    acc_t im;
    acc_t re;
  } acc_iq_t;

  typedef struct packed {
    pair_t im;
    pair_t re;
  } pair_iq_t;

  function automatic coef_t coef(int unsigned index);
    case (CoefSet)
      0: return ff_ingress_hb_pkg::hb_long_coef(index);
      1: return ff_ingress_hb_pkg::hb_mid_coef(index);
      default: return ff_ingress_hb_pkg::hb_short_coef(index);
    endcase
  endfunction

  function automatic acc_t saturate(acc_t value);
    if (value > OutMax) begin
      return OutMax;
    end else if (value < OutMin) begin
      return OutMin;
    end
    return value;
  endfunction

  // element-wise helpers, because Icarus cannot select a field of an indexed array element
  function automatic pair_iq_t widen(ff_iq18_t value);
    pair_iq_t result;
    result.re = pair_t'(value.re);
    result.im = pair_t'(value.im);
    return result;
  endfunction

  function automatic pair_iq_t plus_one(ff_iq18_t value);
    pair_iq_t result;
    result.re = pair_t'(value.re) + pair_t'(1);
    result.im = pair_t'(value.im) + pair_t'(1);
    return result;
  endfunction

  function automatic pair_iq_t add_pairs(pair_iq_t a, pair_iq_t b);
    pair_iq_t result;
    result.re = a.re + b.re;
    result.im = a.im + b.im;
    return result;
  endfunction

  function automatic acc_iq_t add_acc(acc_iq_t a, acc_iq_t b);
    acc_iq_t result;
    result.re = a.re + b.re;
    result.im = a.im + b.im;
    return result;
  endfunction

  function automatic acc_iq_t center_term(pair_iq_t center);
    acc_iq_t result;
    result.re = acc_t'(center.re) <<< CenterShift;
    result.im = acc_t'(center.im) <<< CenterShift;
    return result;
  endfunction

  function automatic ff_iq18_t round_out(acc_iq_t sum);
    ff_iq18_t result;
    result.re = ChainW'(saturate(sum.re >>> OutShift));
    result.im = ChainW'(saturate(sum.im >>> OutShift));
    return result;
  endfunction

  logic kept;
  logic other;

  // delay lines, index 0 newest
  ff_iq18_t [2*Taps-1:0] kept_line_q[NumAnt];
  ff_iq18_t [Taps-1:0] other_line_q[NumAnt];
  ff_iq18_t center_q[NumAnt];
  meta_t meta_q;
  ff_chain_flags_t flags_q;

  // validity count
  logic [CountW-1:0] count_q;
  logic [CountW-1:0] count_next;
  logic fresh_pending_q;
  logic start_pending_q;

  // multiply-accumulate sequencing
  logic run_q;
  logic [CycleW-1:0] cycle_q;

  // pipeline tokens: read, pre-add, multiply, accumulate, tree, sum, output
  logic read_valid_q;
  logic read_first_q;
  logic read_last_q;
  logic [CycleW-1:0] read_cycle_q;
  logic add_valid_q;
  logic add_first_q;
  logic add_last_q;
  logic mul_valid_q;
  logic mul_first_q;
  logic mul_last_q;
  logic acc_done_q;
  logic tree_valid_q;
  logic sum_valid_q;
  logic out_valid_q;

  // per-antenna and lane registers are unpacked and flat, because Icarus mishandles a packed
  // dimension of one
  pair_iq_t pair_a_q[NumAnt*Lanes];
  pair_iq_t pair_b_q[NumAnt*Lanes];
  pair_iq_t pair_sum_q[NumAnt*Lanes];
  coef_t [Lanes-1:0] coef_q;
  product_t product_re_q[NumAnt*Lanes];
  product_t product_im_q[NumAnt*Lanes];
  acc_iq_t acc_q[NumAnt*Lanes];

  pair_iq_t center_read_q[NumAnt];
  pair_iq_t center_add_q[NumAnt];
  pair_iq_t center_mul_q[NumAnt];
  pair_iq_t center_acc_q[NumAnt];
  meta_t meta_read_q;
  meta_t meta_add_q;
  meta_t meta_mul_q;
  meta_t meta_acc_q;
  meta_t meta_tree_q;
  meta_t meta_sum_q;
  meta_t meta_out_q;
  ff_chain_flags_t flags_read_q;
  ff_chain_flags_t flags_add_q;
  ff_chain_flags_t flags_mul_q;
  ff_chain_flags_t flags_acc_q;
  ff_chain_flags_t flags_tree_q;
  ff_chain_flags_t flags_sum_q;
  ff_chain_flags_t flags_out_q;

  acc_iq_t tree_low_q[NumAnt];
  acc_iq_t tree_high_q[NumAnt];
  acc_iq_t sum_q[NumAnt];
  ff_iq18_t out_q[NumAnt];

  assign kept  = valid_i && keep_i;
  assign other = valid_i && !keep_i;

  // input side: lines and the sample at the centre tap
  for (genvar a = 0; a < NumAnt; a++) begin : g_lines
    always_ff @(posedge clk_i) begin
      if (kept) begin
        kept_line_q[a] <= {kept_line_q[a][2*Taps-2:0], data_i[a]};
        center_q[a]    <= other_line_q[a][Taps-1];
      end
      if (other) begin
        other_line_q[a] <= {other_line_q[a][Taps-2:0], data_i[a]};
      end
    end
  end

  // count of contiguous clean inputs, saturating at the span
  always_comb begin
    count_next = count_q;
    if (flags_i.fresh) begin
      count_next = flags_i.dirty ? '0 : CountW'(1);
    end else if (flags_i.dirty) begin
      count_next = '0;
    end else if (count_q != CountW'(Span)) begin
      count_next = count_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q         <= '0;
      fresh_pending_q <= 1'b0;
      start_pending_q <= 1'b0;
    end else if (valid_i) begin
      count_q <= count_next;
      if (keep_i) begin
        fresh_pending_q <= 1'b0;
        start_pending_q <= 1'b0;
      end else begin
        fresh_pending_q <= fresh_pending_q || flags_i.fresh;
        start_pending_q <= start_pending_q || flags_i.start;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (kept) begin
      meta_q        <= meta_i;
      flags_q.fresh <= fresh_pending_q || flags_i.fresh;
      flags_q.start <= start_pending_q || flags_i.start;
      flags_q.dirty <= count_next != CountW'(Span);
    end
  end

  // one pair per lane and cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q   <= 1'b0;
      cycle_q <= '0;
    end else if (kept) begin
      run_q   <= 1'b1;
      cycle_q <= '0;
    end else if (run_q) begin
      run_q   <= cycle_q != CycleW'(Cycles - 1);
      cycle_q <= cycle_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      add_valid_q  <= 1'b0;
      mul_valid_q  <= 1'b0;
      acc_done_q   <= 1'b0;
      tree_valid_q <= 1'b0;
      sum_valid_q  <= 1'b0;
      out_valid_q  <= 1'b0;
    end else begin
      read_valid_q <= run_q;
      add_valid_q  <= read_valid_q;
      mul_valid_q  <= add_valid_q;
      acc_done_q   <= mul_valid_q && mul_last_q;
      tree_valid_q <= acc_done_q;
      sum_valid_q  <= tree_valid_q;
      out_valid_q  <= sum_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    read_first_q <= cycle_q == '0;
    read_last_q  <= cycle_q == CycleW'(Cycles - 1);
    read_cycle_q <= cycle_q;
    add_first_q  <= read_first_q;
    add_last_q   <= read_last_q;
    mul_first_q  <= add_first_q;
    mul_last_q   <= add_last_q;
  end

  // the sideband of a result moves with its first pair
  for (genvar a = 0; a < NumAnt; a++) begin : g_center
    always_ff @(posedge clk_i) begin
      if (run_q && cycle_q == '0) begin
        center_read_q[a] <= plus_one(center_q[a]);
      end
      if (read_valid_q && read_first_q) begin
        center_add_q[a] <= center_read_q[a];
      end
      if (add_valid_q && add_first_q) begin
        center_mul_q[a] <= center_add_q[a];
      end
      if (mul_valid_q && mul_first_q) begin
        center_acc_q[a] <= center_mul_q[a];
      end
    end

    assign data_o[a] = out_q[a];
  end

  always_ff @(posedge clk_i) begin
    if (run_q && cycle_q == '0) begin
      meta_read_q  <= meta_q;
      flags_read_q <= flags_q;
    end
    if (read_valid_q && read_first_q) begin
      meta_add_q  <= meta_read_q;
      flags_add_q <= flags_read_q;
    end
    if (add_valid_q && add_first_q) begin
      meta_mul_q  <= meta_add_q;
      flags_mul_q <= flags_add_q;
    end
    if (mul_valid_q && mul_first_q) begin
      meta_acc_q  <= meta_mul_q;
      flags_acc_q <= flags_mul_q;
    end
  end

  // lanes
  for (genvar a = 0; a < NumAnt; a++) begin : g_ant
    for (genvar l = 0; l < Lanes; l++) begin : g_lane
      localparam int unsigned Slot = a * Lanes + l;

      ff_iq18_t candidate_a[Cycles];
      ff_iq18_t candidate_b[Cycles];
      ff_iq18_t chosen_a;
      ff_iq18_t chosen_b;

      for (genvar c = 0; c < Cycles; c++) begin : g_pair
        localparam int unsigned Pair = l * Cycles + c;

        if (Pair < Taps) begin : g_tap
          assign candidate_a[c] = kept_line_q[a][Taps-1-Pair];
          assign candidate_b[c] = kept_line_q[a][Taps+Pair];
        end else begin : g_pad
          assign candidate_a[c] = '0;
          assign candidate_b[c] = '0;
        end
      end

      assign chosen_a = candidate_a[cycle_q];
      assign chosen_b = candidate_b[cycle_q];

      always_ff @(posedge clk_i) begin
        if (run_q) begin
          pair_a_q[Slot] <= widen(chosen_a);
          pair_b_q[Slot] <= widen(chosen_b);
        end
      end

      pair_iq_t pair_sum;
      acc_iq_t  product;

      assign pair_sum   = pair_sum_q[Slot];
      assign product.re = acc_t'(product_re_q[Slot]);
      assign product.im = acc_t'(product_im_q[Slot]);

      always_ff @(posedge clk_i) begin
        pair_sum_q[Slot] <= add_pairs(pair_a_q[Slot], pair_b_q[Slot]);
      end

      always_ff @(posedge clk_i) begin
        product_re_q[Slot] <= pair_sum.re * coef_q[l];
        product_im_q[Slot] <= pair_sum.im * coef_q[l];
      end

      always_ff @(posedge clk_i) begin
        if (mul_valid_q) begin
          acc_q[Slot] <= mul_first_q ? product : add_acc(acc_q[Slot], product);
        end
      end
    end
  end

  for (genvar l = 0; l < Lanes; l++) begin : g_coef
    always_ff @(posedge clk_i) begin
      coef_q[l] <= coef(l * Cycles + 32'(read_cycle_q));
    end
  end

  // lane sums, centre tap and rounding
  for (genvar a = 0; a < NumAnt; a++) begin : g_tree
    acc_iq_t term[TreeTerms];

    for (genvar t = 0; t < TreeTerms - 1; t++) begin : g_term
      if (t < Lanes) begin : g_lane
        assign term[t] = acc_q[a*Lanes+t];
      end else begin : g_none
        assign term[t] = '0;
      end
    end

    assign term[TreeTerms-1] = center_term(center_acc_q[a]);

    always_ff @(posedge clk_i) begin
      if (acc_done_q) begin
        tree_low_q[a]  <= add_acc(term[0], term[1]);
        tree_high_q[a] <= add_acc(term[2], term[3]);
      end
      if (tree_valid_q) begin
        sum_q[a] <= add_acc(tree_low_q[a], tree_high_q[a]);
      end
      if (sum_valid_q) begin
        out_q[a] <= round_out(sum_q[a]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (acc_done_q) begin
      meta_tree_q  <= meta_acc_q;
      flags_tree_q <= flags_acc_q;
    end
    if (tree_valid_q) begin
      meta_sum_q  <= meta_tree_q;
      flags_sum_q <= flags_tree_q;
    end
    if (sum_valid_q) begin
      meta_out_q  <= meta_sum_q;
      flags_out_q <= flags_sum_q;
    end
  end

  assign valid_o = out_valid_q;
  assign meta_o = meta_out_q;
  assign flags_o = flags_out_q;
  assign busy_o  = run_q || read_valid_q || add_valid_q || mul_valid_q || acc_done_q ||
      tree_valid_q || sum_valid_q || out_valid_q;

  // assertions
  a_lanes :
  assert property (@(posedge clk_i) Lanes <= TreeTerms - 1)
  else $error("at most three lanes");

`ifndef __ICARUS__
  logic mul_final;

  assign mul_final = mul_valid_q && mul_last_q;

  a_kept_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      kept && run_q |-> cycle_q == CycleW'(Cycles - 1))
  else $error("kept sample before the previous result has read its pairs");

  a_input_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(valid_i))
  else $error("halfband valid unknown");

  a_tokens_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mul_final |-> $past(run_q, 3))
  else $error("accumulator token lost");
`endif

endmodule
