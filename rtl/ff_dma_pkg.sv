package ff_dma_pkg;

  // result queue, one entry per record between allocation and RES_PI
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueueW = 2;

  localparam int unsigned AxiLenW = 8;
  localparam int unsigned WriteTagW = QueueW;
  localparam int unsigned NumWriters = 2;
  localparam int unsigned WriterSoft = 0;
  localparam int unsigned WriterRecord = 1;

  // soft bits go out in bursts of at most 16 beats
  localparam int unsigned SoftBurstBeats = 16;
  localparam int unsigned SoftBursts = 4;
  localparam int unsigned SoftBeatCountW = 6;
  localparam int unsigned SoftBurstW = 3;
  localparam int unsigned RecordBeats = 4;
  localparam int unsigned DescriptorBeats = 8;

  // raster point of each slot's candidate, from the sequencer
  localparam int unsigned RasterPointW = 16;

  typedef logic [ff_pkg::NumSlots-1:0][RasterPointW-1:0] ff_points_t;

  typedef logic [ff_pkg::AxiDataW-1:0] ff_mgr_data_t;

  typedef struct packed {
    ff_pkg::ff_addr_t   addr;
    logic [AxiLenW-1:0] len;
  } ff_mgr_rd_cmd_t;

  typedef struct packed {
    ff_pkg::ff_addr_t addr;
    logic [AxiLenW-1:0] len;
    logic [WriteTagW-1:0] tag;
  } ff_mgr_wr_cmd_t;

  typedef struct packed {
    ff_mgr_data_t data;
    logic error;
    logic last;
  } ff_mgr_rd_beat_t;

  typedef struct packed {
    logic [WriteTagW-1:0] tag;
    logic error;
  } ff_mgr_wr_rsp_t;

  // cell record fields held from the measurement result to the record write
  typedef struct packed {
    ff_pkg::ff_slot_t slot;
    logic [15:0] job_id;
    logic [9:0] nid;
    logic [5:0] ssb_index;
    logic index_full;
    logic half_frame;
    logic [2:0] issb;
    logic [7:0] meas_count;
    ff_pkg::ff_time_t timing;
    logic [31:0] cfo;
    logic [15:0] rsrp;
    logic [15:0] rssi;
    logic [15:0] sinr;
    logic [15:0] pss_quality;
    logic [15:0] sss_metric;
    logic [15:0] dmrs_metric;
    logic [15:0] pss_metric;
    logic [8:0] second_nid1;
    logic second_valid;
    logic [15:0] second_metric;
    logic [RasterPointW-1:0] raster_point;
  } ff_dma_cell_t;

endpackage
