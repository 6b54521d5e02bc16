// A write lands in memory only when its response is handed over, so a record that is read
// before its response has returned shows the old contents.
module tb_axi_mem (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  ff_pkg::ff_axi_req_t req_i,
    output ff_pkg::ff_axi_rsp_t rsp_o
);

  import ff_pkg::*;

  typedef enum int {
    AreaOther,
    AreaSoft,
    AreaRecord
  } area_e;

  typedef struct {
    logic [39:0] addr;
    int len;
    area_e area;
    int index;
    bit soft_pending;
  } aw_t;

  typedef struct {
    logic [39:0] addr;
    int len;
    logic [127:0] data[$];
    int due;
    logic [1:0] resp;
    area_e area;
  } write_t;

  typedef struct {
    logic [39:0] addr;
    int len;
    int due;
    logic [1:0] resp[$];
  } read_t;

  // knobs set by the testbench
  int aw_ready_pct = 50;
  int w_ready_pct = 50;
  int ar_ready_pct = 50;
  int b_valid_pct = 50;
  int r_valid_pct = 50;
  int min_latency = 0;
  int max_latency = 30;
  logic [39:0] res_base = '0;
  logic [39:0] soft_base = '0;
  int res_size = 2;

  // error injection: the next write of a class, or the next read, after the given count
  int soft_error_after = -1;
  logic [1:0] soft_error_resp = AxiRespSlverr;
  int cell_error_after = -1;
  logic [1:0] cell_error_resp = AxiRespSlverr;
  int cmpl_error_after = -1;
  logic [1:0] cmpl_error_resp = AxiRespSlverr;
  int read_error_after = -1;
  logic [7:0] read_error_beats = 8'h01;
  logic [1:0] read_error_resp = AxiRespSlverr;

  // results
  int errors = 0;
  string first_error = "";
  int injected_write_errors = 0;
  int injected_read_errors = 0;
  int writes_done = 0;
  int reads_done = 0;
  int max_writes_seen = 0;
  int record_aw_count = 0;
  int record_b_count = 0;
  int max_reads_seen = 0;

  logic [127:0] mem[longint];

  aw_t aw_q[$];
  aw_t outstanding_q[$];
  logic [127:0] w_burst[$];
  logic [127:0] w_bursts[$][$];
  write_t b_q[$];
  read_t r_q[$];
  int r_beat;
  int next_beat;
  bit r_busy;
  bit b_busy;
  int now;
  int w_started;
  int aw_count;
  int b_count;
  int ar_count;
  int r_count;

  function automatic void fail(string message);
    errors++;
    if (first_error == "") begin
      first_error = message;
    end
    $display("axi memory error at %0d: %s", now, message);
  endfunction

  function automatic logic [127:0] fill(logic [39:0] addr);
    return {addr[39:4], 28'hDEAD_BEE, ~addr[39:4], 28'h0BAD_F00};
  endfunction

  function automatic logic [127:0] read_beat(logic [39:0] addr);
    longint key;
    key = longint'(addr >> 4);
    if (mem.exists(key)) begin
      return mem[key];
    end
    return fill(addr);
  endfunction

  function automatic void write_beat(logic [39:0] addr, logic [127:0] data);
    mem[longint'(addr>>4)] = data;
  endfunction

  function automatic bit chance(int pct);
    return ($urandom_range(99) < pct);
  endfunction

  function automatic void check_ax(ff_axi_ax_t ax, logic [3:0] id, string channel);
    longint last_byte;
    last_byte = longint'(ax.addr[11:0]) + (longint'(ax.len) + 1) * 16;
    if (ax.id != id) fail($sformatf("%s id %0d", channel, ax.id));
    if (ax.size != 3'd4) fail($sformatf("%s size %0d", channel, ax.size));
    if (ax.burst != AxiBurstIncr) fail($sformatf("%s burst %0d", channel, ax.burst));
    if (ax.cache != 4'b0011) fail($sformatf("%s cache %b", channel, ax.cache));
    if (ax.prot != 3'b000 || ax.lock || ax.qos != '0 || ax.region != '0) begin
      fail($sformatf("%s prot, lock, qos or region set", channel));
    end
    if (ax.addr[3:0] != 4'h0) fail($sformatf("%s address 0x%0h unaligned", channel, ax.addr));
    if (last_byte > 4096) fail($sformatf("%s burst at 0x%0h crosses 4 KB", channel, ax.addr));
  endfunction

  function automatic aw_t classify(logic [39:0] addr, int len);
    aw_t aw;
    aw.addr  = addr;
    aw.len   = len;
    aw.area  = AreaOther;
    aw.index = -1;
    if (addr >= soft_base && addr < soft_base + 40'(1024 * res_size)) begin
      aw.area  = AreaSoft;
      aw.index = int'((addr - soft_base) >> 10);
      if (((addr - soft_base) & 40'h3FF) + 40'((len + 1) * 16) > 40'd864) begin
        fail($sformatf("soft-bit write at 0x%0h runs past 864 bytes of its slot", addr));
      end
    end else if (addr >= res_base && addr < res_base + 40'(64 * res_size)) begin
      aw.area  = AreaRecord;
      aw.index = int'((addr - res_base) >> 6);
      if (addr[5:0] != 6'h0 || len != 3) begin
        fail($sformatf("record write at 0x%0h with %0d beats", addr, len + 1));
      end
    end else begin
      fail($sformatf("write outside the result areas at 0x%0h", addr));
    end
    return aw;
  endfunction

  // a cell record is issued only after the responses of its soft bits
  function automatic bit soft_pending(int index);
    foreach (outstanding_q[i]) begin
      if (outstanding_q[i].area == AreaSoft && outstanding_q[i].index == index) begin
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic logic [1:0] write_response(aw_t aw, logic [127:0] first_beat);
    logic [1:0] resp;
    resp = AxiRespOkay;
    if (aw.area == AreaSoft && soft_error_after >= 0) begin
      if (soft_error_after == 0) begin
        resp = soft_error_resp;
      end
      soft_error_after--;
    end else if (aw.area == AreaRecord && first_beat[3:0] == 4'd1 && cell_error_after >= 0) begin
      if (cell_error_after == 0) begin
        resp = cell_error_resp;
      end
      cell_error_after--;
    end else if (aw.area == AreaRecord && first_beat[3:0] == 4'd2 && cmpl_error_after >= 0) begin
      if (cmpl_error_after == 0) begin
        resp = cmpl_error_resp;
      end
      cmpl_error_after--;
    end
    if (resp != AxiRespOkay) begin
      injected_write_errors++;
    end
    return resp;
  endfunction

  // previous values for the stability checks
  ff_axi_req_t req_q;
  ff_axi_rsp_t rsp_q;
  logic past_valid;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_o <= '0;
      aw_q.delete();
      outstanding_q.delete();
      w_burst.delete();
      w_bursts.delete();
      b_q.delete();
      r_q.delete();
      r_beat <= 0;
      w_started <= 0;
      aw_count <= 0;
      b_count <= 0;
      ar_count <= 0;
      r_count <= 0;
      past_valid <= 1'b0;
    end else begin
      now <= now + 1;
      past_valid <= 1'b1;

      // valid held and payload stable until the handshake
      if (past_valid) begin
        if (req_q.aw_valid && !rsp_q.aw_ready && (!req_i.aw_valid || req_i.aw != req_q.aw)) begin
          fail("AW changed before its handshake");
        end
        if (req_q.w_valid && !rsp_q.w_ready && (!req_i.w_valid || req_i.w != req_q.w)) begin
          fail("W changed before its handshake");
        end
        if (req_q.ar_valid && !rsp_q.ar_ready && (!req_i.ar_valid || req_i.ar != req_q.ar)) begin
          fail("AR changed before its handshake");
        end
      end
      req_q <= req_i;
      rsp_q <= rsp_o;

      // write address
      if (req_i.aw_valid && rsp_o.aw_ready) begin
        aw_t aw;
        check_ax(req_i.aw, 4'd1, "AW");
        aw = classify(req_i.aw.addr, int'(req_i.aw.len));
        aw.soft_pending = (aw.area == AreaRecord) && soft_pending(aw.index);
        if (aw.area == AreaRecord) begin
          record_aw_count++;
        end
        aw_q.push_back(aw);
        outstanding_q.push_back(aw);
        aw_count <= aw_count + 1;
        if (outstanding_q.size() > 4) fail("more than 4 writes outstanding");
        if (outstanding_q.size() > max_writes_seen) max_writes_seen = outstanding_q.size();
      end

      // write data, which may come ahead of its address
      if (req_i.w_valid && rsp_o.w_ready) begin
        if (req_i.w.strb != '1) fail("write strobes not all set");
        if (w_burst.size() == 0) begin
          w_started <= w_started + 1;
          if (w_started + 1 - (aw_count + ((req_i.aw_valid && rsp_o.aw_ready) ? 1 : 0)) > 4) begin
            fail("write data more than 4 bursts ahead of its address");
          end
        end
        w_burst.push_back(req_i.w.data);
        if (req_i.w.last) begin
          w_bursts.push_back(w_burst);
          w_burst.delete();
        end
      end

      // a burst is complete when its address and all its data are here
      if (aw_q.size() > 0 && w_bursts.size() > 0) begin
        write_t wr;
        wr.addr = aw_q[0].addr;
        wr.len  = aw_q[0].len;
        wr.data = w_bursts[0];
        if (wr.data.size() != wr.len + 1) begin
          fail($sformatf("burst at 0x%0h has %0d beats for len %0d", wr.addr, wr.data.size(), wr.len
               ));
        end
        if (aw_q[0].soft_pending && wr.data[0][3:0] == 4'd1) begin
          fail($sformatf("cell record %0d issued with soft-bit writes outstanding", aw_q[0].index));
        end
        wr.resp = write_response(aw_q[0], wr.data[0]);
        wr.area = aw_q[0].area;
        wr.due  = now + $urandom_range(max_latency, min_latency);
        b_q.push_back(wr);
        aw_q.pop_front();
        w_bursts.pop_front();
      end

      // write response, the write lands in memory at its handshake
      b_busy = rsp_o.b_valid;
      if (rsp_o.b_valid && req_i.b_ready) begin
        write_t wr;
        wr = b_q.pop_front();
        foreach (wr.data[i]) begin
          write_beat(wr.addr + 40'(16 * i), wr.data[i]);
        end
        void'(outstanding_q.pop_front());
        writes_done++;
        if (wr.area == AreaRecord) begin
          record_b_count++;
        end
        b_busy = 1'b0;
      end
      if (!b_busy && b_q.size() > 0 && b_q[0].due <= now && chance(b_valid_pct)) begin
        rsp_o.b_valid <= 1'b1;
        rsp_o.b.id <= 4'd1;
        rsp_o.b.resp <= b_q[0].resp;
      end else if (!b_busy) begin
        rsp_o.b_valid <= 1'b0;
      end

      // read address
      if (req_i.ar_valid && rsp_o.ar_ready) begin
        read_t rd;
        check_ax(req_i.ar, 4'd0, "AR");
        rd.addr = req_i.ar.addr;
        rd.len  = int'(req_i.ar.len);
        rd.due  = now + $urandom_range(max_latency, min_latency);
        rd.resp.delete();
        for (int i = 0; i <= rd.len; i++) begin
          rd.resp.push_back(AxiRespOkay);
        end
        if (read_error_after >= 0) begin
          if (read_error_after == 0) begin
            for (int i = 0; i <= rd.len && i < 8; i++) begin
              if (read_error_beats[i]) begin
                rd.resp[i] = read_error_resp;
                injected_read_errors++;
              end
            end
          end
          read_error_after--;
        end
        r_q.push_back(rd);
        if (r_q.size() > 4) fail("more than 4 reads outstanding");
        if (r_q.size() > max_reads_seen) max_reads_seen = r_q.size();
      end

      // read data
      r_busy = rsp_o.r_valid;
      next_beat = r_beat;
      if (rsp_o.r_valid && req_i.r_ready) begin
        r_busy = 1'b0;
        if (r_beat == r_q[0].len) begin
          void'(r_q.pop_front());
          next_beat = 0;
          reads_done++;
        end else begin
          next_beat = r_beat + 1;
        end
      end
      r_beat <= next_beat;
      if (!r_busy && r_q.size() > 0 && r_q[0].due <= now && chance(r_valid_pct)) begin
        rsp_o.r_valid <= 1'b1;
        rsp_o.r.id <= 4'd0;
        rsp_o.r.data <= read_beat(r_q[0].addr + 40'(16 * next_beat));
        rsp_o.r.resp <= r_q[0].resp[next_beat];
        rsp_o.r.last <= next_beat == r_q[0].len;
      end else if (!r_busy) begin
        rsp_o.r_valid <= 1'b0;
      end

      rsp_o.aw_ready <= chance(aw_ready_pct);
      rsp_o.w_ready  <= chance(w_ready_pct);
      rsp_o.ar_ready <= chance(ar_ready_pct);
    end
  end

endmodule
