module ff_demod_metric #(
    parameter int unsigned NumAnt = 2,
    localparam int unsigned SumW = 23,
    localparam int unsigned EnergyW = 38
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  start_i,
    input  logic signed [NumAnt-1:0][   SumW-1:0] sum_re_i,
    input  logic signed [NumAnt-1:0][   SumW-1:0] sum_im_i,
    input  logic        [NumAnt-1:0][EnergyW-1:0] energy_i,
    output logic                                  done_o,
    output logic        [      15:0]              metric_o
);

  localparam int unsigned SquareW = 2 * SumW;
  localparam int unsigned NumW = SquareW + 2;
  localparam int unsigned DenW = EnergyW + 1;
  localparam int unsigned KeepW = 24;
  localparam int unsigned DivW = 34;
  localparam int unsigned QuotW = 7;
  localparam int unsigned MaxMetric = 127;

  typedef enum logic [2:0] {
    MetricIdle,
    MetricSquare,
    MetricSum,
    MetricNormalize,
    MetricDivide,
    MetricDone
  } metric_state_e;

  metric_state_e state_q;
  logic [SquareW-1:0] square_q[NumAnt][2];
  logic [NumW-1:0] num_q;
  logic [DenW-1:0] den_q;
  logic [NumW-1:0] num_kept_q;
  logic [DenW-1:0] den_kept_q;
  logic [15:0] metric_q;
  logic divide_start;
  logic divide_wait_q;
  logic divide_done;
  logic [QuotW-1:0] quotient;

  // normalization shift, bitlen(D) - 24
  logic [5:0] beta;

  always_comb begin
    beta = '0;
    for (int b = KeepW; b < DenW; b++) begin
      if (den_q[b]) begin
        beta = 6'(b + 1 - KeepW);
      end
    end
  end

  logic [NumW-1:0] num_sum;
  logic [DenW-1:0] den_sum;

  always_comb begin
    num_sum = '0;
    den_sum = '0;
    for (int a = 0; a < NumAnt; a++) begin
      num_sum = num_sum + NumW'(square_q[a][0]) + NumW'(square_q[a][1]);
      den_sum = den_sum + DenW'(energy_i[a]);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int a = 0; a < NumAnt; a++) begin
      square_q[a][0] <= SquareW'(SquareW'($signed(sum_re_i[a])) * SquareW'($signed(sum_re_i[a])));
      square_q[a][1] <= SquareW'(SquareW'($signed(sum_im_i[a])) * SquareW'($signed(sum_im_i[a])));
    end
    if (state_q == MetricSum) begin
      num_q <= num_sum;
      den_q <= den_sum;
    end
    if (state_q == MetricNormalize) begin
      num_kept_q <= num_q >> beta;
      den_kept_q <= den_q >> beta;
    end
  end

  // X = 2N' + D' against 256 D', quotient floor(X / 2D')
  logic [DivW-1:0] divide_num;
  logic [DivW-1:0] divide_den;
  logic saturate;

  assign divide_num = DivW'({num_kept_q, 1'b0}) + DivW'(den_kept_q);
  assign divide_den = DivW'({den_kept_q, 8'h00});
  assign saturate = divide_num >= divide_den;
  assign divide_start = state_q == MetricDivide && !divide_wait_q && den_kept_q != '0 && !saturate;

  ff_fine_sync_divider #(
      .Width(DivW),
      .QuotW(QuotW)
  ) u_divider (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(divide_start),
      .num_i  (divide_num),
      .den_i  (divide_den),
      .done_o (divide_done),
      .quot_o (quotient)
  );


  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= MetricIdle;
      metric_q      <= '0;
      divide_wait_q <= 1'b0;
    end else begin
      case (state_q)
        MetricIdle: begin
          if (start_i) begin
            state_q <= MetricSquare;
          end
        end
        MetricSquare: begin
          state_q <= MetricSum;
        end
        MetricSum: begin
          state_q <= MetricNormalize;
        end
        MetricNormalize: begin
          state_q <= MetricDivide;
        end
        MetricDivide: begin
          if (divide_wait_q) begin
            if (divide_done) begin
              metric_q      <= 16'(quotient);
              divide_wait_q <= 1'b0;
              state_q       <= MetricDone;
            end
          end else if (den_kept_q == '0) begin
            metric_q <= '0;
            state_q  <= MetricDone;
          end else if (saturate) begin
            metric_q <= 16'(MaxMetric);
            state_q  <= MetricDone;
          end else begin
            divide_wait_q <= 1'b1;
          end
        end
        default: begin
          if (start_i) begin
            state_q <= MetricSquare;
          end
        end
      endcase
    end
  end

  assign done_o   = state_q == MetricDone;
  assign metric_o = metric_q;

  // assertions
`ifndef __ICARUS__
  a_metric_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |-> metric_o <= 16'(MaxMetric))
  else $error("PSS metric above 127");

  a_start_when_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_i |-> state_q == MetricIdle || state_q == MetricDone)
  else $error("metric restarted while busy");
`endif

endmodule
