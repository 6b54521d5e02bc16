module tb_gated_register #(
    parameter int unsigned Width = 16
) (
    input  logic             clk_i,
    input  logic [Width-1:0] d_i,
    output logic [Width-1:0] q_o
);

  always_ff @(posedge clk_i) begin
    q_o <= d_i;
  end

endmodule
