module ff_demod_extract #(
    parameter int unsigned NumAnt = 2,
    parameter type wr_req_t = ff_pkg::ff_rebuf_req_t,
    localparam int unsigned Lanes = ff_pkg::FftLanes,
    localparam int unsigned SumW = 23,
    localparam int unsigned EnergyW = 38
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic                                        clear_i,
    input  logic                                        flush_i,
    input  logic                                        valid_i,
    input  ff_pkg::ff_iq16_t  [ Lanes-1:0]              data_i,
    input  logic              [       4:0]              beat_i,
    input  logic              [       1:0]              symbol_i,
    input  logic                                        ant_i,
    input  ff_pkg::ff_fexp_t                            exp_i,
    input  ff_pkg::ff_fexp_t                            re_exp_i,
    input  logic              [       4:0]              advance_i,
    input  ff_pkg::ff_phase_t                           phase_step_i,
    input  logic              [       1:0]              nid2_i,
    input  ff_pkg::ff_rebuf_t                           buffer_i,
    output logic                                        wr_valid_o,
    output wr_req_t                                     wr_o,
    output logic signed       [NumAnt-1:0][   SumW-1:0] pss_sum_re_o,
    output logic signed       [NumAnt-1:0][   SumW-1:0] pss_sum_im_o,
    output logic              [NumAnt-1:0][EnergyW-1:0] pss_energy_o,
    output logic                                        busy_o
);

  localparam int unsigned DataW = 16;
  localparam int unsigned SineW = ff_phasor_pkg::TrigW;
  localparam int unsigned ProductW = DataW + SineW;
  localparam int unsigned RotW = ProductW + 1;
  localparam int unsigned Frac = 11;
  localparam int unsigned IndexW = ff_phasor_pkg::IndexW;
  localparam int unsigned ShiftW = 6;
  localparam int unsigned WordW = ff_pkg::ReWordW;
  localparam int unsigned Stages = 6;
  localparam int unsigned PssWordBase = 96;
  localparam int unsigned AntWords = 128;
  localparam int unsigned EnergyTermW = 2 * DataW;

  typedef logic signed [DataW-1:0] data_t;

  data_t in_re[Lanes];
  data_t in_im[Lanes];

  for (genvar i = 0; i < Lanes; i++) begin : g_in
    assign in_re[i] = data_i[i].re;
    assign in_im[i] = data_i[i].im;
  end

  // beat to buffer word, bins 120 to 135 carry no subcarrier
  logic keep;
  logic [WordW-1:0] address;
  logic [3:0] pss_word;

  always_comb begin
    keep     = 1'b0;
    address  = '0;
    pss_word = '0;
    if (symbol_i == 2'd0) begin
      if (beat_i <= 5'd7) begin
        keep     = 1'b1;
        pss_word = 4'(beat_i + 5'd8);
      end else if (beat_i >= 5'd24) begin
        keep     = 1'b1;
        pss_word = 4'(beat_i - 5'd24);
      end
      address = WordW'(PssWordBase) + WordW'(pss_word);
    end else begin
      if (beat_i <= 5'd14) begin
        keep    = 1'b1;
        address = WordW'(beat_i + 5'd15);
      end else if (beat_i >= 5'd17) begin
        keep    = 1'b1;
        address = WordW'(beat_i - 5'd17);
      end
      address = address + WordW'({2'(symbol_i - 2'd1), 5'd0});
    end
    if (ant_i) begin
      address = address + WordW'(AntWords);
    end
  end

  // stage 1, phase index per lane: 256 f A + l Phi
  logic [Stages-1:0] valid_q;
  logic [Stages-2:0] pss_q;
  logic [WordW-1:0] address_q[Stages];
  logic [3:0] pss_word_q[Stages];
  logic ant_q[Stages];
  logic [ShiftW-1:0] shift_q;
  logic [IndexW-1:0] index_q[Lanes];
  data_t x_re_q[2][Lanes];
  data_t x_im_q[2][Lanes];

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < Lanes; i++) begin
      logic signed [8:0] freq;
      logic [15:0] phase;
      freq  = $signed({beat_i[4], beat_i, 3'(i)});
      phase = ((16'(freq) * 16'(advance_i)) << 8) + 16'(16'(symbol_i) * phase_step_i);
      index_q[i]   <= IndexW'((phase + 16'd32) >> 6);
      x_re_q[0][i] <= in_re[i];
      x_im_q[0][i] <= in_im[i];
    end
    shift_q       <= re_exp_i - exp_i;
    address_q[0]  <= address;
    pss_word_q[0] <= pss_word;
    ant_q[0]      <= ant_i;
    for (int s = 1; s < Stages; s++) begin
      address_q[s]  <= address_q[s-1];
      pss_word_q[s] <= pss_word_q[s-1];
      ant_q[s]      <= ant_q[s-1];
    end
  end

  // stage 2, phasor
  ff_phasor_pkg::trig_t cos_q[Lanes];
  ff_phasor_pkg::trig_t sin_q[Lanes];
  logic [ShiftW-1:0] shift2_q;

  always_ff @(posedge clk_i) begin
    shift2_q <= shift_q;
    for (int i = 0; i < Lanes; i++) begin
      ff_phasor_pkg::phasor_t phasor;
      phasor = ff_phasor_pkg::phasor(index_q[i]);
      cos_q[i] <= phasor.re;
      sin_q[i] <= phasor.im;
      x_re_q[1][i] <= x_re_q[0][i];
      x_im_q[1][i] <= x_im_q[0][i];
    end
  end

  // stage 3, products of X and cos + j sin
  logic signed [ProductW-1:0] rc_q[Lanes];
  logic signed [ProductW-1:0] is_q[Lanes];
  logic signed [ProductW-1:0] rs_q[Lanes];
  logic signed [ProductW-1:0] ic_q[Lanes];
  logic [ShiftW-1:0] shift3_q;

  always_ff @(posedge clk_i) begin
    shift3_q <= shift2_q;
    for (int i = 0; i < Lanes; i++) begin
      rc_q[i] <= x_re_q[1][i] * cos_q[i];
      is_q[i] <= x_im_q[1][i] * sin_q[i];
      rs_q[i] <= x_re_q[1][i] * sin_q[i];
      ic_q[i] <= x_im_q[1][i] * cos_q[i];
    end
  end

  // stage 4, round half up at 2^(11 + sigma) and saturate
  function automatic data_t narrow(logic signed [RotW-1:0] value, logic [ShiftW-1:0] sigma);
    logic signed [RotW+1:0] wide;
    logic signed [RotW+1:0] shifted;
    logic [5:0] total;
    total = 6'(Frac) + sigma;
    wide  = (RotW + 2)'(value);
    if (total >= 6'(RotW + 1)) begin
      return '0;
    end
    wide    = wide + ((RotW + 2)'(1) << (total - 6'd1));
    shifted = wide >>> total;
    if (shifted > (RotW + 2)'(32767)) begin
      return 16'sh7fff;
    end else if (shifted < -(RotW + 2)'(32768)) begin
      return -16'sh8000;
    end
    return DataW'(shifted);
  endfunction

  data_t r_re_q[Lanes];
  data_t r_im_q[Lanes];

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < Lanes; i++) begin
      r_re_q[i] <= narrow(RotW'(rc_q[i]) - RotW'(is_q[i]), shift3_q);
      r_im_q[i] <= narrow(RotW'(rs_q[i]) + RotW'(ic_q[i]), shift3_q);
    end
  end

  // stage 5, PSS sign removal and the buffer write
  logic wr_valid_q;
  ff_pkg::ff_rebuf_t wr_buffer_q;
  logic [WordW-1:0] wr_addr_q;
  data_t h_re_q[Lanes];
  data_t h_im_q[Lanes];
  logic [7:0] signs;

  assign signs = ff_demod_tables_pkg::pss_sign_word(nid2_i, pss_word_q[3]);

  always_ff @(posedge clk_i) begin
    wr_buffer_q <= buffer_i;
    wr_addr_q   <= address_q[3];
    for (int i = 0; i < Lanes; i++) begin
      if (!pss_q[3]) begin
        h_re_q[i] <= r_re_q[i];
        h_im_q[i] <= r_im_q[i];
      end else if (pss_word_q[3] == 4'd15 && i == Lanes - 1) begin
        h_re_q[i] <= '0;
        h_im_q[i] <= '0;
      end else if (signs[i]) begin
        h_re_q[i] <= -r_re_q[i];
        h_im_q[i] <= -r_im_q[i];
      end else begin
        h_re_q[i] <= r_re_q[i];
        h_im_q[i] <= r_im_q[i];
      end
    end
  end

  logic [Lanes-1:0][2*DataW-1:0] wr_data;

  for (genvar i = 0; i < Lanes; i++) begin : g_wr
    assign wr_data[i] = {h_im_q[i], h_re_q[i]};
  end

  always_comb begin
    wr_o        = '0;
    wr_o.buffer = wr_buffer_q;
    wr_o.addr   = wr_addr_q;
    wr_o.write  = 1'b1;
    wr_o.data   = wr_data;
  end

  // stage 6, PSS correlation sums per antenna
  logic signed [SumW-1:0] beat_re;
  logic signed [SumW-1:0] beat_im;
  logic [EnergyW-1:0] beat_energy_q;
  logic signed [SumW-1:0] beat_re_q;
  logic signed [SumW-1:0] beat_im_q;
  logic [EnergyTermW-1:0] square_q[Lanes];
  logic [EnergyW-1:0] beat_energy;

  always_comb begin
    beat_re = '0;
    beat_im = '0;
    beat_energy = '0;
    for (int i = 0; i < Lanes; i++) begin
      beat_re = beat_re + SumW'(h_re_q[i]);
      beat_im = beat_im + SumW'(h_im_q[i]);
      beat_energy = beat_energy + EnergyW'(square_q[i]);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < Lanes; i++) begin
      square_q[i] <= EnergyTermW'(EnergyTermW'(h_re_q[i]) * EnergyTermW'(h_re_q[i]))
                   + EnergyTermW'(EnergyTermW'(h_im_q[i]) * EnergyTermW'(h_im_q[i]));
    end
    beat_re_q <= beat_re;
    beat_im_q <= beat_im;
  end

  logic signed [SumW-1:0] sum_re_q[NumAnt];
  logic signed [SumW-1:0] sum_im_q[NumAnt];
  logic [EnergyW-1:0] energy_q[NumAnt];
  logic sum_valid_q;
  logic energy_valid_q;
  logic sum_ant_q;
  logic energy_ant_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q        <= '0;
      pss_q          <= '0;
      wr_valid_q     <= 1'b0;
      sum_valid_q    <= 1'b0;
      energy_valid_q <= 1'b0;
      sum_ant_q      <= 1'b0;
      energy_ant_q   <= 1'b0;
      beat_energy_q  <= '0;
      for (int a = 0; a < NumAnt; a++) begin
        sum_re_q[a] <= '0;
        sum_im_q[a] <= '0;
        energy_q[a] <= '0;
      end
    end else if (flush_i) begin
      valid_q        <= '0;
      wr_valid_q     <= 1'b0;
      sum_valid_q    <= 1'b0;
      energy_valid_q <= 1'b0;
    end else begin
      valid_q        <= {valid_q[Stages-2:0], valid_i && keep};
      pss_q          <= {pss_q[Stages-3:0], symbol_i == 2'd0};
      wr_valid_q     <= valid_q[3];
      sum_valid_q    <= valid_q[4] && pss_q[4];
      sum_ant_q      <= ant_q[4];
      energy_valid_q <= sum_valid_q;
      energy_ant_q   <= sum_ant_q;
      beat_energy_q  <= beat_energy;
      if (clear_i) begin
        for (int a = 0; a < NumAnt; a++) begin
          sum_re_q[a] <= '0;
          sum_im_q[a] <= '0;
          energy_q[a] <= '0;
        end
      end else begin
        for (int a = 0; a < NumAnt; a++) begin
          if (sum_valid_q && sum_ant_q == a[0]) begin
            sum_re_q[a] <= sum_re_q[a] + beat_re_q;
            sum_im_q[a] <= sum_im_q[a] + beat_im_q;
          end
          if (energy_valid_q && energy_ant_q == a[0]) begin
            energy_q[a] <= energy_q[a] + beat_energy_q;
          end
        end
      end
    end
  end

  for (genvar a = 0; a < NumAnt; a++) begin : g_out
    assign pss_sum_re_o[a] = sum_re_q[a];
    assign pss_sum_im_o[a] = sum_im_q[a];
    assign pss_energy_o[a] = energy_q[a];
  end

  assign wr_valid_o = wr_valid_q;
  assign busy_o     = valid_q != '0 || wr_valid_q || sum_valid_q || energy_valid_q;

  // assertions
`ifndef __ICARUS__
  a_exponent_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> exp_i <= re_exp_i)
  else $error("spectrum exponent above the common exponent");

  a_clear_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_i |-> !busy_o)
  else $error("PSS sums cleared with spectra in flight");
`endif

endmodule
