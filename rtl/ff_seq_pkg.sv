package ff_seq_pkg;

  localparam int unsigned NumPeriodsW = 8;
  localparam int unsigned NumCellsW = 4;
  localparam int unsigned CountW = 16;
  localparam int unsigned CellCfoW = 16;
  localparam int unsigned NidW = 10;
  localparam int unsigned SsbIndexW = 6;
  localparam int unsigned DriftW = 7;
  localparam int unsigned DecW = 3;
  localparam int unsigned RasterW = 16;
  localparam int unsigned WindowW = 24;
  localparam int unsigned WantedW = 8;

  // window geometry around the coarse timing, in SSB-rate samples
  localparam int unsigned WindowLead = 18;
  localparam int unsigned WindowTail = 1077;

  // scheduling margins in input samples
  localparam int unsigned OpenMargin = 32;
  localparam int unsigned SetupMargin = 64;

  // one 5 ms period at 15 kHz with no halfband stage, in input samples
  localparam int unsigned BasePeriod = 19200;

  // early end of a search job
  localparam int unsigned MinCellsWanted = 1;
  localparam int unsigned MaxCellsWanted = 32;

  // duplicate match within one symbol, in SSB-rate samples
  localparam int unsigned DupSpan = 274;

  // The other slots may still report after the early end, so the table holds
  // every cell a search job can report.
  localparam int unsigned DupEntries = MaxCellsWanted + ff_pkg::NumSlots;
  localparam int unsigned GridPhaseW = 25;

  typedef logic [CountW-1:0] ff_count_t;

  // raster point of a search candidate
  typedef logic [RasterW-1:0] ff_point_t;
  typedef ff_point_t [ff_pkg::NumSlots-1:0] ff_points_t;

  typedef struct packed {
    logic [NidW-1:0] nid;
    logic [SsbIndexW-1:0] ssb_index;
    ff_pkg::ff_time_t half_frame;
    logic signed [CellCfoW-1:0] cfo;
  } ff_seq_cell_t;

  // descriptor as decoded into the prefetch buffer
  typedef struct packed {
    ff_pkg::ff_job_par_t par;
    ff_pkg::ff_job_status_e status;
    ff_pkg::ff_ring_index_t index;
    logic [NumPeriodsW-1:0] num_periods;
    logic [NumCellsW-1:0] num_cells;
    ff_seq_cell_t [ff_pkg::MaxTrackCells-1:0] cells;
    logic [RasterW-1:0] raster_count;
    logic signed [31:0] raster_nco_step;
    ff_pkg::ff_phase_t raster_phase_step;
    logic [WindowW-1:0] window_offset;
    logic [WindowW-1:0] window_length;
    ff_pkg::ff_time_t start;
    logic [WantedW-1:0] cells_wanted;
  } ff_seq_desc_t;

  // requests to the period grid engine and its answers
  typedef struct packed {
    logic add;
    logic align;
    logic stay;
    ff_pkg::ff_time_t a;
    ff_pkg::ff_time_t b;
    logic sub;
    ff_pkg::ff_time_t base;
    logic [31:0] setup;
  } ff_seq_grid_req_t;

  typedef struct packed {
    logic settling;
    logic [DecW-1:0] dec;
    logic [31:0] period;
    logic [31:0] delay;
    logic [31:0] warmup;
    ff_pkg::ff_time_t total;
    logic done;
    logic aligned;
    logic moved;
  } ff_seq_grid_rsp_t;

  typedef struct packed {
    ff_count_t created;
    ff_count_t reported;
    ff_count_t failed;
    ff_count_t duplicate;
    ff_count_t dropped;
    ff_count_t aborted;
  } ff_seq_counts_t;

  // 4 is 1 modulo 3, so the base-4 digits of n sum to n modulo 3
  function automatic logic [1:0] nid_mod3(logic [NidW-1:0] nid);
    logic [3:0] sum;
    sum = 4'(nid[1:0]) + 4'(nid[3:2]) + 4'(nid[5:4]) + 4'(nid[7:6]) + 4'(nid[9:8]);
    if (sum >= 4'd12) begin
      sum = sum - 4'd12;
    end
    if (sum >= 4'd6) begin
      sum = sum - 4'd6;
    end
    if (sum >= 4'd3) begin
      sum = sum - 4'd3;
    end
    return sum[1:0];
  endfunction

  // floor(nid / 3) for nid below 2,046
  function automatic logic [8:0] nid_div3(logic [NidW-1:0] nid);
    return 9'((20'(nid) * 20'(683)) >> 11);
  endfunction

  // round(2^16 x 10^(-d/10)), the smallest share of the best SSS metric that
  // a second N_ID1 may have within d dB
  function automatic logic [16:0] dominance_share(logic [7:0] d);
    case (d)
      8'd0: return 17'd65536;
      8'd1: return 17'd52057;
      8'd2: return 17'd41350;
      8'd3: return 17'd32846;
      8'd4: return 17'd26090;
      8'd5: return 17'd20724;
      8'd6: return 17'd16462;
      8'd7: return 17'd13076;
      8'd8: return 17'd10387;
      8'd9: return 17'd8250;
      8'd10: return 17'd6554;
      8'd11: return 17'd5206;
      8'd12: return 17'd4135;
      8'd13: return 17'd3285;
      8'd14: return 17'd2609;
      8'd15: return 17'd2072;
      8'd16: return 17'd1646;
      8'd17: return 17'd1308;
      8'd18: return 17'd1039;
      8'd19: return 17'd825;
      8'd20: return 17'd655;
      8'd21: return 17'd521;
      8'd22: return 17'd414;
      8'd23: return 17'd328;
      8'd24: return 17'd261;
      8'd25: return 17'd207;
      8'd26: return 17'd165;
      8'd27: return 17'd131;
      8'd28: return 17'd104;
      8'd29: return 17'd83;
      8'd30: return 17'd66;
      8'd31: return 17'd52;
      8'd32: return 17'd41;
      8'd33: return 17'd33;
      8'd34: return 17'd26;
      8'd35: return 17'd21;
      8'd36: return 17'd16;
      8'd37: return 17'd13;
      8'd38: return 17'd10;
      8'd39: return 17'd8;
      8'd40: return 17'd7;
      8'd41: return 17'd5;
      8'd42: return 17'd4;
      8'd43: return 17'd3;
      8'd44: return 17'd3;
      8'd45: return 17'd2;
      8'd46: return 17'd2;
      8'd47: return 17'd1;
      8'd48: return 17'd1;
      8'd49: return 17'd1;
      8'd50: return 17'd1;
      8'd51: return 17'd1;
      default: return 17'd0;
    endcase
  endfunction

  function automatic ff_count_t count_add(ff_count_t count, logic [3:0] increment);
    logic [CountW:0] sum;
    sum = {1'b0, count} + (CountW + 1)'(increment);
    return sum[CountW] ? '1 : sum[CountW-1:0];
  endfunction

  function automatic logic [3:0] popcount8(logic [ff_pkg::NumSlots-1:0] mask);
    logic [3:0] count;
    count = '0;
    for (int unsigned i = 0; i < ff_pkg::NumSlots; i++) begin
      count = count + 4'(mask[i]);
    end
    return count;
  endfunction

endpackage
