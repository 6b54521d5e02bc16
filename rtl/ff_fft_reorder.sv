module ff_fft_reorder #(
    parameter bit          Bypass  = 1'b0,
    parameter int unsigned TimeBit = 0,
    parameter int unsigned LaneBit = 2
) (
    // verilator lint_off UNUSEDSIGNAL
    // a bypassed stage uses no clock, reset or enable
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      test_mode_i,
    input  logic                      move_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                      valid_i,
    input  ff_fft_pkg::ff_fft_lanes_t data_i,
    input  ff_fft_pkg::ff_fft_ctrl_t  ctrl_i,
    output logic                      valid_o,
    output ff_fft_pkg::ff_fft_lanes_t data_o,
    output ff_fft_pkg::ff_fft_ctrl_t  ctrl_o,
    output logic                      busy_o,
    output logic                      en_o
);

  localparam int unsigned Delay = 1 << TimeBit;

  if (!Bypass) begin : g_commutator
    logic [Delay-1:0] valid_line;
    logic gated_clk;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_line <= '0;
      end else if (move_i) begin
        valid_line <= Delay'({valid_line, valid_i});
      end
    end

    assign busy_o  = |valid_line;
    assign en_o    = move_i && (valid_i || busy_o);
    assign valid_o = valid_line[Delay-1];

    ff_clock_gate u_gate (
        .clk_i      (clk_i),
        .en_i       (en_o),
        .test_mode_i(test_mode_i),
        .clk_o      (gated_clk)
    );

    ff_fft_commutator #(
        .TimeBit(TimeBit),
        .LaneBit(LaneBit)
    ) u_commutator (
        .clk_i  (gated_clk),
        .rst_ni (rst_ni),
        .valid_i(valid_i),
        .data_i (data_i),
        .ctrl_i (ctrl_i),
        .data_o (data_o),
        .ctrl_o (ctrl_o)
    );
  end else begin : g_bypass
    assign busy_o  = 1'b0;
    assign en_o    = 1'b0;
    assign valid_o = valid_i;
    assign data_o  = data_i;
    assign ctrl_o  = ctrl_i;
  end

endmodule
