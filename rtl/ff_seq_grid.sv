module ff_seq_grid (
    input  logic                    clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertions sample the reset, no flop takes it as data
    input  logic                    rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                    start_i,
    input  logic             [ 2:0] period_code_i,
    input  ff_pkg::ff_scs_e         scs_i,
    input  logic             [ 2:0] dec_stages_i,
    input  ff_pkg::ff_time_t        timebase_i,
    input  logic                    add_i,
    input  logic                    align_i,
    input  logic                    stay_i,
    input  ff_pkg::ff_time_t        a_i,
    input  ff_pkg::ff_time_t        b_i,
    input  logic                    sub_i,
    input  ff_pkg::ff_time_t        base_i,
    input  logic             [31:0] setup_i,
    output logic                    settling_o,
    output logic             [ 2:0] dec_o,
    output logic             [31:0] period_o,
    output logic             [31:0] delay_o,
    output logic             [31:0] warmup_o,
    output ff_pkg::ff_time_t        sum_o,
    output logic                    done_o,
    output logic                    aligned_o,
    output logic                    moved_o
);

  import ff_pkg::*;
  import ff_seq_pkg::*;

  localparam int unsigned WideW = TimebaseW;
  localparam int unsigned LowW = 32;
  localparam int unsigned HighW = WideW - LowW;
  localparam int unsigned ShiftW = 6;
  localparam int unsigned SettleW = 3;
  localparam logic [ShiftW-1:0] TopShift = 6'd32;

  typedef enum logic [2:0] {
    StepThresh,
    StepDiff,
    StepMod,
    StepPad,
    StepAlign
  } step_e;

  typedef logic [WideW-1:0] wide_t;

  // job constants
  logic [DecW-1:0] dec_q;
  logic [ShiftW-1:0] shift_q;
  logic [SettleW-1:0] settle_q;
  logic [LowW-1:0] period_q;
  logic [LowW-1:0] delay_q;
  logic [LowW-1:0] warmup_q;

  // alignment to the period grid
  step_e step_q;
  step_e step_next;
  logic aligned;
  wide_t thresh_q;
  wide_t rem_q;
  logic [ShiftW-1:0] term_shift_q;
  logic [LowW-1:0] pad_q;

  // two-cycle wide adder, low word first
  logic phase_q;
  logic wide_op;
  wide_t wide_a;
  wide_t wide_b;
  logic wide_sub;
  wide_t wide_b_eff;
  logic [LowW:0] wide_low;
  logic [LowW-1:0] low_q;
  logic carry_q;
  logic [HighW-1:0] a_high_q;
  logic [HighW-1:0] b_high_q;
  wide_t wide_sum;
  logic wide_done;
  logic wide_negative;

  // job constants
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_q   <= '0;
      shift_q <= '0;
    end else if (start_i) begin
      dec_q   <= dec_stages_i;
      shift_q <= ShiftW'(period_code_i) + ShiftW'(scs_i) + ShiftW'(dec_stages_i);
    end
  end

  // The owner derives its own constants from these in the same settling
  // cycles, so every chain must be at most 7 registers deep.
  always_ff @(posedge clk_i) begin
    if (settle_q != '0) begin
      period_q <= LowW'(BasePeriod) << shift_q;
      delay_q  <= LowW'(ff_ingress_pkg::group_delay(dec_q));
      warmup_q <= LowW'(ff_ingress_pkg::warmup_samples(dec_q));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= '0;
    end else if (start_i) begin
      settle_q <= '1;
    end else if (settle_q != '0) begin
      settle_q <= settle_q - SettleW'(1);
    end
  end

  // wide adder
  assign wide_op = add_i || (align_i && (step_q != StepPad));

  always_comb begin
    wide_a   = a_i;
    wide_b   = b_i;
    wide_sub = sub_i;
    if (align_i) begin
      case (step_q)
        StepThresh: begin
          wide_a   = timebase_i;
          wide_b   = WideW'(setup_i);
          wide_sub = 1'b0;
        end
        StepDiff: begin
          wide_a   = thresh_q;
          wide_b   = base_i;
          wide_sub = 1'b1;
        end
        StepMod: begin
          wide_a   = rem_q;
          wide_b   = WideW'(BasePeriod) << term_shift_q;
          wide_sub = 1'b1;
        end
        StepAlign: begin
          wide_a   = thresh_q;
          wide_b   = WideW'(pad_q);
          wide_sub = 1'b0;
        end
        default: begin
        end
      endcase
    end
    wide_b_eff = wide_sub ? ~wide_b : wide_b;
    wide_low   = {1'b0, wide_a[LowW-1:0]} + {1'b0, wide_b_eff[LowW-1:0]} + (LowW + 1)'(wide_sub);
  end

  always_ff @(posedge clk_i) begin
    low_q    <= wide_low[LowW-1:0];
    carry_q  <= wide_low[LowW];
    a_high_q <= wide_a[WideW-1:LowW];
    b_high_q <= wide_b_eff[WideW-1:LowW];
  end

  assign wide_sum = {a_high_q + b_high_q + HighW'(carry_q), low_q};
  assign wide_done = phase_q;
  assign wide_negative = wide_sum[WideW-1];

  // A sum is dropped when its owner leaves the state that asked for it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= 1'b0;
    end else begin
      phase_q <= wide_op && !phase_q && stay_i;
    end
  end

  // alignment steps
  always_comb begin
    step_next = step_q;
    aligned   = 1'b0;
    case (step_q)
      StepThresh: begin
        if (wide_done) begin
          step_next = StepDiff;
        end
      end
      StepDiff: begin
        if (wide_done && (wide_negative || (wide_sum == '0))) begin
          step_next = StepThresh;
          aligned   = 1'b1;
        end else if (wide_done) begin
          step_next = StepMod;
        end
      end
      StepMod: begin
        if (wide_done && (term_shift_q == shift_q)) begin
          step_next = StepPad;
        end
      end
      StepPad: step_next = StepAlign;
      StepAlign: begin
        if (wide_done) begin
          step_next = StepThresh;
          aligned   = 1'b1;
        end
      end
      default: step_next = StepThresh;
    endcase
    if (!align_i) begin
      step_next = StepThresh;
      aligned   = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= StepThresh;
    end else begin
      step_q <= step_next;
    end
  end

  // restoring division of the distance past the base by the period
  always_ff @(posedge clk_i) begin
    if (align_i) begin
      case (step_q)
        StepThresh: begin
          if (wide_done) begin
            thresh_q <= wide_sum;
          end
        end
        StepDiff: begin
          if (wide_done) begin
            rem_q        <= wide_sum;
            term_shift_q <= TopShift;
          end
        end
        StepMod: begin
          if (wide_done) begin
            if (!wide_negative) begin
              rem_q <= wide_sum;
            end
            term_shift_q <= term_shift_q - ShiftW'(1);
          end
        end
        StepPad: pad_q <= (rem_q == '0) ? '0 : period_q - rem_q[LowW-1:0];
        default: begin
        end
      endcase
    end
  end

  // outputs
  assign settling_o = settle_q != '0;
  assign dec_o = dec_q;
  assign period_o = period_q;
  assign delay_o = delay_q;
  assign warmup_o = warmup_q;
  assign sum_o = wide_sum;
  assign done_o = wide_done;
  assign aligned_o = aligned;
  assign moved_o = step_q == StepAlign;

  // assertions
  a_engine_progress :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (step_q != StepMod) || (term_shift_q >= shift_q))
  else $error("period search ran past its last term");

  a_align_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(add_i && align_i))
  else $error("sum requested during an alignment");

  a_start_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !start_i || !(add_i || align_i))
  else $error("job constants changed while the engine ran");

endmodule
