module ff_cand_floor (
    input  logic                                                 clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertions sample the reset, no flop takes it as data
    input  logic                                                 rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                                                 clear_i,
    input  logic                        [                  15:0] cfar_i,
    input  logic                                                 thr_req_i,
    input  logic                        [ff_cand_pkg::Nid2W-1:0] thr_nid2_i,
    input  ff_cand_pkg::ff_cand_exp_t                            thr_exp_i,
    output logic                                                 thr_valid_o,
    output logic                                                 thr_pass_enable_o,
    output ff_cand_pkg::ff_cand_power_t                          thr_cfar_o,
    output ff_cand_pkg::ff_cand_power_t                          thr_clip_o,
    output ff_cand_pkg::ff_cand_level_t                          thr_level_o,
    input  logic                                                 update_i,
    input  logic                        [ff_cand_pkg::Nid2W-1:0] update_nid2_i,
    input  ff_cand_pkg::ff_cand_exp_t                            update_exp_i,
    input  ff_cand_pkg::ff_cand_power_t                          update_mean_i,
    output logic                                                 busy_o
);

  import ff_cand_pkg::*;

  localparam int unsigned ProductW = PowerW + 16;
  localparam int unsigned ShiftW = 9;
  localparam int unsigned WideW = ProductW + PowerW;
  localparam ff_cand_power_t Saturated = '1;

  typedef logic signed [ShiftW-1:0] shift_t;

  // a * 2^shift rounded toward zero and saturated to 32 bits
  function automatic ff_cand_power_t scale(logic [ProductW-1:0] value, shift_t amount);
    logic [WideW-1:0] wide;
    ff_cand_power_t result;
    result = '0;
    if (amount >= 0) begin
      if (amount >= shift_t'(PowerW)) begin
        result = (value == '0) ? '0 : Saturated;
      end else begin
        wide   = WideW'(value) << amount;
        result = (wide[WideW-1:PowerW] != '0) ? Saturated : wide[PowerW-1:0];
      end
    end else if (-amount < shift_t'(ProductW)) begin
      wide   = WideW'(value) >> (-amount);
      result = (wide[WideW-1:PowerW] != '0) ? Saturated : wide[PowerW-1:0];
    end
    return result;
  endfunction

  // floors
  ff_cand_power_t floor_q[NumNid2];
  ff_cand_exp_t floor_exp_q[NumNid2];
  logic [NumNid2-1:0] floor_valid_q;

  // thresholds, product stage then shift stage
  logic thr_stage_q;
  logic thr_enable_q;
  logic [ProductW-1:0] product_q;
  ff_cand_power_t floor_sel_q;
  shift_t cfar_shift_q;
  shift_t clip_shift_q;
  ff_cand_level_t level_q;
  logic thr_valid_q;
  logic pass_enable_q;
  ff_cand_power_t cfar_q;
  ff_cand_power_t clip_q;
  ff_cand_level_t level_out_q;
  shift_t exp_diff;

  assign exp_diff = shift_t'(2) * (shift_t'(floor_exp_q[thr_nid2_i]) - shift_t'(thr_exp_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      thr_stage_q   <= 1'b0;
      thr_enable_q  <= 1'b0;
      product_q     <= '0;
      floor_sel_q   <= '0;
      cfar_shift_q  <= '0;
      clip_shift_q  <= '0;
      level_q       <= '0;
      thr_valid_q   <= 1'b0;
      pass_enable_q <= 1'b0;
      cfar_q        <= '0;
      clip_q        <= '0;
      level_out_q   <= '0;
    end else begin
      thr_stage_q <= thr_req_i && !clear_i;
      if (thr_req_i) begin
        thr_enable_q <= floor_valid_q[thr_nid2_i];
        product_q    <= floor_q[thr_nid2_i] * cfar_i;
        floor_sel_q  <= floor_q[thr_nid2_i];
        cfar_shift_q <= exp_diff - shift_t'(8);
        clip_shift_q <= exp_diff + shift_t'(1);
        level_q      <= key_level(power_key(floor_q[thr_nid2_i], floor_exp_q[thr_nid2_i]));
      end

      thr_valid_q <= thr_stage_q && !clear_i;
      if (thr_stage_q) begin
        pass_enable_q <= thr_enable_q;
        cfar_q        <= scale(product_q, cfar_shift_q);
        clip_q        <= thr_enable_q ? scale(ProductW'(floor_sel_q), clip_shift_q) : Saturated;
        level_out_q   <= thr_enable_q ? level_q : '0;
      end
    end
  end

  assign thr_valid_o       = thr_valid_q;
  assign thr_pass_enable_o = pass_enable_q;
  assign thr_cfar_o        = cfar_q;
  assign thr_clip_o        = clip_q;
  assign thr_level_o       = level_out_q;

  // floor update, one stage per step
  logic [3:0] upd_stage_q;
  logic [Nid2W-1:0] upd_nid2_q;
  ff_cand_exp_t upd_exp_q;
  ff_cand_power_t upd_mean_q;
  ff_cand_exp_t upd_max_q;
  ff_cand_power_t upd_floor_q;
  ff_cand_power_t upd_sum_q;
  logic upd_new_q;
  logic upd_keep_q;
  logic [5:0] upd_zeros_q;
  ff_cand_exp_t upd_steps;
  ff_cand_power_t upd_normal;
  logic upd_write;

  assign upd_steps  = (upd_max_q < ff_cand_exp_t'(upd_zeros_q >> 1)) ? upd_max_q :
      ff_cand_exp_t'(upd_zeros_q >> 1);
  assign upd_normal = upd_sum_q << (2 * upd_steps);
  assign upd_write = upd_stage_q[3];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upd_stage_q <= '0;
      upd_nid2_q  <= '0;
      upd_exp_q   <= '0;
      upd_mean_q  <= '0;
      upd_max_q   <= '0;
      upd_floor_q <= '0;
      upd_sum_q   <= '0;
      upd_new_q   <= 1'b0;
      upd_keep_q  <= 1'b0;
      upd_zeros_q <= '0;
    end else if (clear_i) begin
      upd_stage_q <= '0;
    end else begin
      upd_stage_q <= {upd_stage_q[2:0], update_i};

      // common exponent
      if (update_i) begin
        upd_nid2_q <= update_nid2_i;
        upd_exp_q <= update_exp_i;
        upd_mean_q <= update_mean_i;
        upd_new_q <= !floor_valid_q[update_nid2_i];
        upd_max_q  <= (floor_exp_q[update_nid2_i] > update_exp_i) ? floor_exp_q[update_nid2_i] :
            update_exp_i;
      end

      // aligned floor and mean
      if (upd_stage_q[0]) begin
        if (upd_new_q) begin
          upd_floor_q <= '0;
          upd_max_q   <= upd_exp_q;
        end else begin
          upd_floor_q <= align4(floor_q[upd_nid2_q], upd_max_q - floor_exp_q[upd_nid2_q]);
          upd_mean_q  <= align4(upd_mean_q, upd_max_q - upd_exp_q);
        end
      end

      // weighted sum, a new floor takes the mean as it is
      if (upd_stage_q[1]) begin
        if (upd_new_q) begin
          upd_sum_q  <= upd_mean_q;
          upd_keep_q <= upd_mean_q == '0;
        end else begin
          upd_sum_q  <= upd_floor_q - (upd_floor_q >> FloorShift) + (upd_mean_q >> FloorShift);
          upd_keep_q <= upd_floor_q == '0;
        end
      end

      if (upd_stage_q[2]) begin
        upd_zeros_q <= leading_zeros(upd_sum_q);
      end
    end
  end

  // floor registers, written in the last update stage
  // A floor that aligns to 0 lies under the resolution of the region and is kept as it is, so a
  // valid floor never becomes invalid.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      floor_valid_q <= '0;
      for (int unsigned n = 0; n < NumNid2; n++) begin
        floor_q[n]     <= '0;
        floor_exp_q[n] <= '0;
      end
    end else if (clear_i) begin
      floor_valid_q <= '0;
    end else if (upd_write && !upd_keep_q) begin
      floor_valid_q[upd_nid2_q] <= 1'b1;
      floor_q[upd_nid2_q]       <= upd_normal;
      floor_exp_q[upd_nid2_q]   <= upd_max_q - upd_steps;
    end
  end

  assign busy_o = |upd_stage_q || thr_stage_q || thr_valid_q;

  // assertions
  // a region of the same N_ID2 never starts while its floor is being updated
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(thr_req_i && |upd_stage_q && thr_nid2_i == upd_nid2_q))
  else $error("threshold requested during the floor update of the same N_ID2");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(update_i && |upd_stage_q))
  else $error("floor update started while another is running");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !thr_req_i || thr_nid2_i < Nid2W'(NumNid2))
  else $error("threshold request for an N_ID2 above 2");

endmodule
