module ff_tb_axi_mem #(
    parameter type axi_req_t = ff_pkg::ff_axi_req_t,
    parameter type axi_rsp_t = ff_pkg::ff_axi_rsp_t,
    parameter int unsigned Pages = 512,
    parameter int unsigned MaxOutstanding = 4,
    parameter logic [3:0] ReadId = 4'd0,
    parameter logic [3:0] WriteId = 4'd1
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  longint unsigned cycle_i,
    input  axi_req_t        req_i,
    output axi_rsp_t        rsp_o
);
  import ff_tb_pkg::*;

  localparam int unsigned PageBytes = 4096;
  localparam int unsigned BeatBytes = 16;
  localparam int unsigned NumErrorWindows = 4;

  // sparse byte memory in 4 KB pages
  logic [7:0] page_data[Pages*PageBytes];
  logic [27:0] page_tag[Pages];
  bit page_used[Pages];
  int unsigned pages_used = 0;
  int last_page = -1;
  int unsigned page_bytes = PageBytes;
  int unsigned beat_bytes = BeatBytes;

  // response control
  int unsigned aw_ready_percent = 100;
  int unsigned w_ready_percent = 100;
  int unsigned ar_ready_percent = 100;
  int unsigned b_valid_percent = 100;
  int unsigned r_valid_percent = 100;
  int unsigned latency_min = 1;
  int unsigned latency_max = 1;
  int unsigned ar_wait_cycles = 0;
  int unsigned ar_waited = 0;
  longint unsigned ar_stall_cycles = 0;
  int seed = 3;

  // error windows
  logic [39:0] error_low[NumErrorWindows];
  logic [39:0] error_high[NumErrorWindows];
  bit error_write[NumErrorWindows];
  logic [1:0] error_resp[NumErrorWindows];
  int error_count[NumErrorWindows];
  int unsigned errors_injected = 0;

  // queues hold packed records as plain vectors
  typedef struct packed {
    logic [39:0] addr;
    logic [7:0] len;
    longint unsigned accept;
    longint unsigned due;
  } burst_t;

  typedef struct packed {
    logic [127:0] data;
    logic [15:0] strb;
    logic last;
  } wbeat_t;

  typedef axi_log_t log_t;

  logic [$bits(burst_t)-1:0] aw_queue[$];
  logic [$bits(wbeat_t)-1:0] w_queue[$];
  logic [$bits(log_t)-1:0] b_queue[$];
  logic [$bits(burst_t)-1:0] ar_queue[$];
  logic [$bits(log_t)-1:0] write_log[$];
  logic [$bits(log_t)-1:0] read_log[$];

  int unsigned write_count = 0;
  logic [1:0] write_resp = 2'b00;
  int unsigned read_count = 0;
  logic [1:0] read_resp = 2'b00;
  int unsigned writes_open = 0;
  int unsigned reads_open = 0;
  int unsigned aw_count = 0;
  int unsigned wlast_count = 0;
  int unsigned cycles_out_of_reset = 0;

  // previous-cycle handshake state for the stability checks
  bit aw_stalled = 0;
  bit w_stalled = 0;
  bit ar_stalled = 0;
  logic [$bits(ff_pkg::ff_axi_ax_t)-1:0] aw_held;
  logic [$bits(ff_pkg::ff_axi_w_t)-1:0] w_held;
  logic [$bits(ff_pkg::ff_axi_ax_t)-1:0] ar_held;

  // deterministic random numbers from this model's own seed
  function automatic int unsigned draw(int unsigned range);
    int value;
    value = $random(seed);
    if (range == 0) return 0;
    return $unsigned(value) % range;
  endfunction

  function automatic bit chance(int unsigned percent);
    return draw(100) < percent;
  endfunction

  initial begin
    for (int i = 0; i < NumErrorWindows; i++) error_count[i] = 0;
  end

  // memory access, one page lookup per 16-byte beat
  function automatic int find_page(logic [39:0] addr, bit create);
    logic [27:0] tag;
    tag = addr[39:12];
    if (last_page >= 0 && page_tag[last_page] == tag) return last_page;
    for (int i = 0; i < pages_used; i++) begin
      if (page_tag[i] == tag) begin
        last_page = i;
        return i;
      end
    end
    if (!create) return -1;
    if (pages_used == Pages) begin
      tb_error("AXI memory model ran out of pages");
      return -1;
    end
    page_tag[pages_used]  = tag;
    page_used[pages_used] = 1;
    for (int b = 0; b < page_bytes; b++) page_data[pages_used*PageBytes+b] = 8'h00;
    pages_used++;
    last_page = pages_used - 1;
    return last_page;
  endfunction

  function automatic logic [127:0] read_beat(logic [39:0] addr);
    logic [127:0] data;
    int page;
    int base;
    data = '0;
    page = find_page(addr, 0);
    if (page < 0) return data;
    base = page * PageBytes + int'({addr[11:4], 4'h0});
    for (int i = 0; i < beat_bytes; i++) data[8*i+:8] = page_data[base+i];
    return data;
  endfunction

  function automatic void write_beat(logic [39:0] addr, logic [127:0] data, logic [15:0] strb);
    int page;
    int base;
    page = find_page(addr, 1);
    if (page < 0) return;
    base = page * PageBytes + int'({addr[11:4], 4'h0});
    for (int i = 0; i < beat_bytes; i++) if (strb[i]) page_data[base+i] = data[8*i+:8];
  endfunction

  function automatic logic [7:0] read_byte(logic [39:0] addr);
    logic [127:0] data;
    data = read_beat(addr);
    return data[8*addr[3:0]+:8];
  endfunction

  function automatic logic [31:0] read_word(logic [39:0] addr);
    logic [127:0] data;
    data = read_beat(addr);
    return data[32*addr[3:2]+:32];
  endfunction

  function automatic void write_word(logic [39:0] addr, logic [31:0] data);
    logic [127:0] beat;
    logic [ 15:0] strb;
    beat = '0;
    beat[32*addr[3:2]+:32] = data;
    strb = 16'h000f << (4 * addr[3:2]);
    write_beat(addr, beat, strb);
  endfunction

  // configuration
  task automatic set_ready(input int unsigned aw, input int unsigned w, input int unsigned ar,
                           input int unsigned b, input int unsigned r);
    aw_ready_percent = aw;
    w_ready_percent  = w;
    ar_ready_percent = ar;
    b_valid_percent  = b;
    r_valid_percent  = r;
  endtask

  // AR ready withheld until each read request has waited this many cycles
  task automatic set_ar_wait(input int unsigned cycles);
    ar_wait_cycles = cycles;
  endtask

  task automatic set_latency(input int unsigned low, input int unsigned high,
                             input int memory_seed);
    latency_min = low;
    latency_max = (high < low) ? low : high;
    seed = memory_seed;
  endtask

  // count below zero keeps the window armed for every access
  task automatic inject_error(input int unsigned window, input logic [39:0] low,
                              input logic [39:0] high, input bit on_write, input logic [1:0] resp,
                              input int count);
    error_low[window]   = low;
    error_high[window]  = high;
    error_write[window] = on_write;
    error_resp[window]  = resp;
    error_count[window] = count;
  endtask

  task automatic clear_errors();
    for (int i = 0; i < NumErrorWindows; i++) error_count[i] = 0;
  endtask

  function automatic logic [1:0] error_for(logic [39:0] low, logic [39:0] high, bit on_write);
    for (int i = 0; i < NumErrorWindows; i++) begin
      if (error_count[i] != 0 && error_write[i] == on_write && low <= error_high[i] &&
          high >= error_low[i]) begin
        if (error_count[i] > 0) error_count[i]--;
        errors_injected++;
        return error_resp[i];
      end
    end
    return 2'b00;
  endfunction

  // monitor logs for the scoreboard
  function automatic int unsigned write_log_size();
    return write_log.size();
  endfunction

  function automatic int unsigned read_log_size();
    return read_log.size();
  endfunction

  function automatic log_t write_log_entry(int unsigned index);
    return write_log[index];
  endfunction

  function automatic log_t read_log_entry(int unsigned index);
    return read_log[index];
  endfunction

  function automatic int unsigned outstanding();
    return writes_open + reads_open + w_queue.size() + aw_queue.size();
  endfunction

  function automatic longint unsigned latency_draw();
    return latency_min + draw(latency_max - latency_min + 1);
  endfunction

  // request checks common to AW and AR
  function automatic void check_address(string channel, ff_pkg::ff_axi_ax_t ax, logic [3:0] id);
    int unsigned bytes;
    bytes = (int'(ax.len) + 1) * BeatBytes;
    if (ax.burst != ff_pkg::AxiBurstIncr)
      tb_error($sformatf("AXI %s burst type %0d", channel, ax.burst));
    if (ax.size != 3'd4) tb_error($sformatf("AXI %s size %0d", channel, ax.size));
    if (ax.addr[3:0] != 4'h0)
      tb_error($sformatf("AXI %s address 0x%010h not beat aligned", channel, ax.addr));
    if (int'(ax.addr[11:0]) + bytes > PageBytes)
      tb_error($sformatf(
               "AXI %s burst at 0x%010h of %0d beats crosses 4 KB", channel, ax.addr, ax.len + 1));
    if (ax.cache != 4'b0011 || ax.prot != 3'b000 || ax.lock || ax.qos != 0 || ax.region != 0)
      tb_error($sformatf(
               "AXI %s attributes cache %b prot %b lock %b qos %0d region %0d",
               channel,
               ax.cache,
               ax.prot,
               ax.lock,
               ax.qos,
               ax.region
               ));
    if (ax.id != id) tb_error($sformatf("AXI %s ID %0d, expected %0d", channel, ax.id, id));
  endfunction

  // From a random initial state the reset synchronizer may already read low,
  // so no reset edge reaches the flops behind it before the first clock edge.
  // The first edge of the simulation is therefore not checked.
  always @(posedge clk_i) begin
    if (!rst_ni && cycle_i != 0 && {req_i.aw_valid, req_i.w_valid, req_i.ar_valid} !== 3'b000)
      tb_error($sformatf(
               "AXI manager drives a valid in reset (AW %b, W %b, AR %b) in cycle %0d",
               req_i.aw_valid,
               req_i.w_valid,
               req_i.ar_valid,
               cycle_i
               ));
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_o <= '0;
      aw_queue.delete();
      w_queue.delete();
      b_queue.delete();
      ar_queue.delete();
      write_count = 0;
      read_count = 0;
      write_resp = 2'b00;
      read_resp = 2'b00;
      writes_open = 0;
      reads_open = 0;
      aw_count = 0;
      wlast_count = 0;
      cycles_out_of_reset = 0;
      aw_stalled = 0;
      w_stalled = 0;
      ar_stalled = 0;
      ar_waited = 0;
    end else begin
      burst_t burst;
      wbeat_t beat;
      log_t entry;
      ff_pkg::ff_axi_ax_t ax;
      logic [39:0] addr;

      if (cycles_out_of_reset < 1000) cycles_out_of_reset++;
      if (cycles_out_of_reset <= 2 && {req_i.aw_valid, req_i.w_valid, req_i.ar_valid} !== 3'b000)
        tb_error("AXI manager drives a valid within two cycles of reset release");

      // held requests stay stable
      if (aw_stalled && (!req_i.aw_valid || req_i.aw !== aw_held))
        tb_error("AXI AW changed or dropped valid before ready");
      if (w_stalled && (!req_i.w_valid || req_i.w !== w_held))
        tb_error("AXI W changed or dropped valid before ready");
      if (ar_stalled && (!req_i.ar_valid || req_i.ar !== ar_held))
        tb_error("AXI AR changed or dropped valid before ready");
      aw_stalled = req_i.aw_valid && !rsp_o.aw_ready;
      w_stalled = req_i.w_valid && !rsp_o.w_ready;
      ar_stalled = req_i.ar_valid && !rsp_o.ar_ready;
      aw_held = req_i.aw;
      w_held = req_i.w;
      ar_held = req_i.ar;

      // write address
      if (req_i.aw_valid && rsp_o.aw_ready) begin
        ax = req_i.aw;
        check_address("AW", ax, WriteId);
        burst.addr = ax.addr;
        burst.len = ax.len;
        burst.accept = cycle_i;
        burst.due = 0;
        aw_queue.push_back(burst);
        aw_count++;
        writes_open++;
        if (writes_open > MaxOutstanding)
          tb_error($sformatf("AXI writes outstanding %0d above %0d", writes_open, MaxOutstanding));
      end

      // write data
      if (req_i.w_valid && rsp_o.w_ready) begin
        beat.data = req_i.w.data;
        beat.strb = req_i.w.strb;
        beat.last = req_i.w.last;
        if (req_i.w.strb != '1) tb_error($sformatf("AXI W strobe %h not all ones", req_i.w.strb));
        w_queue.push_back(beat);
        if (req_i.w.last) begin
          wlast_count++;
          if (wlast_count > aw_count + MaxOutstanding)
            tb_error("AXI write data ahead of its address by more than the outstanding limit");
        end
      end

      // apply write data to the oldest burst
      while (aw_queue.size() > 0 && w_queue.size() > 0) begin
        burst = aw_queue[0];
        beat  = w_queue.pop_front();
        addr  = burst.addr + BeatBytes * write_count;
        if (write_count == 0)
          write_resp = error_for(burst.addr, burst.addr + BeatBytes * (burst.len + 1) - 1, 1);
        if (write_resp == 2'b00) write_beat(addr, beat.data, beat.strb);
        if (beat.last != (write_count == burst.len))
          tb_error($sformatf(
                   "AXI WLAST %0d on beat %0d of a %0d-beat burst at 0x%010h",
                   beat.last,
                   write_count,
                   burst.len + 1,
                   burst.addr
                   ));
        if (write_count == burst.len) begin
          void'(aw_queue.pop_front());
          entry.addr = burst.addr;
          entry.len = burst.len;
          entry.resp = write_resp;
          entry.accept = burst.accept;
          entry.done = cycle_i + latency_draw();
          b_queue.push_back(entry);
          write_count = 0;
        end else begin
          write_count++;
        end
      end

      // write response
      if (rsp_o.b_valid && req_i.b_ready) begin
        entry = b_queue.pop_front();
        entry.done = cycle_i;
        write_log.push_back(entry);
        writes_open--;
        rsp_o.b_valid <= 1'b0;
      end
      if (!rsp_o.b_valid || req_i.b_ready) begin
        rsp_o.b_valid <= 1'b0;
        if (b_queue.size() > 0) begin
          entry = b_queue[0];
          if (entry.done <= cycle_i && chance(b_valid_percent)) begin
            rsp_o.b_valid <= 1'b1;
            rsp_o.b.id <= WriteId;
            rsp_o.b.resp <= entry.resp;
          end
        end
      end

      // read address
      if (req_i.ar_valid && rsp_o.ar_ready) begin
        ax = req_i.ar;
        check_address("AR", ax, ReadId);
        burst.addr = ax.addr;
        burst.len = ax.len;
        burst.accept = cycle_i;
        burst.due = cycle_i + latency_draw();
        ar_queue.push_back(burst);
        reads_open++;
        if (reads_open > MaxOutstanding)
          tb_error($sformatf("AXI reads outstanding %0d above %0d", reads_open, MaxOutstanding));
      end

      // read data
      if (rsp_o.r_valid && req_i.r_ready) begin
        burst = ar_queue[0];
        if (read_count == burst.len) begin
          void'(ar_queue.pop_front());
          entry.addr = burst.addr;
          entry.len = burst.len;
          entry.resp = read_resp;
          entry.accept = burst.accept;
          entry.done = cycle_i;
          read_log.push_back(entry);
          reads_open--;
          read_count = 0;
          read_resp  = 2'b00;
        end else begin
          read_count++;
        end
      end
      if (!rsp_o.r_valid || req_i.r_ready) begin
        rsp_o.r_valid <= 1'b0;
        if (ar_queue.size() > 0) begin
          burst = ar_queue[0];
          if (burst.due <= cycle_i && chance(r_valid_percent)) begin
            logic [127:0] data;
            logic [  1:0] resp;
            addr = burst.addr + BeatBytes * read_count;
            resp = error_for(addr, addr + BeatBytes - 1, 0);
            data = read_beat(addr);
            if (resp != 2'b00) data = {4{32'hbad0_bad0}};
            if (resp != 2'b00) read_resp = resp;
            rsp_o.r_valid <= 1'b1;
            rsp_o.r.id <= ReadId;
            rsp_o.r.data <= data;
            rsp_o.r.resp <= resp;
            rsp_o.r.last <= (read_count == burst.len);
          end
        end
      end

      // ready for the next cycle
      if (req_i.ar_valid && !rsp_o.ar_ready) begin
        ar_waited++;
        ar_stall_cycles++;
      end else begin
        ar_waited = 0;
      end
      rsp_o.aw_ready <= chance(aw_ready_percent);
      rsp_o.w_ready  <= chance(w_ready_percent);
      rsp_o.ar_ready <= chance(ar_ready_percent) && (ar_waited >= ar_wait_cycles);
    end
  end

endmodule
