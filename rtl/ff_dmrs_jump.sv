module ff_dmrs_jump (
    input  logic [ 9:0] nid_i,
    input  logic [ 2:0] issb_i,
    output logic [30:0] sym1_x2_o,
    output logic [30:0] sym2_x2_o,
    output logic [30:0] sym3_x2_o
);

  localparam int unsigned GoldW = ff_dmrs_gold_pkg::GoldW;
  localparam int unsigned ProductW = 12;

  logic [3:0] issb_plus;
  logic [7:0] group_plus;
  logic [ProductW-1:0] product;
  logic [GoldW-1:0] cinit;

  // c_init = 2^11 (i + 1)(N_ID / 4 + 1) + 2^6 (i + 1) + N_ID mod 4
  assign issb_plus  = {1'b0, issb_i} + 4'd1;
  assign group_plus = nid_i[9:2] + 8'd1;
  assign product    = ProductW'(issb_plus) * ProductW'(group_plus);
  assign cinit      = {8'd0, product, 11'd0} + {21'd0, issb_plus, 6'd0} + {29'd0, nid_i[1:0]};

  // x2 after 1,600, 1,720 and 1,768 steps, one masked parity per state bit
  for (genvar row = 0; row < GoldW; row++) begin : g_row
    localparam logic [GoldW-1:0] Mask1600 = ff_dmrs_gold_pkg::GoldJump1600[row*GoldW+:GoldW];
    localparam logic [GoldW-1:0] Mask1720 = ff_dmrs_gold_pkg::GoldJump1720[row*GoldW+:GoldW];
    localparam logic [GoldW-1:0] Mask1768 = ff_dmrs_gold_pkg::GoldJump1768[row*GoldW+:GoldW];

    assign sym1_x2_o[row] = ^(Mask1600 & cinit);
    assign sym2_x2_o[row] = ^(Mask1720 & cinit);
    assign sym3_x2_o[row] = ^(Mask1768 & cinit);
  end

endmodule
