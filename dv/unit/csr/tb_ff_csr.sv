// Expected values are typed from the register map of the interface
// specification, not taken from ff_regs_pkg.
module tb_ff_csr;

  import ff_pkg::*;

`ifdef FF_BUILD_MIN
  localparam int unsigned TableLen = 8;
  localparam logic [31:0] BuildExpected = 32'h0100_0800;
`else
  localparam int unsigned TableLen = 64;
  localparam logic [31:0] BuildExpected = 32'h0100_4007;
`endif
  localparam int unsigned WatchdogCycles = 200000;

  typedef enum logic [1:0] {
    AccRo,
    AccRw,
    AccW1c,
    AccWc
  } access_e;

  // one register per entry, as parallel lists because Icarus lacks unpacked structs
  typedef struct packed {
    logic [11:0] offset;
    logic [31:0] reset_value;
    access_e access;
    logic [31:0] mask;
    logic locked;
  } reg_t;

  logic clk;
  logic rst_n;
  ff_apb_req_t apb_req;
  ff_apb_rsp_t apb_rsp;
  ff_csr_ctrl_t ctrl;
  ff_csr_stat_t stat;
  logic [5:0] ssb_index;
  logic [SsbOffsetW-1:0] ssb_offset;
  logic irq;

  ff_csr #(
      .Cfg(FfCfgBuild)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .apb_req_i(apb_req),
      .apb_rsp_o(apb_rsp),
      .ctrl_o(ctrl),
      .stat_i(stat),
      .ssb_index_i(ssb_index),
      .ssb_offset_o(ssb_offset),
      .irq_o(irq)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int errors = 0;
  string first_error = "";
  longint cycle = 0;
  longint cycles_since_reset = 0;
  int abort_pulses = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(WatchdogCycles)) begin
      $display("TEST FAILED watchdog expired");
      $finish;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycles_since_reset <= 0;
    end else begin
      cycles_since_reset <= cycles_since_reset + 1;
    end
  end

  always @(posedge clk) begin
    if (rst_n && ctrl.abort) begin
      abort_pulses <= abort_pulses + 1;
    end
  end

  function automatic void check(bit condition, string message);
    if (!condition) begin
      errors++;
      if (first_error == "") begin
        first_error = message;
      end
      $display("error at cycle %0d: %s", cycle, message);
    end
  endfunction

  reg_t regs[128];
  string names[128];
  int num_regs = 0;

  function automatic void add(logic [11:0] offset, string name, logic [31:0] reset_value,
                              access_e access, logic [31:0] mask, bit locked);
    reg_t entry;
    entry.offset = offset;
    entry.reset_value = reset_value;
    entry.access = access;
    entry.mask = mask;
    entry.locked = locked;
    regs[num_regs] = entry;
    names[num_regs] = name;
    num_regs++;
  endfunction

  initial begin
    add(12'h000, "ID", 32'h4646_4353, AccRo, 32'h0, 0);
    add(12'h004, "BUILD", BuildExpected, AccRo, 32'h0, 0);
    add(12'h008, "CTRL", 32'h0, AccRw, 32'h1, 0);
    add(12'h00C, "STATUS", 32'h0, AccRo, 32'h0, 0);
    add(12'h010, "JOB_BASE_LO", 32'h0, AccRw, 32'hFFFF_FF80, 1);
    add(12'h014, "JOB_BASE_HI", 32'h0, AccRw, 32'h0000_00FF, 1);
    add(12'h018, "JOB_SIZE", 32'h2, AccRw, 32'h0000_1FFF, 1);
    add(12'h01C, "JOB_PI", 32'h0, AccRw, 32'h0000_0FFF, 0);
    add(12'h020, "JOB_CI", 32'h0, AccRw, 32'h0000_0FFF, 1);
    add(12'h024, "RES_BASE_LO", 32'h0, AccRw, 32'hFFFF_FFC0, 1);
    add(12'h028, "RES_BASE_HI", 32'h0, AccRw, 32'h0000_00FF, 1);
    add(12'h02C, "RES_SIZE", 32'h2, AccRw, 32'h0000_1FFF, 1);
    add(12'h030, "RES_PI", 32'h0, AccRw, 32'h0000_0FFF, 1);
    add(12'h034, "RES_CI", 32'h0, AccRw, 32'h0000_0FFF, 0);
    add(12'h038, "SOFT_BASE_LO", 32'h0, AccRw, 32'hFFFF_FC00, 1);
    add(12'h03C, "SOFT_BASE_HI", 32'h0, AccRw, 32'h0000_00FF, 1);
    add(12'h040, "IRQ_STATUS", 32'h0, AccW1c, 32'h0000_03FF, 0);
    add(12'h044, "IRQ_ENABLE", 32'h0, AccRw, 32'h0000_03FF, 0);
    add(12'h048, "IRQ_RAW", 32'h0, AccRo, 32'h0, 0);
    add(12'h050, "CNT_BEAT_DROP", 32'h0, AccWc, 32'h0, 0);
    add(12'h054, "CNT_SATURATION", 32'h0, AccWc, 32'h0, 0);
    add(12'h058, "CNT_OVERRUN", 32'h0, AccWc, 32'h0, 0);
    add(12'h05C, "CNT_BUS_ERROR", 32'h0, AccWc, 32'h0, 0);
    add(12'h060, "CG_OVERRIDE", 32'h0, AccRw, 32'h0000_03FF, 0);
    add(12'h064, "CG_STATUS", 32'h0, AccRo, 32'h0, 0);
    add(12'h068, "ACTIVE_CYCLES", 32'h0, AccWc, 32'h0, 0);
    add(12'h06C, "TOTAL_CYCLES", 32'h0, AccRo, 32'h0, 0);
    add(12'h070, "TIMEBASE_LO", 32'h0, AccRo, 32'h0, 0);
    add(12'h074, "TIMEBASE_HI", 32'h0, AccRo, 32'h0, 0);
    add(12'h080, "THR_PSS_QUALITY", 32'h0800, AccRw, 32'h0000_FFFF, 0);
    add(12'h084, "THR_SSS", 32'h0800, AccRw, 32'h0000_FFFF, 0);
    add(12'h088, "THR_DMRS", 32'h0700, AccRw, 32'h0000_FFFF, 0);
    add(12'h08C, "FINE_SYNC", 32'h0004_1080, AccRw, 32'h001F_3FFF, 0);
    add(12'h090, "INGRESS", 32'h1, AccRw, 32'h0000_0007, 0);
    add(12'h094, "SEARCH_CFAR", 32'h0C00, AccRw, 32'h0000_FFFF, 0);
    add(12'h098, "SEARCH_DISPATCH", 32'h1000, AccRw, 32'h0000_FFFF, 0);
    add(12'h09C, "SEARCH_DOMINANCE", 32'h0008, AccRw, 32'h0000_00FF, 0);
    add(12'h0A0, "SEARCH_MERGE", 32'h000F, AccRw, 32'h0000_00FF, 0);
    for (int i = 0; i < TableLen; i++) begin
      add(12'h100 + 12'(4 * i), $sformatf("SSB_TABLE[%0d]", i), 32'h0, AccRw, 32'h000F_FFFF, 0);
    end
  end

  // bus functional model, every task starts and ends at a falling edge
  int wait_states;

  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                     input logic [3:0] strb, output logic [31:0] rdata, output bit error);
    apb_req.psel = 1'b1;
    apb_req.penable = 1'b0;
    apb_req.pwrite = write;
    apb_req.paddr = addr;
    apb_req.pwdata = wdata;
    apb_req.pstrb = write ? strb : 4'h0;
    apb_req.pprot = 3'b010;
    @(negedge clk);
    apb_req.penable = 1'b1;
    wait_states = 0;
    forever begin
      @(posedge clk);
      if (apb_rsp.pready) begin
        break;
      end
      wait_states++;
    end
    rdata = apb_rsp.prdata;
    error = apb_rsp.pslverr;
    check(wait_states <= 1, $sformatf("%0d wait states at 0x%03h", wait_states, addr));
    @(negedge clk);
    apb_req.psel = 1'b0;
    apb_req.penable = 1'b0;
    apb_req.pwdata = $urandom;
    apb_req.paddr = 12'($urandom);
  endtask

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] wdata,
                           input bit expect_error);
    logic [31:0] rdata;
    bit error;
    apb(1'b1, addr, wdata, 4'hF, rdata, error);
    check(error == expect_error, $sformatf(
          "write 0x%08h to 0x%03h: pslverr %0d, expected %0d", wdata, addr, error, expect_error));
  endtask

  task automatic read_reg(input logic [11:0] addr, output logic [31:0] rdata,
                          input bit expect_error);
    bit error;
    apb(1'b0, addr, 32'h0, 4'h0, rdata, error);
    check(error == expect_error, $sformatf(
          "read of 0x%03h: pslverr %0d, expected %0d", addr, error, expect_error));
    if (error) begin
      check(rdata == 32'h0, $sformatf("read of 0x%03h with pslverr returned 0x%08h", addr, rdata));
    end
  endtask

  task automatic expect_reg(input logic [11:0] addr, input logic [31:0] expected, string what);
    logic [31:0] rdata;
    read_reg(addr, rdata, 1'b0);
    check(rdata == expected, $sformatf(
          "%s: 0x%03h reads 0x%08h, expected 0x%08h", what, addr, rdata, expected));
  endtask

  task automatic idle(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic apply_reset();
    rst_n   = 1'b0;
    apb_req = '0;
    idle(3);
    check(!apb_rsp.pready, "pready high in reset");
  endtask

  // every register at its reset value, the first access in the first cycle after reset
  task automatic test_reset_values();
    reg_t entry;
    logic [31:0] rdata;
    bit error;
    apply_reset();
    rst_n = 1'b1;
    apb(1'b0, 12'h000, 32'h0, 4'h0, rdata, error);
    check(!error && rdata == 32'h4646_4353, "first access after reset");
    for (int i = 0; i < num_regs; i++) begin
      entry = regs[i];
      if (entry.offset == 12'h06C) begin
        continue;
      end
      expect_reg(entry.offset, entry.reset_value, {"reset value of ", names[i]});
    end
  endtask

  function automatic logic [31:0] legal_value(reg_t entry, logic [31:0] raw);
    logic [31:0] value;
    value = raw;
    case (entry.offset)
      12'h018, 12'h02C: value = 2 + (raw % 4095);
      12'h01C, 12'h020: value = raw % 2;
      12'h030, 12'h034: value = raw % 2;
      12'h008: value = raw & 32'h1;
      default: ;
    endcase
    return value;
  endfunction

  // read-write fields keep exactly their mask, read-only registers refuse writes
  task automatic test_access_types();
    reg_t entry;
    logic [31:0] value;
    logic [31:0] previous;
    logic [31:0] rdata;
    for (int i = 0; i < num_regs; i++) begin
      entry = regs[i];
      case (entry.access)
        AccRw: begin
          repeat (3) begin
            value = legal_value(entry, $urandom);
            write_reg(entry.offset, value, 1'b0);
            expect_reg(entry.offset, value & entry.mask, {"read back of ", names[i]});
          end
          write_reg(entry.offset, entry.reset_value, 1'b0);
        end
        AccRo: begin
          if (entry.offset == 12'h06C || entry.offset == 12'h070) begin
            write_reg(entry.offset, $urandom, 1'b1);
          end else begin
            read_reg(entry.offset, previous, 1'b0);
            write_reg(entry.offset, ~previous, 1'b1);
            expect_reg(entry.offset, previous, {"write to read-only ", names[i]});
          end
        end
        default: ;
      endcase
    end

    // the ring sizes at 4,096 allow the largest index
    write_reg(12'h018, 32'd4096, 1'b0);
    write_reg(12'h01C, 32'd4095, 1'b0);
    expect_reg(12'h01C, 32'd4095, "JOB_PI at 4095");
    write_reg(12'h01C, 32'd0, 1'b0);
    write_reg(12'h018, 32'd2, 1'b0);

    // ABORT is write-only and pulses once in the cycle after the write
    abort_pulses = 0;
    write_reg(12'h008, 32'h2, 1'b0);
    idle(2);
    check(abort_pulses == 1, $sformatf("%0d abort pulses for one write", abort_pulses));
    expect_reg(12'h008, 32'h0, "CTRL.ABORT reads zero");
    rdata = 0;
  endtask

  task automatic test_abort_timing();
    // the pulse is in the cycle after the access phase
    apb_req.psel = 1'b1;
    apb_req.penable = 1'b0;
    apb_req.pwrite = 1'b1;
    apb_req.paddr = 12'h008;
    apb_req.pwdata = 32'h3;
    apb_req.pstrb = 4'hF;
    @(negedge clk);
    apb_req.penable = 1'b1;
    check(!ctrl.abort, "abort raised during the access phase");
    @(negedge clk);
    apb_req.psel = 1'b0;
    apb_req.penable = 1'b0;
    check(ctrl.abort && ctrl.enable, "abort not in the cycle after the write");
    @(negedge clk);
    check(!ctrl.abort, "abort longer than one cycle");
    write_reg(12'h008, 32'h0, 1'b0);
  endtask

  task automatic test_errors();
    reg_t entry;
    logic [31:0] rdata;
    bit error;
    logic [11:0] unmapped[] = '{
        12'h04C,
        12'h078,
        12'h07C,
        12'h0A4,
        12'h0FC,
        12'h200,
        12'h204,
        12'h800,
        12'hFFC,
        12'h001,
        12'h00A,
        12'h102
    };

    foreach (unmapped[i]) begin
      read_reg(unmapped[i], rdata, 1'b1);
      write_reg(unmapped[i], 32'h1, 1'b1);
    end

    // partial strobes
    write_reg(12'h080, 32'h1234, 1'b0);
    apb(1'b1, 12'h080, 32'h5678, 4'h7, rdata, error);
    check(error, "partial pstrb accepted");
    apb(1'b1, 12'h044, 32'h3FF, 4'h0, rdata, error);
    check(error, "empty pstrb accepted");
    expect_reg(12'h080, 32'h1234, "write with partial pstrb has no effect");
    expect_reg(12'h044, 32'h0, "write with empty pstrb has no effect");

    // locked while ENABLE is set
    write_reg(12'h010, 32'h0000_1000, 1'b0);
    write_reg(12'h008, 32'h1, 1'b0);
    for (int i = 0; i < num_regs; i++) begin
      entry = regs[i];
      if (entry.locked) begin
        write_reg(entry.offset, legal_value(entry, 32'h0000_2001), 1'b1);
      end
    end
    expect_reg(12'h010, 32'h0000_1000, "locked JOB_BASE_LO changed");
    write_reg(12'h01C, 32'h1, 1'b0);
    write_reg(12'h034, 32'h1, 1'b0);
    write_reg(12'h08C, 32'h0, 1'b0);
    write_reg(12'h008, 32'h0, 1'b0);
    write_reg(12'h08C, 32'h0004_1080, 1'b0);

    // locked while STATUS.ACTIVE is set
    stat.active = 1'b1;
    for (int i = 0; i < num_regs; i++) begin
      entry = regs[i];
      if (entry.locked) begin
        write_reg(entry.offset, legal_value(entry, 32'h0000_2001), 1'b1);
      end
    end
    write_reg(12'h01C, 32'h0, 1'b0);
    write_reg(12'h034, 32'h0, 1'b0);
    stat.active = 1'b0;
    write_reg(12'h010, 32'h0, 1'b0);

    // out-of-range values
    write_reg(12'h018, 32'd0, 1'b1);
    write_reg(12'h018, 32'd1, 1'b1);
    write_reg(12'h018, 32'd4097, 1'b1);
    write_reg(12'h018, 32'h0001_0004, 1'b1);
    write_reg(12'h02C, 32'd1, 1'b1);
    write_reg(12'h02C, 32'd8192, 1'b1);
    write_reg(12'h018, 32'd5, 1'b0);
    write_reg(12'h02C, 32'd7, 1'b0);
    write_reg(12'h01C, 32'd5, 1'b1);
    write_reg(12'h020, 32'd5, 1'b1);
    write_reg(12'h020, 32'h0001_0000, 1'b1);
    write_reg(12'h030, 32'd7, 1'b1);
    write_reg(12'h034, 32'd7, 1'b1);
    write_reg(12'h01C, 32'd4, 1'b0);
    write_reg(12'h020, 32'd4, 1'b0);
    write_reg(12'h030, 32'd6, 1'b0);
    write_reg(12'h034, 32'd6, 1'b0);
    expect_reg(12'h01C, 32'd4, "JOB_PI after range errors");
    expect_reg(12'h030, 32'd6, "RES_PI after range errors");
    write_reg(12'h01C, 32'd0, 1'b0);
    write_reg(12'h020, 32'd0, 1'b0);
    write_reg(12'h030, 32'd0, 1'b0);
    write_reg(12'h034, 32'd0, 1'b0);
    write_reg(12'h018, 32'd2, 1'b0);
    write_reg(12'h02C, 32'd2, 1'b0);

    // table entries past the build's length
    for (int i = 0; i < 64; i++) begin
      if (i >= TableLen) begin
        read_reg(12'h100 + 12'(4 * i), rdata, 1'b1);
        write_reg(12'h100 + 12'(4 * i), 32'h1, 1'b1);
      end
    end
  endtask

  // an event in the access cycle of a clear
  task automatic write_with_event(input logic [11:0] addr, input logic [31:0] wdata,
                                  input ff_csr_stat_t event_stat);
    ff_csr_stat_t saved;
    saved = stat;
    apb_req.psel = 1'b1;
    apb_req.penable = 1'b0;
    apb_req.pwrite = 1'b1;
    apb_req.paddr = addr;
    apb_req.pwdata = wdata;
    apb_req.pstrb = 4'hF;
    @(negedge clk);
    apb_req.penable = 1'b1;
    stat = event_stat;
    @(posedge clk);
    check(apb_rsp.pready && !apb_rsp.pslverr, $sformatf("clear of 0x%03h refused", addr));
    @(negedge clk);
    stat = saved;
    apb_req.psel = 1'b0;
    apb_req.penable = 1'b0;
  endtask

  task automatic pulse(input ff_csr_stat_t event_stat, int cycles);
    ff_csr_stat_t saved;
    saved = stat;
    stat  = event_stat;
    idle(cycles);
    stat = saved;
  endtask

  task automatic test_counters();
    ff_csr_stat_t event_stat;
    logic [31:0] rdata;
    logic [31:0] total_before;

    event_stat = stat;
    event_stat.ev_beat_drop = 1'b1;
    pulse(event_stat, 3);
    expect_reg(12'h050, 32'd3, "CNT_BEAT_DROP after 3 drops");
    write_with_event(12'h050, 32'h0, event_stat);
    expect_reg(12'h050, 32'd1, "CNT_BEAT_DROP cleared with a same-cycle drop");
    write_reg(12'h050, 32'hFFFF_FFFF, 1'b0);
    expect_reg(12'h050, 32'd0, "CNT_BEAT_DROP after a clear");

    event_stat = stat;
    event_stat.saturation_count = 3'd5;
    pulse(event_stat, 2);
    expect_reg(12'h054, 32'd10, "CNT_SATURATION after 2 x 5");
    event_stat.saturation_count = 3'd7;
    write_with_event(12'h054, 32'h0, event_stat);
    expect_reg(12'h054, 32'd7, "CNT_SATURATION cleared with a same-cycle increment");

    event_stat = stat;
    event_stat.overrun_count = 4'd8;
    pulse(event_stat, 4);
    expect_reg(12'h058, 32'd32, "CNT_OVERRUN after 4 x 8");
    event_stat.overrun_count = 4'd3;
    write_with_event(12'h058, 32'h0, event_stat);
    expect_reg(12'h058, 32'd3, "CNT_OVERRUN cleared with a same-cycle increment");

    event_stat = stat;
    event_stat.inc_bus_error = 1'b1;
    pulse(event_stat, 6);
    expect_reg(12'h05C, 32'd6, "CNT_BUS_ERROR after 6 errors");
    write_with_event(12'h05C, 32'h0, event_stat);
    expect_reg(12'h05C, 32'd1, "CNT_BUS_ERROR cleared with a same-cycle error");

    // the counters do not wrap
    force dut.g_counter[2].count_q = 32'hFFFF_FFF0;
    @(negedge clk);
    release dut.g_counter[2].count_q;
    event_stat = stat;
    event_stat.overrun_count = 4'd15;
    pulse(event_stat, 2);
    expect_reg(12'h058, 32'hFFFF_FFFF, "CNT_OVERRUN saturates");
    force dut.total_cycles_q = 32'hFFFF_FFFE;
    @(negedge clk);
    release dut.total_cycles_q;
    idle(4);
    expect_reg(12'h06C, 32'hFFFF_FFFF, "TOTAL_CYCLES saturates");

    // ACTIVE_CYCLES counts enabled cycles, and a write clears it and TOTAL_CYCLES
    write_reg(12'h068, 32'h0, 1'b0);
    event_stat = stat;
    event_stat.datapath_active = 1'b1;
    pulse(event_stat, 7);
    expect_reg(12'h068, 32'd7, "ACTIVE_CYCLES after 7 active cycles");
    write_with_event(12'h068, 32'h0, event_stat);
    read_reg(12'h06C, total_before, 1'b0);
    expect_reg(12'h068, 32'd1, "ACTIVE_CYCLES cleared with a same-cycle active cycle");
    // the clearing cycle counts once, and the read follows it directly
    check(total_before == 32'd1 || total_before == 32'd2, $sformatf(
          "TOTAL_CYCLES %0d right after a clear", total_before));
    idle(10);
    read_reg(12'h06C, rdata, 1'b0);
    check(rdata == total_before + 32'd14, $sformatf(
          "TOTAL_CYCLES advanced by %0d in 14 cycles", rdata - total_before));
  endtask

  task automatic test_irq();
    ff_csr_stat_t event_stat;
    logic [31:0] rdata;

    write_reg(12'h040, 32'h3FF, 1'b0);
    write_reg(12'h044, 32'h0, 1'b0);

    // each cause sets its own bit, and the line follows the enables
    for (int bit_index = 0; bit_index < 10; bit_index++) begin
      event_stat = stat;
      case (bit_index)
        0: event_stat.ev_job_done = 1'b1;
        1: event_stat.ev_cell = 1'b1;
        2: event_stat.ev_result_full = 1'b1;
        3: event_stat.ev_job_empty = 1'b1;
        4: event_stat.ev_beat_drop = 1'b1;
        5: event_stat.ev_overrun = 1'b1;
        6: event_stat.ev_bus_error = 1'b1;
        7: event_stat.ev_fatal = 1'b1;
        8: event_stat.ev_saturation = 1'b1;
        default: event_stat.ev_job_rejected = 1'b1;
      endcase
      pulse(event_stat, 1);
      check(!irq, $sformatf("irq_o with cause %0d disabled", bit_index));
      expect_reg(12'h040, 32'(1) << bit_index, $sformatf("IRQ_STATUS after cause %0d", bit_index));
      write_reg(12'h044, 32'(1) << bit_index, 1'b0);
      @(negedge clk);
      check(irq, $sformatf("irq_o low with cause %0d enabled", bit_index));
      write_reg(12'h040, 32'(1) << bit_index, 1'b0);
      @(negedge clk);
      check(!irq, $sformatf("irq_o high after clearing cause %0d", bit_index));
      write_reg(12'h044, 32'h0, 1'b0);
    end

    // the line rises in the cycle after the event
    write_reg(12'h044, 32'h3FF, 1'b0);
    event_stat = stat;
    event_stat.ev_cell = 1'b1;
    stat = event_stat;
    @(negedge clk);
    stat.ev_cell = 1'b0;
    check(irq, "irq_o not raised in the cycle after the event");
    write_reg(12'h040, 32'h2, 1'b0);

    // an event in the cycle of its clear keeps the cause
    event_stat = stat;
    event_stat.ev_job_done = 1'b1;
    pulse(event_stat, 1);
    event_stat.ev_job_done = 1'b0;
    event_stat.ev_overrun  = 1'b1;
    write_with_event(12'h040, 32'h3FF, event_stat);
    expect_reg(12'h040, 32'h20, "cause set in the cycle of its clear");
    check(irq, "irq_o dropped although a cause stayed set");
    event_stat = stat;
    event_stat.ev_job_done = 1'b1;
    write_with_event(12'h040, 32'h20, event_stat);
    expect_reg(12'h040, 32'h01, "W1C clears only the written ones");
    write_reg(12'h040, 32'h3FF, 1'b0);
    write_reg(12'h044, 32'h0, 1'b0);

    // raw status
    stat.result_wait = 1'b1;
    expect_reg(12'h048, 32'h04, "IRQ_RAW result wait");
    stat.result_wait = 1'b0;
    stat.fatal = 1'b1;
    expect_reg(12'h048, 32'h80, "IRQ_RAW fatal");
    stat.fatal = 1'b0;
    stat.idle = 1'b1;
    stat.job_ring_empty = 1'b1;
    expect_reg(12'h048, 32'h00, "IRQ_RAW job empty while disabled");
    write_reg(12'h008, 32'h1, 1'b0);
    expect_reg(12'h048, 32'h08, "IRQ_RAW job empty while enabled and idle");
    stat.idle = 1'b0;
    expect_reg(12'h048, 32'h00, "IRQ_RAW job empty while busy");
    write_reg(12'h008, 32'h0, 1'b0);
    stat.job_ring_empty = 1'b0;
    rdata = 0;
  endtask

  task automatic test_status_and_ctrl();
    stat.active = 1'b1;
    stat.prefetched = 1'b1;
    stat.active_job_id = 16'hBEEF;
    expect_reg(12'h00C, 32'hBEEF_0003, "STATUS active and prefetched");
    stat.active = 1'b0;
    stat.prefetched = 1'b0;
    stat.fatal = 1'b1;
    stat.result_wait = 1'b1;
    stat.idle = 1'b1;
    expect_reg(12'h00C, 32'hBEEF_001C, "STATUS fatal, result wait and idle");
    stat.fatal = 1'b0;
    stat.result_wait = 1'b0;
    stat.idle = 1'b0;
    stat.active_job_id = '0;
    stat.gate_status = 10'h2A5;
    expect_reg(12'h064, 32'h2A5, "CG_STATUS");
    stat.gate_status = '0;

    write_reg(12'h010, 32'h1234_5680, 1'b0);
    write_reg(12'h014, 32'h0000_00AB, 1'b0);
    write_reg(12'h024, 32'h8765_43C0, 1'b0);
    write_reg(12'h028, 32'h0000_00CD, 1'b0);
    write_reg(12'h038, 32'hF0F0_F400, 1'b0);
    write_reg(12'h03C, 32'h0000_00EF, 1'b0);
    write_reg(12'h018, 32'd1000, 1'b0);
    write_reg(12'h02C, 32'd17, 1'b0);
    write_reg(12'h01C, 32'd999, 1'b0);
    write_reg(12'h034, 32'd16, 1'b0);
    write_reg(12'h080, 32'h1111, 1'b0);
    write_reg(12'h084, 32'h2222, 1'b0);
    write_reg(12'h088, 32'h3333, 1'b0);
    write_reg(12'h08C, 32'h0015_2A7F, 1'b0);
    write_reg(12'h090, 32'h5, 1'b0);
    write_reg(12'h060, 32'h155, 1'b0);
    write_reg(12'h094, 32'hAAAA, 1'b0);
    write_reg(12'h098, 32'h5555, 1'b0);
    write_reg(12'h09C, 32'h77, 1'b0);
    write_reg(12'h0A0, 32'h88, 1'b0);
    check(ctrl.job_base == 40'hAB_1234_5680, "ctrl_o.job_base");
    check(ctrl.res_base == 40'hCD_8765_43C0, "ctrl_o.res_base");
    check(ctrl.soft_base == 40'hEF_F0F0_F400, "ctrl_o.soft_base");
    check(ctrl.job_size == 13'd1000 && ctrl.res_size == 13'd17, "ctrl_o ring sizes");
    check(ctrl.job_pi == 12'd999 && ctrl.res_ci == 12'd16, "ctrl_o ring indices");
    check(ctrl.thresholds.pss_quality_min == 16'h1111, "ctrl_o PSS quality threshold");
    check(ctrl.thresholds.sss_metric_min == 16'h2222, "ctrl_o SSS threshold");
    check(ctrl.thresholds.dmrs_metric_min == 16'h3333, "ctrl_o DMRS threshold");
    check(ctrl.thresholds.fine_peak_fraction == 8'h7F, "ctrl_o peak fraction");
    check(ctrl.thresholds.fine_half_range == 6'h2A, "ctrl_o half range");
    check(ctrl.thresholds.fft_advance == 5'h15, "ctrl_o FFT advance");
    check(ctrl.thresholds.exp_headroom == 3'h5, "ctrl_o headroom");
    check(ctrl.cg_override == 10'h155, "ctrl_o clock-gate override");
    check(ctrl.search_cfar == 16'hAAAA && ctrl.search_dispatch == 16'h5555,
          "ctrl_o search thresholds");
    check(ctrl.search_dominance == 8'h77 && ctrl.search_merge == 8'h88, "ctrl_o search ratios");
  endtask

  // the block advances JOB_CI and RES_PI modulo the ring size
  task automatic test_ring_advance();
    ff_csr_stat_t event_stat;
    write_reg(12'h018, 32'd3, 1'b0);
    write_reg(12'h020, 32'd1, 1'b0);
    write_reg(12'h02C, 32'd4, 1'b0);
    write_reg(12'h030, 32'd2, 1'b0);
    event_stat = stat;
    event_stat.job_ci_advance = 1'b1;
    event_stat.res_pi_advance = 1'b1;
    pulse(event_stat, 1);
    check(ctrl.job_ci == 12'd2 && ctrl.res_pi == 12'd3, "first advance");
    pulse(event_stat, 1);
    check(ctrl.job_ci == 12'd0 && ctrl.res_pi == 12'd0, "advance wraps at the ring size");
    pulse(event_stat, 1);
    expect_reg(12'h020, 32'd1, "JOB_CI after three advances");
    expect_reg(12'h030, 32'd1, "RES_PI after three advances");
  endtask

  task automatic test_timebase();
    logic [31:0] rdata;
    logic [31:0] high;
    stat.timebase = 48'h1234_5678_9ABC;
    expect_reg(12'h070, 32'h5678_9ABC, "TIMEBASE_LO");
    stat.timebase = 48'h4321_0000_0000;
    expect_reg(12'h074, 32'h0000_1234, "TIMEBASE_HI holds the value captured by the LO read");

    // the timebase advances from 0x0001_FFFF_FFFF in the cycle of the read
    apb_req.psel = 1'b1;
    apb_req.penable = 1'b0;
    apb_req.pwrite = 1'b0;
    apb_req.paddr = 12'h070;
    apb_req.pstrb = 4'h0;
    stat.timebase = 48'h0001_FFFF_FFFF;
    @(posedge clk);
    #1 stat.timebase = 48'h0002_0000_0000;
    @(negedge clk);
    apb_req.penable = 1'b1;
    @(posedge clk);
    rdata = apb_rsp.prdata;
    @(negedge clk);
    apb_req.psel = 1'b0;
    apb_req.penable = 1'b0;
    read_reg(12'h074, high, 1'b0);
    check({high[15:0], rdata} == 48'h0001_FFFF_FFFF || {high[15:0], rdata} == 48'h0002_0000_0000,
          $sformatf("TIMEBASE read across an advance gives 0x%04h_%08h", high[15:0], rdata));

    // a write to TIMEBASE_LO captures nothing
    write_reg(12'h070, 32'h0, 1'b1);
    expect_reg(12'h074, high, "TIMEBASE_HI after a refused write");
    stat.timebase = '0;
  endtask

  task automatic test_ssb_table();
    logic [19:0] values[64];
    for (int i = 0; i < TableLen; i++) begin
      values[i] = 20'($urandom);
      write_reg(12'h100 + 12'(4 * i), {12'hFFF, values[i]}, 1'b0);
    end
    for (int i = 0; i < TableLen; i++) begin
      ssb_index = 6'(i);
      #1 check(ssb_offset == values[i], $sformatf("ssb_offset_o for index %0d", i));
      expect_reg(12'h100 + 12'(4 * i), {12'h0, values[i]}, "SSB table read back");
    end
  endtask

  // a reset in the middle of an access, and an access in its first cycle after
  task automatic test_reset_mid_traffic();
    logic [31:0] rdata;
    bit error;
    write_reg(12'h044, 32'h3FF, 1'b0);
    write_reg(12'h080, 32'hABCD, 1'b0);
    apb_req.psel = 1'b1;
    apb_req.penable = 1'b0;
    apb_req.pwrite = 1'b1;
    apb_req.paddr = 12'h084;
    apb_req.pwdata = 32'h1357;
    apb_req.pstrb = 4'hF;
    @(negedge clk);
    apb_req.penable = 1'b1;
    #2 rst_n = 1'b0;
    #1 check(!apb_rsp.pready, "pready high after reset asserted mid-access");
    @(negedge clk);
    apb_req = '0;
    idle(2);
    check(!apb_rsp.pready && !irq, "outputs active in reset");
    rst_n = 1'b1;
    apb(1'b0, 12'h084, 32'h0, 4'h0, rdata, error);
    check(!error && rdata == 32'h0800, "access in the first cycle after a mid-traffic reset");
    expect_reg(12'h080, 32'h0800, "THR_PSS_QUALITY reset mid-traffic");
    expect_reg(12'h044, 32'h0, "IRQ_ENABLE reset mid-traffic");
  endtask

  initial begin
    apb_req = '0;
    stat = '0;
    ssb_index = '0;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    @(negedge clk);
    test_reset_values();
    test_access_types();
    test_abort_timing();
    test_errors();
    test_counters();
    test_irq();
    test_status_and_ctrl();
    test_ring_advance();
    test_timebase();
    test_ssb_table();
    test_reset_mid_traffic();
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED %0d errors, first: %s", errors, first_error);
    end
    $finish;
  end

endmodule
