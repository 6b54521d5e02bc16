module ff_dma_build (
    input  logic                     clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertions sample the reset, no flop takes it as data
    input  logic                     rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                     awake_i,
    input  ff_pkg::ff_job_par_t      job_i,
    input  ff_pkg::ff_time_t         timebase_i,
    input  ff_pkg::ff_slot_mask_t    kill_i,
    input  ff_dma_pkg::ff_points_t   slot_points_i,
    input  logic                     discard_i,
    input  logic                     meas_valid_i,
    output logic                     meas_ready_o,
    input  ff_pkg::ff_meas_res_t     meas_i,
    output logic                     cell_valid_o,
    input  logic                     cell_ready_i,
    output ff_dma_pkg::ff_dma_cell_t cell_o,
    output logic                     idle_o
);

  import ff_pkg::*;
  import ff_dma_pkg::*;

  typedef enum logic [2:0] {
    StepIdle,
    StepCompare,
    StepExtend,
    StepLow,
    StepHigh,
    StepDone
  } step_e;

  step_e step_q;
  ff_dma_cell_t cell_q;
  ff_sidx_t fine_q;
  ff_time_t reference_q;
  logic [2:0] dec_q;
  logic [15:0] delay_q;
  logic borrow_q;
  ff_index_side_t side_q;
  ff_time_high_t high_q;

  ff_sync_res_t sync;
  ff_sss_res_t sss;
  ff_dmrs_res_t dmrs;
  ff_meas_t meas;
  logic [RasterPointW-1:0] point;
  logic meas_take;
  logic keep;
  logic killed;
  ff_dma_cell_t fields;

  assign dmrs = meas_i.dmrs;
  assign sss = meas_i.dmrs.sss;
  assign sync = meas_i.dmrs.sss.demod.sync;
  assign meas = meas_i.meas;
  assign point = slot_points_i[sync.cand.slot];

  assign meas_ready_o = awake_i && (step_q == StepIdle);
  assign meas_take = meas_valid_i && meas_ready_o;
  assign keep = !discard_i && !kill_i[sync.cand.slot];
  assign killed = (step_q != StepIdle) && kill_i[cell_q.slot];

  // record fields other than the timing
  always_comb begin
    fields = '0;
    fields.slot = sync.cand.slot;
    fields.job_id = job_i.job_id;
    fields.nid = sss.nid;
    fields.issb = dmrs.issb;
    fields.meas_count = meas.count;
    fields.cfo = 32'(signed'(sync.cfo)) + 32'(signed'(dmrs.residual_cfo));
    fields.rsrp = meas.rsrp;
    fields.rssi = meas.rssi;
    fields.sinr = meas.sinr;
    fields.pss_quality = sync.pss_quality;
    fields.sss_metric = sss.sss_metric;
    fields.dmrs_metric = dmrs.dmrs_metric;
    fields.pss_metric = sss.demod.pss_metric;
    fields.second_nid1 = sss.second_nid1;
    fields.second_valid = sss.second_valid;
    fields.second_metric = sss.second_metric;
    fields.raster_point = point;

    // i_SSB carries the half-frame bit above a 2-bit index when L_max is 4
    fields.half_frame = (job_i.lmax == Lmax4) && dmrs.issb[2];
    if (sync.cand.tracking) begin
      fields.ssb_index  = sync.cand.ssb_index;
      fields.index_full = 1'b1;
    end else if (job_i.lmax == Lmax4) begin
      fields.ssb_index  = {4'b0, dmrs.issb[1:0]};
      fields.index_full = 1'b1;
    end else begin
      fields.ssb_index  = {3'b0, dmrs.issb};
      fields.index_full = job_i.lmax == Lmax8;
    end
  end

  // The fine timing is an SSB-rate index modulo 2^32. It is placed at the 48-bit index nearest
  // to the current one, then scaled to input samples and moved back by the ingress delay, one
  // add per step.
  logic [SampleIndexW:0] low;
  ff_time_t scaled;

  assign scaled = cell_q.timing << dec_q;
  assign low = {1'b0, scaled[SampleIndexW-1:0]} - (SampleIndexW + 1)'(delay_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= StepIdle;
    end else if (killed) begin
      step_q <= StepIdle;
    end else begin
      case (step_q)
        StepIdle: begin
          if (meas_take && keep) begin
            step_q <= StepCompare;
          end
        end
        StepCompare: step_q <= StepExtend;
        StepExtend: step_q <= StepLow;
        StepLow: step_q <= StepHigh;
        StepHigh: step_q <= StepDone;
        default: begin
          if (cell_ready_i) begin
            step_q <= StepIdle;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    case (step_q)
      StepIdle: begin
        if (meas_take) begin
          cell_q <= fields;
          fine_q <= sync.fine_timing;
          reference_q <= timebase_i >> job_i.dec_stages;
          dec_q <= job_i.dec_stages;
          delay_q <= ff_ingress_pkg::group_delay(job_i.dec_stages);
        end
      end
      StepCompare: begin
        side_q <= index_side(fine_q, reference_q[SampleIndexW-1:0]);
      end
      StepExtend: begin
        cell_q.timing <= {index_high(reference_q[TimebaseW-1:SampleIndexW], side_q), fine_q};
      end
      StepLow: begin
        cell_q.timing[SampleIndexW-1:0] <= low[SampleIndexW-1:0];
        high_q <= scaled[TimebaseW-1:SampleIndexW];
        borrow_q <= low[SampleIndexW];
      end
      StepHigh: begin
        cell_q.timing[TimebaseW-1:SampleIndexW] <= high_q - ff_time_high_t'(borrow_q);
      end
      default: ;
    endcase
  end

  assign cell_valid_o = (step_q == StepDone) && !kill_i[cell_q.slot];
  assign cell_o = cell_q;
  assign idle_o = step_q == StepIdle;

  logic unused_inputs;
  assign unused_inputs = ^{meas_i, job_i, dmrs, sss, sync, meas};

  // assertions
  logic cell_stall;
  logic cell_kill;
  logic meas_stall;

  assign cell_stall = cell_valid_o && !cell_ready_i;
  assign cell_kill  = kill_i[cell_q.slot];
  assign meas_stall = meas_valid_i && !meas_ready_o;

  a_point_tracking :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(meas_take && sync.cand.tracking) || (point == '0))
  else $error("tracking record with a nonzero raster point");

  // Icarus 13 cannot parse an implication and checks no concurrent assertion
`ifndef __ICARUS__
  a_cell_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cell_stall |=> cell_valid_o || cell_kill);

  a_meas_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      meas_stall && (kill_i == '0) |=> meas_valid_i || (kill_i != '0));

  logic stepping;

  assign stepping = (step_q != StepIdle) && (step_q != StepDone);

  a_step_forward :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stepping |-> $changed(step_q));
`endif

endmodule
