module ff_fine_sync_divider #(
    parameter int unsigned Width = 32,
    parameter int unsigned QuotW = 16
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             start_i,
    input  logic [Width-1:0] num_i,
    input  logic [Width-1:0] den_i,
    output logic             done_o,
    output logic [QuotW-1:0] quot_o
);

  localparam int unsigned CountW = $clog2(QuotW + 1);

  logic [Width-1:0] rem_q;
  logic [Width-1:0] den_q;
  logic [QuotW-1:0] quot_q;
  logic [CountW-1:0] count_q;
  logic busy_q;
  logic done_q;
  logic [Width:0] shifted;
  logic take;

  // one quotient bit per cycle, numerator below denominator
  assign shifted = {rem_q, 1'b0};
  assign take    = shifted >= {1'b0, den_q};

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      rem_q  <= num_i;
      den_q  <= den_i;
      quot_q <= '0;
    end else if (busy_q) begin
      rem_q  <= Width'(take ? shifted - {1'b0, den_q} : shifted);
      quot_q <= {quot_q[QuotW-2:0], take};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      done_q  <= 1'b0;
      count_q <= '0;
    end else if (start_i) begin
      busy_q  <= 1'b1;
      done_q  <= 1'b0;
      count_q <= '0;
    end else begin
      done_q <= 1'b0;
      if (busy_q) begin
        count_q <= count_q + CountW'(1);
        if (count_q == CountW'(QuotW - 1)) begin
          busy_q <= 1'b0;
          done_q <= 1'b1;
        end
      end
    end
  end

  assign done_o = done_q;
  assign quot_o = quot_q;

  // assertions
`ifndef __ICARUS__
  a_quotient_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> num_i < den_i)
  else $error("divider started with a quotient of QuotW bits or more");
`endif

endmodule
