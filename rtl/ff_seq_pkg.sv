package ff_seq_pkg;

  localparam int unsigned NumPeriodsW = 8;
  localparam int unsigned NumCellsW = 4;
  localparam int unsigned CountW = 16;
  localparam int unsigned CellCfoW = 16;
  localparam int unsigned NidW = 10;
  localparam int unsigned SsbIndexW = 6;
  localparam int unsigned DriftW = 7;
  localparam int unsigned DecW = 3;

  // window geometry around the coarse timing, in SSB-rate samples
  localparam int unsigned WindowLead = 18;
  localparam int unsigned WindowTail = 1077;

  // scheduling margins in input samples
  localparam int unsigned OpenMargin = 32;
  localparam int unsigned SetupMargin = 64;

  // one 5 ms period at 15 kHz with no halfband stage, in input samples
  localparam int unsigned BasePeriod = 19200;

  typedef logic [CountW-1:0] ff_count_t;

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
  } ff_seq_desc_t;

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
