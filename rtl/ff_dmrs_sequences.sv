module ff_dmrs_sequences #(
    localparam int unsigned NumHyp = ff_dmrs_pkg::NumHyp,
    localparam int unsigned GoldW  = 31,
    localparam int unsigned BitsW  = 4
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic [       9:0]            nid_i,
    input  logic                         setup_i,
    input  logic                         rotate_i,
    input  logic [       2:0]            hyp_i,
    input  logic [       2:0]            best_hyp_i,
    input  logic                         load_i,
    input  logic                         pilot_valid_i,
    input  logic                         chan_valid_i,
    input  logic                         own_valid_i,
    input  logic                         skip_i,
    input  logic [       1:0]            part_i,
    input  logic [       1:0]            slot_i,
    output logic [NumHyp-1:0][BitsW-1:0] sym1_o,
    output logic [NumHyp-1:0][BitsW-1:0] sym3_o,
    output logic [ BitsW-1:0]            sym2_o
);

  logic [GoldW-1:0] jump_sym1;
  logic [GoldW-1:0] jump_sym2;
  logic [GoldW-1:0] jump_sym3;
  logic [2:0] jump_hyp;
  logic [GoldW-1:0] x2_sym1_q[NumHyp];
  logic [GoldW-1:0] x2_sym3_q[NumHyp];
  logic step_sym1;
  logic step_sym2;
  logic step_sym3;
  logic [GoldW-1:0] gen_x2_sym1[NumHyp];
  logic [GoldW-1:0] gen_x2_sym3[NumHyp];

  // the symbol-2 generator of the channel sweep starts from the selected hypothesis
  assign jump_hyp = setup_i ? hyp_i : best_hyp_i;

  ff_dmrs_jump u_jump (
      .nid_i    (nid_i),
      .issb_i   (jump_hyp),
      .sym1_x2_o(jump_sym1),
      .sym2_x2_o(jump_sym2),
      .sym3_x2_o(jump_sym3)
  );

  always_ff @(posedge clk_i) begin
    if (setup_i) begin
      x2_sym1_q[hyp_i] <= jump_sym1;
      x2_sym3_q[hyp_i] <= jump_sym3;
    end
  end

  // the own-SSS sweep first skips the pilots below the SSS band
  assign step_sym1 = !load_i && ((pilot_valid_i
      && ((part_i == 2'd0 && slot_i == 2'd3) || (part_i == 2'd1 && slot_i == 2'd1)))
      || ((chan_valid_i || own_valid_i) && part_i == 2'd0 && slot_i == 2'd3) || skip_i);
  assign step_sym3 = !load_i && (((pilot_valid_i || chan_valid_i || own_valid_i)
      && part_i == 2'd0 && slot_i == 2'd3) || skip_i);
  assign step_sym2 = !load_i && chan_valid_i && part_i == 2'd1 && slot_i == 2'd1;

  // the channel sweep runs the selected hypothesis on generator 0, so no
  // hypothesis mux sits between the generators and u_chan
  always_comb begin
    for (int h = 0; h < NumHyp; h++) begin
      gen_x2_sym1[h] = x2_sym1_q[h];
      gen_x2_sym3[h] = x2_sym3_q[h];
    end
    if (rotate_i) begin
      gen_x2_sym1[0] = x2_sym1_q[best_hyp_i];
      gen_x2_sym3[0] = x2_sym3_q[best_hyp_i];
    end
  end

  for (genvar h = 0; h < NumHyp; h++) begin : g_gen
    ff_dmrs_gold u_sym1 (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .load_i(load_i),
        .x1_i  (ff_dmrs_gold_pkg::GoldX1At1600),
        .x2_i  (gen_x2_sym1[h]),
        .step_i(step_sym1),
        .bits_o(sym1_o[h])
    );

    ff_dmrs_gold u_sym3 (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .load_i(load_i),
        .x1_i  (ff_dmrs_gold_pkg::GoldX1At1768),
        .x2_i  (gen_x2_sym3[h]),
        .step_i(step_sym3),
        .bits_o(sym3_o[h])
    );
  end

  ff_dmrs_gold u_sym2 (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .load_i(load_i),
      .x1_i  (ff_dmrs_gold_pkg::GoldX1At1720),
      .x2_i  (jump_sym2),
      .step_i(step_sym2),
      .bits_o(sym2_o)
  );

endmodule
