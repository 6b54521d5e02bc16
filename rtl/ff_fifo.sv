module ff_fifo #(
    parameter type T = logic [7:0],
    parameter int unsigned Depth = 4,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic              clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertions sample the reset, no flop takes it as data
    input  logic              rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic              flush_i,
    input  logic              in_valid_i,
    output logic              in_ready_o,
    input  T                  in_data_i,
    output logic              out_valid_o,
    input  logic              out_ready_i,
    output T                  out_data_o,
    output logic [CountW-1:0] count_o
);

  localparam int unsigned FlopMaxBits = 4096;
  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam logic [PtrW-1:0] LastPtr = PtrW'(Depth - 1);
  localparam logic [CountW-1:0] Full = CountW'(Depth);

  logic [PtrW-1:0] write_ptr_q;
  logic [PtrW-1:0] read_ptr_q;
  logic [CountW-1:0] count_q;
  logic [CountW-1:0] count_next;
  logic in_ready_q;
  logic out_valid_q;
  logic push;
  logic pop;
  T entry_q[Depth];

  assign push = in_valid_i && in_ready_q;
  assign pop  = out_valid_q && out_ready_i;

  always_comb begin
    count_next = count_q;
    if (flush_i) begin
      count_next = '0;
    end else if (push && !pop) begin
      count_next = count_q + 1'b1;
    end else if (pop && !push) begin
      count_next = count_q - 1'b1;
    end
  end

  // pointers and flags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
      in_ready_q  <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      if (flush_i) begin
        write_ptr_q <= '0;
        read_ptr_q  <= '0;
      end else begin
        if (push) begin
          write_ptr_q <= (write_ptr_q == LastPtr) ? '0 : write_ptr_q + 1'b1;
        end
        if (pop) begin
          read_ptr_q <= (read_ptr_q == LastPtr) ? '0 : read_ptr_q + 1'b1;
        end
      end
      count_q     <= count_next;
      in_ready_q  <= count_next != Full;
      out_valid_q <= count_next != '0;
    end
  end

  // storage
  always_ff @(posedge clk_i) begin
    if (push) begin
      entry_q[write_ptr_q] <= in_data_i;
    end
  end

  assign in_ready_o  = in_ready_q;
  assign out_valid_o = out_valid_q;
  assign out_data_o  = entry_q[read_ptr_q];
  assign count_o     = count_q;

  // assertions
  // The formal proofs read this module with read_slang, which takes no implication, so every
  // check is a single expression.
  logic stalled;

  assign stalled = out_valid_o && !out_ready_i && !flush_i;

  if (Depth * $bits(T) > FlopMaxBits) begin : g_too_large
    $error("ff_fifo keeps its entries in flops, larger queues belong in a RAM wrapper");
  end

  a_no_push_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !push || count_q != Full)
  else $error("push into a full fifo");

  a_no_pop_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !pop || count_q != '0)
  else $error("pop from an empty fifo");

  if (Depth + 1 < 2 ** CountW) begin : g_count_check
    a_count_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= Full)
    else $error("fifo count out of range");
  end

  a_valid_matches_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_q == (count_q != '0))
  else $error("fifo valid disagrees with its count");

  a_out_valid_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(stalled) || out_valid_o)
  else $error("fifo output withdrawn while stalled");

  // verilog_format: off
  a_out_data_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !$past(stalled) || out_data_o == $past(out_data_o))
  else $error("fifo output changed while stalled");
  // verilog_format: on

endmodule
