package ff_pkg;

  // build options
  typedef struct packed {
    logic rx2;
    logic fr2;
    logic track;
  } ff_cfg_t;

  // Icarus cannot select a field of a struct-typed parameter in a constant
  // expression, so modules read the options through these bit positions.
  localparam int unsigned CfgBitTrack = 0;
  localparam int unsigned CfgBitFr2 = 1;
  localparam int unsigned CfgBitRx2 = 2;

  localparam ff_cfg_t FfCfgFull = 3'b111;
  localparam ff_cfg_t FfCfgMin = 3'b000;

`ifdef FF_BUILD_MIN
  localparam ff_cfg_t FfCfgBuild = FfCfgMin;
`else
  localparam ff_cfg_t FfCfgBuild = FfCfgFull;
`endif

  function automatic bit cfg_rx2(ff_cfg_t cfg);
    return cfg[CfgBitRx2];
  endfunction

  function automatic bit cfg_fr2(ff_cfg_t cfg);
    return cfg[CfgBitFr2];
  endfunction

  function automatic bit cfg_track(ff_cfg_t cfg);
    return cfg[CfgBitTrack];
  endfunction

  function automatic int unsigned cfg_num_ant(ff_cfg_t cfg);
    return cfg[CfgBitRx2] ? 2 : 1;
  endfunction

  function automatic int unsigned cfg_ssb_table_len(ff_cfg_t cfg);
    return cfg[CfgBitFr2] ? 64 : 8;
  endfunction

  function automatic int unsigned cfg_tdata_width(ff_cfg_t cfg);
    return cfg[CfgBitRx2] ? 128 : 64;
  endfunction

  // fixed sizes
  localparam int unsigned MaxAnt = 2;
  localparam int unsigned NumSlots = 8;
  localparam int unsigned SlotW = 3;
  localparam int unsigned BlockLen = 256;
  localparam int unsigned BlockLenW = 8;
  localparam int unsigned RingBlocks = 16;
  localparam int unsigned RingBlocksW = 4;
  localparam int unsigned WordSamples = 8;
  localparam int unsigned RingWords = RingBlocks * BlockLen / WordSamples;
  localparam int unsigned RingWordsW = 9;
  localparam int unsigned NumReBufs = 3;
  localparam int unsigned ReBufW = 2;
  localparam int unsigned MaxTrackCells = 8;
  localparam int unsigned SsbTableMax = 64;
  localparam int unsigned SsbOffsetW = 20;
  localparam int unsigned SsbSubcarriers = 240;
  localparam int unsigned PssLen = 127;
  localparam int unsigned NumNid1 = 336;
  localparam int unsigned PbchSoftBits = 864;
  localparam int unsigned SoftBitW = 6;
  localparam int unsigned SoftBitsPerBeat = 16;
  localparam int unsigned SoftBeats = PbchSoftBits / SoftBitsPerBeat;
  localparam int unsigned SoftSlotBytes = 1024;

  // numeric types
  localparam int unsigned InSampleW = 16;
  localparam int unsigned RingSampleW = 10;
  localparam int unsigned FftSampleW = 16;
  localparam int unsigned BlockExpW = 4;
  localparam int unsigned FrameExpW = 6;
  localparam int unsigned SampleIndexW = 32;
  localparam int unsigned TimebaseW = 48;
  localparam int unsigned CfoW = 20;
  localparam int unsigned PhaseW = 16;

  typedef logic [SampleIndexW-1:0] ff_sidx_t;
  typedef logic [TimebaseW-1:0] ff_time_t;
  typedef logic [BlockExpW-1:0] ff_bexp_t;
  typedef logic [FrameExpW-1:0] ff_fexp_t;
  typedef logic signed [CfoW-1:0] ff_cfo_t;
  typedef logic [PhaseW-1:0] ff_phase_t;
  typedef logic [SlotW-1:0] ff_slot_t;
  typedef logic [NumSlots-1:0] ff_slot_mask_t;
  typedef logic [ReBufW-1:0] ff_rebuf_t;

  // An SSB-rate index is placed at the 48-bit index nearest to a reference (timebase >> D) in two
  // steps, each with one carry chain: the side of the reference's low word it lies on, then the
  // reference's high word moved by one where the index wrapped.
  localparam int unsigned TimeHighW = TimebaseW - SampleIndexW;

  typedef logic [TimeHighW-1:0] ff_time_high_t;

  typedef struct packed {
    logic below;
    logic behind;
  } ff_index_side_t;

  function automatic ff_index_side_t index_side(ff_sidx_t index, ff_sidx_t reference_low);
    // verilator lint_off UNUSEDSIGNAL
    // only the borrow and the sign of the difference matter
    logic [SampleIndexW:0] difference;
    // verilator lint_on UNUSEDSIGNAL
    difference = {1'b0, index} - {1'b0, reference_low};
    return ff_index_side_t'(difference[SampleIndexW-:2]);
  endfunction

  function automatic ff_time_high_t index_high(ff_time_high_t reference_high, ff_index_side_t side);
    return reference_high + ff_time_high_t'(side.below) - ff_time_high_t'(side.behind);
  endfunction

  typedef struct packed {
    logic signed [InSampleW-1:0] im;
    logic signed [InSampleW-1:0] re;
  } ff_iq16_t;

  typedef struct packed {
    logic signed [RingSampleW-1:0] im;
    logic signed [RingSampleW-1:0] re;
  } ff_iq10_t;

  // numerology and job codes
  typedef enum logic [2:0] {
    Scs15  = 3'd0,
    Scs30  = 3'd1,
    Scs120 = 3'd3,
    Scs240 = 3'd4
  } ff_scs_e;

  typedef enum logic [1:0] {
    Lmax4  = 2'd0,
    Lmax8  = 2'd1,
    Lmax64 = 2'd2
  } ff_lmax_e;

  typedef enum logic [3:0] {
    JobInitial   = 4'd1,
    JobNeighbour = 4'd2,
    JobTracking  = 4'd3
  } ff_job_type_e;

  typedef enum logic [3:0] {
    JobOk = 4'd0,
    JobAborted = 4'd1,
    JobMalformed = 4'd2,
    JobUnsupported = 4'd3,
    JobBusError = 4'd4
  } ff_job_status_e;

  typedef enum logic [3:0] {
    RecordCell = 4'd1,
    RecordCompletion = 4'd2
  } ff_record_type_e;

  // candidate ends
  typedef enum logic [2:0] {
    EndReported = 3'd0,
    EndFreqFail = 3'd1,
    EndIdentityFail = 3'd2,
    EndDmrsFail = 3'd3,
    EndDuplicate = 3'd4,
    EndDropped = 3'd5,
    EndAborted = 3'd6
  } ff_end_e;

  typedef struct packed {
    logic valid;
    ff_slot_t slot;
    ff_end_e code;
  } ff_end_t;

  // clock-gate enables owned by the sequencer
  typedef enum logic [3:0] {
    GateIngress = 4'd0,
    GateRing = 4'd1,
    GateFft = 4'd2,
    GateFineSync = 4'd3,
    GateDemod = 4'd4,
    GateSss = 4'd5,
    GateDmrs = 4'd6,
    GateMeas = 4'd7,
    GatePss = 4'd8,
    GateCand = 4'd9
  } ff_gate_e;

  localparam int unsigned NumGates = 10;
  typedef logic [NumGates-1:0] ff_gate_mask_t;

  // bus structs
  localparam int unsigned ApbAddrW = 12;
  localparam int unsigned ApbDataW = 32;

  typedef struct packed {
    logic [ApbAddrW-1:0] paddr;
    logic [2:0] pprot;
    logic psel;
    logic penable;
    logic pwrite;
    logic [ApbDataW-1:0] pwdata;
    logic [ApbDataW/8-1:0] pstrb;
  } ff_apb_req_t;

  typedef struct packed {
    logic pready;
    logic [ApbDataW-1:0] prdata;
    logic pslverr;
  } ff_apb_rsp_t;

  localparam int unsigned AxiAddrW = 40;
  localparam int unsigned AxiDataW = 128;
  localparam int unsigned AxiStrbW = AxiDataW / 8;
  localparam int unsigned AxiIdW = 4;
  localparam int unsigned AxiBeatBytes = AxiDataW / 8;

  typedef logic [AxiAddrW-1:0] ff_addr_t;

  typedef struct packed {
    logic [AxiIdW-1:0] id;
    ff_addr_t addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic lock;
    logic [3:0] cache;
    logic [2:0] prot;
    logic [3:0] qos;
    logic [3:0] region;
  } ff_axi_ax_t;

  typedef struct packed {
    logic [AxiDataW-1:0] data;
    logic [AxiStrbW-1:0] strb;
    logic last;
  } ff_axi_w_t;

  typedef struct packed {
    logic [AxiIdW-1:0] id;
    logic [1:0] resp;
  } ff_axi_b_t;

  typedef struct packed {
    logic [AxiIdW-1:0] id;
    logic [AxiDataW-1:0] data;
    logic [1:0] resp;
    logic last;
  } ff_axi_r_t;

  typedef struct packed {
    ff_axi_ax_t aw;
    logic aw_valid;
    ff_axi_w_t w;
    logic w_valid;
    logic b_ready;
    ff_axi_ax_t ar;
    logic ar_valid;
    logic r_ready;
  } ff_axi_req_t;

  typedef struct packed {
    logic aw_ready;
    logic w_ready;
    ff_axi_b_t b;
    logic b_valid;
    logic ar_ready;
    ff_axi_r_t r;
    logic r_valid;
  } ff_axi_rsp_t;

  localparam logic [1:0] AxiRespOkay = 2'b00;
  localparam logic [1:0] AxiRespExokay = 2'b01;
  localparam logic [1:0] AxiRespSlverr = 2'b10;
  localparam logic [1:0] AxiRespDecerr = 2'b11;
  localparam logic [1:0] AxiBurstIncr = 2'b01;

  // sample stream, 64 bits per antenna, antenna 0 in the low half
  typedef struct packed {
    logic tvalid;
    logic [127:0] tdata;
  } ff_axis_rx2_req_t;

  typedef struct packed {
    logic tvalid;
    logic [63:0] tdata;
  } ff_axis_rx1_req_t;

  typedef struct packed {logic tready;} ff_axis_rsp_t;

`ifdef FF_BUILD_MIN
  typedef ff_axis_rx1_req_t ff_axis_req_t;
`else
  typedef ff_axis_rx2_req_t ff_axis_req_t;
`endif

  // job parameters held by the sequencer for the active job
  typedef struct packed {
    logic [15:0] job_id;
    ff_job_type_e job_type;
    ff_scs_e scs;
    logic [2:0] dec_stages;
    ff_lmax_e lmax;
    logic [2:0] period_code;
    logic [3:0] retry_budget;
    logic signed [31:0] nco_step;
    ff_phase_t symbol_phase_step;
    ff_bexp_t exp_floor;
  } ff_job_par_t;

  // thresholds and defaults from the register file
  typedef struct packed {
    logic [15:0] pss_quality_min;
    logic [15:0] sss_metric_min;
    logic [15:0] dmrs_metric_min;
    logic [7:0]  fine_peak_fraction;
    logic [5:0]  fine_half_range;
    logic [4:0]  fft_advance;
    logic [2:0]  exp_headroom;
  } ff_thresholds_t;

  // ingress to ring, one SSB-rate sample per antenna
  typedef struct packed {
    ff_sidx_t index;
    ff_bexp_t exp;
    logic bad;
    ff_iq10_t [MaxAnt-1:0] sample;
  } ff_ssb_sample_t;

  // clip depth of a search-rate sample, 0 when no component was clamped
  localparam int unsigned ClipW = 3;
  typedef logic [ClipW-1:0] ff_clip_t;

  // ingress to PSS search
  typedef struct packed {
    ff_sidx_t index;
    ff_bexp_t exp;
    ff_clip_t clip;
    ff_iq10_t [MaxAnt-1:0] sample;
  } ff_search_sample_t;

  // window requests to the ring
  typedef struct packed {
    ff_slot_t slot;
    ff_sidx_t first;
    ff_sidx_t last;
  } ff_win_open_t;

  // ring reads, 8 consecutive samples per antenna per beat
  typedef struct packed {
    ff_slot_t   slot;
    ff_sidx_t   start;
    logic [7:0] words;
  } ff_ring_rd_req_t;

  typedef struct packed {
    ff_slot_t slot;
    logic last;
    ff_bexp_t [WordSamples-1:0] exp;
    ff_iq10_t [MaxAnt-1:0][WordSamples-1:0] sample;
  } ff_ring_rd_beat_t;

  // FFT frames, 32 beats of 8 bins or samples in natural order
  localparam int unsigned FftLen = 256;
  localparam int unsigned FftLanes = 8;
  localparam int unsigned FftBeats = FftLen / FftLanes;
  localparam int unsigned FftTagW = 6;

  typedef struct packed {
    logic [FftTagW-1:0] tag;
    logic inverse;
    ff_fexp_t exp;
    logic last;
    ff_iq16_t [FftLanes-1:0] data;
  } ff_fft_beat_t;

  // candidate as issued by the sequencer
  typedef struct packed {
    ff_slot_t slot;
    logic tracking;
    logic nid_known;
    logic [9:0] nid;
    logic [1:0] nid2;
    logic exclude_valid;
    logic [8:0] exclude_nid1;
    logic ssb_index_known;
    logic [5:0] ssb_index;
    ff_sidx_t window_first;
    ff_sidx_t window_last;
    ff_sidx_t coarse_timing;
    ff_cfo_t coarse_cfo;
  } ff_cand_t;

  // fine sync to demodulator
  typedef struct packed {
    ff_cand_t cand;
    ff_sidx_t fine_timing;
    ff_cfo_t cfo;
    logic [15:0] pss_quality;
  } ff_sync_res_t;

  // demodulator to SSS detector
  typedef struct packed {
    ff_sync_res_t sync;
    ff_rebuf_t rebuf;
    ff_fexp_t re_exp;
    logic [15:0] pss_metric;
    logic [31:0] rssi_energy;
    ff_bexp_t rssi_exp;
  } ff_demod_res_t;

  // SSS detector to DMRS detector
  typedef struct packed {
    ff_demod_res_t demod;
    logic [9:0] nid;
    logic [15:0] sss_metric;
    logic [8:0] second_nid1;
    logic [15:0] second_metric;
    logic second_valid;
  } ff_sss_res_t;

  // DMRS detector to measurement and DMA
  typedef struct packed {
    ff_sss_res_t sss;
    logic [2:0] issb;
    ff_cfo_t residual_cfo;
    logic [15:0] dmrs_metric;
    logic [31:0] signal_power;
    logic [31:0] noise_power;
    ff_fexp_t power_exp;
  } ff_dmrs_res_t;

  typedef struct packed {
    logic last;
    logic [SoftBitsPerBeat-1:0][SoftBitW-1:0] value;
  } ff_soft_beat_t;

  // measurement engine to result DMA, powers in 1/256 dB
  typedef struct packed {
    logic signed [15:0] rsrp;
    logic signed [15:0] rssi;
    logic signed [15:0] sinr;
    logic [7:0] count;
  } ff_meas_t;

  typedef struct packed {
    ff_dmrs_res_t dmrs;
    ff_meas_t meas;
  } ff_meas_res_t;

  // RE buffer access, 8 REs of 16-bit I and Q per word
  localparam int unsigned ReWordsPerBuf = 256;
  localparam int unsigned ReWordW = 8;

  typedef struct packed {
    ff_rebuf_t buffer;
    logic [ReWordW-1:0] addr;
    logic write;
    ff_iq16_t [7:0] data;
  } ff_rebuf_req_t;

  // cell record and completion contents, sixteen 32-bit words each
  localparam int unsigned RecordWords = 16;
  localparam int unsigned RecordBytes = 64;
  localparam int unsigned DescriptorBytes = 128;

  typedef logic [RecordWords-1:0][31:0] ff_record_t;

  // register file to the rest of the block
  localparam int unsigned RingIndexW = 12;
  localparam int unsigned RingSizeW = 13;

  typedef logic [RingIndexW-1:0] ff_ring_index_t;

  typedef struct packed {
    logic enable;
    logic abort;
    ff_addr_t job_base;
    logic [RingSizeW-1:0] job_size;
    ff_ring_index_t job_pi;
    ff_ring_index_t job_ci;
    ff_addr_t res_base;
    logic [RingSizeW-1:0] res_size;
    ff_ring_index_t res_pi;
    ff_ring_index_t res_ci;
    ff_addr_t soft_base;
    ff_thresholds_t thresholds;
    ff_gate_mask_t cg_override;
    logic [15:0] search_cfar;
    logic [15:0] search_dispatch;
    logic [7:0] search_dominance;
    logic [7:0] search_merge;
  } ff_csr_ctrl_t;

  // status and events into the register file, events are one-cycle pulses
  typedef struct packed {
    logic job_ci_advance;
    logic res_pi_advance;
    logic active;
    logic prefetched;
    logic fatal;
    logic result_wait;
    logic idle;
    logic job_ring_empty;
    logic [15:0] active_job_id;
    logic ev_job_done;
    logic ev_cell;
    logic ev_result_full;
    logic ev_job_empty;
    logic ev_beat_drop;
    logic ev_overrun;
    logic [3:0] overrun_count;
    logic [2:0] saturation_count;
    logic ev_bus_error;
    logic ev_fatal;
    logic ev_saturation;
    logic ev_job_rejected;
    logic inc_bus_error;
    ff_gate_mask_t gate_status;
    logic datapath_active;
    ff_time_t timebase;
  } ff_csr_stat_t;

  // descriptor as fetched, word 0 in the low bits
  localparam int unsigned DescriptorWords = 32;
  typedef logic [DescriptorWords-1:0][31:0] ff_descriptor_t;

  // candidate manager and sequencer, search jobs
  localparam int unsigned ListEntries = 16;
  localparam int unsigned EntryTagW = 6;
  // candidate metric code {exponent[7:0], mantissa[15:0]}, the power over the
  // noise floor in Q8.8 (microarchitecture specification, Candidate manager,
  // Metric format)
  localparam int unsigned CandMetricW = 24;

  typedef logic [EntryTagW-1:0] ff_entry_tag_t;

  // a list entry asks for a candidate
  typedef struct packed {
    ff_entry_tag_t tag;
    logic [1:0] nid2;
    ff_sidx_t coarse_timing;
    ff_cfo_t coarse_cfo;
    logic [CandMetricW-1:0] metric;
    logic retry;
    logic exclude_valid;
    logic [8:0] exclude_nid1;
  } ff_dispatch_t;

  // what became of a dispatch, returned by its entry tag
  typedef struct packed {
    ff_entry_tag_t tag;
    logic created;
    ff_end_e code;
    logic [8:0] nid1;
    logic second_valid;
    logic [8:0] second_nid1;
    logic second_dominant;
  } ff_outcome_t;

endpackage
