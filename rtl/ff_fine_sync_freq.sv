module ff_fine_sync_freq #(
    localparam int unsigned ZW = 34,
    localparam int unsigned CpSumW = 32
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         clear_i,
    input  logic                         valid_i,
    input  logic                         cp_i,
    input  logic signed     [    ZW-1:0] zs_re_i,
    input  logic signed     [    ZW-1:0] zs_im_i,
    input  logic signed     [CpSumW-1:0] zcp_re_i,
    input  logic signed     [CpSumW-1:0] zcp_im_i,
    input  logic            [       1:0] nid2_i,
    input  ff_pkg::ff_cfo_t              coarse_cfo_i,
    output logic                         done_o,
    output ff_pkg::ff_cfo_t              cfo_o
);

  import ff_pkg::*;

  localparam int unsigned CordicW = 18;
  localparam int unsigned AngleW = 22;

  // angles of the split-half and CP products
  function automatic logic [5:0] cordic_shift(logic signed [ZW-1:0] x, logic signed [ZW-1:0] y);
    logic [ZW-1:0] mag;
    logic [5:0] length;
    mag    = (x[ZW-1] ? ~x : x) | (y[ZW-1] ? ~y : y);
    length = '0;
    for (int b = 0; b < ZW; b++) begin
      if (mag[b]) begin
        length = 6'(b + 1);
      end
    end
    return (length > 6'(CordicW - 1)) ? length - 6'(CordicW - 1) : 6'd0;
  endfunction

  logic signed [ZW-1:0] cordic_x;
  logic signed [ZW-1:0] cordic_y;
  logic [5:0] cordic_sigma;
  logic signed [CordicW-1:0] cordic_in_x;
  logic signed [CordicW-1:0] cordic_in_y;
  logic cordic_out_valid;
  logic cordic_out_tag;
  ff_phase_t cordic_phase;
  logic signed [CordicW:0] cordic_mag_x;
  logic signed [CordicW:0] cordic_mag_y;

  assign cordic_x = cp_i ? ZW'(zcp_re_i) : zs_re_i;
  assign cordic_y = cp_i ? ZW'(zcp_im_i) : zs_im_i;
  assign cordic_sigma = cordic_shift(cordic_x, cordic_y);
  assign cordic_in_x = CordicW'(cordic_x >>> cordic_sigma);
  assign cordic_in_y = CordicW'(cordic_y >>> cordic_sigma);

  ff_cordic #(
      .InW (CordicW),
      .TagW(1)
  ) u_cordic (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (valid_i),
      .in_vector_i(1'b1),
      .in_x_i     (cordic_in_x),
      .in_y_i     (cordic_in_y),
      .in_phase_i ('0),
      .in_tag_i   (cp_i),
      .out_valid_o(cordic_out_valid),
      .out_x_o    (cordic_mag_x),
      .out_y_o    (cordic_mag_y),
      .out_phase_o(cordic_phase),
      .out_tag_o  (cordic_out_tag)
  );

  logic signed [PhaseW-1:0] theta_split_q;
  logic signed [PhaseW-1:0] theta_cp_q;
  logic split_valid_q;
  logic cp_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      theta_split_q <= '0;
      theta_cp_q    <= '0;
      split_valid_q <= 1'b0;
      cp_valid_q    <= 1'b0;
    end else begin
      if (clear_i) begin
        split_valid_q <= 1'b0;
        cp_valid_q    <= 1'b0;
      end
      if (cordic_out_valid && !cordic_out_tag) begin
        theta_split_q <= cordic_phase;
        split_valid_q <= 1'b1;
      end
      if (cordic_out_valid && cordic_out_tag) begin
        theta_cp_q <= cordic_phase;
        cp_valid_q <= 1'b1;
      end
    end
  end

  // frequency combination in units of 2^-16 subcarrier
  logic signed [AngleW-1:0] est_split;
  logic signed [AngleW-1:0] est_cp_raw;
  logic signed [AngleW-1:0] est_cp;
  logic signed [AngleW-1:0] est_delta;
  logic signed [AngleW-1:0] est_sum;
  logic signed [AngleW-1:0] est_fine;
  logic signed [CfoW:0] cfo_wide;
  ff_cfo_t cfo_total;

  logic signed [PhaseW-1:0] theta_split;

  assign theta_split = theta_split_q - ff_fine_sync_tables_pkg::split_bias(nid2_i);
  assign est_split   = AngleW'(theta_split) <<< 1;
  assign est_cp_raw  = AngleW'(theta_cp_q);
  assign est_delta   = est_split - est_cp_raw;

  always_comb begin
    if (est_delta > AngleW'(32768)) begin
      est_cp = est_cp_raw + AngleW'(65536);
    end else if (est_delta < -AngleW'(32768)) begin
      est_cp = est_cp_raw - AngleW'(65536);
    end else begin
      est_cp = est_cp_raw;
    end
    est_sum  = est_split + est_cp + (est_cp <<< 1) + AngleW'(32);
    est_fine = est_sum >>> 6;
    cfo_wide = (CfoW + 1)'(coarse_cfo_i) + (CfoW + 1)'(est_fine);
    if (cfo_wide > (CfoW + 1)'(2 ** (CfoW - 1) - 1)) begin
      cfo_total = {1'b0, {(CfoW - 1) {1'b1}}};
    end else if (cfo_wide < -(CfoW + 1)'(2 ** (CfoW - 1))) begin
      cfo_total = {1'b1, {(CfoW - 1) {1'b0}}};
    end else begin
      cfo_total = CfoW'(cfo_wide);
    end
  end

  assign done_o = split_valid_q && cp_valid_q;
  assign cfo_o  = cfo_total;

  // unused signals
  logic unused;
  assign unused = ^{cordic_mag_x, cordic_mag_y, est_fine};

endmodule
