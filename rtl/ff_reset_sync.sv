module ff_reset_sync (
    input  logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertions sample the reset, no flop takes it as data
    input  logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic test_mode_i,
    output logic rst_no
);

  localparam int unsigned Stages = 2;

  logic [Stages-1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[Stages-2:0], 1'b1};
    end
  end

  // scan controls the reset directly
  assign rst_no = test_mode_i ? rst_ni : sync_q[Stages-1];

  // assertions
`ifndef __ICARUS__
  a_assert_follows :
  assert property (@(posedge clk_i) !rst_ni |-> !rst_no)
  else $error("reset output high while reset input is low");

  a_release_delayed :
  assert property (@(posedge clk_i) rst_no && !test_mode_i |-> $past(rst_ni, Stages))
  else $error("reset released early");
`endif

endmodule
