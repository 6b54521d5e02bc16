module ff_dmrs_drift #(
    localparam int unsigned NumHyp = ff_dmrs_pkg::NumHyp,
    localparam int unsigned WaitW  = ff_dmrs_pkg::WaitW,
    localparam int unsigned CorrW  = 26,
    localparam int unsigned RotW   = 19
) (
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    input  logic                                               kill_i,
    input  logic                                               vector_i,
    input  logic                                               rotate_i,
    input  logic            [ WaitW-1:0]                       wait_i,
    input  logic            [       2:0]                       best_hyp_i,
    input  logic            [NumHyp-1:0][      1:0][CorrW-1:0] drift_i,
    input  logic            [       1:0][CorrW-1:0]            sss_drift_i,
    output logic                                               out_valid_o,
    output logic                                               out_tag_o,
    output logic            [       1:0][ RotW-1:0]            rot_o,
    output logic            [       1:0][ RotW-1:0]            rot0_o,
    output ff_pkg::ff_cfo_t                                    cfo_o
);

  localparam int unsigned CordicInW = 18;
  localparam int unsigned CfoMult = 7654;
  localparam int unsigned CfoShift = 18;
  localparam int unsigned FieldW = 32;
  localparam int unsigned RotUnit = 16384;

  // phase drift angle and the half-drift rotator
  logic [1:0][CorrW-1:0] best_drift;
  logic signed [CorrW:0] drift_re;
  logic signed [CorrW:0] drift_im;
  logic [4:0] drift_width;
  logic [4:0] drift_shift;
  logic cordic_valid;
  logic cordic_vector;
  logic signed [CordicInW-1:0] vector_x;
  logic signed [CordicInW-1:0] vector_y;
  logic signed [CordicInW-1:0] vector_x_q;
  logic signed [CordicInW-1:0] vector_y_q;
  logic signed [CordicInW-1:0] cordic_x;
  logic signed [CordicInW-1:0] cordic_y;
  ff_pkg::ff_phase_t cordic_phase;
  logic cordic_out_valid;
  logic signed [RotW-1:0] cordic_out_x;
  logic signed [RotW-1:0] cordic_out_y;
  ff_pkg::ff_phase_t cordic_out_phase;
  logic cordic_tag;
  logic cordic_tag_in;
  ff_pkg::ff_phase_t angle_q;
  logic [1:0][RotW-1:0] rot_q;
  logic [1:0][RotW-1:0] rot0_q;
  logic signed [FieldW-1:0] cfo_product;
  ff_pkg::ff_cfo_t cfo_q;

  assign best_drift = drift_i[best_hyp_i];
  assign drift_re   = (CorrW + 1)'($signed(best_drift[0])) + (CorrW + 1)'($signed(sss_drift_i[0]));
  assign drift_im   = (CorrW + 1)'($signed(best_drift[1])) + (CorrW + 1)'($signed(sss_drift_i[1]));

  always_comb begin
    logic [CorrW-1:0] bits_re;
    logic [CorrW-1:0] bits_im;
    bits_re = drift_re[CorrW-1:0] ^ {CorrW{drift_re[CorrW]}};
    bits_im = drift_im[CorrW-1:0] ^ {CorrW{drift_im[CorrW]}};
    drift_width = '0;
    for (int unsigned b = 0; b < CorrW; b++) begin
      if (bits_re[b] || bits_im[b]) begin
        drift_width = 5'(b + 1);
      end
    end
  end

  assign drift_shift = (drift_width > 5'(CordicInW - 1)) ? drift_width - 5'(CordicInW - 1) : '0;
  // the rotation state issues w (tag 0) and then w0 (tag 1)
  assign cordic_valid = ((vector_i && wait_i == '0) || (rotate_i && wait_i < 5'd2)) && !kill_i;
  assign cordic_tag_in = wait_i[0];
  assign cordic_vector = vector_i;
  assign vector_x = CordicInW'(drift_re >>> drift_shift);
  assign vector_y = CordicInW'(drift_im >>> drift_shift);

  // The drift and the best hypothesis settle before the ratio state, which
  // always precedes the vector state, so the vector input is registered a cycle
  // early to take the hypothesis mux and the width search off the CORDIC path.
  always_ff @(posedge clk_i) begin
    vector_x_q <= vector_x;
    vector_y_q <= vector_y;
  end

  assign cordic_x = vector_i ? vector_x_q : CordicInW'(RotUnit);
  assign cordic_y = vector_i ? vector_y_q : '0;
  assign cordic_phase = (wait_i == '0) ? ff_pkg::ff_phase_t'($signed(angle_q) >>> 1) : angle_q;

  ff_cordic #(
      .InW (CordicInW),
      .OutW(RotW),
      .TagW(1)
  ) u_cordic (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (cordic_valid),
      .in_vector_i(cordic_vector),
      .in_x_i     (cordic_x),
      .in_y_i     (cordic_y),
      .in_phase_i (cordic_phase),
      .in_tag_i   (cordic_tag_in),
      .out_valid_o(cordic_out_valid),
      .out_x_o    (cordic_out_x),
      .out_y_o    (cordic_out_y),
      .out_phase_o(cordic_out_phase),
      .out_tag_o  (cordic_tag)
  );

  assign cfo_product = FieldW'($signed(
      angle_q
  )) * $signed(
      FieldW'(CfoMult)
  ) + FieldW'(1 << (CfoShift - 1));

  always_ff @(posedge clk_i) begin
    if (vector_i && cordic_out_valid) begin
      angle_q <= cordic_out_phase;
    end
    if (rotate_i && cordic_out_valid && !cordic_tag) begin
      rot_q <= {cordic_out_y, cordic_out_x};
      cfo_q <= ff_pkg::ff_cfo_t'(cfo_product >>> CfoShift);
    end
    if (rotate_i && cordic_out_valid && cordic_tag) begin
      rot0_q <= {cordic_out_y, cordic_out_x};
    end
  end

  assign out_valid_o = cordic_out_valid;
  assign out_tag_o   = cordic_tag;
  assign rot_o       = rot_q;
  assign rot0_o      = rot0_q;
  assign cfo_o       = cfo_q;

  // unused signals
  logic unused;
  assign unused = ^{drift_width};

  // assertions
  a_vector_input_settled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(cordic_valid && cordic_vector)
                   || (vector_x_q == vector_x && vector_y_q == vector_y))
  else $error("vector input of the CORDIC changed after the ratio state");

endmodule
