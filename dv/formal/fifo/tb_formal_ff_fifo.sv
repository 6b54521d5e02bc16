module formal_ff_fifo_sva #(
    parameter int unsigned Depth = 3,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              flush_i,
    input logic              in_valid_i,
    input logic              out_ready_i,
    input logic              in_ready,
    input logic              out_valid,
    input logic [       3:0] out_data,
    input logic [CountW-1:0] count,
    input logic              awake_q,
    input logic              push,
    input logic [CountW-1:0] occupancy_q,
    input logic              armed_q,
    input logic [       3:0] token_q,
    input logic [CountW-1:0] ahead_q,
    input logic [CountW-1:0] waited_q,
    input logic              token_out
);

  no_transfer_in_reset :
  assert property (@(posedge clk_i) !rst_ni ##1 !rst_ni |-> !in_ready && !out_valid);

  count_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      count == occupancy_q && occupancy_q <= CountW'(Depth));

  ready_when_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      awake_q |-> in_ready == (occupancy_q != CountW'(Depth)));

  valid_when_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid == (occupancy_q != '0));

  no_push_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      occupancy_q == CountW'(Depth) |-> !push);

  token_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) token_out |-> out_data == token_q);

  token_inside :
  assert property (@(posedge clk_i) disable iff (!rst_ni) armed_q |-> ahead_q < occupancy_q);

  token_progress :
  assert property (@(posedge clk_i) disable iff (!rst_ni) armed_q |-> waited_q < CountW'(Depth));

  stall_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid && !out_ready_i && !flush_i |=> out_valid && $stable(out_data));

  drains :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (out_ready_i && !in_valid_i && !flush_i) [* Depth] |=> count == '0);

endmodule

module tb_formal_ff_fifo;

  localparam int unsigned Cycles = 4000;

  logic clk = 1'b0;
  logic rst_n;
  int   cycle;

  always #5 clk = !clk;

  for (genvar d = 2; d <= 4; d++) begin : g_depth
    logic flush;
    logic in_valid;
    logic [3:0] in_data;
    logic out_ready;
    logic watch;
    int in_percent;
    int out_percent;

    formal_ff_fifo #(
        .Depth(d)
    ) u_formal (
        .clk_i      (clk),
        .rst_ni     (rst_n),
        .flush_i    (flush),
        .in_valid_i (in_valid),
        .in_data_i  (in_data),
        .out_ready_i(out_ready),
        .watch_i    (watch)
    );

    // valid held with its data until taken, rates change every 300 cycles
    always_ff @(posedge clk) begin
      if (cycle % 300 == 0) begin
        in_percent  <= $urandom_range(10, 95);
        out_percent <= $urandom_range(10, 95);
      end
      flush <= $urandom_range(0, 199) == 0;
      out_ready <= $urandom_range(0, 99) < out_percent;
      watch <= $urandom_range(0, 3) == 0;
      if (!rst_n) begin
        in_valid <= 1'b0;
      end else if (!in_valid || u_formal.in_ready || flush) begin
        in_valid <= $urandom_range(0, 99) < in_percent;
        in_data  <= 4'($urandom);
      end
    end
  end

  bind formal_ff_fifo formal_ff_fifo_sva #(.Depth(Depth)) u_sva (.*);

  initial begin
    rst_n = 1'b0;
    cycle = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (int i = 0; i < Cycles; i++) begin
      @(posedge clk);
      cycle <= i;
      if (i == Cycles / 2) begin
        rst_n <= 1'b0;
      end else if (i == Cycles / 2 + 2) begin
        rst_n <= 1'b1;
      end
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
