module ff_skid #(
    parameter type T = logic [7:0]
) (
    input  logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertions sample the reset, no flop takes it as data
    input  logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic in_valid_i,
    output logic in_ready_o,
    input  T     in_data_i,
    output logic out_valid_o,
    input  logic out_ready_i,
    output T     out_data_o
);

  logic in_ready_q;
  logic out_valid_q;
  logic skid_valid_q;
  logic skid_valid_next;
  logic out_free;
  logic push;
  T out_data_q;
  T skid_data_q;

  assign push            = in_valid_i && in_ready_q;
  assign out_free        = !out_valid_q || out_ready_i;

  // a word arriving while the output stalls parks in the skid register
  assign skid_valid_next = out_free ? 1'b0 : (skid_valid_q || push);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_ready_q   <= 1'b0;
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      in_ready_q   <= !skid_valid_next;
      skid_valid_q <= skid_valid_next;
      if (out_free) begin
        out_valid_q <= skid_valid_q || push;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_free) begin
      out_data_q <= skid_valid_q ? skid_data_q : in_data_i;
    end
    if (!out_free && push) begin
      skid_data_q <= in_data_i;
    end
  end

  assign in_ready_o  = in_ready_q;
  assign out_valid_o = out_valid_q;
  assign out_data_o  = out_data_q;

  // assertions
  // The formal proofs read this module with read_slang, which takes no implication, so every
  // check is a single expression.
  logic stalled;

  assign stalled = out_valid_o && !out_ready_i;

  a_ready_only_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(in_ready_q && skid_valid_q))
  else $error("skid ready while its spare register is full");

  a_skid_implies_out :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !skid_valid_q || out_valid_q)
  else $error("skid register full while output empty");

  a_out_valid_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(stalled) || out_valid_o)
  else $error("skid output withdrawn while stalled");

  // verilog_format: off
  a_out_data_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !$past(stalled) || out_data_o == $past(out_data_o))
  else $error("skid output changed while stalled");
  // verilog_format: on

endmodule
