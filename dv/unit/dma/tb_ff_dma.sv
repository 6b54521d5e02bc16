// Expected records are computed from the candidate's fields with the record layouts of the
// interface specification, not with ff_regs_pkg.
module tb_ff_dma;

  import ff_pkg::*;

  localparam longint WatchdogCycles = 600000;
  localparam int SoftValues = SoftBeats * SoftBitsPerBeat;

  typedef struct {
    int serial;
    int job;
    ff_slot_t slot;
    ff_meas_res_t meas;
    bit soft_first;
    bit meas_done;
    longint meas_cycle;
    ff_time_t meas_timebase;
    bit soft_done;
    int soft_beats;
    longint soft_last_cycle;
    bit killed;
    longint kill_cycle;
    bit ended;
    ff_end_e end_code;
    bit bus_error;
    bit visible;
    int index;
    logic [ff_dma_pkg::RasterPointW-1:0] point;
  } cand_t;

  typedef struct {
    int serial;
    ff_job_par_t par;
    int num_cands;
    int created;
    bit stop;
    bit aborted;
    bit bus_error;
    bit cmpl_raised;
    bit cmpl_visible;
    ff_record_t record;
    bit death_seen;
    int first_cand;
  } job_t;

  logic clk;
  logic rst_n;
  ff_csr_ctrl_t ctrl;
  ff_job_par_t job_par;
  ff_time_t timebase;
  logic fetch_valid;
  logic fetch_ready;
  ff_ring_index_t fetch_index;
  logic desc_valid;
  logic desc_ready;
  ff_descriptor_t desc;
  logic desc_error;
  logic desc_word0_ok;
  logic cmpl_valid;
  logic cmpl_ready;
  ff_record_t cmpl_record;
  logic cmpl_done;
  logic cmpl_fatal;
  logic meas_valid;
  logic meas_ready;
  ff_meas_res_t meas;
  logic soft_valid;
  logic soft_ready;
  ff_soft_beat_t soft_beat;
  ff_slot_mask_t kill;
  ff_dma_pkg::ff_points_t slot_points;
  ff_end_t end_info;
  logic rec_bus_error;
  ff_slot_t rec_bus_error_slot;
  logic res_pi_advance;
  logic result_wait;
  logic ev_cell;
  logic ev_job_done;
  logic ev_result_full;
  logic inc_bus_error;
  logic dma_idle;
  ff_axi_req_t axi_req;
  ff_axi_rsp_t axi_rsp;

  ff_dma dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .ctrl_i(ctrl),
      .job_i(job_par),
      .timebase_i(timebase),
      .fetch_valid_i(fetch_valid),
      .fetch_ready_o(fetch_ready),
      .fetch_index_i(fetch_index),
      .desc_valid_o(desc_valid),
      .desc_ready_i(desc_ready),
      .desc_o(desc),
      .desc_error_o(desc_error),
      .desc_word0_ok_o(desc_word0_ok),
      .cmpl_valid_i(cmpl_valid),
      .cmpl_ready_o(cmpl_ready),
      .cmpl_record_i(cmpl_record),
      .cmpl_done_o(cmpl_done),
      .cmpl_fatal_o(cmpl_fatal),
      .meas_valid_i(meas_valid),
      .meas_ready_o(meas_ready),
      .meas_i(meas),
      .soft_valid_i(soft_valid),
      .soft_ready_o(soft_ready),
      .soft_i(soft_beat),
      .kill_i(kill),
      .slot_points_i(slot_points),
      .end_o(end_info),
      .rec_bus_error_o(rec_bus_error),
      .rec_bus_error_slot_o(rec_bus_error_slot),
      .res_pi_advance_o(res_pi_advance),
      .result_wait_o(result_wait),
      .ev_cell_o(ev_cell),
      .ev_job_done_o(ev_job_done),
      .ev_result_full_o(ev_result_full),
      .inc_bus_error_o(inc_bus_error),
      .idle_o(dma_idle),
      .m_axi_req_o(axi_req),
      .m_axi_rsp_i(axi_rsp)
  );

  tb_axi_mem u_mem (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_i (axi_req),
      .rsp_o (axi_rsp)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // test state
  string test_name;
  int errors = 0;
  string first_error = "";
  longint cycle = 0;
  cand_t cands[$];
  job_t jobs[$];
  int expect_q[$];
  int res_size;
  ff_ring_index_t res_pi;
  ff_ring_index_t res_ci;
  int consume_pct;
  int meas_gap;
  int soft_gap;
  int cand_gap;
  int kill_rate;
  int doom_rounds;
  int abort_pct;
  bit stop_traffic;
  bit fatal_seen;
  int visible_cells;
  int visible_cmpls;
  int bus_error_pulses;
  int result_full_pulses;
  int result_wait_rises;
  int cmpl_fatal_pulses;
  int reported_ends;
  int aborted_ends;
  int kills_issued;
  int fetches_checked;
  longint latency_min = 1 << 30;
  longint latency_max = 0;
  int fetch_errors_expected;
  ff_slot_mask_t pending_kill;
  bit result_wait_prev;

  function automatic void check(bit condition, string message);
    if (!condition) begin
      errors++;
      if (first_error == "") begin
        first_error = message;
      end
      $display("error at cycle %0d: %s", cycle, message);
    end
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("TEST FAILED watchdog expired at cycle %0d", cycle);
      $finish;
    end
  end

  // deterministic soft values per candidate
  function automatic logic [SoftBitW-1:0] soft_value(int serial, int position);
    int unsigned x;
    x = 32'(serial) * 32'd2654435761 + 32'(position) * 32'd40503;
    x = x ^ (x >> 13);
    x = x * 32'd1274126177;
    return SoftBitW'(x >> 20);
  endfunction

  function automatic logic [511:0] random_bits();
    logic [511:0] bits;
    for (int i = 0; i < 16; i++) begin
      bits[32*i+:32] = $urandom;
    end
    return bits;
  endfunction

  function automatic ff_ring_index_t ring_next(ff_ring_index_t index);
    return (int'(index) + 1 == res_size) ? '0 : index + 1'b1;
  endfunction

  function automatic bit in_flight(int c);
    return !cands[c].ended && !cands[c].killed;
  endfunction

  function automatic int find_slot_owner(ff_slot_t slot);
    for (int c = cands.size() - 1; c >= 0; c--) begin
      if (cands[c].slot == slot && in_flight(c)) begin
        return c;
      end
    end
    return -1;
  endfunction

  // expected cell record, laid out as in the interface specification
  function automatic ff_record_t expected_cell(int c, int index);
    ff_record_t words;
    ff_meas_res_t m;
    logic [2:0] issb;
    logic [5:0] ssb_index;
    bit index_full;
    bit half_frame;
    longint t;
    longint nearest;
    int difference;
    logic [47:0] timing;
    int cfo;
    int d;
    ff_job_par_t par;

    m = cands[c].meas;
    par = jobs[cands[c].job].par;
    d = int'(par.dec_stages);
    issb = m.dmrs.issb;
    half_frame = (par.lmax == Lmax4) && issb[2];
    if (m.dmrs.sss.demod.sync.cand.tracking) begin
      ssb_index  = m.dmrs.sss.demod.sync.cand.ssb_index;
      index_full = 1'b1;
    end else if (par.lmax == Lmax4) begin
      ssb_index  = {4'b0, issb[1:0]};
      index_full = 1'b1;
    end else begin
      ssb_index  = {3'b0, issb};
      index_full = (par.lmax == Lmax8);
    end

    t = longint'(cands[c].meas_timebase >> d);
    difference = int'(m.dmrs.sss.demod.sync.fine_timing - 32'(t));
    nearest = t + longint'(difference);
    timing = 48'((nearest <<< d) - longint'(ff_ingress_pkg::group_delay(par.dec_stages)));
    cfo = int'(m.dmrs.sss.demod.sync.cfo) + int'(m.dmrs.residual_cfo);

    words = '0;
    words[0] = 32'(1) | (32'(par.job_id) << 16);
    words[1] = 32'(m.dmrs.sss.nid) | (32'(ssb_index) << 10) | (32'(index_full) << 16) |
        (32'(half_frame) << 17) | (32'(issb) << 18) | (32'(cands[c].slot) << 21) |
        (32'(m.meas.count) << 24);
    words[2] = timing[31:0];
    words[3] = 32'(timing[47:32]);
    words[4] = cfo;
    words[5] = 32'(unsigned'(m.meas.rsrp)) | (32'(unsigned'(m.meas.rssi)) << 16);
    words[6] = 32'(unsigned'(m.meas.sinr));
    words[7] = 32'(m.dmrs.sss.demod.sync.pss_quality) | (32'(m.dmrs.sss.sss_metric) << 16);
    words[8] = 32'(m.dmrs.dmrs_metric) | (32'(m.dmrs.sss.demod.pss_metric) << 16);
    words[9] = 32'(index) | (32'(cands[c].point) << 16);
    words[10] = 32'(m.dmrs.sss.second_nid1) | (32'(m.dmrs.sss.second_valid) << 9) |
        (32'(m.dmrs.sss.second_metric) << 16);
    return words;
  endfunction

  function automatic ff_record_t read_record(int index);
    ff_record_t words;
    for (int b = 0; b < 4; b++) begin
      logic [127:0] beat;
      beat = u_mem.read_beat(ctrl.res_base + 40'(64 * index + 16 * b));
      for (int w = 0; w < 4; w++) begin
        words[4*b+w] = beat[32*w+:32];
      end
    end
    return words;
  endfunction

  function automatic void check_soft(int c, int index);
    int mismatches;
    mismatches = 0;
    for (int b = 0; b < SoftBeats; b++) begin
      logic [127:0] beat;
      beat = u_mem.read_beat(ctrl.soft_base + 40'(1024 * index + 16 * b));
      for (int i = 0; i < 16; i++) begin
        logic [7:0] expected;
        expected = 8'(signed'(soft_value(cands[c].serial, 16 * b + i)));
        if (beat[8*i+:8] != expected) begin
          mismatches++;
        end
      end
    end
    check(mismatches == 0, $sformatf(
          "candidate %0d: %0d soft-bit bytes wrong in slot %0d", cands[c].serial, mismatches, index
          ));
  endfunction

  // a reported end is the visible record, an aborted end needs a failed write or an older death
  function automatic void on_end();
    int c;
    c = find_slot_owner(end_info.slot);
    if (c < 0) begin
      check(0, $sformatf("end for slot %0d, which holds no candidate", end_info.slot));
      return;
    end
    check(!kill[end_info.slot], $sformatf("end for slot %0d in its kill cycle", end_info.slot));
    if (end_info.code == EndReported) begin
      longint latency;
      reported_ends++;
      latency = cycle - cands[c].soft_last_cycle;
      if (latency < latency_min) latency_min = latency;
      if (latency > latency_max) latency_max = latency;
      check(res_pi_advance && ev_cell, "reported end without a visible cell record");
    end else if (end_info.code == EndAborted) begin
      bit older_death;
      aborted_ends++;
      older_death = 0;
      for (int o = jobs[cands[c].job].first_cand; o < c; o++) begin
        if (cands[o].job == cands[c].job && (cands[o].killed || cands[o].bus_error ||
                                             (cands[o].ended && cands[o].end_code == EndAborted))) begin
          older_death = 1;
        end
      end
      if (rec_bus_error) begin
        check(rec_bus_error_slot == end_info.slot, "bus error slot differs from the end");
        cands[c].bus_error = 1;
        jobs[cands[c].job].bus_error = 1;
        jobs[cands[c].job].stop = 1;
      end else begin
        check(older_death, $sformatf(
              "candidate %0d aborted without a bus error or an older death", cands[c].serial));
      end
      jobs[cands[c].job].death_seen = 1;
    end else begin
      check(0, $sformatf("end code %0d from the DMA", end_info.code));
    end
    cands[c].ended = 1;
    cands[c].end_code = end_info.code;
  endfunction

  function automatic void on_visible();
    ff_record_t words;
    int serial;
    int position;
    words = read_record(int'(res_pi));
    position = -1;
    if (words[0][3:0] == 4'd1) begin
      int c;
      serial = int'(words[5][15:0]);
      c = -1;
      foreach (expect_q[i]) begin
        if (expect_q[i] >= 0 && cands[expect_q[i]].serial == serial) begin
          c = expect_q[i];
          position = i;
        end
      end
      visible_cells++;
      check(ev_cell && !ev_job_done && !cmpl_done, "cell record visible without its events");
      if (c < 0) begin
        check(0, $sformatf("record at %0d is no expected cell (serial %0d)", res_pi, serial));
      end else begin
        ff_record_t expected;
        expected = expected_cell(c, int'(res_pi));
        for (int w = 0; w < RecordWords; w++) begin
          check(words[w] == expected[w], $sformatf(
                "candidate %0d word %0d: 0x%08h, expected 0x%08h", serial, w, words[w], expected[w]
                ));
        end
        check_soft(c, int'(res_pi));
        check(!cands[c].killed, $sformatf("killed candidate %0d became visible", serial));
        check(end_info.valid && end_info.code == EndReported && end_info.slot == cands[c].slot,
              "visible cell record without its reported end");
        cands[c].visible = 1;
        cands[c].index   = int'(res_pi);
      end
    end else if (words[0][3:0] == 4'd2) begin
      int j;
      serial = int'(words[1]);
      j = -1;
      foreach (expect_q[i]) begin
        if (expect_q[i] < 0 && jobs[-expect_q[i]-1].serial == serial) begin
          j = -expect_q[i] - 1;
          position = i;
        end
      end
      visible_cmpls++;
      check(ev_job_done && cmpl_done && !ev_cell, "completion visible without its events");
      if (j < 0) begin
        check(0, $sformatf("record at %0d is no expected completion", res_pi));
      end else begin
        check(words == jobs[j].record, $sformatf("completion of job %0d differs", serial));
        for (int c = jobs[j].first_cand; c < cands.size(); c++) begin
          if (cands[c].job == j) begin
            check(cands[c].ended || cands[c].killed, $sformatf(
                  "completion of job %0d start_count candidate %0d ended", serial, cands[c].serial
                  ));
          end
        end
        jobs[j].cmpl_visible = 1;
      end
    end else begin
      check(0, $sformatf("record at %0d has type %0d", res_pi, words[0][3:0]));
    end

    if ($test$plusargs("trace")) begin
      $display("%0d: visible %0d type %0d serial %0d position %0d of %0d", cycle, res_pi,
               words[0][3:0], serial, position, expect_q.size());
    end

    // everything ahead of it in ring order must have died
    for (int i = 0; i < position; i++) begin
      if (expect_q[i] >= 0) begin
        cands[expect_q[i]].visible = 0;
        check(cands[expect_q[i]].killed || cands[expect_q[i]].ended, $sformatf(
              "candidate %0d overtaken while alive", cands[expect_q[i]].serial));
      end else begin
        check(0, $sformatf(
              "completion of job %0d overtaken by the record at %0d",
              jobs[-expect_q[i]-1].serial,
              res_pi
              ));
      end
    end
    for (int i = 0; i <= position; i++) begin
      void'(expect_q.pop_front());
    end
    res_pi = ring_next(res_pi);
  endfunction

  // monitors
  always @(posedge clk) begin
    if (rst_n) begin
      // the kill wins over a same-cycle end
      if (end_info.valid && kill[end_info.slot]) begin
        check(0, $sformatf("end emitted for slot %0d in its kill cycle", end_info.slot));
      end
      if (end_info.valid && !kill[end_info.slot]) begin
        on_end();
      end
      if (res_pi_advance) begin
        on_visible();
      end
      check(!(cmpl_done && !res_pi_advance), "cmpl_done without a RES_PI advance");
      check(!(ev_cell && !res_pi_advance), "ev_cell without a RES_PI advance");
      check(ev_job_done == cmpl_done, "ev_job_done and cmpl_done differ");
      if (rec_bus_error) begin
        bus_error_pulses++;
        check(end_info.valid && end_info.code == EndAborted, "bus error without an aborted end");
      end
      if (cmpl_fatal) begin
        cmpl_fatal_pulses++;
        fatal_seen = 1;
      end
      if (fatal_seen && !cmpl_fatal) begin
        check(!res_pi_advance, "RES_PI advanced after the fatal stop");
      end
      if (ev_result_full) begin
        result_full_pulses++;
      end
      if (result_wait && !result_wait_prev) begin
        result_wait_rises++;
      end
      check(ev_result_full == (result_wait && !result_wait_prev),
            "ev_result_full is not the rising edge of result_wait");
      result_wait_prev <= result_wait;

      // the DMA never writes an entry that firmware has not released
      if (axi_req.aw_valid && axi_rsp.aw_ready) begin
        int index;
        int used;
        index = -1;
        if (axi_req.aw.addr >= ctrl.soft_base &&
            axi_req.aw.addr < ctrl.soft_base + 40'(1024 * res_size)) begin
          index = int'((axi_req.aw.addr - ctrl.soft_base) >> 10);
        end else if (axi_req.aw.addr >= ctrl.res_base &&
                     axi_req.aw.addr < ctrl.res_base + 40'(64 * res_size)) begin
          index = int'((axi_req.aw.addr - ctrl.res_base) >> 6);
        end
        used = (int'(res_pi) - int'(res_ci) + res_size) % res_size;
        if (index >= 0) begin
          check(((index - int'(res_ci) + res_size) % res_size) >= used, $sformatf(
                "write to entry %0d, which firmware has not consumed", index));
        end
      end
    end else begin
      check(!axi_req.aw_valid && !axi_req.w_valid && !axi_req.ar_valid, "AXI valid in reset");
    end
  end

  // firmware: consumes visible records after a random delay
  always @(negedge clk) begin
    if (rst_n && res_ci != res_pi && $urandom_range(99) < consume_pct) begin
      res_ci = ring_next(res_ci);
    end
    ctrl.res_pi = res_pi;
    ctrl.res_ci = res_ci;
    ctrl.res_size = 13'(res_size);
    timebase = timebase + 48'd1;
  end

  // sequencer kill requests are issued one cycle after they are decided
  always @(negedge clk) begin
    kill = pending_kill;
    pending_kill = '0;
    if (kill != '0) begin
      kills_issued++;
      if ($test$plusargs("trace")) begin
        $display("%0d: kill %b", cycle, kill);
      end
      for (int s = 0; s < NumSlots; s++) begin
        if (kill[s]) begin
          int c;
          c = find_slot_owner(ff_slot_t'(s));
          if (c >= 0) begin
            cands[c].killed = 1;
            cands[c].kill_cycle = cycle;
            jobs[cands[c].job].death_seen = 1;
          end
        end
      end
    end
  end

  // the sequencer ends a job with bus error: every other candidate of the job is killed
  always @(posedge clk) begin
    if (rst_n && rec_bus_error) begin
      int c;
      c = find_slot_owner(rec_bus_error_slot);
      for (int o = 0; o < cands.size(); o++) begin
        if (in_flight(o) && o != c && c >= 0 && cands[o].job == cands[c].job) begin
          pending_kill[cands[o].slot] = 1'b1;
        end
      end
    end
  end

  // single kills of random candidates anywhere in the DMA, at kill_rate per 10,000 cycles
  task automatic drive_kills();
    forever begin
      @(negedge clk);
      if (!stop_traffic && $urandom_range(9999) < kill_rate) begin
        int victims[$];
        for (int c = 0; c < cands.size(); c++) begin
          if (in_flight(c)) begin
            victims.push_back(c);
          end
        end
        if (victims.size() > 0) begin
          pending_kill[cands[victims[$urandom_range(victims.size()-1)]].slot] = 1'b1;
        end
      end
    end
  endtask

  // measurement results, in candidate order
  task automatic drive_meas();
    int c;
    c = 0;
    forever begin
      while (c >= cands.size() || stop_traffic) begin
        @(negedge clk);
      end
      if (!cands[c].killed) begin
        repeat ($urandom_range(meas_gap)) @(negedge clk);
        if (!cands[c].killed) begin
          meas = cands[c].meas;
          meas_valid = 1'b1;
          forever begin
            @(posedge clk);
            if (meas_valid && meas_ready) begin
              cands[c].meas_done = 1;
              cands[c].meas_cycle = cycle;
              cands[c].meas_timebase = timebase;
              expect_q.push_back(c);
              break;
            end
            if (cands[c].killed) begin
              break;
            end
          end
          @(negedge clk);
          meas_valid = 1'b0;
          meas = $bits(ff_meas_res_t)'(random_bits());
        end
      end
      c++;
    end
  endtask

  // soft bits, start_count or after the measurement result of the same candidate
  task automatic drive_soft();
    int c;
    c = 0;
    forever begin
      while (c >= cands.size() || stop_traffic) begin
        @(negedge clk);
      end
      if (!cands[c].soft_first) begin
        while (!cands[c].meas_done && !cands[c].killed) begin
          @(negedge clk);
        end
        repeat ($urandom_range(soft_gap)) @(negedge clk);
      end
      for (int b = 0; b < SoftBeats && !cands[c].killed; b++) begin
        repeat ($urandom_range(soft_gap)) @(negedge clk);
        if (cands[c].killed) begin
          break;
        end
        for (int i = 0; i < 16; i++) begin
          soft_beat.value[i] = soft_value(cands[c].serial, 16 * b + i);
        end
        soft_beat.last = (b == SoftBeats - 1);
        soft_valid = 1'b1;
        forever begin
          @(posedge clk);
          if (soft_valid && soft_ready) begin
            cands[c].soft_beats++;
            cands[c].soft_last_cycle = cycle;
            break;
          end
          if (cands[c].killed) begin
            break;
          end
        end
        @(negedge clk);
        soft_valid = 1'b0;
      end
      cands[c].soft_done = 1;
      c++;
    end
  endtask

  function automatic ff_meas_res_t random_meas(int serial, ff_slot_t slot, ff_job_par_t par);
    ff_meas_res_t m;
    longint t;
    longint lag;
    m = $bits(ff_meas_res_t)'(random_bits());
    m.dmrs.sss.demod.sync.cand.slot = slot;
    m.meas.rsrp = 16'(serial);
    t = longint'(timebase >> par.dec_stages);
    case ($urandom_range(
        3
    ))
      0: lag = longint'($urandom_range(60000));
      1: lag = -longint'($urandom_range(300));
      2: lag = longint'($urandom_range(1 << 24));
      default: lag = longint'($urandom_range(1 << 30)) - longint'(1 << 29);
    endcase
    m.dmrs.sss.demod.sync.fine_timing = 32'(t - lag);
    return m;
  endfunction

  function automatic bit slot_free(ff_slot_t slot);
    foreach (cands[c]) begin
      if (cands[c].slot == slot && (in_flight(
              c
          ) || !cands[c].soft_done || !cands[c].meas_done && !cands[c].killed)) begin
        return 0;
      end
    end
    return 1;
  endfunction

  // one job: candidates, then the completion once every candidate has ended
  task automatic run_job(int cand_count, int status_override);
    job_t j;
    int ji;
    int live;
    int c;
    ff_job_par_t par;

    par = $bits(ff_job_par_t)'(random_bits());
    par.job_id = 16'($urandom);
    par.dec_stages = 3'($urandom_range(6));
    case ($urandom_range(
        2
    ))
      0: par.lmax = Lmax4;
      1: par.lmax = Lmax8;
      default: par.lmax = Lmax64;
    endcase

    // the timebase starts near a wrap of the SSB-rate index
    timebase = (48'(64'h1_0000_0000 - 64'($urandom_range(5000))) << par.dec_stages) +
        48'($urandom_range(63));
    job_par = par;

    j.serial = 100000 + jobs.size();
    j.par = par;
    j.num_cands = cand_count;
    j.created = 0;
    j.stop = 0;
    j.aborted = 0;
    j.bus_error = 0;
    j.cmpl_raised = 0;
    j.cmpl_visible = 0;
    j.death_seen = 0;
    j.first_cand = cands.size();
    jobs.push_back(j);
    ji = jobs.size() - 1;

    for (int n = 0; n < cand_count; n++) begin
      cand_t cand;
      int s;
      repeat ($urandom_range(cand_gap)) @(negedge clk);
      if (jobs[ji].stop) begin
        break;
      end
      s = -1;
      while (s < 0) begin
        for (int k = 0; k < NumSlots; k++) begin
          int slot;
          slot = (k + int'($urandom_range(NumSlots - 1))) % NumSlots;
          if (s < 0 && slot_free(ff_slot_t'(slot))) begin
            s = slot;
          end
        end
        if (s < 0) begin
          @(negedge clk);
        end
      end
      if (jobs[ji].stop) begin
        break;
      end
      cand.serial = cands.size() + 1;
      cand.job = ji;
      cand.slot = ff_slot_t'(s);
      cand.meas = random_meas(cand.serial, cand.slot, par);
      // the point is a hash of the serial, so the random sequence of the other fields is kept
      cand.point = cand.meas.dmrs.sss.demod.sync.cand.tracking ? '0 : 16'(32'(cand.serial) * 32'd40503 >> 8);
      slot_points[s] = cand.point;
      cand.soft_first = $urandom_range(1);
      cand.meas_done = 0;
      cand.soft_done = 0;
      cand.soft_beats = 0;
      cand.killed = 0;
      cand.ended = 0;
      cand.bus_error = 0;
      cand.visible = 0;
      cand.index = -1;
      cands.push_back(cand);
      jobs[ji].created++;

      // aborts of the whole job
      if ($urandom_range(999) < abort_pct && !jobs[ji].aborted) begin
        jobs[ji].aborted = 1;
        jobs[ji].stop = 1;
        fork
          begin
            repeat ($urandom_range(300)) @(negedge clk);
            for (int o = jobs[ji].first_cand; o < cands.size(); o++) begin
              if (cands[o].job == ji && in_flight(o)) begin
                pending_kill[cands[o].slot] = 1'b1;
              end
            end
          end
        join_none
      end
    end

    // every candidate has ended or been killed
    do begin
      @(negedge clk);
      live = 0;
      for (c = jobs[ji].first_cand; c < cands.size(); c++) begin
        if (cands[c].job == ji && in_flight(c)) begin
          live++;
        end
      end
    end while (live != 0 || pending_kill != '0);

    jobs[ji].record = random_bits();
    jobs[ji].record[0] = 32'(2) | (32'(jobs[ji].bus_error ? JobBusError :
                                     jobs[ji].aborted ? JobAborted : status_override) << 4) |
        (32'(par.job_id) << 16);
    jobs[ji].record[1] = 32'(jobs[ji].serial);
    jobs[ji].cmpl_raised = 1;
    expect_q.push_back(-ji - 1);
    cmpl_record = jobs[ji].record;
    cmpl_valid  = 1'b1;
    do begin
      @(posedge clk);
    end while (!(cmpl_valid && cmpl_ready) && !fatal_seen);
    @(negedge clk);
    cmpl_valid  = 1'b0;
    cmpl_record = random_bits();
  endtask

  // descriptor fetches, each checked against the memory
  task automatic run_fetches(int count, bit inject, bit first_cycle);
    for (int n = 0; n < count && !fatal_seen; n++) begin
      ff_ring_index_t index;
      logic [7:0] error_beats;
      logic [1:0] resp;
      logic [127:0] beats[8];

      if (!first_cycle || n != 0) begin
        repeat ($urandom_range(40)) @(negedge clk);
      end
      index = ff_ring_index_t'($urandom);
      for (int b = 0; b < 8; b++) begin
        beats[b] = {$urandom, $urandom, $urandom, $urandom};
        u_mem.write_beat(ctrl.job_base + 40'(128 * int'(index) + 16 * b), beats[b]);
      end
      error_beats = '0;
      if (inject && $urandom_range(2) == 0) begin
        case ($urandom_range(
            3
        ))
          0: error_beats = 8'h01;
          1: error_beats = 8'h20;
          2: error_beats = 8'hFF;
          default: error_beats = 8'(1 << $urandom_range(7));
        endcase
        resp = $urandom_range(1) ? AxiRespSlverr : AxiRespDecerr;
        u_mem.read_error_beats = error_beats;
        u_mem.read_error_resp = resp;
        u_mem.read_error_after = 0;
        fetch_errors_expected += $countones(error_beats);
      end

      fetch_index = index;
      fetch_valid = 1'b1;
      do begin
        @(posedge clk);
      end while (!(fetch_valid && fetch_ready));
      @(negedge clk);
      fetch_valid = 1'b0;
      fetch_index = ff_ring_index_t'($urandom);
      while (!desc_valid) begin
        @(negedge clk);
      end
      repeat ($urandom_range(5)) @(negedge clk);
      desc_ready = 1'b1;
      @(posedge clk);
      check(desc_valid, "descriptor valid dropped start_count its handshake");
      check(desc_error == (error_beats != '0), $sformatf(
            "descriptor %0d: error flag %0d for error beats %b", index, desc_error, error_beats));
      check(desc_word0_ok == !error_beats[0], $sformatf(
            "descriptor %0d: word 0 flag %0d for error beats %b", index, desc_word0_ok, error_beats
            ));
      for (int b = 0; b < 8; b++) begin
        if (!error_beats[b]) begin
          check(desc[4*b+:4] == beats[b], $sformatf("descriptor %0d beat %0d differs", index, b));
        end
      end
      fetches_checked++;
      @(negedge clk);
      desc_ready = 1'b0;
    end
  endtask

  task automatic setup_rings(int size);
    res_size = size;
    res_pi = '0;
    res_ci = '0;
    ctrl = '0;
    ctrl.enable = 1'b1;
    ctrl.job_base = {8'h12, 32'($urandom) & 32'hFFFF_FF80};
    ctrl.res_base = {8'h34, 32'($urandom) & 32'hFFFF_FFC0};
    ctrl.soft_base = {8'h56, 32'($urandom) & 32'hFFFF_FC00};
    ctrl.res_size = 13'(size);
    u_mem.res_base = ctrl.res_base;
    u_mem.soft_base = ctrl.soft_base;
    u_mem.res_size = size;
  endtask

  task automatic reset_state();
    cands.delete();
    jobs.delete();
    expect_q.delete();
    stop_traffic = 0;
    fatal_seen = 0;
    pending_kill = '0;
    kill = '0;
    slot_points = '0;
    meas_valid = 1'b0;
    soft_valid = 1'b0;
    cmpl_valid = 1'b0;
    fetch_valid = 1'b0;
    desc_ready = 1'b0;
  endtask

  task automatic wait_idle(int limit);
    int n;
    n = 0;
    while ((!dma_idle || res_ci != res_pi) && n < limit) begin
      @(negedge clk);
      n++;
    end
    check(dma_idle, "DMA not idle at the end");
  endtask

  // An older record is killed while the next one streams its soft bits into the following entry,
  // so the younger record can no longer become visible in ring order and ends as aborted.
  task automatic doom_round();
    int first;
    first = cands.size();
    fork
      run_job(3, JobOk);
      begin
        while (cands.size() < first + 2) begin
          @(negedge clk);
        end
        while (!(cands[first+1].soft_beats >= 5 || cands[first].ended || cands[first+1].ended ||
                 cands[first].killed || cands[first+1].killed)) begin
          @(negedge clk);
        end
        if (in_flight(first) && in_flight(first + 1)) begin
          pending_kill[cands[first].slot] = 1'b1;
          while (in_flight(
              first + 1
          )) begin
            @(negedge clk);
          end
          check(cands[first+1].ended && cands[first+1].end_code == EndAborted, $sformatf(
                "candidate %0d behind a killed record did not end as aborted", cands[first+1].serial
                ));
          doom_rounds++;
        end
      end
    join
  endtask

  // A kill swept across the cycles around an event of a job's first record: its address
  // handshake (the next record is being allocated) or its response (it is becoming visible).
  task automatic race_round(bit at_response, int offset);
    int first;
    int start_count;
    wait_idle(20000);
    first = cands.size();
    start_count = at_response ? u_mem.record_b_count : u_mem.record_aw_count;
    fork
      run_job(at_response ? 1 : 2, JobOk);
      begin
        while ((at_response ? u_mem.record_b_count : u_mem.record_aw_count) == start_count) begin
          @(negedge clk);
        end
        repeat (offset) @(negedge clk);
        if (cands.size() > first && in_flight(first)) begin
          pending_kill[cands[first].slot] = 1'b1;
        end
      end
    join
  endtask

  task automatic run_jobs(int count, int max_cands);
    for (int n = 0; n < count && !fatal_seen; n++) begin
      run_job($urandom_range(max_cands), JobOk);
    end
  endtask

  task automatic final_checks();
    foreach (cands[c]) begin
      check(cands[c].ended || cands[c].killed || fatal_seen, $sformatf(
            "candidate %0d never ended", cands[c].serial));
      if (cands[c].ended && cands[c].end_code == EndReported) begin
        check(cands[c].visible, $sformatf("candidate %0d reported but not seen", cands[c].serial));
      end
    end
    foreach (jobs[j]) begin
      check(jobs[j].cmpl_visible || fatal_seen, $sformatf(
            "completion of job %0d never visible", jobs[j].serial));
    end
    check(u_mem.errors == 0, {"memory model: ", u_mem.first_error});
    check(result_full_pulses == result_wait_rises, "result-full pulses differ from waits");
  endtask

  // bus error counting, one per erroneous response
  int bus_error_counted = 0;
  always @(posedge clk) begin
    if (rst_n && inc_bus_error) begin
      bus_error_counted++;
    end
  end

  initial begin
    int seed;
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "basic";
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("test %s seed %0d", test_name, seed);

    // the reset is asserted with an edge, so the flops leave their random initial state at once
    reset_state();
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    timebase = 48'h0;
    job_par = '0;
    meas = '0;
    soft_beat = '0;
    cmpl_record = '0;
    fetch_index = '0;
    consume_pct = 50;
    meas_gap = 20;
    soft_gap = 2;
    cand_gap = 30;
    kill_rate = 0;
    abort_pct = 0;
    setup_rings(64);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    fork
      drive_meas();
      drive_soft();
      drive_kills();
    join_none

    case (test_name)
      "fetch": begin
        u_mem.max_latency = 40;
        run_fetches(60, 1, 1);
        check(fetches_checked == 60, "not every descriptor was checked");
      end
      "basic": begin
        fork
          run_fetches(40, 0, 0);
        join_none
        u_mem.max_latency = 120;
        soft_gap = 1;
        meas_gap = 4;
        cand_gap = 4;
        run_jobs(20, 8);
        u_mem.max_latency = 20;
        u_mem.aw_ready_pct = 90;
        u_mem.w_ready_pct = 90;
        u_mem.b_valid_pct = 90;
        soft_gap = 3;
        meas_gap = 30;
        cand_gap = 40;
        run_jobs(20, 8);
        wait_idle(20000);
        check(visible_cells > 100, $sformatf("only %0d cell records", visible_cells));
        check(u_mem.max_writes_seen == 4, $sformatf(
              "at most %0d writes outstanding", u_mem.max_writes_seen));
      end
      "latency": begin
        u_mem.max_latency = 0;
        u_mem.aw_ready_pct = 100;
        u_mem.w_ready_pct = 100;
        u_mem.b_valid_pct = 100;
        u_mem.ar_ready_pct = 100;
        u_mem.r_valid_pct = 100;
        consume_pct = 100;
        soft_gap = 0;
        meas_gap = 0;
        run_jobs(4, 4);
        wait_idle(20000);
      end
      "full": begin
        setup_rings(3);
        consume_pct = 2;
        meas_gap = 5;
        cand_gap = 5;
        run_jobs(20, 8);
        wait_idle(50000);
        setup_rings(2);
        run_jobs(10, 6);
        wait_idle(50000);
        check(result_wait_rises > 20, $sformatf("ring full only %0d times", result_wait_rises));
        check(visible_cells > 60, $sformatf("only %0d cell records", visible_cells));
      end
      "error": begin
        u_mem.max_latency = 60;
        meas_gap = 4;
        cand_gap = 4;
        // soft-bit writes fail
        u_mem.soft_error_after = 9;
        u_mem.soft_error_resp = AxiRespSlverr;
        run_job(8, JobOk);
        u_mem.soft_error_after = 20;
        u_mem.soft_error_resp  = AxiRespDecerr;
        run_job(8, JobOk);
        // cell record writes fail
        u_mem.cell_error_after = 2;
        u_mem.cell_error_resp  = AxiRespDecerr;
        run_job(8, JobOk);
        u_mem.cell_error_after = 0;
        u_mem.cell_error_resp  = AxiRespSlverr;
        run_job(8, JobOk);
        run_job(4, JobOk);
        // descriptor reads fail between them
        u_mem.max_latency = 10;
        run_fetches(12, 1, 0);
        check(bus_error_pulses == 4, $sformatf(
              "%0d record bus errors for 4 failed writes", bus_error_pulses));
        // a completion write fails, which stops the engine
        u_mem.cmpl_error_after = 0;
        u_mem.cmpl_error_resp  = AxiRespSlverr;
        run_job(3, JobOk);
        repeat (200) @(negedge clk);
        check(cmpl_fatal_pulses == 1, $sformatf("%0d fatal pulses", cmpl_fatal_pulses));
        check(!fetch_ready, "descriptor fetch accepted after the fatal stop");
        // STATUS.IDLE tells firmware that a hard reset leaves no stray response
        check(dma_idle, "DMA not idle after the fatal stop");
        check(bus_error_counted == u_mem.injected_write_errors + u_mem.injected_read_errors,
              $sformatf(
              "%0d bus errors counted for %0d injected",
              bus_error_counted,
              u_mem.injected_write_errors + u_mem.injected_read_errors
              ));
      end
      "kill": begin
        kill_rate = 30;
        abort_pct = 20;
        setup_rings(6);
        consume_pct = 30;
        u_mem.max_latency = 250;
        u_mem.w_ready_pct = 90;
        meas_gap = 3;
        soft_gap = 1;
        cand_gap = 3;
        run_jobs(30, 8);
        kill_rate = 0;
        abort_pct = 0;
        wait_idle(50000);

        // directed kills of a record with a younger one behind it
        u_mem.min_latency = 150;
        u_mem.max_latency = 200;
        u_mem.aw_ready_pct = 100;
        u_mem.w_ready_pct = 100;
        u_mem.b_valid_pct = 100;
        meas_gap = 0;
        soft_gap = 0;
        cand_gap = 0;
        for (int n = 0; n < 6; n++) begin
          doom_round();
        end

        // kills around the cycle a record becomes visible, and around the next allocation
        u_mem.min_latency = 0;
        u_mem.max_latency = 3;
        for (int offset = 0; offset < 6; offset++) begin
          race_round(1, offset);
        end
        for (int offset = 0; offset < 16; offset++) begin
          race_round(0, offset);
        end
        wait_idle(50000);
        check(kills_issued > 30, $sformatf("only %0d kills", kills_issued));
        check(doom_rounds >= 4, $sformatf("only %0d directed kills behind a record", doom_rounds));
      end
      "reset": begin
        fork
          run_jobs(20, 8);
        join_none
        repeat (3000 + $urandom_range(2000)) @(negedge clk);
        disable fork;
        stop_traffic = 1;
        #2 rst_n = 1'b0;
        #1
        check(
            !axi_req.aw_valid && !axi_req.w_valid && !axi_req.ar_valid, "AXI valid while in reset");
        check(!fetch_ready && !meas_ready, "DMA ready while in reset");
        @(negedge clk);
        reset_state();
        setup_rings(16);
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
        visible_cells = 0;
        fork
          drive_meas();
          drive_soft();
          drive_kills();
        join_none
        run_fetches(4, 0, 1);
        run_jobs(5, 6);
        wait_idle(20000);
        check(visible_cells > 5, $sformatf("only %0d cell records after reset", visible_cells));
      end
      default: check(0, {"unknown test ", test_name});
    endcase

    final_checks();
    $display("cells %0d, completions %0d, reported %0d, aborted %0d, kills %0d, waits %0d",
             visible_cells, visible_cmpls, reported_ends, aborted_ends, kills_issued,
             result_wait_rises);
    $display("last soft-bit beat to reported end: %0d to %0d cycles", latency_min, latency_max);
    $display("memory: %0d writes, %0d reads, at most %0d and %0d outstanding", u_mem.writes_done,
             u_mem.reads_done, u_mem.max_writes_seen, u_mem.max_reads_seen);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED %0d errors, first: %s", errors, first_error);
    end
    $finish;
  end

endmodule
