module ff_fine_sync_rotator #(
    parameter int unsigned NumAnt = 2,
    parameter type meta_t = logic,
    localparam int unsigned SampleLanes = ff_pkg::WordSamples,
    localparam int unsigned OutW = 12
) (
    input  logic                                                     clk_i,
    input  logic                                                     rst_ni,
    input  logic                                                     valid_i,
    input  ff_pkg::ff_sidx_t                                         index_i,
    input  ff_pkg::ff_sidx_t                                         ref_i,
    input  ff_pkg::ff_cfo_t                                          cfo_i,
    input  ff_pkg::ff_iq10_t [NumAnt-1:0][SampleLanes-1:0]           sample_i,
    input  meta_t                                                    meta_i,
    output logic                                                     valid_o,
    output logic signed      [NumAnt-1:0][SampleLanes-1:0][OutW-1:0] re_o,
    output logic signed      [NumAnt-1:0][SampleLanes-1:0][OutW-1:0] im_o,
    output meta_t                                                    meta_o
);

  localparam int unsigned InW = ff_pkg::RingSampleW;
  localparam int unsigned PhaseAccW = 20;
  localparam int unsigned RelW = 13;
  localparam int unsigned IndexW = ff_phasor_pkg::IndexW;
  localparam int unsigned SineW = ff_phasor_pkg::TrigW;
  localparam int unsigned ProductW = InW + SineW;
  localparam int unsigned SumW = ProductW + 1;
  localparam int unsigned Frac = 10;
  localparam int unsigned Stages = 6;

  typedef logic [PhaseAccW-1:0] phase_acc_t;

  // pipeline registers
  logic [Stages-1:0] valid_q;
  meta_t meta_q[Stages];
  logic signed [InW-1:0] sample_re_q[Stages-2][NumAnt][SampleLanes];
  logic signed [InW-1:0] sample_im_q[Stages-2][NumAnt][SampleLanes];
  logic signed [RelW-1:0] rel_q;
  phase_acc_t base_q;
  phase_acc_t lane_offset_q[SampleLanes];
  logic [IndexW-1:0] index_q[SampleLanes];
  ff_phasor_pkg::trig_t cos_q[SampleLanes];
  ff_phasor_pkg::trig_t sin_q[SampleLanes];
  logic signed [ProductW-1:0] re_cos_q[NumAnt][SampleLanes];
  logic signed [ProductW-1:0] im_sin_q[NumAnt][SampleLanes];
  logic signed [ProductW-1:0] im_cos_q[NumAnt][SampleLanes];
  logic signed [ProductW-1:0] re_sin_q[NumAnt][SampleLanes];
  logic signed [InW-1:0] in_re[NumAnt][SampleLanes];
  logic signed [InW-1:0] in_im[NumAnt][SampleLanes];
  logic signed [OutW-1:0] re_q[NumAnt][SampleLanes];
  logic signed [OutW-1:0] im_q[NumAnt][SampleLanes];

  // port arrays to and from unpacked form
  for (genvar a = 0; a < NumAnt; a++) begin : g_ant
    for (genvar i = 0; i < SampleLanes; i++) begin : g_lane
      assign in_re[a][i] = sample_i[a][i].re;
      assign in_im[a][i] = sample_i[a][i].im;
      assign re_o[a][i]  = re_q[a][i];
      assign im_o[a][i]  = im_q[a][i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    meta_q[0] <= meta_i;
    for (int s = 1; s < Stages; s++) begin
      meta_q[s] <= meta_q[s-1];
    end
    for (int a = 0; a < NumAnt; a++) begin
      for (int i = 0; i < SampleLanes; i++) begin
        sample_re_q[0][a][i] <= in_re[a][i];
        sample_im_q[0][a][i] <= in_im[a][i];
        for (int s = 1; s < Stages - 2; s++) begin
          sample_re_q[s][a][i] <= sample_re_q[s-1][a][i];
          sample_im_q[s][a][i] <= sample_im_q[s-1][a][i];
        end
      end
    end
  end

  // lane phase offsets, rounding half included
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < SampleLanes; i++) begin
      lane_offset_q[i] <= phase_acc_t'(PhaseAccW'(i) * phase_acc_t'(cfo_i) + phase_acc_t'(2 ** (Frac - 1)));
    end
  end

  // beat phase
  always_ff @(posedge clk_i) begin
    rel_q  <= RelW'(index_i - ref_i);
    base_q <= phase_acc_t'(cfo_i * rel_q);
  end

  // table index per lane
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < SampleLanes; i++) begin
      index_q[i] <= IndexW'((base_q + lane_offset_q[i]) >> (PhaseAccW - IndexW));
    end
  end

  // quarter-wave lookup
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < SampleLanes; i++) begin
      ff_phasor_pkg::phasor_t phasor;
      phasor = ff_phasor_pkg::phasor(index_q[i]);
      cos_q[i] <= phasor.re;
      sin_q[i] <= phasor.im;
    end
  end

  // products
  always_ff @(posedge clk_i) begin
    for (int a = 0; a < NumAnt; a++) begin
      for (int i = 0; i < SampleLanes; i++) begin
        re_cos_q[a][i] <= sample_re_q[Stages-3][a][i] * cos_q[i];
        im_sin_q[a][i] <= sample_im_q[Stages-3][a][i] * sin_q[i];
        im_cos_q[a][i] <= sample_im_q[Stages-3][a][i] * cos_q[i];
        re_sin_q[a][i] <= sample_re_q[Stages-3][a][i] * sin_q[i];
      end
    end
  end

  // multiply by cos - j sin, round half up
  always_ff @(posedge clk_i) begin
    for (int a = 0; a < NumAnt; a++) begin
      for (int i = 0; i < SampleLanes; i++) begin
        logic signed [SumW-1:0] sum_re;
        logic signed [SumW-1:0] sum_im;
        sum_re = SumW'(re_cos_q[a][i]) + SumW'(im_sin_q[a][i]) + SumW'(2 ** (Frac - 1));
        sum_im = SumW'(im_cos_q[a][i]) - SumW'(re_sin_q[a][i]) + SumW'(2 ** (Frac - 1));
        re_q[a][i] <= OutW'(sum_re >>> Frac);
        im_q[a][i] <= OutW'(sum_im >>> Frac);
      end
    end
  end

  assign valid_o = valid_q[Stages-1];
  assign meta_o  = meta_q[Stages-1];

  // assertions
`ifndef __ICARUS__
  a_cfo_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q[0] |-> $stable(cfo_i))
  else $error("rotator CFO changed under data");
`endif

endmodule
