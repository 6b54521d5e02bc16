module ff_cordic #(
    parameter int unsigned InW  = 18,
    parameter int unsigned OutW = InW + 1,
    parameter int unsigned TagW = 1
) (
    input  logic                         clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertions sample the reset, no flop takes it as data
    input  logic                         rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                         in_valid_i,
    input  logic                         in_vector_i,
    input  logic signed       [ InW-1:0] in_x_i,
    input  logic signed       [ InW-1:0] in_y_i,
    input  ff_pkg::ff_phase_t            in_phase_i,
    input  logic              [TagW-1:0] in_tag_i,
    output logic                         out_valid_o,
    output logic signed       [OutW-1:0] out_x_o,
    output logic signed       [OutW-1:0] out_y_o,
    output ff_pkg::ff_phase_t            out_phase_o,
    output logic              [TagW-1:0] out_tag_o
);

  localparam int unsigned Iters = ff_cordic_pkg::CordicIters;
  localparam int unsigned AngleW = ff_cordic_pkg::CordicAngleW;
  localparam int unsigned PhaseW = ff_pkg::PhaseW;
  localparam int unsigned GuardW = 6;
  localparam int unsigned DataW = InW + 2 + GuardW;
  localparam int unsigned RoundW = DataW - GuardW;
  localparam int unsigned NumRails = 2;
  localparam int unsigned Latency = Iters + 5;

  // narrow rails are widened so that the deepest gain shift stays inside the operand
  localparam int unsigned GainShiftMax = 20;
  localparam int unsigned GainW = (DataW > GainShiftMax) ? DataW : GainShiftMax + 1;

  // stage numbers after the iterations
  localparam int unsigned StagePairs = Iters + 1;
  localparam int unsigned StageHalves = Iters + 2;
  localparam int unsigned StageSum = Iters + 3;

  logic                             x_negative;
  logic              [         1:0] phase_quarter;
  logic                             phase_round;
  logic              [  PhaseW-3:0] phase_residual;
  logic              [         1:0] quarter;
  logic signed       [   DataW-1:0] x_in;
  logic signed       [   DataW-1:0] y_in;
  logic signed       [   DataW-1:0] x_neg;
  logic signed       [   DataW-1:0] y_neg;
  logic signed       [   DataW-1:0] x_pre;
  logic signed       [   DataW-1:0] y_pre;
  logic              [  AngleW-1:0] z_pre;

  logic signed       [   DataW-1:0] x_q                   [            Iters+1];
  logic signed       [   DataW-1:0] y_q                   [            Iters+1];
  logic              [  AngleW-1:0] z_q                   [            Iters+1];
  logic              [   Iters-1:0] vector_q;
  logic              [ Latency-1:0] valid_q;
  logic              [    TagW-1:0] tag_q                 [            Latency];

  logic signed       [   DataW-1:0] pair_q                [           NumRails] [4];
  logic signed       [   DataW-1:0] half_q                [           NumRails] [2];
  logic signed       [   DataW-1:0] sum_q                 [           NumRails];
  logic signed       [    OutW-1:0] out_q                 [           NumRails];
  logic              [NumRails-1:0] saturate;
  logic              [  AngleW-1:0] angle_rounded;
  logic                             unused_angle_fraction;
  logic                             first_x_negative;
  ff_pkg::ff_phase_t                phase_q               [StagePairs:StageSum];

  // quadrant pre-rotation, a multiple of a quarter turn
  assign x_in           = {{2{in_x_i[InW-1]}}, in_x_i, {GuardW{1'b0}}};
  assign y_in           = {{2{in_y_i[InW-1]}}, in_y_i, {GuardW{1'b0}}};
  assign x_neg          = -x_in;
  assign y_neg          = -y_in;

  assign x_negative     = in_x_i[InW-1];
  assign phase_quarter  = in_phase_i[PhaseW-1-:2];
  assign phase_round    = in_phase_i[PhaseW-3];
  assign phase_residual = in_phase_i[PhaseW-3:0];

  always_comb begin
    if (in_vector_i) begin
      quarter = {x_negative, 1'b0};
      z_pre   = {quarter, {(AngleW - 2) {1'b0}}};
    end else begin
      quarter = phase_quarter + {1'b0, phase_round};
      z_pre   = {{2{phase_round}}, phase_residual, {(AngleW - PhaseW) {1'b0}}};
    end
  end

  always_comb begin
    case (quarter)
      2'd1: begin
        x_pre = y_neg;
        y_pre = x_in;
      end
      2'd2: begin
        x_pre = x_neg;
        y_pre = y_neg;
      end
      2'd3: begin
        x_pre = y_in;
        y_pre = x_neg;
      end
      default: begin
        x_pre = x_in;
        y_pre = y_in;
      end
    endcase
  end

  always_ff @(posedge clk_i) begin
    x_q[0]      <= x_pre;
    y_q[0]      <= y_pre;
    z_q[0]      <= z_pre;
    vector_q[0] <= in_vector_i;
    tag_q[0]    <= in_tag_i;
  end

  // micro-rotations
  for (genvar i = 0; i < Iters; i++) begin : g_iter
    localparam logic [AngleW-1:0] Atan = ff_cordic_pkg::cordic_atan(i);

    logic                    ccw;
    logic signed [DataW-1:0] x_shift;
    logic signed [DataW-1:0] y_shift;

    // vectoring turns towards the x axis, rotation towards zero angle
    assign ccw     = vector_q[i] ? y_q[i][DataW-1] : !z_q[i][AngleW-1];
    assign x_shift = x_q[i] >>> i;
    assign y_shift = y_q[i] >>> i;

    always_ff @(posedge clk_i) begin
      x_q[i+1]   <= ccw ? x_q[i] - y_shift : x_q[i] + y_shift;
      y_q[i+1]   <= ccw ? y_q[i] + x_shift : y_q[i] - x_shift;
      z_q[i+1]   <= ccw ? z_q[i] - Atan : z_q[i] + Atan;
      tag_q[i+1] <= tag_q[i];
    end

    if (i + 1 < Iters) begin : g_mode
      always_ff @(posedge clk_i) begin
        vector_q[i+1] <= vector_q[i];
      end
    end
  end

  // gain correction, 1/K as eight signed powers of two summed in a tree
  for (genvar r = 0; r < NumRails; r++) begin : g_gain
    logic signed [GainW-1:0] rail;
    logic signed [DataW-1:0] rounded;
    logic signed [RoundW-1:0] value;
    logic unused_fraction;

    assign rail = GainW'((r == 0) ? x_q[Iters] : y_q[Iters]);

    always_ff @(posedge clk_i) begin
      pair_q[r][0] <= DataW'((rail >>> 1) - (rail >>> 6));
      pair_q[r][1] <= DataW'((rail >>> 3) - (rail >>> 9));
      pair_q[r][2] <= DataW'((rail >>> 14) - (rail >>> 12));
      pair_q[r][3] <= DataW'((rail >>> 16) - (rail >>> 20));
      half_q[r][0] <= pair_q[r][0] + pair_q[r][1];
      half_q[r][1] <= pair_q[r][2] + pair_q[r][3];
      sum_q[r]     <= half_q[r][0] + half_q[r][1];
    end

    // round half up, then saturate
    assign rounded = sum_q[r] + DataW'(2 ** (GuardW - 1));
    assign value = rounded[DataW-1:GuardW];
    assign unused_fraction = ^rounded[GuardW-1:0];

    if (OutW < RoundW) begin : g_saturate
      logic [RoundW-OutW:0] upper;

      assign upper = value[RoundW-1:OutW-1];
      assign saturate[r] = !(&upper || !(|upper));

      always_ff @(posedge clk_i) begin
        if (saturate[r]) begin
          out_q[r] <= {value[RoundW-1], {(OutW - 1) {!value[RoundW-1]}}};
        end else begin
          out_q[r] <= value[OutW-1:0];
        end
      end
    end else begin : g_extend
      assign saturate[r] = 1'b0;

      always_ff @(posedge clk_i) begin
        out_q[r] <= OutW'(value);
      end
    end
  end

  // angle rounded to the output phase width
  assign angle_rounded = z_q[Iters] + AngleW'(2 ** (AngleW - PhaseW - 1));
  assign unused_angle_fraction = ^angle_rounded[AngleW-PhaseW-1:0];

  always_ff @(posedge clk_i) begin
    phase_q[StagePairs] <= angle_rounded[AngleW-1-:PhaseW];
    phase_q[StageHalves] <= phase_q[StagePairs];
    phase_q[StageSum] <= phase_q[StageHalves];
    out_phase_o <= phase_q[StageSum];
  end

  for (genvar s = Iters + 1; s < Latency; s++) begin : g_tag
    always_ff @(posedge clk_i) begin
      tag_q[s] <= tag_q[s-1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-2:0], in_valid_i};
    end
  end

  assign out_valid_o      = valid_q[Latency-1];
  assign out_x_o          = out_q[0];
  assign out_y_o          = out_q[1];
  assign out_tag_o        = tag_q[Latency-1];

  assign first_x_negative = x_q[0][DataW-1];

  // assertions
`ifndef __ICARUS__
  a_vector_right_half :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[0] && vector_q[0] |-> !first_x_negative)
  else $error("vectoring pre-rotation left x negative");

  a_no_saturation :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[StageSum] && OutW > InW |-> saturate == '0)
  else $error("output saturated although the width holds every result");
`endif

endmodule
