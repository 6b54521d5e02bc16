module ff_dmrs_read #(
    parameter  bit          Rx2  = 1'b1,
    localparam int unsigned ValW = 16
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  flush_i,
    input  logic                                  clear_i,
    input  logic                                  active_i,
    input  logic             [2:0]                sweep_i,
    input  logic             [7:0]                slot_i,
    input  logic             [6:0]                pos_i,
    input  logic             [2:0]                phase_i,
    input  logic                                  credit_ok_i,
    output logic                                  rd_active_o,
    output logic                                  rebuf_valid_o,
    output logic             [7:0]                rebuf_addr_o,
    input  ff_pkg::ff_iq16_t [7:0]                rebuf_rdata_i,
    output logic signed      [4:0]                norm_shift_o,
    output logic                                  out_valid_o,
    output logic             [2:0]                out_sweep_o,
    output logic             [1:0]                out_part_o,
    output logic             [1:0]                out_slot_o,
    output logic             [4:0]                out_pos_o,
    output logic                                  out_ant_o,
    output logic             [1:0]                out_sym_o,
    output logic                                  out_last_o,
    output logic             [7:0][1:0][ValW-1:0] out_word_o
);

  localparam int unsigned MagW = 15;
  localparam int unsigned InterSlots = 120;
  localparam int unsigned Sym2Slots = 24;
  localparam int unsigned ReadLatency = 2;
  localparam int signed NormTarget = 13;
  localparam int unsigned EdgeLow = 6;
  localparam int unsigned EdgeHigh = 24;
  localparam int unsigned DenseLast = 22;
  localparam int unsigned Sym2Base = 32;
  localparam int unsigned PssBase = 96;
  localparam int unsigned FirstSssWord = 7;
  localparam int unsigned SssBase = 39;
  localparam logic [2:0] SweepScan = 3'd0;
  localparam logic [2:0] SweepPilot = 3'd1;
  localparam logic [2:0] SweepChan = 3'd2;
  localparam logic [2:0] SweepOwn = 3'd4;
  localparam int unsigned OwnLastSss = 14;

  typedef logic [7:0][1:0][ValW-1:0] nword_t;

  logic unused;

  // normalized values stay within 15 bits, so the upper bits are sign copies
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [ValW-1:0] normalize(logic [ValW-1:0] value, logic signed [4:0] shift);
    logic signed [ValW+1:0] wide;
    if (shift >= 0) begin
      wide = (ValW + 2)'($signed(value)) <<< shift;
    end else begin
      wide = ((ValW + 2)'($signed(value)) + (ValW + 2)'(1 << (-shift - 1))) >>> (-shift);
    end
    return wide[ValW-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // read schedule
  logic [2:0] rd_sweep;
  logic rd_active;
  logic [1:0] rd_part;
  logic [1:0] rd_slot;
  logic [4:0] rd_pos;
  logic rd_ant;
  logic [1:0] rd_sym;
  logic rd_last;
  logic rd_real;
  logic [7:0] rd_addr;
  logic [7:0] inter_index;
  logic [7:0] sym2_index;
  logic [7:0] sss_index;
  logic [6:0] eq_index;
  logic chan_edge;
  logic chan_dense;

  assign inter_index = slot_i;
  assign sym2_index  = slot_i - 8'(InterSlots);
  assign sss_index   = slot_i - 8'(InterSlots + Sym2Slots);

  // channel sweep groups: symbols 1 and 3, then symbol 2 at the edges or the next SSS and PSS words
  assign chan_edge   = pos_i < 7'(EdgeLow) || pos_i >= 7'(EdgeHigh);
  assign chan_dense  = !chan_edge && pos_i <= 7'(DenseLast);

  always_comb begin
    rd_active = 1'b0;
    rd_part   = '0;
    rd_slot   = '0;
    rd_pos    = '0;
    rd_ant    = 1'b0;
    rd_sym    = 2'd1;
    rd_last   = 1'b0;
    rd_real   = 1'b1;
    rd_addr   = '0;
    eq_index  = '0;
    rd_sweep  = sweep_i;
    unique case (sweep_i)
      SweepScan, SweepPilot: begin
        rd_active = active_i;
        if (slot_i < 8'(InterSlots)) begin
          rd_part = 2'd0;
          rd_slot = inter_index[1:0];
          rd_pos  = inter_index[6:2];
          rd_ant  = inter_index[0];
          rd_addr = {rd_ant, inter_index[1], 6'(rd_pos)};
        end else if (slot_i < 8'(InterSlots + Sym2Slots)) begin
          rd_part = 2'd1;
          rd_ant  = sym2_index[0];
          rd_slot = {1'b0, rd_ant};
          rd_pos  = (sym2_index[5:1] < 5'd6) ? sym2_index[5:1] : sym2_index[5:1] + 5'd18;
          rd_addr = {rd_ant, 2'b01, rd_pos};
        end else begin
          rd_part = 2'd2;
          rd_slot = sss_index[1:0];
          rd_pos  = {1'b0, sss_index[5:2]};
          rd_ant  = sss_index[1];
          rd_addr = {rd_ant, 7'(sss_index[0] ? 7'd96 : 7'd39) + 7'(sss_index[5:2])};
        end
      end
      SweepChan: begin
        rd_active = active_i;
        rd_pos    = pos_i[4:0];
        if (phase_i < 3'd4) begin
          rd_part = 2'd0;
          rd_slot = phase_i[1:0];
          rd_ant  = phase_i[1];
          rd_addr = {rd_ant, phase_i[0], 6'(pos_i)};
          rd_last = !chan_edge && !chan_dense && phase_i == 3'd3;
        end else if (chan_edge) begin
          rd_part = 2'd1;
          rd_ant  = phase_i[0];
          rd_slot = {1'b0, rd_ant};
          rd_addr = {rd_ant, 7'(Sym2Base) + 7'(pos_i)};
          rd_last = phase_i == 3'd5;
        end else begin
          // the SSS word of the next position and the PSS-estimate word of the same subcarriers
          rd_part = 2'd2;
          rd_ant = phase_i[1];
          rd_slot = {rd_ant, phase_i[0]};
          rd_addr = {
            rd_ant,
            phase_i[0] ? 7'(PssBase + 1 - FirstSssWord) + 7'(pos_i) : 7'(Sym2Base + 1) + 7'(pos_i)
          };
          rd_last = phase_i == 3'd7;
          rd_real = pos_i != 7'(DenseLast);
        end
      end
      SweepOwn: begin
        // SSS words two positions ahead of the pilots, after a first group of positions 7 and 8
        rd_active = active_i;
        if (pos_i == '0) begin
          rd_part = 2'd2;
          rd_ant  = phase_i[0];
          rd_slot = {1'b0, rd_ant};
          rd_pos  = 5'(FirstSssWord) + 5'(phase_i[1]);
          rd_addr = {rd_ant, 7'(SssBase) + 7'(phase_i[1])};
        end else if (phase_i < 3'd2) begin
          rd_part = 2'd2;
          rd_ant  = phase_i[0];
          rd_slot = {1'b0, rd_ant};
          rd_pos  = 5'(pos_i) + 5'(FirstSssWord + 1);
          rd_addr = {rd_ant, 7'(SssBase + 1) + 7'(pos_i)};
          rd_real = pos_i <= 7'(OwnLastSss);
        end else begin
          rd_part = 2'd0;
          rd_slot = 2'(phase_i - 3'd2);
          rd_ant  = rd_slot[0];
          rd_pos  = 5'(pos_i) + 5'(FirstSssWord - 1);
          rd_addr = {rd_ant, rd_slot[1], 6'(rd_pos)};
        end
      end
      default: begin
        rd_active = active_i && ((phase_i == 3'd0 && credit_ok_i) || phase_i == 3'd1);
        rd_ant    = phase_i[0];
        if (pos_i < 7'd30) begin
          rd_sym = 2'd1;
          rd_pos = pos_i[4:0];
        end else if (pos_i < 7'd42) begin
          rd_sym   = 2'd2;
          eq_index = pos_i - 7'd30;
          rd_pos   = (eq_index < 7'd6) ? eq_index[4:0] : eq_index[4:0] + 5'd18;
        end else begin
          rd_sym   = 2'd3;
          eq_index = pos_i - 7'd42;
          rd_pos   = eq_index[4:0];
        end
        rd_addr = {rd_ant, 2'(rd_sym - 2'd1), rd_pos};
      end
    endcase
  end

  assign rebuf_valid_o = rd_active && !flush_i && rd_real && (Rx2 || !rd_ant);
  assign rebuf_addr_o  = rd_addr;
  assign rd_active_o   = rd_active;

  // read tags, two cycles behind the request
  logic [ReadLatency-1:0] tag_valid_q;
  logic [2:0] tag_sweep_q[ReadLatency];
  logic [1:0] tag_part_q[ReadLatency];
  logic [1:0] tag_slot_q[ReadLatency];
  logic [4:0] tag_pos_q[ReadLatency];
  logic tag_ant_q[ReadLatency];
  logic [1:0] tag_sym_q[ReadLatency];
  logic tag_last_q[ReadLatency];
  logic tag_real_q[ReadLatency];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_valid_q <= '0;
    end else if (flush_i) begin
      tag_valid_q <= '0;
    end else begin
      tag_valid_q <= {tag_valid_q[0], rd_active};
    end
  end

  always_ff @(posedge clk_i) begin
    tag_sweep_q[0] <= rd_sweep;
    tag_part_q[0]  <= rd_part;
    tag_slot_q[0]  <= rd_slot;
    tag_pos_q[0]   <= rd_pos;
    tag_ant_q[0]   <= rd_ant;
    tag_sym_q[0]   <= rd_sym;
    tag_last_q[0]  <= rd_last;
    tag_real_q[0]  <= rd_real;
    tag_sweep_q[1] <= tag_sweep_q[0];
    tag_part_q[1]  <= tag_part_q[0];
    tag_slot_q[1]  <= tag_slot_q[0];
    tag_pos_q[1]   <= tag_pos_q[0];
    tag_ant_q[1]   <= tag_ant_q[0];
    tag_sym_q[1]   <= tag_sym_q[0];
    tag_last_q[1]  <= tag_last_q[0];
    tag_real_q[1]  <= tag_real_q[0];
  end

  // arriving word, antenna 1 without RX2 and the slots past the last SSS word read as zero
  logic arr_valid;
  logic arr_real;
  ff_pkg::ff_iq16_t [7:0] arr_word;
  logic [ValW-1:0] arr_re[8];
  logic [ValW-1:0] arr_im[8];
  logic [MagW-1:0] arr_magnitude;
  logic [MagW-1:0] magnitude_q;
  logic [3:0] norm_bits;
  logic signed [4:0] norm_shift;

  assign arr_valid = tag_valid_q[ReadLatency-1];
  assign arr_real  = tag_real_q[ReadLatency-1] && (Rx2 || !tag_ant_q[ReadLatency-1]);
  assign arr_word  = arr_real ? rebuf_rdata_i : '0;

  for (genvar e = 0; e < 8; e++) begin : g_elem
    assign arr_re[e] = arr_word[e].re;
    assign arr_im[e] = arr_word[e].im;
  end

  always_comb begin
    arr_magnitude = '0;
    for (int e = 0; e < 8; e++) begin
      arr_magnitude = arr_magnitude | (arr_re[e][MagW-1:0] ^ {MagW{arr_re[e][MagW]}})
          | (arr_im[e][MagW-1:0] ^ {MagW{arr_im[e][MagW]}});
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      magnitude_q <= '0;
    end else if (clear_i) begin
      magnitude_q <= '0;
    end else if (arr_valid && tag_sweep_q[ReadLatency-1] == SweepScan) begin
      magnitude_q <= magnitude_q | arr_magnitude;
    end
  end

  always_comb begin
    norm_bits = '0;
    for (int unsigned b = 0; b < MagW; b++) begin
      if (magnitude_q[b]) begin
        norm_bits = 4'(b + 1);
      end
    end
  end

  assign norm_shift = 5'(NormTarget) - $signed({1'b0, norm_bits});

  // normalized word to the datapaths
  logic nw_valid_q;
  logic [2:0] nw_sweep_q;
  logic [1:0] nw_part_q;
  logic [1:0] nw_slot_q;
  logic [4:0] nw_pos_q;
  logic nw_ant_q;
  logic [1:0] nw_sym_q;
  logic nw_last_q;
  nword_t nw_word_q;

  always_ff @(posedge clk_i) begin
    for (int e = 0; e < 8; e++) begin
      nw_word_q[e] <= {normalize(arr_im[e], norm_shift), normalize(arr_re[e], norm_shift)};
    end
    nw_sweep_q <= tag_sweep_q[ReadLatency-1];
    nw_part_q  <= tag_part_q[ReadLatency-1];
    nw_slot_q  <= tag_slot_q[ReadLatency-1];
    nw_pos_q   <= tag_pos_q[ReadLatency-1];
    nw_ant_q   <= tag_ant_q[ReadLatency-1];
    nw_sym_q   <= tag_sym_q[ReadLatency-1];
    nw_last_q  <= tag_last_q[ReadLatency-1];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nw_valid_q <= 1'b0;
    end else begin
      nw_valid_q <= arr_valid && tag_sweep_q[ReadLatency-1] != SweepScan && !flush_i;
    end
  end

  assign unused = ^{inter_index[7], sym2_index[7:6], sss_index[7:6]};

  assign norm_shift_o = norm_shift;
  assign out_valid_o  = nw_valid_q;
  assign out_sweep_o  = nw_sweep_q;
  assign out_part_o   = nw_part_q;
  assign out_slot_o   = nw_slot_q;
  assign out_pos_o    = nw_pos_q;
  assign out_ant_o    = nw_ant_q;
  assign out_sym_o    = nw_sym_q;
  assign out_last_o   = nw_last_q;
  assign out_word_o   = nw_word_q;

  // assertions
  a_no_read_while_flushed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(rebuf_valid_o && flush_i))
  else $error("RE buffer read in the cycle of a kill");

  a_normalized_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) norm_shift >= -5'sd2)
  else $error("normalization shift out of range");

endmodule
