module ff_seq_grid (
    input  logic                         clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertions sample the reset, no flop takes it as data
    input  logic                         rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                         start_i,
    input  ff_pkg::ff_job_par_t          par_i,
    input  ff_pkg::ff_time_t             timebase_i,
    input  ff_seq_pkg::ff_seq_grid_req_t req_i,
    output ff_seq_pkg::ff_seq_grid_rsp_t rsp_o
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
      dec_q   <= par_i.dec_stages;
      shift_q <= ShiftW'(par_i.period_code) + ShiftW'(par_i.scs) + ShiftW'(par_i.dec_stages);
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
  assign wide_op = req_i.add || (req_i.align && (step_q != StepPad));

  always_comb begin
    wide_a   = req_i.a;
    wide_b   = req_i.b;
    wide_sub = req_i.sub;
    if (req_i.align) begin
      case (step_q)
        StepThresh: begin
          wide_a   = timebase_i;
          wide_b   = WideW'(req_i.setup);
          wide_sub = 1'b0;
        end
        StepDiff: begin
          wide_a   = thresh_q;
          wide_b   = req_i.base;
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
      phase_q <= wide_op && !phase_q && req_i.stay;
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
    if (!req_i.align) begin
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
    if (req_i.align) begin
      case (step_q)
        StepThresh: begin
          if (wide_done) begin
            thresh_q <= wide_sum;
          end
        end
        StepDiff: begin
          if (wide_done) begin
            rem_q <= wide_sum;
          end
        end
        StepMod: begin
          if (wide_done && !wide_negative) begin
            rem_q <= wide_sum;
          end
        end
        StepPad: pad_q <= (rem_q == '0) ? '0 : period_q - rem_q[LowW-1:0];
        default: begin
        end
      endcase
    end
  end

  // The term shift is reset although the division writes it before use. After
  // synthesis its decode meets the adder inputs of every step in reconvergent
  // logic, which a netlist simulation from unknown state cannot resolve.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      term_shift_q <= TopShift;
    end else if (req_i.align && wide_done) begin
      if (step_q == StepDiff) begin
        term_shift_q <= TopShift;
      end else if (step_q == StepMod) begin
        term_shift_q <= term_shift_q - ShiftW'(1);
      end
    end
  end

  // the grid needs only the period, spacing and stages of the job
  logic unused_par;
  assign unused_par = ^par_i;

  // outputs
  always_comb begin
    rsp_o.settling = settle_q != '0;
    rsp_o.dec      = dec_q;
    rsp_o.period   = period_q;
    rsp_o.delay    = delay_q;
    rsp_o.warmup   = warmup_q;
    rsp_o.total    = wide_sum;
    rsp_o.done     = wide_done;
    rsp_o.aligned  = aligned;
    rsp_o.moved    = step_q == StepAlign;
  end

  // assertions
  a_engine_progress :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (step_q != StepMod) || (term_shift_q >= shift_q))
  else $error("period search ran past its last term");

  a_align_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(req_i.add && req_i.align))
  else $error("sum requested during an alignment");

  a_start_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !start_i || !(req_i.add || req_i.align))
  else $error("job constants changed while the engine ran");

endmodule
