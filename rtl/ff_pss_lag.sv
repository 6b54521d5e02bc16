module ff_pss_lag #(
    parameter ff_pkg::ff_cfg_t Cfg = ff_pkg::FfCfgBuild,
    localparam int unsigned Lanes = ff_pss_pkg::LagsPerBeat,
    localparam int unsigned EntryW = ff_pss_pkg::PowerW + ff_pss_pkg::HypW,
    localparam int unsigned BestAddrW = ff_pss_pkg::Nid2W + ff_pss_pkg::GroupW
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  logic                                              valid_i,
    input  logic                     [ff_pss_pkg::GroupW-1:0] group_i,
    input  ff_pss_pkg::ff_pss_nid2_t                          nid2_i,
    input  ff_pss_pkg::ff_pss_hyp_t                           hyp_i,
    input  logic                                              store_i,
    input  logic                                              combine_i,
    input  ff_pss_pkg::ff_pss_exp_t                           align_stored_i,
    input  ff_pss_pkg::ff_pss_exp_t                           align_own_i,
    input  ff_pss_pkg::ff_pss_exp_t                           align_new_i,
    input  ff_pss_pkg::ff_pss_exp_t                           align_old_i,
    input  ff_pkg::ff_iq16_t         [             Lanes-1:0] lag_i,
    output logic                                              best_re_o,
    output logic                     [         BestAddrW-1:0] best_raddr_o,
    input  logic                     [      Lanes*EntryW-1:0] best_rdata_i,
    output logic                                              best_we_o,
    output logic                     [         BestAddrW-1:0] best_waddr_o,
    output logic                     [      Lanes*EntryW-1:0] best_wdata_o,
    output logic                                              busy_o
);

  import ff_pss_pkg::*;

  localparam int unsigned NumAnt = ff_pkg::cfg_num_ant(Cfg);
  localparam int unsigned Stages = 8;
  localparam int unsigned SquareW = 2 * ff_pkg::FftSampleW;
  localparam int unsigned AlignW = PowerW + 1;
  localparam int unsigned MaxSteps = 16;

  typedef logic [AlignW-1:0] aligned_t;
  typedef logic [SquareW-1:0] square_t;

  typedef struct packed {
    logic [GroupW-1:0] group;
    ff_pss_nid2_t nid2;
    ff_pss_hyp_t hyp;
    logic store;
    logic combine;
    ff_pss_exp_t align_stored;
    ff_pss_exp_t align_own;
    ff_pss_exp_t align_new;
    ff_pss_exp_t align_old;
  } meta_t;

  typedef struct packed {
    ff_pss_hyp_t   hyp;
    ff_pss_power_t power;
  } entry_t;

  // v x 2 for no step, else v >> (2 steps - 1); adding 1 and halving then rounds half up
  function automatic aligned_t align_step(ff_pss_power_t value, ff_pss_exp_t steps);
    logic [PowerExpW-1:0] amount;
    if (steps == '0) begin
      return {value, 1'b0};
    end
    if (steps > PowerExpW'(MaxSteps)) begin
      return '0;
    end
    amount = {steps[PowerExpW-2:0], 1'b0} - 1'b1;
    return aligned_t'(value) >> amount;
  endfunction

  function automatic ff_pss_power_t align_round(aligned_t value);
    return value[AlignW-1:1] + PowerW'(value[0]);
  endfunction

  logic  [Stages:1] valid_q;
  meta_t [Stages:1] meta_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-1:1], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      meta_q[1].group <= group_i;
      meta_q[1].nid2 <= nid2_i;
      meta_q[1].hyp <= hyp_i;
      meta_q[1].store <= store_i;
      meta_q[1].combine <= combine_i;
      meta_q[1].align_stored <= align_stored_i;
      meta_q[1].align_own <= align_own_i;
      meta_q[1].align_new <= align_new_i;
      meta_q[1].align_old <= align_old_i;
    end
    for (int stage = 2; stage <= Stages; stage++) begin
      if (valid_q[stage-1]) begin
        meta_q[stage] <= meta_q[stage-1];
      end
    end
  end

  // stage 1: squares
  square_t [Lanes-1:0] square_re_q;
  square_t [Lanes-1:0] square_im_q;

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        square_re_q[lane] <= square_t'($signed(lag_i[lane].re) * $signed(lag_i[lane].re));
        square_im_q[lane] <= square_t'($signed(lag_i[lane].im) * $signed(lag_i[lane].im));
      end
    end
  end

  // stage 2: lag power, antenna 0 powers read back for combining
  ff_pss_power_t [Lanes-1:0] power2_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        power2_q[lane] <= square_re_q[lane] + square_im_q[lane];
      end
    end
  end

  ff_pss_power_t [Lanes-1:0] stored_power;

  if (NumAnt > 1) begin : g_store
    logic [Lanes*PowerW-1:0] store_rdata;

    ff_ram_1r1w #(
        .Depth(LagGroups),
        .Width(Lanes * PowerW)
    ) u_antenna (
        .clk_i  (clk_i),
        .we_i   (valid_q[2] && meta_q[2].store),
        .waddr_i(meta_q[2].group),
        .wdata_i(power2_q),
        .re_i   (valid_q[1] && meta_q[1].combine),
        .raddr_i(meta_q[1].group),
        .rdata_o(store_rdata)
    );

    assign stored_power = store_rdata;
  end else begin : g_no_store
    assign stored_power = '0;
  end

  // stage 3: antenna alignment shift
  aligned_t [Lanes-1:0] stored3_q;
  aligned_t [Lanes-1:0] own3_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        stored3_q[lane] <= (NumAnt > 1) ? align_step(
            stored_power[lane], meta_q[2].align_stored
        ) : '0;
        own3_q[lane] <= align_step(power2_q[lane], meta_q[2].align_own);
      end
    end
  end

  // stage 4: antenna alignment rounding
  ff_pss_power_t [Lanes-1:0] stored4_q;
  ff_pss_power_t [Lanes-1:0] own4_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[3]) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        stored4_q[lane] <= (NumAnt > 1) ? align_round(stored3_q[lane]) : '0;
        own4_q[lane] <= align_round(own3_q[lane]);
      end
    end
  end

  assign best_re_o = valid_q[4] && meta_q[4].combine && (meta_q[4].hyp != '0);
  assign best_raddr_o = {meta_q[4].nid2, meta_q[4].group};

  // stage 5: antenna sum, saturated to 32 bits
  ff_pss_power_t [Lanes-1:0] sum5_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[4]) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        logic [PowerW:0] sum;
        sum = {1'b0, stored4_q[lane]} + {1'b0, own4_q[lane]};
        sum5_q[lane] <= sum[PowerW] ? '1 : sum[PowerW-1:0];
      end
    end
  end

  // stage 6: hypothesis alignment shift, old value captured from the best buffer
  entry_t [Lanes-1:0] old_entry;
  aligned_t [Lanes-1:0] new6_q;
  aligned_t [Lanes-1:0] old6_q;
  ff_pss_hyp_t [Lanes-1:0] old_hyp6_q;

  assign old_entry = best_rdata_i;

  always_ff @(posedge clk_i) begin
    if (valid_q[5]) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        new6_q[lane] <= align_step(sum5_q[lane], meta_q[5].align_new);
        old6_q[lane] <= align_step(old_entry[lane].power, meta_q[5].align_old);
        old_hyp6_q[lane] <= old_entry[lane].hyp;
      end
    end
  end

  // stage 7: hypothesis alignment rounding
  ff_pss_power_t [Lanes-1:0] new7_q;
  ff_pss_power_t [Lanes-1:0] old7_q;
  ff_pss_hyp_t   [Lanes-1:0] old_hyp7_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[6]) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        new7_q[lane] <= align_round(new6_q[lane]);
        old7_q[lane] <= align_round(old6_q[lane]);
      end
      old_hyp7_q <= old_hyp6_q;
    end
  end

  // stage 8: keep the larger, the older hypothesis on a tie
  entry_t [Lanes-1:0] best8_q;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_select
    always_ff @(posedge clk_i) begin
      if (valid_q[7]) begin
        if (meta_q[7].hyp == '0 || new7_q[lane] > old7_q[lane]) begin
          best8_q[lane] <= {meta_q[7].hyp, new7_q[lane]};
        end else begin
          best8_q[lane] <= {old_hyp7_q[lane], old7_q[lane]};
        end
      end
    end
  end

  assign best_we_o = valid_q[8] && meta_q[8].combine;
  assign best_waddr_o = {meta_q[8].nid2, meta_q[8].group};
  assign best_wdata_o = best8_q;

  assign busy_o = |valid_q;

endmodule
