module formal_ff_fifo #(
    parameter int unsigned Depth = 3
) (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       flush_i,
    input logic       in_valid_i,
    input logic [3:0] in_data_i,
    input logic       out_ready_i,
    input logic       watch_i
);

  localparam int unsigned CountW = $clog2(Depth + 1);

  logic              in_ready;
  logic              out_valid;
  logic [       3:0] out_data;
  logic [CountW-1:0] count;

  ff_fifo #(
      .T    (logic [3:0]),
      .Depth(Depth)
  ) dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready),
      .in_data_i  (in_data_i),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data),
      .count_o    (count)
  );

  // reset in the first cycle
  logic started_q = 1'b0;

  // a reset held over a clock edge, so that checks in reset skip the edge it starts on
  logic held_reset_q = 1'b0;

  always_ff @(posedge clk_i) begin
    held_reset_q <= started_q && !rst_ni;
    started_q <= 1'b1;
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  always_comb begin
  end

  // input valid held until ready, with its data
  logic in_stall_q;
  logic [3:0] in_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_stall_q <= 1'b0;
      in_data_q  <= '0;
    end else begin
      in_stall_q <= in_valid_i && !in_ready && !flush_i;
      in_data_q  <= in_data_i;
    end
  end

  always_comb begin
    if (rst_ni && in_stall_q) begin
      assume (in_valid_i && in_data_i == in_data_q);
    end
  end

  // reference occupancy
  logic awake_q;
  logic push;
  logic pop;
  logic [CountW-1:0] occupancy_q;

  assign push = in_valid_i && in_ready;
  assign pop  = out_valid && out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awake_q <= 1'b0;
    end else begin
      awake_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occupancy_q <= '0;
    end else if (flush_i) begin
      occupancy_q <= '0;
    end else begin
      occupancy_q <= occupancy_q + CountW'(push) - CountW'(pop);
    end
  end

  // one tracked word: its value, the words ahead of it and the ready cycles since it entered
  logic armed_q;
  logic [3:0] token_q;
  logic [CountW-1:0] ahead_q;
  logic [CountW-1:0] waited_q;
  logic arm;
  logic token_out;

  assign arm = watch_i && push && !flush_i && (!armed_q || token_out);
  assign token_out = armed_q && pop && ahead_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q  <= 1'b0;
      token_q  <= '0;
      ahead_q  <= '0;
      waited_q <= '0;
    end else if (flush_i) begin
      armed_q <= 1'b0;
    end else if (arm) begin
      armed_q  <= 1'b1;
      token_q  <= in_data_i;
      ahead_q  <= occupancy_q - CountW'(pop);
      waited_q <= '0;
    end else if (token_out) begin
      armed_q <= 1'b0;
    end else if (armed_q) begin
      ahead_q  <= ahead_q - CountW'(pop);
      waited_q <= waited_q + CountW'(out_ready_i);
    end
  end

  // properties
  logic stalled_q;
  logic [3:0] stalled_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stalled_q      <= 1'b0;
      stalled_data_q <= '0;
    end else begin
      stalled_q      <= out_valid && !out_ready_i && !flush_i;
      stalled_data_q <= out_data;
    end
  end

  always_comb begin
    if (!rst_ni && held_reset_q) begin
      no_transfer_in_reset : assert (!in_ready && !out_valid);
    end else if (started_q) begin
      count_matches : assert (count == occupancy_q && occupancy_q <= CountW'(Depth));
      ready_when_room : assert (in_ready == (awake_q && occupancy_q != CountW'(Depth)));
      valid_when_held : assert (out_valid == (occupancy_q != '0));
      no_push_when_full : assert (!(push && occupancy_q == CountW'(Depth)));
      token_in_order : assert (!token_out || out_data == token_q);
      token_inside : assert (!armed_q || ahead_q < occupancy_q);
      token_progress : assert (!armed_q || waited_q < CountW'(Depth));
      stall_kept : assert (!stalled_q || (out_valid && out_data == stalled_data_q));
    end
  end

endmodule
