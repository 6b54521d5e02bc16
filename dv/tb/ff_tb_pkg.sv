package ff_tb_pkg;

  // failures
  int unsigned errors = 0;
  string first_error = "";

  function automatic void tb_error(string message);
    if (errors == 0) first_error = message;
    errors++;
    $display("ERROR: %s", message);
  endfunction

  function automatic void tb_info(string message);
    /*verilator no_inline_task*/
    $display("INFO: %s", message);
  endfunction

  // register map
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegBuild = 12'h004;
  localparam logic [11:0] RegCtrl = 12'h008;
  localparam logic [11:0] RegStatus = 12'h00C;
  localparam logic [11:0] RegJobBaseLo = 12'h010;
  localparam logic [11:0] RegJobBaseHi = 12'h014;
  localparam logic [11:0] RegJobSize = 12'h018;
  localparam logic [11:0] RegJobPi = 12'h01C;
  localparam logic [11:0] RegJobCi = 12'h020;
  localparam logic [11:0] RegResBaseLo = 12'h024;
  localparam logic [11:0] RegResBaseHi = 12'h028;
  localparam logic [11:0] RegResSize = 12'h02C;
  localparam logic [11:0] RegResPi = 12'h030;
  localparam logic [11:0] RegResCi = 12'h034;
  localparam logic [11:0] RegSoftBaseLo = 12'h038;
  localparam logic [11:0] RegSoftBaseHi = 12'h03C;
  localparam logic [11:0] RegIrqStatus = 12'h040;
  localparam logic [11:0] RegIrqEnable = 12'h044;
  localparam logic [11:0] RegIrqRaw = 12'h048;
  localparam logic [11:0] RegCntBeatDrop = 12'h050;
  localparam logic [11:0] RegCntSaturation = 12'h054;
  localparam logic [11:0] RegCntOverrun = 12'h058;
  localparam logic [11:0] RegCntBusError = 12'h05C;
  localparam logic [11:0] RegCgOverride = 12'h060;
  localparam logic [11:0] RegCgStatus = 12'h064;
  localparam logic [11:0] RegActiveCycles = 12'h068;
  localparam logic [11:0] RegTotalCycles = 12'h06C;
  localparam logic [11:0] RegTimebaseLo = 12'h070;
  localparam logic [11:0] RegTimebaseHi = 12'h074;
  localparam logic [11:0] RegThrPssQuality = 12'h080;
  localparam logic [11:0] RegThrSss = 12'h084;
  localparam logic [11:0] RegThrDmrs = 12'h088;
  localparam logic [11:0] RegFineSync = 12'h08C;
  localparam logic [11:0] RegIngress = 12'h090;
  localparam logic [11:0] RegSearchCfar = 12'h094;
  localparam logic [11:0] RegSearchDispatch = 12'h098;
  localparam logic [11:0] RegSearchDominance = 12'h09C;
  localparam logic [11:0] RegSearchMerge = 12'h0A0;
  localparam logic [11:0] RegSsbTable = 12'h100;

  localparam logic [31:0] IdValue = 32'h4646_4353;
  localparam int unsigned CtrlEnable = 0;
  localparam int unsigned CtrlAbort = 1;

  localparam int unsigned StatusActive = 0;
  localparam int unsigned StatusPrefetched = 1;
  localparam int unsigned StatusFatal = 2;
  localparam int unsigned StatusResultWait = 3;
  localparam int unsigned StatusIdle = 4;

  // interrupt causes
  localparam int unsigned IrqJobDone = 0;
  localparam int unsigned IrqCell = 1;
  localparam int unsigned IrqResultFull = 2;
  localparam int unsigned IrqJobEmpty = 3;
  localparam int unsigned IrqBeatDrop = 4;
  localparam int unsigned IrqOverrun = 5;
  localparam int unsigned IrqBusError = 6;
  localparam int unsigned IrqFatal = 7;
  localparam int unsigned IrqSaturation = 8;
  localparam int unsigned IrqJobRejected = 9;
  localparam int unsigned NumIrqCauses = 10;

  // records
  localparam int unsigned RecordWords = 16;
  localparam int unsigned RecordBytes = 64;
  localparam int unsigned DescriptorWords = 32;
  localparam int unsigned DescriptorBytes = 128;
  localparam int unsigned SoftBytes = 864;
  localparam int unsigned SoftSlotBytes = 1024;

  localparam logic [3:0] RecordCell = 4'd1;
  localparam logic [3:0] RecordCompletion = 4'd2;

  localparam logic [3:0] StatusDone = 4'd0;
  localparam logic [3:0] StatusAborted = 4'd1;
  localparam logic [3:0] StatusMalformed = 4'd2;
  localparam logic [3:0] StatusUnsupported = 4'd3;
  localparam logic [3:0] StatusBusError = 4'd4;

  localparam logic [3:0] JobInitial = 4'd1;
  localparam logic [3:0] JobNeighbour = 4'd2;
  localparam logic [3:0] JobTracking = 4'd3;

  typedef logic [RecordWords-1:0][31:0] record_t;
  typedef logic [DescriptorWords-1:0][31:0] descriptor_t;

  // completion record fields
  function automatic logic [3:0] rec_type(record_t r);
    /*verilator no_inline_task*/
    return r[0][3:0];
  endfunction

  function automatic logic [3:0] rec_status(record_t r);
    /*verilator no_inline_task*/
    return r[0][7:4];
  endfunction

  function automatic logic [15:0] rec_job_id(record_t r);
    /*verilator no_inline_task*/
    return r[0][31:16];
  endfunction

  function automatic int unsigned rec_created(record_t r);
    /*verilator no_inline_task*/
    return r[1][15:0];
  endfunction

  function automatic int unsigned rec_reported(record_t r);
    /*verilator no_inline_task*/
    return r[1][31:16];
  endfunction

  function automatic int unsigned rec_failed(record_t r);
    /*verilator no_inline_task*/
    return r[2][15:0];
  endfunction

  function automatic int unsigned rec_duplicate(record_t r);
    /*verilator no_inline_task*/
    return r[2][31:16];
  endfunction

  function automatic int unsigned rec_dropped(record_t r);
    /*verilator no_inline_task*/
    return r[3][15:0];
  endfunction

  function automatic int unsigned rec_aborted(record_t r);
    /*verilator no_inline_task*/
    return r[3][31:16];
  endfunction

  function automatic int unsigned rec_skipped(record_t r);
    /*verilator no_inline_task*/
    return r[4][31:16];
  endfunction

  function automatic logic [47:0] rec_end_time(record_t r);
    /*verilator no_inline_task*/
    return {r[6][15:0], r[5]};
  endfunction

  function automatic int unsigned rec_job_index(record_t r);
    /*verilator no_inline_task*/
    return r[7][11:0];
  endfunction

  // cell record fields
  function automatic int unsigned rec_nid(record_t r);
    /*verilator no_inline_task*/
    return r[1][9:0];
  endfunction

  function automatic int unsigned rec_ssb_index(record_t r);
    /*verilator no_inline_task*/
    return r[1][15:10];
  endfunction

  function automatic logic [47:0] rec_timing(record_t r);
    /*verilator no_inline_task*/
    return {r[3][15:0], r[2]};
  endfunction

  function automatic int unsigned rec_result_index(record_t r);
    /*verilator no_inline_task*/
    return r[9][11:0];
  endfunction

  function automatic int unsigned rec_raster_point(record_t r);
    /*verilator no_inline_task*/
    return r[9][31:16];
  endfunction

  // descriptor fields
  function automatic logic [3:0] desc_type(descriptor_t d);
    /*verilator no_inline_task*/
    return d[0][3:0];
  endfunction

  function automatic logic [15:0] desc_job_id(descriptor_t d);
    /*verilator no_inline_task*/
    return d[0][31:16];
  endfunction

  function automatic int unsigned desc_num_periods(descriptor_t d);
    /*verilator no_inline_task*/
    return d[1][31:24];
  endfunction

  function automatic int unsigned desc_num_cells(descriptor_t d);
    /*verilator no_inline_task*/
    return d[6][3:0];
  endfunction

  function automatic int unsigned desc_raster_count(descriptor_t d);
    /*verilator no_inline_task*/
    return d[6][15:0];
  endfunction

  // burst period in input samples, with the SCS code equal to mu
  function automatic longint unsigned desc_period_samples(descriptor_t d);
    /*verilator no_inline_task*/
    return longint'(5 * 3840) << (int'(d[1][12:10]) + int'(d[1][2:0]) + int'(d[1][6:4]));
  endfunction

  function automatic string record_text(record_t r);
    /*verilator no_inline_task*/
    string text;
    text = "";
    for (int i = 0; i < RecordWords; i++) text = {text, $sformatf(" %08h", r[i])};
    return text;
  endfunction

  // completed AXI burst as logged by the memory model
  typedef struct packed {
    logic [39:0] addr;
    logic [7:0] len;
    logic [1:0] resp;
    longint unsigned accept;
    longint unsigned done;
  } axi_log_t;

endpackage
