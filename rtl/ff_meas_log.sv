module ff_meas_log (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               in_valid_i,
    input  logic        [31:0] in_value_i,
    input  logic signed [ 7:0] in_exp_i,
    output logic               out_valid_o,
    output logic               out_zero_o,
    output logic signed [23:0] out_db_o
);

  localparam int unsigned ValueW = 32;
  localparam int unsigned IndexW = ff_meas_log_pkg::LogIndexW;
  localparam int unsigned DbW = 24;
  localparam int unsigned ProdW = 28;
  localparam int signed DbPerOctave = 197283;
  localparam int unsigned OctaveShift = 8;

  logic [5:0] len;
  logic [ValueW+IndexW-1:0] aligned;
  logic valid_q;
  logic zero_q;
  logic signed [7:0] octave_q;
  logic [IndexW-1:0] index_q;
  logic lead_q;
  logic out_valid_q;
  logic out_zero_q;
  logic signed [DbW-1:0] db_q;
  logic signed [ProdW-1:0] product;
  logic unused;

  // octave from the leading one, fraction from the next 8 bits
  always_comb begin
    len = '0;
    for (int unsigned b = 0; b < ValueW; b++) begin
      if (in_value_i[b]) begin
        len = 6'(b + 1);
      end
    end
  end

  assign aligned = {in_value_i, {IndexW{1'b0}}} >> ((len == '0) ? 6'd0 : len - 6'd1);
  assign unused  = ^aligned[ValueW+IndexW-1:IndexW+1];

  always_ff @(posedge clk_i) begin
    zero_q   <= len == '0;
    octave_q <= $signed({2'b00, len}) - 8'sd1 + in_exp_i;
    index_q  <= aligned[IndexW-1:0];
    lead_q   <= aligned[IndexW];
  end

  assign product = ProdW'(octave_q) * $signed(ProdW'(DbPerOctave)) + ProdW'(1 << (OctaveShift - 1));

  always_ff @(posedge clk_i) begin
    out_zero_q <= zero_q;
    db_q <= DbW'(product >>> OctaveShift) + DbW'(ff_meas_log_pkg::log_fraction(index_q));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q     <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      valid_q     <= in_valid_i;
      out_valid_q <= valid_q;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_zero_o  = out_zero_q;
  assign out_db_o    = db_q;

  // assertions
  a_index_after_leading_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !valid_q || zero_q || lead_q)
  else $error("log fraction not aligned below the leading one");

endmodule
