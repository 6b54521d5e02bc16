module ff_meas #(
    parameter ff_pkg::ff_cfg_t Cfg = ff_pkg::FfCfgBuild,
    parameter type dmrs_res_t = ff_pkg::ff_dmrs_res_t,
    parameter type meas_res_t = ff_pkg::ff_meas_res_t
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  ff_pkg::ff_job_par_t   job_i,
    input  ff_pkg::ff_time_t      timebase_i,
    input  logic                  in_valid_i,
    output logic                  in_ready_o,
    input  dmrs_res_t             in_i,
    output logic                  out_valid_o,
    input  logic                  out_ready_i,
    output meas_res_t             out_o,
    input  ff_pkg::ff_slot_mask_t kill_i,
    input  ff_pkg::ff_slot_mask_t hold_i,
    output logic                  idle_o
);

  localparam int unsigned NumAnt = ff_pkg::cfg_num_ant(Cfg);
  localparam int unsigned Entries = 64;
  localparam int unsigned EntryW = 6;
  localparam int unsigned PhaseW = 24;
  localparam int unsigned DbW = 24;
  localparam int unsigned MeasW = 16;
  localparam int unsigned CountW = 8;
  localparam int unsigned PhaseTolerance = 64;
  localparam int unsigned PeriodFactor = 75;
  localparam int unsigned PeriodBaseShift = 8;
  localparam int unsigned BarrettMult = 28633116;
  localparam int unsigned BarrettShift = 31;
  localparam int unsigned TimingW = ff_pkg::SampleIndexW;
  localparam int unsigned EpochShift = 28;
  localparam int unsigned EpochW = ff_pkg::TimebaseW - EpochShift;
  localparam int unsigned QuadrantW = 2;
  localparam int unsigned QuadrantLsb = TimingW - EpochShift - QuadrantW;
  localparam int unsigned NumCenters = 3;
  localparam logic [2:0] KeyPhaseStep = 3'd2;
  localparam logic [2:0] KeyLastStep = 3'd6;
  localparam int signed RsrpExpOffset = 85;
  localparam int signed RssiExpOffset = 40;
  // 256 x 10 log10(480 n) and 256 x 10 log10(n) for n antennas
  localparam int signed RsrpOffset = (NumAnt == 2) ? 7635 : 6864;
  localparam int signed RssiOffset = (NumAnt == 2) ? 771 : 0;
  localparam logic signed [MeasW-1:0] MeasMin = 16'sh8000;
  localparam logic signed [MeasW-1:0] MeasMax = 16'sh7fff;
  localparam int unsigned NumLogs = 4;

  typedef enum logic [2:0] {
    StIdle,
    StLog,
    StKey,
    StMatch,
    StUpdate,
    StOut
  } state_e;

  typedef logic signed [MeasW-1:0] meas_t;
  typedef logic [PhaseW-1:0] phase_t;
  typedef logic [EpochW-1:0] epoch_t;

  // the timing's relation to the timebase depends on both
  typedef struct packed {
    ff_pkg::ff_scs_e scs;
    logic [2:0] dec_stages;
  } numerology_t;

  // the phase an SSB is compared at, by the side of an index wrap the entry lies on
  typedef enum logic [1:0] {
    CenterSame,
    CenterEarlier,
    CenterLater
  } center_e;

  // 2^(32 - s) mod 75, which shifted left by s gives 2^32 mod (75 x 2^s)
  function automatic logic [6:0] wrap_residue(logic [4:0] shift);
    unique case (shift)
      5'd8:    return 7'd16;
      5'd9:    return 7'd8;
      5'd10:   return 7'd4;
      5'd11:   return 7'd2;
      5'd12:   return 7'd1;
      5'd13:   return 7'd38;
      5'd14:   return 7'd19;
      5'd15:   return 7'd47;
      5'd16:   return 7'd61;
      default: return 7'd68;
    endcase
  endfunction

  function automatic meas_t saturate(logic signed [DbW:0] value);
    if (value > $signed((DbW + 1)'(MeasMax))) begin
      return MeasMax;
    end else if (value < $signed((DbW + 1)'(MeasMin))) begin
      return MeasMin;
    end
    return meas_t'(value);
  endfunction

  // running average, the step shrinks from 1/2 to 1/8 with the count
  function automatic meas_t average(meas_t previous, meas_t sample, logic [CountW-1:0] count);
    logic signed [MeasW:0] delta;
    logic [1:0] step;
    delta = (MeasW + 1)'(sample) - (MeasW + 1)'(previous);
    if (count >= CountW'(4)) begin
      step = 2'd3;
    end else if (count >= CountW'(2)) begin
      step = 2'd2;
    end else begin
      step = 2'd1;
    end
    return meas_t'((MeasW + 1)'(previous) + (delta >>> step));
  endfunction

  state_e state_q;
  dmrs_res_t cand_q;
  logic [2:0] step_q;
  logic kill_cand;
  logic hold_cand;
  logic accept;
  logic idle_q;
  logic unused;

  assign accept    = in_valid_i && in_ready_o;
  assign kill_cand = state_q != StIdle && kill_i[cand_q.sss.demod.sync.cand.slot];
  assign hold_cand = hold_i[cand_q.sss.demod.sync.cand.slot];

  // four logarithms through one pipelined unit
  logic log_valid;
  logic [31:0] log_value;
  logic signed [7:0] log_exp;
  logic log_out_valid;
  logic log_out_zero;
  logic signed [DbW-1:0] log_out_db;
  logic [1:0] log_take_q;
  logic signed [DbW-1:0] db_q[NumLogs];
  logic zero_q[NumLogs];
  logic signed [7:0] rsrp_exp;
  logic signed [7:0] rssi_exp;

  assign rsrp_exp = $signed(
      {2'b00, cand_q.power_exp}
  ) + $signed(
      {1'b0, cand_q.sss.demod.re_exp, 1'b0}
  ) - 8'(RsrpExpOffset);
  assign rssi_exp = $signed({3'b000, cand_q.sss.demod.rssi_exp, 1'b0}) - 8'(RssiExpOffset);

  always_comb begin
    log_valid = state_q == StLog && step_q < 3'(NumLogs) && !kill_cand;
    unique case (step_q[1:0])
      2'd0: begin
        log_value = cand_q.signal_power;
        log_exp   = rsrp_exp;
      end
      2'd1: begin
        log_value = cand_q.signal_power;
        log_exp   = '0;
      end
      2'd2: begin
        log_value = cand_q.noise_power;
        log_exp   = '0;
      end
      default: begin
        log_value = cand_q.sss.demod.rssi_energy;
        log_exp   = rssi_exp;
      end
    endcase
  end

  ff_meas_log u_log (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (log_valid),
      .in_value_i (log_value),
      .in_exp_i   (log_exp),
      .out_valid_o(log_out_valid),
      .out_zero_o (log_out_zero),
      .out_db_o   (log_out_db)
  );

  always_ff @(posedge clk_i) begin
    if (state_q == StLog && log_out_valid) begin
      db_q[log_take_q]   <= log_out_db;
      zero_q[log_take_q] <= log_out_zero;
    end
  end

  // instant values
  meas_t rsrp;
  meas_t rssi;
  meas_t sinr;

  always_comb begin
    rsrp = zero_q[0] ? MeasMin : saturate((DbW + 1)'(db_q[0]) - (DbW + 1)'(RsrpOffset));
    rssi = zero_q[3] ? MeasMin : saturate((DbW + 1)'(db_q[3]) - (DbW + 1)'(RssiOffset));
    if (zero_q[1]) begin
      sinr = MeasMin;
    end else if (zero_q[2]) begin
      sinr = MeasMax;
    end else begin
      sinr = saturate((DbW + 1)'(db_q[1]) - (DbW + 1)'(db_q[2]));
    end
  end

  // key: full SSB index, or the timing phase within the burst period
  logic phase_key;
  logic [5:0] key_index;
  logic [4:0] period_shift;
  phase_t period;
  phase_t wrap_offset;
  logic [TimingW-1:0] timing;
  phase_t reduced_q;
  logic [PhaseW+25-1:0] barrett_q;
  phase_t remainder;
  phase_t phase_q;
  phase_t low_mask;

  assign phase_key = !cand_q.sss.demod.sync.cand.ssb_index_known && job_i.lmax == ff_pkg::Lmax64;
  assign period_shift = 5'(PeriodBaseShift) + 5'(job_i.scs) + 5'(job_i.period_code);
  assign period = PhaseW'(PeriodFactor) << period_shift;
  assign wrap_offset = PhaseW'(wrap_residue(period_shift)) << period_shift;
  assign timing = cand_q.sss.demod.sync.fine_timing;
  assign low_mask = (PhaseW'(1) << period_shift) - PhaseW'(1);

  always_comb begin
    if (cand_q.sss.demod.sync.cand.ssb_index_known) begin
      key_index = cand_q.sss.demod.sync.cand.ssb_index;
    end else if (job_i.lmax == ff_pkg::Lmax4) begin
      key_index = {4'd0, cand_q.issb[1:0]};
    end else begin
      key_index = {3'd0, cand_q.issb};
    end
  end

  // timing mod 75 x 2^s as (timing >> s) mod 75, by a reciprocal multiply and one correction
  assign remainder = reduced_q - PhaseW'(PeriodFactor) * PhaseW'(barrett_q >> BarrettShift);

  always_ff @(posedge clk_i) begin
    reduced_q <= PhaseW'(timing >> period_shift);
    barrett_q <= (PhaseW + 25)'(reduced_q) * (PhaseW + 25)'(BarrettMult);
    if (state_q == StKey && step_q == KeyPhaseStep) begin
      phase_q <= (((remainder >= PhaseW'(PeriodFactor)) ? remainder - PhaseW'(PeriodFactor)
          : remainder) << period_shift) | (PhaseW'(timing) & low_mask);
    end
  end

  // timing extended by the timebase at acceptance, as the record's TIMING is
  ff_pkg::ff_time_t reference_q;
  ff_pkg::ff_index_side_t timing_side_q;
  epoch_t epoch_q;
  epoch_t epoch_before_q;
  epoch_t epoch_after_q;
  numerology_t numerology;

  assign numerology.scs = job_i.scs;
  assign numerology.dec_stages = job_i.dec_stages;

  always_ff @(posedge clk_i) begin
    if (accept) begin
      reference_q <= timebase_i >> job_i.dec_stages;
    end
    timing_side_q <= ff_pkg::index_side(timing, reference_q[TimingW-1:0]);
    epoch_q <= {
      ff_pkg::index_high(reference_q[ff_pkg::TimebaseW-1:TimingW], timing_side_q),
      timing[TimingW-1:EpochShift]
    };
    epoch_before_q <= epoch_q - epoch_t'(1);
    epoch_after_q <= epoch_q + epoch_t'(1);
  end

  // the phase as seen from an entry on the other side of an index wrap, then the tolerance
  // bounds around each of the three centers
  logic [PhaseW:0] later_sum_q;
  logic [PhaseW:0] earlier_sum_q;
  phase_t [NumCenters-1:0] center_q;
  logic signed [PhaseW+1:0] low_sum_q[NumCenters];
  logic [PhaseW:0] high_sum_q[NumCenters];
  phase_t [NumCenters-1:0] low_q;
  phase_t [NumCenters-1:0] high_q;
  logic [NumCenters-1:0] around_q;

  always_ff @(posedge clk_i) begin
    earlier_sum_q <= (PhaseW + 1)'(phase_q) + (PhaseW + 1)'(wrap_offset);
    later_sum_q <= (PhaseW + 1)'(phase_q) - (PhaseW + 1)'(wrap_offset);

    center_q[CenterSame] <= phase_q;
    center_q[CenterEarlier] <= (earlier_sum_q >= (PhaseW + 1)'(period)) ?
        PhaseW'(earlier_sum_q - (PhaseW + 1)'(period)) : PhaseW'(earlier_sum_q);
    center_q[CenterLater] <= later_sum_q[PhaseW] ? PhaseW'(later_sum_q + (PhaseW + 1)'(period))
        : PhaseW'(later_sum_q);

    for (int c = 0; c < NumCenters; c++) begin
      low_sum_q[c] <= (PhaseW + 2)'(center_q[c]) - (PhaseW + 2)'(PhaseTolerance);
      high_sum_q[c] <= (PhaseW + 1)'(center_q[c]) + (PhaseW + 1)'(PhaseTolerance);
      low_q[c] <= low_sum_q[c] < 0 ? PhaseW'(low_sum_q[c] + (PhaseW + 2)'(period))
          : PhaseW'(low_sum_q[c]);
      high_q[c] <= (high_sum_q[c] >= (PhaseW + 1)'(period)) ?
          PhaseW'(high_sum_q[c] - (PhaseW + 1)'(period)) : PhaseW'(high_sum_q[c]);
      around_q[c] <= low_sum_q[c] < 0 || high_sum_q[c] >= (PhaseW + 1)'(period);
    end
  end

  // table of averages in flops, compared in parallel
  logic entry_valid_q[Entries];
  logic entry_phase_key_q[Entries];
  logic [9:0] entry_nid_q[Entries];
  numerology_t entry_numerology_q[Entries];
  logic [5:0] entry_index_q[Entries];
  phase_t entry_phase_q[Entries];
  epoch_t entry_epoch_q[Entries];
  meas_t entry_rsrp_q[Entries];
  meas_t entry_rssi_q[Entries];
  meas_t entry_sinr_q[Entries];
  logic [CountW-1:0] entry_count_q[Entries];
  logic [Entries-1:0] hit;
  logic [Entries-1:0] hit_q;
  logic [EntryW-1:0] alloc_q;
  logic [EntryW-1:0] target_q;
  logic target_hit_q;
  logic [EntryW-1:0] first_hit;
  logic [QuadrantW-1:0] quadrant;

  assign quadrant = timing[TimingW-1-:QuadrantW];

  // the top two timing bits tell whether the index wrapped between an entry's last SSB and this
  // one, which is exact because an entry of a neighbouring epoch is less than 2^29 samples away
  for (genvar e = 0; e < Entries; e++) begin : g_compare
    logic [QuadrantW-1:0] entry_quadrant;
    center_e center;
    phase_t low;
    phase_t high;
    logic near;
    logic recent;
    logic same_key;

    assign entry_quadrant = entry_epoch_q[e][QuadrantLsb+:QuadrantW];

    always_comb begin
      center = CenterSame;
      if (entry_quadrant == '1 && quadrant == '0) begin
        center = CenterEarlier;
      end else if (entry_quadrant == '0 && quadrant == '1) begin
        center = CenterLater;
      end
    end

    assign low = low_q[center];
    assign high = high_q[center];
    assign near = around_q[center] ? (entry_phase_q[e] >= low || entry_phase_q[e] <= high)
        : (entry_phase_q[e] >= low && entry_phase_q[e] <= high);
    assign recent = entry_epoch_q[e] == epoch_q || entry_epoch_q[e] == epoch_before_q ||
        entry_epoch_q[e] == epoch_after_q;
    assign same_key = entry_nid_q[e] == cand_q.sss.nid && entry_numerology_q[e] == numerology &&
        entry_phase_key_q[e] == phase_key && entry_index_q[e] == key_index;
    assign hit[e] = entry_valid_q[e] && recent && same_key && (!phase_key || near);
  end

  always_comb begin
    first_hit = '0;
    for (int e = Entries - 1; e >= 0; e--) begin
      if (hit_q[e]) begin
        first_hit = EntryW'(e);
      end
    end
  end

  // averages of the matched or the new entry
  meas_t avg_rsrp;
  meas_t avg_rssi;
  meas_t avg_sinr;
  logic [CountW-1:0] prev_count;
  ff_pkg::ff_meas_t meas_q;
  logic out_valid_q;

  assign prev_count = target_hit_q ? entry_count_q[target_q] : '0;
  assign avg_rsrp   = target_hit_q ? average(entry_rsrp_q[target_q], rsrp, prev_count) : rsrp;
  assign avg_rssi   = target_hit_q ? average(entry_rssi_q[target_q], rssi, prev_count) : rssi;
  assign avg_sinr   = target_hit_q ? average(entry_sinr_q[target_q], sinr, prev_count) : sinr;

  always_ff @(posedge clk_i) begin
    if (state_q == StMatch) begin
      hit_q <= hit;
    end
    if (state_q == StUpdate && step_q == 3'd0) begin
      target_hit_q <= hit_q != '0;
      target_q     <= (hit_q != '0) ? first_hit : alloc_q;
    end
    if (state_q == StUpdate && step_q == 3'd1) begin
      meas_q.rsrp  <= avg_rsrp;
      meas_q.rssi  <= avg_rssi;
      meas_q.sinr  <= avg_sinr;
      meas_q.count <= (prev_count == '1) ? prev_count : prev_count + CountW'(1);
    end
  end

  // the table changes only when the record takes the value, so a killed SSB leaves no trace
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int e = 0; e < Entries; e++) begin
        entry_valid_q[e] <= 1'b0;
      end
      alloc_q <= '0;
    end else if (out_valid_q && out_ready_i && !kill_cand) begin
      entry_valid_q[target_q] <= 1'b1;
      if (!target_hit_q) begin
        alloc_q <= alloc_q + EntryW'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_valid_q && out_ready_i && !kill_cand) begin
      entry_phase_key_q[target_q]  <= phase_key;
      entry_nid_q[target_q]        <= cand_q.sss.nid;
      entry_numerology_q[target_q] <= numerology;
      entry_index_q[target_q]      <= key_index;
      entry_phase_q[target_q]      <= phase_q;
      entry_epoch_q[target_q]      <= epoch_q;
      entry_rsrp_q[target_q]       <= meas_q.rsrp;
      entry_rssi_q[target_q]       <= meas_q.rssi;
      entry_sinr_q[target_q]       <= meas_q.sinr;
      entry_count_q[target_q]      <= meas_q.count;
    end
  end

  // control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= StIdle;
      step_q      <= '0;
      log_take_q  <= '0;
      out_valid_q <= 1'b0;
      idle_q      <= 1'b1;
    end else if (kill_cand) begin
      state_q     <= StIdle;
      out_valid_q <= 1'b0;
      idle_q      <= 1'b1;
    end else begin
      step_q <= step_q + 3'd1;
      unique case (state_q)
        StIdle: begin
          if (accept) begin
            state_q    <= StLog;
            step_q     <= '0;
            log_take_q <= '0;
            idle_q     <= 1'b0;
          end
        end
        StLog: begin
          if (log_out_valid) begin
            log_take_q <= log_take_q + 2'd1;
            if (log_take_q == 2'(NumLogs - 1)) begin
              state_q <= StKey;
              step_q  <= '0;
            end
          end
        end
        StKey: begin
          if (step_q == KeyLastStep) begin
            state_q <= StMatch;
            step_q  <= '0;
          end
        end
        StMatch: begin
          state_q <= StUpdate;
          step_q  <= '0;
        end
        StUpdate: begin
          if (step_q == 3'd1) begin
            state_q     <= StOut;
            out_valid_q <= !hold_cand;
          end
        end
        // The offer follows a cycle in which the hold was clear. The kill of a
        // duplicate comes no later than the first such cycle, before the offer.
        StOut: begin
          if (!out_valid_q) begin
            out_valid_q <= !hold_cand;
          end else if (out_ready_i) begin
            state_q     <= StIdle;
            out_valid_q <= 1'b0;
            idle_q      <= 1'b1;
          end
        end
        default: state_q <= StIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      cand_q <= in_i;
    end
  end

  assign in_ready_o  = state_q == StIdle;
  assign out_valid_o = out_valid_q;
  assign idle_o      = idle_q;
  assign unused      = ^{job_i, timing};

  always_comb begin
    out_o      = '0;
    out_o.dmrs = cand_q;
    out_o.meas = meas_q;
  end

  // assertions
  // icarus parses no implication and checks no concurrent assertion, so its builds leave them out
`ifndef __ICARUS__
  logic out_stall;

  assign out_stall = out_valid_q && !out_ready_i && !kill_cand;

  // verilog_format: off
  a_out_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_stall |=> out_valid_q && $stable(out_o))
  else $error("measurement output changed before it was taken");
  // verilog_format: on

  a_phase_in_period :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q == StMatch |-> phase_q < period)
  else $error("timing phase outside the burst period");

  a_hold_not_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_q |-> !hold_cand)
  else $error("hold of the offered SSB's slot raised");

  a_ready_only_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_ready_o |-> state_q == StIdle)
  else $error("input ready while an SSB is held");
`endif

endmodule
