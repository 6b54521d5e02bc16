module ff_axi_mgr #(
    parameter type axi_req_t = ff_pkg::ff_axi_req_t,
    parameter type axi_rsp_t = ff_pkg::ff_axi_rsp_t,
    parameter int unsigned NumWriters = ff_dma_pkg::NumWriters,
    parameter int unsigned MaxReads = 4,
    parameter int unsigned MaxWrites = 4
) (
    input  logic                                         clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertions sample the reset, no flop takes it as data
    input  logic                                         rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                                         rd_cmd_valid_i,
    output logic                                         rd_cmd_ready_o,
    input  ff_dma_pkg::ff_mgr_rd_cmd_t                   rd_cmd_i,
    output logic                                         rd_beat_valid_o,
    input  logic                                         rd_beat_ready_i,
    output ff_dma_pkg::ff_mgr_rd_beat_t                  rd_beat_o,
    input  logic                        [NumWriters-1:0] wr_cmd_valid_i,
    output logic                        [NumWriters-1:0] wr_cmd_ready_o,
    input  ff_dma_pkg::ff_mgr_wr_cmd_t  [NumWriters-1:0] wr_cmd_i,
    input  logic                        [NumWriters-1:0] wr_data_valid_i,
    output logic                        [NumWriters-1:0] wr_data_ready_o,
    input  ff_dma_pkg::ff_mgr_data_t    [NumWriters-1:0] wr_data_i,
    output logic                        [NumWriters-1:0] wr_rsp_valid_o,
    output ff_dma_pkg::ff_mgr_wr_rsp_t                   wr_rsp_o,
    output logic                                         bus_error_o,
    output logic                                         idle_o,
    output axi_req_t                                     m_axi_req_o,
    input  axi_rsp_t                                     m_axi_rsp_i
);

  import ff_pkg::*;
  import ff_dma_pkg::*;

  localparam int unsigned WriterW = (NumWriters > 1) ? $clog2(NumWriters) : 1;
  localparam int unsigned WriteCountW = $clog2(MaxWrites + 1);
  localparam int unsigned ReadCountW = $clog2(MaxReads + 1);
  localparam int unsigned ErrorCountW = 4;
  localparam logic [AxiIdW-1:0] ReadId = AxiIdW'(0);
  localparam logic [AxiIdW-1:0] WriteId = AxiIdW'(1);
  localparam logic [3:0] AxiCache = 4'b0011;
  localparam logic [2:0] AxiSize = 3'($clog2(AxiBeatBytes));
  localparam logic [WriterW-1:0] LastWriter = WriterW'(NumWriters - 1);

  typedef logic [WriterW-1:0] writer_t;

  typedef struct packed {
    writer_t writer;
    logic [AxiLenW-1:0] len;
  } w_route_t;

  typedef struct packed {
    writer_t writer;
    logic [WriteTagW-1:0] tag;
  } b_route_t;

  typedef struct packed {
    ff_mgr_data_t data;
    logic last;
  } w_beat_t;

  typedef struct packed {
    ff_mgr_data_t data;
    logic [1:0] resp;
    logic last;
  } r_beat_t;

  logic ready_q;
  logic [$clog2(2 + 1)-1:0] unused_aw_count;
  logic [$clog2(MaxWrites + 1)-1:0] unused_route_count;
  logic [$clog2(MaxWrites + 1)-1:0] unused_resp_count;
  logic [$clog2(2 + 1)-1:0] unused_w_count;
  logic [$clog2(2 + 1)-1:0] unused_ar_count;
  logic [$clog2(2 + 1)-1:0] unused_r_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  // write arbitration, round robin over the clients
  writer_t priority_q;
  writer_t grant;
  logic grant_valid;
  logic write_take;
  logic [WriteCountW-1:0] writes_q;
  logic aw_in_ready;
  logic route_in_ready;
  logic resp_in_ready;

  always_comb begin
    writer_t candidate;
    grant_valid = 1'b0;
    grant = priority_q;
    candidate = priority_q;
    for (int unsigned i = 0; i < NumWriters; i++) begin
      if (!grant_valid && wr_cmd_valid_i[candidate]) begin
        grant_valid = 1'b1;
        grant = candidate;
      end
      candidate = (candidate == LastWriter) ? '0 : candidate + 1'b1;
    end
  end

  assign write_take = grant_valid && ready_q && (writes_q < WriteCountW'(MaxWrites)) &&
      aw_in_ready && route_in_ready && resp_in_ready;

  always_comb begin
    wr_cmd_ready_o = '0;
    wr_cmd_ready_o[grant] = write_take;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      priority_q <= '0;
    end else if (write_take) begin
      priority_q <= (grant == LastWriter) ? '0 : grant + 1'b1;
    end
  end

  // address, data routing and response routing queues
  ff_mgr_rd_cmd_t aw_in;
  ff_mgr_rd_cmd_t aw_out;
  logic aw_out_valid;
  w_route_t route_in;
  w_route_t route;
  logic route_valid;
  logic route_pop;
  b_route_t resp_in;
  b_route_t resp_route;
  logic resp_valid;
  logic b_fire;

  assign aw_in.addr = wr_cmd_i[grant].addr;
  assign aw_in.len = wr_cmd_i[grant].len;
  assign route_in.writer = grant;
  assign route_in.len = wr_cmd_i[grant].len;
  assign resp_in.writer = grant;
  assign resp_in.tag = wr_cmd_i[grant].tag;

  ff_fifo #(
      .T(ff_mgr_rd_cmd_t),
      .Depth(2)
  ) u_aw_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(1'b0),
      .in_valid_i(write_take),
      .in_ready_o(aw_in_ready),
      .in_data_i(aw_in),
      .out_valid_o(aw_out_valid),
      .out_ready_i(m_axi_rsp_i.aw_ready),
      .out_data_o(aw_out),
      .count_o(unused_aw_count)
  );

  ff_fifo #(
      .T(w_route_t),
      .Depth(MaxWrites)
  ) u_route_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(1'b0),
      .in_valid_i(write_take),
      .in_ready_o(route_in_ready),
      .in_data_i(route_in),
      .out_valid_o(route_valid),
      .out_ready_i(route_pop),
      .out_data_o(route),
      .count_o(unused_route_count)
  );

  ff_fifo #(
      .T(b_route_t),
      .Depth(MaxWrites)
  ) u_resp_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(1'b0),
      .in_valid_i(write_take),
      .in_ready_o(resp_in_ready),
      .in_data_i(resp_in),
      .out_valid_o(resp_valid),
      .out_ready_i(b_fire),
      .out_data_o(resp_route),
      .count_o(unused_resp_count)
  );

  // write data in address order, without waiting for the address handshake
  logic [AxiLenW-1:0] beat_q;
  logic w_push;
  logic w_in_ready;
  w_beat_t w_in;
  w_beat_t w_out;
  logic w_out_valid;

  assign w_push = route_valid && wr_data_valid_i[route.writer] && w_in_ready;
  assign w_in.data = wr_data_i[route.writer];
  assign w_in.last = beat_q == route.len;
  assign route_pop = w_push && w_in.last;

  always_comb begin
    wr_data_ready_o = '0;
    wr_data_ready_o[route.writer] = route_valid && w_in_ready;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else if (w_push) begin
      beat_q <= w_in.last ? '0 : beat_q + 1'b1;
    end
  end

  ff_fifo #(
      .T(w_beat_t),
      .Depth(2)
  ) u_w_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(1'b0),
      .in_valid_i(w_push),
      .in_ready_o(w_in_ready),
      .in_data_i(w_in),
      .out_valid_o(w_out_valid),
      .out_ready_i(m_axi_rsp_i.w_ready),
      .out_data_o(w_out),
      .count_o(unused_w_count)
  );

  // write responses, in order because every write uses one ID
  logic [NumWriters-1:0] rsp_valid_q;
  ff_mgr_wr_rsp_t rsp_q;

  assign b_fire = m_axi_rsp_i.b_valid && ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= '0;
      rsp_q <= '0;
      writes_q <= '0;
    end else begin
      rsp_valid_q <= '0;
      if (b_fire) begin
        rsp_valid_q[resp_route.writer] <= 1'b1;
        rsp_q.tag <= resp_route.tag;
        rsp_q.error <= m_axi_rsp_i.b.resp[1];
      end
      writes_q <= writes_q + WriteCountW'(write_take) - WriteCountW'(b_fire);
    end
  end

  assign wr_rsp_valid_o = rsp_valid_q;
  assign wr_rsp_o = rsp_q;

  // reads
  logic read_take;
  logic [ReadCountW-1:0] reads_q;
  logic ar_in_ready;
  ff_mgr_rd_cmd_t ar_out;
  logic ar_out_valid;
  logic r_in_ready;
  logic r_fire;
  r_beat_t r_in;
  r_beat_t r_out;

  assign read_take = rd_cmd_valid_i && rd_cmd_ready_o;
  assign rd_cmd_ready_o = ready_q && (reads_q < ReadCountW'(MaxReads)) && ar_in_ready;

  ff_fifo #(
      .T(ff_mgr_rd_cmd_t),
      .Depth(2)
  ) u_ar_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(1'b0),
      .in_valid_i(read_take),
      .in_ready_o(ar_in_ready),
      .in_data_i(rd_cmd_i),
      .out_valid_o(ar_out_valid),
      .out_ready_i(m_axi_rsp_i.ar_ready),
      .out_data_o(ar_out),
      .count_o(unused_ar_count)
  );

  assign r_fire = m_axi_rsp_i.r_valid && ready_q && r_in_ready;
  assign r_in.data = m_axi_rsp_i.r.data;
  assign r_in.resp = m_axi_rsp_i.r.resp;
  assign r_in.last = m_axi_rsp_i.r.last;

  ff_fifo #(
      .T(r_beat_t),
      .Depth(2)
  ) u_r_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(1'b0),
      .in_valid_i(r_fire),
      .in_ready_o(r_in_ready),
      .in_data_i(r_in),
      .out_valid_o(rd_beat_valid_o),
      .out_ready_i(rd_beat_ready_i),
      .out_data_o(r_out),
      .count_o(unused_r_count)
  );

  assign rd_beat_o.data  = r_out.data;
  assign rd_beat_o.error = r_out.resp[1];
  assign rd_beat_o.last  = r_out.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_q <= '0;
    end else begin
      reads_q <= reads_q + ReadCountW'(read_take) - ReadCountW'(r_fire && r_in.last);
    end
  end

  // one count per erroneous response, spread over cycles when a read beat and a write response
  // fail together
  logic [ErrorCountW-1:0] errors_q;
  logic [ErrorCountW-1:0] errors_sum;
  logic bus_error_q;

  assign errors_sum = errors_q + ErrorCountW'(b_fire && m_axi_rsp_i.b.resp[1]) +
      ErrorCountW'(r_fire && m_axi_rsp_i.r.resp[1]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      errors_q <= '0;
      bus_error_q <= 1'b0;
    end else begin
      bus_error_q <= errors_sum != '0;
      errors_q <= (errors_sum != '0) ? errors_sum - 1'b1 : '0;
    end
  end

  assign bus_error_o = bus_error_q;
  assign idle_o = (writes_q == '0) && (reads_q == '0) && !route_valid && !aw_out_valid &&
      !w_out_valid && !ar_out_valid && !rd_beat_valid_o;

  // bus
  always_comb begin
    m_axi_req_o = '0;
    m_axi_req_o.aw.id = WriteId;
    m_axi_req_o.aw.addr = aw_out.addr;
    m_axi_req_o.aw.len = aw_out.len;
    m_axi_req_o.aw.size = AxiSize;
    m_axi_req_o.aw.burst = AxiBurstIncr;
    m_axi_req_o.aw.cache = AxiCache;
    m_axi_req_o.aw_valid = aw_out_valid;
    m_axi_req_o.w.data = w_out.data;
    m_axi_req_o.w.strb = '1;
    m_axi_req_o.w.last = w_out.last;
    m_axi_req_o.w_valid = w_out_valid;
    m_axi_req_o.b_ready = ready_q;
    m_axi_req_o.ar.id = ReadId;
    m_axi_req_o.ar.addr = ar_out.addr;
    m_axi_req_o.ar.len = ar_out.len;
    m_axi_req_o.ar.size = AxiSize;
    m_axi_req_o.ar.burst = AxiBurstIncr;
    m_axi_req_o.ar.cache = AxiCache;
    m_axi_req_o.ar_valid = ar_out_valid;
    m_axi_req_o.r_ready = ready_q && r_in_ready;
  end

  logic unused_ids;
  assign unused_ids = ^{m_axi_rsp_i.b.id, m_axi_rsp_i.r.id, m_axi_rsp_i.r.resp[0],
                        m_axi_rsp_i.b.resp[0]};

  // assertions
  logic [13:0] aw_end;
  logic [13:0] ar_end;
  logic aw_stall;
  logic w_stall;
  logic ar_stall;

  assign aw_end   = 14'(aw_out.addr[11:0]) + ((14'(aw_out.len) + 14'd1) << 4);
  assign ar_end   = 14'(ar_out.addr[11:0]) + ((14'(ar_out.len) + 14'd1) << 4);
  assign aw_stall = m_axi_req_o.aw_valid && !m_axi_rsp_i.aw_ready;
  assign w_stall  = m_axi_req_o.w_valid && !m_axi_rsp_i.w_ready;
  assign ar_stall = m_axi_req_o.ar_valid && !m_axi_rsp_i.ar_ready;

  a_aw_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(
      aw_stall
  ) || (m_axi_req_o.aw_valid && m_axi_req_o.aw == $past(
      m_axi_req_o.aw
  )));

  a_w_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(
      w_stall
  ) || (m_axi_req_o.w_valid && m_axi_req_o.w == $past(
      m_axi_req_o.w
  )));

  a_ar_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(
      ar_stall
  ) || (m_axi_req_o.ar_valid && m_axi_req_o.ar == $past(
      m_axi_req_o.ar
  )));

  a_aw_in_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !aw_out_valid || aw_end <= 14'd4096);

  a_ar_in_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !ar_out_valid || ar_end <= 14'd4096);

  a_b_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !b_fire || resp_valid);

  a_b_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !b_fire || m_axi_rsp_i.b.id == WriteId);

  a_r_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !r_fire || reads_q != '0);

  a_r_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !r_fire || m_axi_rsp_i.r.id == ReadId);

  a_writes_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) writes_q <= WriteCountW'(MaxWrites));

  a_reads_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reads_q <= ReadCountW'(MaxReads));

  a_rd_cmd_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(
      rd_cmd_valid_i && !rd_cmd_ready_o
  ) || (rd_cmd_valid_i && rd_cmd_i == $past(
      rd_cmd_i
  )));

  for (genvar i = 0; i < NumWriters; i++) begin : g_writer_checks
    a_wr_cmd_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(
        wr_cmd_valid_i[i] && !wr_cmd_ready_o[i]
    ) || (wr_cmd_valid_i[i] && wr_cmd_i[i] == $past(
        wr_cmd_i[i]
    )));

    a_wr_data_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(
        wr_data_valid_i[i] && !wr_data_ready_o[i]
    ) || (wr_data_valid_i[i] && wr_data_i[i] == $past(
        wr_data_i[i]
    )));
  end

endmodule
