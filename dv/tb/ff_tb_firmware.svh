localparam int unsigned MaxRegs = 160;
localparam int unsigned MaxJobs = 256;
localparam int unsigned MaxEntries = 4096;
localparam int unsigned MaxSsbs = 1024;
localparam int unsigned LatencyTarget = 20000;
localparam int unsigned PowerTarget = 3;

typedef enum int {
  ModeExact,
  ModePrefix,
  ModeRule
} job_mode_e;

// program
string case_dir = "";
string expect_dir = "";
string program_build = "";
int unsigned num_regs = 0;
logic [11:0] reg_addr[MaxRegs];
logic [31:0] reg_value[MaxRegs];
int unsigned num_jobs = 0;
int unsigned job_ring_index[MaxJobs];
descriptor_t job_words[MaxJobs];
logic [39:0] job_base = 0;
logic [39:0] res_base = 0;
logic [39:0] soft_base = 0;
int unsigned job_size = 2;
int unsigned job_first = 0;
int unsigned res_size = 2;
int unsigned res_first = 0;
int unsigned stream_interval = 3;
int unsigned stream_depth = 1;
int unsigned stream_idle = 0;
int unsigned oversample = 1;
longint unsigned timebase_offset = 0;
// timebase jumps made between jobs, each with the first job after it and its size in input samples
localparam int unsigned MaxJumps = 4;
int unsigned num_jumps = 0;
int unsigned jump_before[MaxJumps];
longint unsigned jump_by[MaxJumps];
longint unsigned jumps_made = 0;
longint unsigned event_at = 0;
longint unsigned event_hold = 0;
// aborts at several events, one per job, named abort_0, abort_1, ... in the case
localparam int unsigned MaxAbortEvents = 64;
int unsigned num_abort_events = 0;
longint unsigned abort_event[MaxAbortEvents];

// cells a search job must report, one entry per expected record
localparam int unsigned MaxExpectCells = 64;
int unsigned num_expect_cells = 0;
int unsigned expect_cell_job[MaxExpectCells];
int unsigned expect_cell_nid[MaxExpectCells];
longint unsigned expect_cell_phase[MaxExpectCells];
longint unsigned expect_cell_after[MaxExpectCells];
// raster point that must report the cell, -1 when any point may
int expect_cell_point[MaxExpectCells];
bit expect_cell_seen[MaxExpectCells];
bit expect_cells_listed[MaxJobs];

// memory behaviour of a job, taken when firmware reads the completion of the job before it
localparam int unsigned MemoryChannels = 5;
bit memory_given[MaxJobs];
int unsigned memory_ready[MaxJobs][MemoryChannels];
int unsigned memory_low[MaxJobs];
int unsigned memory_high[MaxJobs];
int memory_seed[MaxJobs];

// truth of the stream
int unsigned num_ssbs = 0;
int unsigned ssb_nid[MaxSsbs];
longint unsigned ssb_pss[MaxSsbs];
longint unsigned ssb_last[MaxSsbs];
longint unsigned ssb_ring_last[MaxSsbs];

// expected records, split per job
logic [511:0] expected_value[$];
logic [511:0] expected_mask[$];
logic [7:0] expected_soft[$];
int unsigned expected_jobs = 0;
int unsigned expected_cell_first[MaxJobs];
int unsigned expected_cell_count[MaxJobs];
int unsigned expected_completion[MaxJobs];
int unsigned expected_soft_first[MaxJobs];
bit expected_loaded = 0;

// per job checking rules, indexed by the job's place in the program
job_mode_e job_mode[MaxJobs];
int job_status[MaxJobs];
int job_id_expected[MaxJobs];

// firmware state
int unsigned fw_posted = 0;
int unsigned fw_post_limit = MaxJobs;
int unsigned fw_job_pi = 0;
int unsigned fw_job_ci = 0;
int unsigned fw_res_pi = 0;
int unsigned fw_res_ci = 0;
longint unsigned fw_jobs_passed = 0;
bit fw_hold = 0;
bit fw_active = 0;
bit fw_busy = 0;
bit fw_kick = 0;
longint unsigned fw_passes = 0;
int unsigned fw_poll_cycles = 2000;
logic [31:0] irq_enable_value = 32'h0000_03ff;
logic [31:0] irq_seen = 32'h0;
logic [31:0] irq_forbidden = 32'h0;

// scoreboard state
record_t completion_record[MaxJobs];
int unsigned sb_job = 0;
int unsigned sb_job_cells = 0;
int unsigned sb_records = 0;
int unsigned sb_cells = 0;
int unsigned sb_completions = 0;
longint unsigned sb_last_end_time = 0;
int unsigned sb_log_scanned = 0;
bit sb_soft_on_completion_ok = 0;
// a killed record's soft bits may precede those of the record that takes its entry next
bit sb_soft_rewrite_ok = 0;
bit entry_written[MaxEntries];
longint unsigned entry_accept[MaxEntries];
longint unsigned entry_done[MaxEntries];
int unsigned soft_bytes[MaxEntries];
longint unsigned soft_done[MaxEntries];
longint unsigned entry_visible[MaxEntries];

// cells reported by the current job, for the duplicate rule of search jobs
localparam int unsigned MaxJobCells = 256;
int unsigned job_cell_nid[MaxJobCells];
longint unsigned job_cell_timing[MaxJobCells];

// latency
bit latency_poll = 0;
int unsigned latency_seen = 0;
int unsigned latency_count = 0;
longint unsigned latency_max = 0;
bit [2:0] latency_quarters = 0;

// program loading
task automatic load_program(input string path);
  int fd;
  int code;
  string keyword;
  logic [63:0] a;
  logic [63:0] b;
  logic [63:0] c;
  logic [63:0] d;
  logic [63:0] e;
  logic [63:0] f;
  logic [63:0] g;
  logic [63:0] h;
  logic [63:0] i;
  fd = $fopen(path, "r");
  if (fd == 0) begin
    tb_error($sformatf("cannot open program %s", path));
    return;
  end
  num_regs = 0;
  num_jobs = 0;
  num_jumps = 0;
  num_expect_cells = 0;
  num_abort_events = 0;
  for (int j = 0; j < MaxJobs; j++) begin
    expect_cells_listed[j] = 0;
    memory_given[j] = 0;
  end
  forever begin
    code = $fscanf(fd, "%s", keyword);
    if (code != 1) begin
      tb_error($sformatf("program %s ends without 'end'", path));
      break;
    end
    if (keyword == "end") break;
    if (keyword == "build") begin
      code = $fscanf(fd, "%s", program_build);
    end else if (keyword == "rings") begin
      code = $fscanf(fd, "%h %d %d %h %d %d %h", a, b, c, d, e, f, g);
      job_base = a[39:0];
      job_size = b;
      job_first = c;
      res_base = d[39:0];
      res_size = e;
      res_first = f;
      soft_base = g[39:0];
    end else if (keyword == "stream") begin
      code = $fscanf(fd, "%d %d %d", a, b, c);
      stream_interval = a;
      stream_depth = b;
      stream_idle = c;
    end else if (keyword == "oversample") begin
      code = $fscanf(fd, "%d", a);
      oversample = a;
    end else if (keyword == "timebase") begin
      code = $fscanf(fd, "%h", a);
      timebase_offset = a;
    end else if (keyword == "jump") begin
      code = $fscanf(fd, "%d %h", a, b);
      if (code != 2 || num_jumps == MaxJumps) begin
        tb_error($sformatf("program %s: bad or too many jump lines", path));
      end else begin
        jump_before[num_jumps] = a;
        jump_by[num_jumps] = b;
        num_jumps++;
      end
    end else if (keyword == "event") begin
      code = $fscanf(fd, "%s %d", keyword, a);
      if (keyword == "at") event_at = a;
      else if (keyword == "hold") event_hold = a;
      else if (keyword == $sformatf("abort_%0d", num_abort_events) && num_abort_events < MaxAbortEvents)
        abort_event[num_abort_events++] = a;
      else tb_error($sformatf("program %s: unknown event '%s'", path, keyword));
    end else if (keyword == "expect_job") begin
      code = $fscanf(fd, "%d", a);
      if (a < MaxJobs) expect_cells_listed[a] = 1;
    end else if (keyword == "expect_cell") begin
      code = $fscanf(fd, "%d %d %d %d %d", a, b, c, d, e);
      if (code != 5 || a >= MaxJobs) begin
        tb_error($sformatf("program %s: bad expect_cell line", path));
      end else if (num_expect_cells < MaxExpectCells) begin
        expect_cell_job[num_expect_cells] = a;
        expect_cell_nid[num_expect_cells] = b;
        expect_cell_phase[num_expect_cells] = c;
        expect_cell_after[num_expect_cells] = d;
        expect_cell_point[num_expect_cells] = int'(e);
        expect_cell_seen[num_expect_cells] = 0;
        num_expect_cells++;
      end else begin
        tb_error("program lists too many expected cells");
      end
    end else if (keyword == "memory") begin
      code = $fscanf(fd, "%d %d %d %d %d %d %d %d %d", a, b, c, d, e, f, g, h, i);
      if (code != 9 || a >= MaxJobs) begin
        tb_error($sformatf("program %s: bad memory line", path));
      end else begin
        memory_given[a] = 1;
        memory_ready[a][0] = b;
        memory_ready[a][1] = c;
        memory_ready[a][2] = d;
        memory_ready[a][3] = e;
        memory_ready[a][4] = f;
        memory_low[a] = g;
        memory_high[a] = h;
        memory_seed[a] = int'(i);
      end
    end else if (keyword == "reg") begin
      code = $fscanf(fd, "%h %h", a, b);
      if (num_regs < MaxRegs) begin
        reg_addr[num_regs] = a[11:0];
        reg_value[num_regs] = b[31:0];
        num_regs++;
      end else begin
        tb_error("program has too many register writes");
      end
    end else if (keyword == "job") begin
      code = $fscanf(fd, "%d", a);
      if (num_jobs >= MaxJobs) tb_error("program has too many jobs");
      job_ring_index[num_jobs] = a;
      for (int w = 0; w < DescriptorWords; w++) begin
        code = $fscanf(fd, "%h", b);
        job_words[num_jobs][w] = b[31:0];
      end
      if (code != 1) tb_error("short descriptor in program");
      num_jobs++;
    end else begin
      tb_error($sformatf("program %s: unknown keyword '%s'", path, keyword));
      break;
    end
  end
  $fclose(fd);
  for (int c = 0; c < num_expect_cells; c++) begin
    if (expect_cell_job[c] >= num_jobs) begin
      tb_error($sformatf("program expects N_ID %0d in job %0d of %0d", expect_cell_nid[c], expect_cell_job[c],
                         num_jobs));
    end else if (desc_type(job_words[expect_cell_job[c]]) == JobInitial &&
                 desc_raster_count(job_words[expect_cell_job[c]]) > 1 && expect_cell_point[c] < 0) begin
      tb_error($sformatf("program expects N_ID %0d in initial job %0d over %0d raster points without its point",
                         expect_cell_nid[c], expect_cell_job[c], desc_raster_count(job_words[expect_cell_job[c]])));
    end
  end
  for (int j = 0; j < MaxJobs; j++) begin
    job_mode[j] = ModeExact;
    job_status[j] = -1;
    job_id_expected[j] = -1;
  end
endtask

task automatic load_ssbs(input string path);
  int fd;
  int code;
  longint unsigned cell_number;
  longint unsigned nid;
  longint unsigned index;
  longint unsigned pss;
  longint unsigned last;
  longint unsigned ring_last;
  fd = $fopen(path, "r");
  num_ssbs = 0;
  if (fd == 0) begin
    tb_error($sformatf("cannot open SSB list %s", path));
    return;
  end
  forever begin
    code = $fscanf(fd, "%d %d %d %d %d %d", cell_number, nid, index, pss, last, ring_last);
    if (code != 6 || num_ssbs == MaxSsbs) break;
    ssb_nid[num_ssbs] = nid;
    ssb_pss[num_ssbs] = pss;
    ssb_last[num_ssbs] = last;
    ssb_ring_last[num_ssbs] = ring_last;
    num_ssbs++;
  end
  $fclose(fd);
endtask

// the model's records and soft bits, split per job at each completion
task automatic load_expected(input string dir);
  int fd;
  int code;
  logic [31:0] value;
  logic [31:0] mask;
  logic [511:0] record_value;
  logic [511:0] record_mask;
  logic [7:0] soft_byte;
  int unsigned soft_used;
  expected_value.delete();
  expected_mask.delete();
  expected_soft.delete();
  expected_jobs = 0;
  expected_loaded = 0;
  fd = $fopen({dir, "/records.hex"}, "r");
  if (fd == 0) begin
    tb_error($sformatf("no expected records in %s (reference model not run)", dir));
    return;
  end
  expected_cell_first[0] = 0;
  expected_cell_count[0] = 0;
  forever begin
    for (int w = 0; w < RecordWords; w++) begin
      code = $fscanf(fd, "%h %h", value, mask);
      if (code != 2) break;
      record_value[32*w+:32] = value;
      record_mask[32*w+:32] = mask;
    end
    if (code != 2) break;
    expected_value.push_back(record_value);
    expected_mask.push_back(record_mask);
    if (record_value[3:0] == RecordCompletion) begin
      expected_completion[expected_jobs] = expected_value.size() - 1;
      expected_jobs++;
      if (expected_jobs < MaxJobs) begin
        expected_cell_first[expected_jobs] = expected_value.size();
        expected_cell_count[expected_jobs] = 0;
      end
    end else if (expected_jobs < MaxJobs) begin
      expected_cell_count[expected_jobs]++;
    end
  end
  $fclose(fd);
  if (code != -1 && code != 0) tb_error("records.hex: unparsed line");
  fd = $fopen({dir, "/soft.hex"}, "r");
  if (fd == 0) begin
    tb_error($sformatf("no expected soft bits in %s", dir));
    return;
  end
  forever begin
    code = $fscanf(fd, "%h", soft_byte);
    if (code != 1) break;
    expected_soft.push_back(soft_byte);
  end
  $fclose(fd);
  soft_used = 0;
  for (int j = 0; j < expected_jobs; j++) begin
    expected_soft_first[j] = soft_used;
    soft_used += SoftBytes * expected_cell_count[j];
  end
  // cell records after the last completion, written before a failed completion write stopped the engine
  if (expected_jobs < MaxJobs) begin
    expected_soft_first[expected_jobs] = soft_used;
    soft_used += SoftBytes * expected_cell_count[expected_jobs];
  end
  if (soft_used != expected_soft.size())
    tb_error($sformatf("soft.hex holds %0d bytes for %0d cell records", expected_soft.size(), soft_used / SoftBytes));
  // after a failed completion write the engine stops, so the model writes fewer completions
  if (expected_jobs != num_jobs && !$test$plusargs("expect_fatal"))
    tb_error($sformatf("records.hex holds %0d completions for %0d jobs", expected_jobs, num_jobs));
  expected_loaded = 1;
  tb_info($sformatf("expected %0d records for %0d jobs", expected_value.size(), expected_jobs));
endtask

// the block's timebase minus the stream's while a job runs
function automatic logic [47:0] job_offset(input int unsigned job);
  logic [47:0] offset;
  offset = timebase_offset[47:0];
  for (int k = 0; k < num_jumps; k++) if (jump_before[k] <= job) offset += jump_by[k][47:0];
  return offset;
endfunction

// loop bounds kept in variables so that Verilator does not unroll the calls
int unsigned record_beats = RecordBytes / 16;
int unsigned descriptor_beats = DescriptorBytes / 16;

// ring helpers
function automatic logic [39:0] entry_addr(int unsigned index);
  return res_base + 40'(RecordBytes * index);
endfunction

function automatic logic [39:0] soft_addr(int unsigned index);
  return soft_base + 40'(SoftSlotBytes * index);
endfunction

function automatic logic [39:0] descriptor_addr(int unsigned index);
  return job_base + 40'(DescriptorBytes * index);
endfunction

function automatic record_t read_record(int unsigned index);
  logic [511:0] record;
  for (int b = 0; b < record_beats; b++) record[128*b+:128] = u_mem.read_beat(entry_addr(index) + 40'(16 * b));
  return record;
endfunction

// the program's memory behaviour for a job, where it gives one
task automatic apply_memory(input int unsigned job);
  if (job >= MaxJobs || !memory_given[job]) return;
  u_mem.set_ready(memory_ready[job][0], memory_ready[job][1], memory_ready[job][2], memory_ready[job][3],
                  memory_ready[job][4]);
  u_mem.set_latency(memory_low[job], memory_high[job], memory_seed[job]);
  tb_info($sformatf("memory for job %0d: ready %0d %0d %0d %0d %0d%%, latency %0d to %0d cycles", job,
                    memory_ready[job][0], memory_ready[job][1], memory_ready[job][2], memory_ready[job][3],
                    memory_ready[job][4], memory_low[job], memory_high[job]));
endtask

// firmware set-up and job posting
task automatic fw_setup(input bit enable);
  sb_last_end_time = timebase_offset;
  apply_memory(0);
  for (int i = 0; i < num_regs; i++) u_apb.write(reg_addr[i], reg_value[i]);
  fw_job_pi = job_first;
  fw_job_ci = job_first;
  fw_res_pi = res_first;
  fw_res_ci = res_first;
  fw_posted = 0;
  fw_jobs_passed = 0;
  u_apb.write(RegIrqEnable, irq_enable_value);
  fw_post_jobs();
  if (enable) u_apb.write(RegCtrl, 32'h1);
endtask

// after a hard reset: rings resume behind the last completion firmware has read
task automatic fw_resume();
  for (int i = 0; i < num_regs; i++) u_apb.write(reg_addr[i], reg_value[i]);
  fw_job_ci = (job_first + sb_completions) % job_size;
  fw_job_pi = fw_job_ci;
  fw_res_pi = fw_res_ci;
  fw_posted = sb_completions;
  fw_jobs_passed = sb_completions;
  u_apb.write(RegJobCi, fw_job_ci);
  u_apb.write(RegResPi, fw_res_ci);
  u_apb.write(RegResCi, fw_res_ci);
  u_apb.write(RegIrqEnable, irq_enable_value);
  sb_job = sb_completions;
  apply_memory(sb_job);
  sb_records -= sb_job_cells;
  sb_cells -= sb_job_cells;
  sb_job_cells = 0;
  sb_log_scanned = u_mem.write_log_size();
  for (int i = 0; i < MaxEntries; i++) begin
    entry_written[i] = 0;
    soft_bytes[i] = 0;
    soft_done[i] = 0;
    entry_visible[i] = 0;
  end
  fw_post_jobs();
  u_apb.write(RegCtrl, 32'h1);
endtask

task automatic fw_post_jobs();
  logic [1023:0] descriptor;
  bit posted;
  posted = 0;
  while (fw_posted < num_jobs && fw_posted < fw_post_limit && (fw_job_pi + 1) % job_size != fw_job_ci) begin
    if (job_ring_index[fw_posted] != fw_job_pi)
      tb_error($sformatf("job %0d belongs at ring index %0d, producer is at %0d", fw_posted,
                         job_ring_index[fw_posted], fw_job_pi));
    descriptor = job_words[fw_posted];
    for (int b = 0; b < descriptor_beats; b++)
      u_mem.write_beat(descriptor_addr(fw_job_pi) + 40'(16 * b), descriptor[128*b+:128], 16'hffff);
    fw_job_pi = (fw_job_pi + 1) % job_size;
    fw_posted++;
    posted = 1;
  end
  if (posted) u_apb.write(RegJobPi, fw_job_pi);
endtask

// write log scan: ordering rule 1 and stray writes
task automatic sb_scan_writes();
  axi_log_t entry;
  logic [39:0] offset;
  int unsigned index;
  int unsigned bytes;
  record_t record;
  while (sb_log_scanned < u_mem.write_log_size()) begin
    entry = u_mem.write_log_entry(sb_log_scanned);
    sb_log_scanned++;
    bytes = (int'(entry.len) + 1) * 16;
    if (entry.resp != 2'b00) continue;
    if (entry.addr >= res_base && entry.addr < res_base + 40'(RecordBytes * res_size)) begin
      offset = entry.addr - res_base;
      index = offset / RecordBytes;
      if (offset % RecordBytes != 0 || bytes != RecordBytes)
        tb_error($sformatf("record write at 0x%010h of %0d bytes", entry.addr, bytes));
      record = read_record(index);
      if (rec_type(record) == RecordCell) begin
        if (soft_bytes[index] != SoftBytes && !(sb_soft_rewrite_ok && soft_bytes[index] > SoftBytes))
          tb_error($sformatf("cell record %0d written after %0d soft-bit bytes", index, soft_bytes[index]));
        else if (soft_done[index] >= entry.accept)
          tb_error($sformatf("cell record %0d address accepted in cycle %0d, before its soft bits' response in %0d",
                             index, entry.accept, soft_done[index]));
      end else if (soft_bytes[index] != 0 && !sb_soft_on_completion_ok) begin
        tb_error($sformatf("completion at entry %0d follows %0d soft-bit bytes", index, soft_bytes[index]));
      end
      soft_bytes[index] = 0;
      entry_written[index] = 1;
      entry_accept[index] = entry.accept;
      entry_done[index] = entry.done;
    end else if (entry.addr >= soft_base && entry.addr < soft_base + 40'(SoftSlotBytes * res_size)) begin
      offset = entry.addr - soft_base;
      index = offset / SoftSlotBytes;
      if (offset % SoftSlotBytes + bytes > SoftBytes)
        tb_error($sformatf("soft-bit write at 0x%010h of %0d bytes passes byte 864 of slot %0d", entry.addr, bytes,
                           index));
      soft_bytes[index] += bytes;
      if (entry.done > soft_done[index] || soft_bytes[index] == bytes) soft_done[index] = entry.done;
    end else begin
      tb_error($sformatf("stray write at 0x%010h of %0d bytes", entry.addr, bytes));
    end
  end
endtask

function automatic int unsigned ring_distance(int unsigned from, int unsigned to, int unsigned size);
  return (to + size - from) % size;
endfunction

// one record as firmware consumes it
task automatic sb_check_record(input int unsigned index);
  record_t record;
  record_t expected;
  record_t mask;
  int unsigned job;
  int unsigned expected_index;
  logic [7:0] soft_byte;
  int unsigned soft_base_index;
  int unsigned mismatches;
  record = read_record(index);
  job = sb_job;
  sb_records++;
  if (job >= fw_posted) begin
    tb_error($sformatf("record at entry %0d with no job outstanding:%s", index, record_text(record)));
    return;
  end
  if (rec_type(record) == RecordCell) begin
    if (rec_job_id(record) != desc_job_id(job_words[job]))
      tb_error($sformatf("cell record %0d has JOB_ID 0x%04h, job %0d is 0x%04h", index, rec_job_id(record), job,
                         desc_job_id(job_words[job])));
    if (rec_result_index(record) != index)
      tb_error($sformatf("cell record at entry %0d has RESULT_INDEX %0d", index, rec_result_index(record)));
    if (desc_type(job_words[job]) != JobInitial && rec_raster_point(record) != 0)
      tb_error($sformatf("cell record at entry %0d has RASTER_POINT %0d in a job of type %0d", index,
                         rec_raster_point(record), desc_type(job_words[job])));
    if (desc_type(job_words[job]) == JobInitial && rec_raster_point(record) >= desc_raster_count(job_words[job]))
      tb_error($sformatf("cell record at entry %0d has RASTER_POINT %0d, the job searches %0d points", index,
                         rec_raster_point(record), desc_raster_count(job_words[job])));
    for (int i = 0; i < SoftBytes; i++) begin
      soft_byte = u_mem.read_byte(soft_addr(index) + 40'(i));
      if (soft_byte[7:5] != {3{soft_byte[5]}})
        tb_error($sformatf("soft byte %0d of entry %0d is 0x%02h, not a sign-extended 6-bit value", i, index, soft_byte));
    end
    if (job_mode[job] != ModeRule && expected_loaded) begin
      if (job > expected_jobs || job >= MaxJobs || sb_job_cells >= expected_cell_count[job]) begin
        tb_error($sformatf("job %0d wrote more cell records than the model (%0d):%s", job,
                           job <= expected_jobs && job < MaxJobs ? expected_cell_count[job] : 0,
                           record_text(record)));
      end else begin
        expected_index = expected_cell_first[job] + sb_job_cells;
        expected = expected_value[expected_index];
        mask = expected_mask[expected_index];
        // RESULT_INDEX follows the ring and is checked against the entry above
        mask[9][11:0] = '0;
        {expected[3][15:0], expected[2]} = {expected[3][15:0], expected[2]} + job_offset(job);
        if ((record & mask) != (expected & mask))
          tb_error($sformatf("cell record %0d of job %0d differs from the model\n  got     %s\n  expected%s\n  mask    %s",
                             sb_job_cells, job, record_text(record), record_text(expected), record_text(mask)));
        soft_base_index = expected_soft_first[job] + SoftBytes * sb_job_cells;
        mismatches = 0;
        for (int i = 0; i < SoftBytes; i++) begin
          soft_byte = u_mem.read_byte(soft_addr(index) + 40'(i));
          if (soft_byte != expected_soft[soft_base_index+i]) begin
            if (mismatches < 4)
              tb_error($sformatf("soft byte %0d of cell record %0d of job %0d is 0x%02h, model 0x%02h", i,
                                 sb_job_cells, job, soft_byte, expected_soft[soft_base_index+i]));
            mismatches++;
          end
        end
      end
    end
    if (desc_type(job_words[job]) != JobTracking) sb_search_cell(index, job, record);
    sb_job_cells++;
    sb_cells++;
    sb_latency(index, record);
  end else if (rec_type(record) == RecordCompletion) begin
    sb_check_completion(index, record);
  end else begin
    tb_error($sformatf("record at entry %0d has type %0d:%s", index, rec_type(record), record_text(record)));
  end
endtask

task automatic sb_check_completion(input int unsigned index, input record_t record);
  int unsigned job;
  int unsigned sum;
  record_t expected;
  record_t mask;
  logic [15:0] job_id;
  job = sb_job;
  sum = rec_reported(record) + rec_failed(record) + rec_duplicate(record) + rec_dropped(record) +
      rec_aborted(record);
  if (rec_created(record) != sum)
    tb_error($sformatf("job %0d completion: CREATED %0d, ends add up to %0d:%s", job, rec_created(record), sum,
                       record_text(record)));
  if (rec_reported(record) != sb_job_cells)
    tb_error($sformatf("job %0d completion: REPORTED %0d, cell records %0d", job, rec_reported(record),
                       sb_job_cells));
  job_id = (job_id_expected[job] >= 0) ? 16'(job_id_expected[job]) : desc_job_id(job_words[job]);
  if (rec_job_id(record) != job_id)
    tb_error($sformatf("job %0d completion: JOB_ID 0x%04h, expected 0x%04h", job, rec_job_id(record), job_id));
  if (rec_job_index(record) != job_ring_index[job])
    tb_error($sformatf("job %0d completion: JOB_INDEX %0d, expected %0d", job, rec_job_index(record),
                       job_ring_index[job]));
  if (job_status[job] >= 0 && rec_status(record) != 4'(job_status[job]))
    tb_error($sformatf("job %0d completion: STATUS %0d, expected %0d", job, rec_status(record), job_status[job]));
  if (rec_status(record) == StatusDone && desc_type(job_words[job]) == JobTracking &&
      rec_created(record) + rec_skipped(record) != desc_num_cells(job_words[job]) * desc_num_periods(job_words[job]))
    tb_error($sformatf("job %0d completion: CREATED %0d + SKIPPED %0d, expected %0d cells x %0d periods", job,
                       rec_created(record), rec_skipped(record), desc_num_cells(job_words[job]),
                       desc_num_periods(job_words[job])));
  if (rec_status(record) == StatusMalformed || rec_status(record) == StatusUnsupported ||
      (rec_status(record) == StatusBusError && rec_created(record) == 0)) begin
    if (rec_created(record) != 0 || rec_reported(record) != 0)
      tb_error($sformatf("job %0d completion with status %0d counts candidates", job, rec_status(record)));
  end
  if (desc_type(job_words[job]) == JobTracking && rec_duplicate(record) != 0)
    tb_error($sformatf("tracking job %0d completion counts %0d duplicates", job, rec_duplicate(record)));
  if (desc_type(job_words[job]) != JobTracking && rec_skipped(record) != 0)
    tb_error($sformatf("search job %0d completion counts %0d skipped occurrences", job, rec_skipped(record)));
  if (expect_cells_listed[job] && rec_status(record) == StatusDone) begin
    for (int c = 0; c < num_expect_cells; c++)
      if (expect_cell_job[c] == job && !expect_cell_seen[c])
        tb_error($sformatf("job %0d completed without reporting N_ID %0d at phase %0d", job, expect_cell_nid[c],
                           expect_cell_phase[c]));
  end
  if (rec_end_time(record) < sb_last_end_time)
    tb_error($sformatf("job %0d END_TIME %0d before the previous job's %0d", job, rec_end_time(record),
                       sb_last_end_time));
  if (rec_end_time(record) > timebase_offset + jumps_made + u_stream.samples_sent())
    tb_error($sformatf("job %0d END_TIME %0d after the %0d samples sent", job, rec_end_time(record),
                       timebase_offset + jumps_made + u_stream.samples_sent()));
  sb_last_end_time = rec_end_time(record);
  completion_record[job] = record;
  if (job_mode[job] == ModeExact && expected_loaded && job < expected_jobs) begin
    if (sb_job_cells != expected_cell_count[job])
      tb_error($sformatf("job %0d wrote %0d cell records, the model %0d", job, sb_job_cells,
                         expected_cell_count[job]));
    expected = expected_value[expected_completion[job]];
    mask = expected_mask[expected_completion[job]];
    if ((record & mask) != (expected & mask))
      tb_error($sformatf("completion of job %0d differs from the model\n  got     %s\n  expected%s\n  mask    %s", job,
                         record_text(record), record_text(expected), record_text(mask)));
  end
  tb_info($sformatf("job %0d complete: status %0d, created %0d, reported %0d, failed %0d, dropped %0d, aborted %0d, skipped %0d",
                    job, rec_status(record), rec_created(record), rec_reported(record), rec_failed(record),
                    rec_dropped(record), rec_aborted(record), rec_skipped(record)));
  sb_completions++;
  sb_job++;
  sb_job_cells = 0;
  apply_memory(sb_job);
endtask

// the complete SSB of the stream nearest to a record, within 64 SSB-rate samples
function automatic int find_ssb(input int unsigned nid, input longint unsigned timing);
  longint unsigned best;
  longint unsigned distance;
  int found;
  found = -1;
  best = 0;
  for (int s = 0; s < num_ssbs; s++) begin
    if (ssb_nid[s] != nid) continue;
    distance = (ssb_pss[s] > timing) ? ssb_pss[s] - timing : timing - ssb_pss[s];
    if (found < 0 || distance < best) begin
      found = s;
      best = distance;
    end
  end
  if (found >= 0 && best > 64 * oversample) found = -1;
  return found;
endfunction

// search records: a real SSB of the stream, the duplicate rule, and the cells the case expects
task automatic sb_search_cell(input int unsigned index, input int unsigned job, input record_t record);
  longint unsigned timing;
  longint unsigned period;
  longint unsigned distance;
  int listed;
  timing = (rec_timing(record) - job_offset(job)) & 48'hffff_ffff_ffff;
  period = desc_period_samples(job_words[job]);
  if (find_ssb(rec_nid(record), timing) < 0)
    tb_error($sformatf("search record at entry %0d (N_ID %0d, timing %0d) matches no SSB of the stream", index,
                       rec_nid(record), timing));
  for (int c = 0; c < sb_job_cells && c < MaxJobCells; c++) begin
    if (job_cell_nid[c] != rec_nid(record)) continue;
    distance = (timing > job_cell_timing[c] ? timing - job_cell_timing[c] : job_cell_timing[c] - timing) % period;
    if (period - distance < distance) distance = period - distance;
    if (distance <= 274 * oversample)
      tb_error($sformatf("job %0d reports N_ID %0d twice, at timings %0d and %0d", job, rec_nid(record),
                         job_cell_timing[c], timing));
  end
  if (sb_job_cells < MaxJobCells) begin
    job_cell_nid[sb_job_cells] = rec_nid(record);
    job_cell_timing[sb_job_cells] = timing;
  end
  if (expect_cells_listed[job]) begin
    listed = -1;
    for (int c = 0; c < num_expect_cells && listed < 0; c++) begin
      if (expect_cell_job[c] != job || expect_cell_nid[c] != rec_nid(record) || expect_cell_seen[c]) continue;
      distance = (timing % period > expect_cell_phase[c]) ? timing % period - expect_cell_phase[c] :
          expect_cell_phase[c] - timing % period;
      if (period - distance < distance) distance = period - distance;
      if (distance <= 64 * oversample) listed = c;
    end
    if (listed < 0) begin
      tb_error($sformatf("job %0d reports N_ID %0d at timing %0d, which the case does not expect", job,
                         rec_nid(record), timing));
    end else begin
      expect_cell_seen[listed] = 1;
      if (expect_cell_point[listed] >= 0 && rec_raster_point(record) != expect_cell_point[listed])
        tb_error($sformatf("job %0d reports N_ID %0d at raster point %0d, the case places it on point %0d", job,
                           rec_nid(record), rec_raster_point(record), expect_cell_point[listed]));
      if (timing < expect_cell_after[listed])
        tb_error($sformatf("job %0d reports N_ID %0d at timing %0d, expected at %0d or later", job, rec_nid(record),
                           timing, expect_cell_after[listed]));
    end
  end
endtask

// latency from the candidate's last SSB sample to the record becoming visible
task automatic sb_latency(input int unsigned index, input record_t record);
  longint unsigned timing;
  longint unsigned last;
  longint unsigned start;
  longint unsigned latency;
  int unsigned position;
  int found;
  if (!latency_poll) return;
  timing = (rec_timing(record) - job_offset(sb_job)) & 48'hffff_ffff_ffff;
  found = find_ssb(rec_nid(record), timing);
  if (found < 0) begin
    tb_error($sformatf("record at entry %0d (N_ID %0d, timing %0d) matches no SSB of the stream", index,
                       rec_nid(record), timing));
    return;
  end
  last = ssb_last[found];
  start = u_stream.sample_cycle(last);
  if (start == 0 || entry_visible[index] == 0) begin
    tb_error($sformatf("latency of entry %0d cannot be measured", index));
    return;
  end
  latency = entry_visible[index] - start;
  latency_count++;
  if (latency > latency_max) latency_max = latency;
  position = ssb_ring_last[found] % 256;
  if (position < 64) latency_quarters[0] = 1;
  else if (position >= 96 && position < 160) latency_quarters[1] = 1;
  else if (position >= 192) latency_quarters[2] = 1;
  $display("LATENCY entry %0d N_ID %0d last sample %0d ring index %0d block position %0d: %0d cycles", index,
           rec_nid(record), last, ssb_ring_last[found], position, latency);
  if (latency > LatencyTarget)
    tb_error($sformatf("record at entry %0d visible %0d cycles after its last SSB sample, target %0d", index, latency,
                       LatencyTarget));
endtask

// records made visible: rule 2 and the firmware read
task automatic fw_service();
  logic [31:0] value;
  int unsigned job_ci;
  int unsigned res_pi;
  int unsigned passed;
  longint unsigned read_cycle;

  u_apb.read(RegIrqStatus, value);
  irq_seen |= value;
  if ((value & irq_forbidden) != 0) tb_error($sformatf("unexpected interrupt causes 0x%03h", value & irq_forbidden));
  if (value != 0) u_apb.write(RegIrqStatus, value);

  // JOB_CI first, so every job it has passed must already be behind RES_PI
  u_apb.read(RegJobCi, value);
  job_ci = value[11:0];
  passed = ring_distance(fw_job_ci, job_ci, job_size);
  if (passed > ring_distance(fw_job_ci, fw_job_pi, job_size))
    tb_error($sformatf("JOB_CI %0d passed JOB_PI %0d", job_ci, fw_job_pi));
  fw_jobs_passed += passed;
  fw_job_ci = job_ci;

  u_apb.read(RegResPi, value);
  read_cycle = cycle;
  res_pi = value[11:0];
  if (ring_distance(fw_res_ci, res_pi, res_size) < ring_distance(fw_res_ci, fw_res_pi, res_size))
    tb_error($sformatf("RES_PI moved back from %0d to %0d", fw_res_pi, res_pi));
  sb_scan_writes();
  while (fw_res_pi != res_pi) begin
    if (!entry_written[fw_res_pi])
      tb_error($sformatf("RES_PI passed entry %0d before its record write returned", fw_res_pi));
    else if (entry_done[fw_res_pi] >= read_cycle)
      tb_error($sformatf("RES_PI passed entry %0d before its write response", fw_res_pi));
    if (entry_visible[fw_res_pi] == 0) entry_visible[fw_res_pi] = read_cycle;
    fw_res_pi = (fw_res_pi + 1) % res_size;
  end

  if (!fw_hold) begin
    while (fw_res_ci != fw_res_pi) begin
      sb_check_record(fw_res_ci);
      entry_written[fw_res_ci] = 0;
      entry_visible[fw_res_ci] = 0;
      fw_res_ci = (fw_res_ci + 1) % res_size;
      u_apb.write(RegResCi, fw_res_ci);
    end
  end
  if (!fw_hold && sb_completions < fw_jobs_passed)
    tb_error($sformatf("JOB_CI passed %0d jobs, %0d completions were behind RES_PI", fw_jobs_passed,
                       sb_completions));
  fw_post_jobs();
endtask

// one firmware process: on an interrupt, a kick or every fw_poll_cycles
always begin
  longint unsigned since;
  if (!fw_active) begin
    @(posedge clk);
  end else begin
    since = cycle;
    while (fw_active && !irq && !fw_kick && cycle - since < fw_poll_cycles) @(posedge clk);
    fw_kick = 0;
    if (fw_active) begin
      fw_busy = 1;
      fw_service();
      fw_busy = 0;
      fw_passes++;
    end
  end
end

task automatic fw_start();
  fw_active = 1;
endtask

task automatic fw_stop();
  fw_active = 0;
  while (fw_busy) @(posedge clk);
endtask

// one more service pass that starts after this call
task automatic fw_sync();
  longint unsigned passes;
  passes = fw_passes;
  fw_kick = 1;
  while (fw_passes < passes + 2 && fw_active && errors == 0) @(posedge clk);
endtask

// RES_PI watched back to back, for the latency measurement
always begin
  logic [31:0] value;
  if (!latency_poll) begin
    @(posedge clk);
  end else begin
    u_apb.read(RegResPi, value);
    while (latency_seen != value[11:0]) begin
      if (entry_visible[latency_seen] == 0) entry_visible[latency_seen] = cycle;
      latency_seen = (latency_seen + 1) % res_size;
    end
  end
end

// state of a test that has stopped making progress
task automatic report_progress();
  logic [31:0] status;
  logic [31:0] gates;
  logic [31:0] job_ci;
  logic [31:0] res_pi;
  u_apb.read(RegStatus, status);
  u_apb.read(RegCgStatus, gates);
  u_apb.read(RegJobCi, job_ci);
  u_apb.read(RegResPi, res_pi);
  tb_info($sformatf("%0d records read, %0d of them cell records, %0d completions, %0d samples sent", sb_records,
                    sb_cells, sb_completions, u_stream.samples_sent()));
  tb_info($sformatf("STATUS 0x%08h, CG_STATUS 0x%03h, JOB_CI %0d, RES_PI %0d", status, gates[9:0], job_ci[11:0],
                    res_pi[11:0]));
endtask

task automatic wait_completions(input int unsigned count);
  while (sb_completions < count && errors == 0) @(posedge clk);
endtask

// final registers from the model, value and mask per line
task automatic check_model_registers();
  int fd;
  int code;
  logic [31:0] offset;
  logic [31:0] value;
  logic [31:0] mask;
  fd = $fopen({expect_dir, "/registers.hex"}, "r");
  if (fd == 0) begin
    tb_error($sformatf("no expected registers in %s", expect_dir));
    return;
  end
  forever begin
    code = $fscanf(fd, "%h %h %h", offset, value, mask);
    if (code != 3) break;
    u_apb.check(offset[11:0], value, mask, "register expected by the model");
  end
  $fclose(fd);
endtask

// end-of-test checks common to the program tests
task automatic fw_final_checks(input bit counters_zero);
  logic [31:0] value;
  repeat (50) @(posedge clk);
  fw_sync();
  fw_stop();
  if (sb_completions != fw_posted)
    tb_error($sformatf("%0d completions for %0d posted jobs", sb_completions, fw_posted));
  if (u_mem.outstanding() != 0) tb_error("AXI transactions still open at the end");
  u_apb.read(RegStatus, value);
  if (value[StatusActive]) tb_error("STATUS.ACTIVE still set at the end");
  if (counters_zero) begin
    u_apb.check(RegCntBeatDrop, 32'h0, 32'hffff_ffff, "beat drops");
    u_apb.check(RegCntOverrun, 32'h0, 32'hffff_ffff, "overruns");
    u_apb.check(RegCntBusError, 32'h0, 32'hffff_ffff, "bus errors");
  end
endtask
