package ff_cand_pkg;

  // sizes
  localparam int unsigned NumNid2 = 3;
  localparam int unsigned Nid2W = 2;
  localparam int unsigned ListLen = ff_pkg::ListEntries;
  localparam int unsigned IdW = 4;
  localparam int unsigned NumLags = 128;
  localparam int unsigned LagW = 7;
  localparam int unsigned LagsPerBeat = 8;
  localparam int unsigned LaneW = 3;
  localparam int unsigned GroupW = 4;
  localparam int unsigned BinsPerBlock = 4;
  localparam int unsigned BinW = 2;
  localparam int unsigned BinLagW = 5;
  localparam int unsigned BlockPeaks = NumNid2 * BinsPerBlock;
  localparam int unsigned TotalEntries = NumNid2 * ListLen;
  localparam int unsigned ClipLossW = 14;
  localparam int unsigned KeptW = 15;

  // number formats
  localparam int unsigned PowerW = 32;
  localparam int unsigned PowerExpW = 6;
  localparam int unsigned SumW = PowerW + LagW;
  localparam int unsigned KeyW = 8 + PowerW;
  localparam int unsigned LevelW = 16;
  localparam int unsigned MetricW = ff_pkg::CandMetricW;
  localparam int unsigned MetricExpW = 8;
  localparam int unsigned MantissaW = MetricW - MetricExpW;
  localparam int unsigned MantissaShiftW = $clog2(MantissaW);
  localparam int unsigned PhaseW = 24;
  localparam int unsigned HypW = 3;
  localparam int unsigned RetriesW = 4;
  localparam int unsigned Nid1W = 9;
  localparam int unsigned CellsW = 8;
  localparam int unsigned CountW = 16;
  localparam int unsigned PendingW = 6;
  localparam int unsigned RaiseW = 12;

  // fixed rules
  localparam int unsigned MetricOffset = 2048;
  localparam int unsigned DbToLevel = 85;
  localparam int unsigned ClipUnit = 128;
  localparam int unsigned ClipFull = ClipUnit * NumLags;
  localparam int unsigned ClipLossMax = (ClipUnit - 1) * NumLags;
  localparam int unsigned ClipFullLevel = 256 * $clog2(ClipFull);
  localparam int unsigned RaiseMax = 2 * (ClipFullLevel - 256 * $clog2(NumLags));
  localparam int unsigned WindowBefore = 17;
  localparam int unsigned WindowAfter = 4;
  localparam int unsigned RetryLead = 512;
  // the peaks still waiting for their dominance test at a scan start at Q - 283
  localparam int unsigned ArmedLead = 284;
  localparam int unsigned FloorShift = 4;
  localparam int unsigned PhaseStepBlocks = 64;
  localparam int unsigned PssDelay = 27;
  localparam int unsigned CfoStep = 2048;

  // queues
  localparam int unsigned RequestDepth = TotalEntries;
  localparam int unsigned OutcomeDepth = 16;
  localparam int unsigned OpDepth = BlockPeaks + 1;

  typedef logic [PowerW-1:0] ff_cand_power_t;
  typedef logic [PowerExpW-1:0] ff_cand_exp_t;
  typedef logic [LevelW-1:0] ff_cand_level_t;

  // metric code, mantissa x 2^exponent, ordered as an unsigned integer
  typedef struct packed {
    logic [MetricExpW-1:0] exponent;
    logic [MantissaW-1:0]  mantissa;
  } ff_cand_metric_t;

  typedef logic [PhaseW-1:0] ff_cand_phase_t;
  typedef logic [KeyW-1:0] ff_cand_key_t;
  typedef logic [ClipLossW-1:0] ff_cand_clip_loss_t;
  typedef logic [KeptW-1:0] ff_cand_kept_t;
  typedef logic [RaiseW-1:0] ff_cand_raise_t;

  typedef enum logic [2:0] {
    EntryEmpty     = 3'd0,
    EntryWaiting   = 3'd1,
    EntryBusy      = 3'd2,
    EntryRetry     = 3'd3,
    EntryConfirmed = 3'd4,
    EntryRetired   = 3'd5,
    EntryArmed     = 3'd6
  } ff_cand_state_e;

  typedef struct packed {
    ff_cand_state_e state;
    logic [IdW-1:0] id;
    ff_cand_metric_t metric;
    ff_cand_phase_t phase;
    ff_cand_metric_t peak;
    ff_pkg::ff_sidx_t timing;
    logic [HypW-1:0] hyp;
    logic [RetriesW-1:0] retries;
    logic exclude;
    logic [Nid1W-1:0] exclude_nid1;
  } ff_cand_entry_t;

  // strongest peak of one bin, as kept in a block buffer
  typedef struct packed {
    logic valid;
    logic [LagW-1:0] lag;
    logic [HypW-1:0] hyp;
    ff_cand_level_t level;
    ff_cand_level_t raised;
  } ff_cand_peak_t;

  // work for the list engine, a surviving peak or a scan token
  typedef struct packed {
    logic scan;
    logic flush;
    logic [Nid2W-1:0] nid2;
    ff_cand_metric_t metric;
    ff_cand_phase_t phase;
    ff_pkg::ff_sidx_t timing;
    logic [HypW-1:0] hyp;
  } ff_cand_op_t;

  typedef struct packed {
    ff_pkg::ff_entry_tag_t tag;
    ff_cand_metric_t metric;
    logic retry;
  } ff_cand_req_t;

  // exact order of power x 4^exp: bit length plus twice the exponent, then the
  // power shifted to a leading one
  function automatic ff_cand_key_t power_key(ff_cand_power_t power, ff_cand_exp_t exponent);
    int unsigned  top;
    ff_cand_key_t key;
    top = 0;
    for (int unsigned b = 0; b < PowerW; b++) begin
      if (power[b]) begin
        top = b + 1;
      end
    end
    key = '0;
    if (top != 0) begin
      key[KeyW-1:PowerW] = 8'(2 * exponent) + 8'(top);
      key[PowerW-1:0] = power << (PowerW - top);
    end
    return key;
  endfunction

  // the level reads the exponent and 8 fraction bits of a key
  // verilator lint_off UNUSEDSIGNAL
  function automatic ff_cand_level_t key_level(ff_cand_key_t key);
    ff_cand_level_t lvl;
    lvl = '0;
    if (key[KeyW-1:PowerW] != '0) begin
      lvl = {key[KeyW-1:PowerW] - 8'd1, key[PowerW-2-:8]};
    end
    return lvl;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // rounded alignment by d steps of 4
  function automatic ff_cand_power_t align4(ff_cand_power_t value, ff_cand_exp_t steps);
    logic [PowerW:0] shifted;
    if (steps == '0) begin
      return value;
    end
    if (steps > ff_cand_exp_t'(16)) begin
      return '0;
    end
    shifted = {1'b0, value} >> (2 * steps - 1);
    shifted = shifted + 1'b1;
    return ff_cand_power_t'(shifted >> 1);
  endfunction

  // raise of a lag from the kept amplitude of its window
  // verilator lint_off UNUSEDSIGNAL
  function automatic ff_cand_raise_t clip_raise(ff_cand_kept_t kept);
    logic [3:0] top;
    ff_cand_kept_t shifted;
    ff_cand_raise_t kept_level;
    ff_cand_raise_t lost;
    top = '0;
    for (int unsigned b = 0; b < KeptW; b++) begin
      if (kept[b]) begin
        top = 4'(b);
      end
    end
    shifted = kept << (4'(KeptW - 1) - top);
    kept_level = {top, shifted[KeptW-2-:8]};
    lost = RaiseW'(ClipFullLevel) - kept_level;
    return {lost[RaiseW-2:0], 1'b0};
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // level plus raise, held at the largest level
  function automatic ff_cand_level_t raise_level(ff_cand_level_t level, ff_cand_raise_t raise);
    logic [LevelW:0] sum;
    sum = (LevelW + 1)'(level) + (LevelW + 1)'(raise);
    return sum[LevelW] ? '1 : sum[LevelW-1:0];
  endfunction

  // exact sum truncated to the metric format, held at the largest code
  function automatic ff_cand_metric_t metric_add(ff_cand_metric_t a, ff_cand_metric_t b);
    ff_cand_metric_t larger;
    ff_cand_metric_t smaller;
    logic [MetricExpW-1:0] gap;
    logic [MantissaW-1:0] aligned;
    logic [MantissaW:0] sum;
    ff_cand_metric_t result;
    if (a.exponent >= b.exponent) begin
      larger  = a;
      smaller = b;
    end else begin
      larger  = b;
      smaller = a;
    end
    gap = larger.exponent - smaller.exponent;
    aligned = (gap >= MetricExpW'(MantissaW)) ? '0 : smaller.mantissa >> gap[MantissaShiftW-1:0];
    sum = (MantissaW + 1)'(larger.mantissa) + (MantissaW + 1)'(aligned);
    result.exponent = larger.exponent;
    result.mantissa = sum[MantissaW-1:0];
    if (sum[MantissaW]) begin
      if (larger.exponent == '1) begin
        result = '1;
      end else begin
        result.exponent = larger.exponent + 1'b1;
        result.mantissa = sum[MantissaW:1];
      end
    end
    return result;
  endfunction

  // leading zeros of a 32-bit word, 32 for zero
  function automatic logic [5:0] leading_zeros(ff_cand_power_t value);
    logic [5:0] count;
    count = 6'd32;
    for (int unsigned b = 0; b < PowerW; b++) begin
      if (value[b]) begin
        count = 6'(PowerW - 1 - b);
      end
    end
    return count;
  endfunction

endpackage
