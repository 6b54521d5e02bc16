module formal_ff_axi_mgr (
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic                              rd_cmd_valid_i,
    input ff_dma_pkg::ff_mgr_rd_cmd_t        rd_cmd_i,
    input logic                              rd_beat_ready_i,
    input logic                        [1:0] wr_cmd_valid_i,
    input ff_dma_pkg::ff_mgr_wr_cmd_t  [1:0] wr_cmd_i,
    input logic                        [1:0] wr_data_valid_i,
    input logic                              aw_ready_i,
    input logic                              w_ready_i,
    input logic                              b_valid_i,
    input logic                        [1:0] b_resp_i,
    input logic                              ar_ready_i,
    input logic                              r_valid_i,
    input logic                        [1:0] r_resp_i,
    input logic                        [3:0] r_data_i
);

  import ff_pkg::*;
  import ff_dma_pkg::*;

  localparam int unsigned Writers = 2;
  localparam int unsigned Limit = 2;
  localparam int unsigned LenMax = 3;
  localparam int unsigned Track = 8;

  typedef logic [3:0] count_t;

  // clients write data words that name the client and count its beats
  logic [1:0][7:0] client_beats_q;
  ff_mgr_data_t [1:0] wr_data;

  always_comb begin
    for (int c = 0; c < Writers; c++) begin
      wr_data[c] = ff_mgr_data_t'({1'(c), client_beats_q[c]});
    end
  end

  logic [3:0] r_beats_q;
  logic r_last;
  ff_axi_rsp_t rsp;
  ff_axi_req_t req;
  logic rd_cmd_ready;
  logic rd_beat_valid;
  ff_mgr_rd_beat_t rd_beat;
  logic [1:0] wr_cmd_ready;
  logic [1:0] wr_data_ready;
  logic [1:0] wr_rsp_valid;
  ff_mgr_wr_rsp_t wr_rsp;
  logic bus_error;
  logic idle;

  always_comb begin
    rsp = '0;
    rsp.aw_ready = aw_ready_i;
    rsp.w_ready = w_ready_i;
    rsp.b_valid = b_valid_i;
    rsp.b.id = AxiIdW'(1);
    rsp.b.resp = b_resp_i;
    rsp.ar_ready = ar_ready_i;
    rsp.r_valid = r_valid_i;
    rsp.r.id = '0;
    rsp.r.resp = r_resp_i;
    rsp.r.data = AxiDataW'({r_beats_q, r_data_i});
    rsp.r.last = r_last;
  end

  ff_axi_mgr #(
      .MaxReads (Limit),
      .MaxWrites(Limit)
  ) dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .rd_cmd_valid_i (rd_cmd_valid_i),
      .rd_cmd_ready_o (rd_cmd_ready),
      .rd_cmd_i       (rd_cmd_i),
      .rd_beat_valid_o(rd_beat_valid),
      .rd_beat_ready_i(rd_beat_ready_i),
      .rd_beat_o      (rd_beat),
      .wr_cmd_valid_i (wr_cmd_valid_i),
      .wr_cmd_ready_o (wr_cmd_ready),
      .wr_cmd_i       (wr_cmd_i),
      .wr_data_valid_i(wr_data_valid_i),
      .wr_data_ready_o(wr_data_ready),
      .wr_data_i      (wr_data),
      .wr_rsp_valid_o (wr_rsp_valid),
      .wr_rsp_o       (wr_rsp),
      .bus_error_o    (bus_error),
      .idle_o         (idle),
      .m_axi_req_o    (req),
      .m_axi_rsp_i    (rsp)
  );

  // reset in the first cycle
  logic started_q = 1'b0;

  // a reset held over a clock edge, so that checks in reset skip the edge it starts on
  logic held_reset_q = 1'b0;

  always_ff @(posedge clk_i) begin
    held_reset_q <= started_q && !rst_ni;
    started_q <= 1'b1;
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // handshakes
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic ar_fire;
  logic r_fire;
  logic [1:0] cmd_take;
  logic [1:0] data_take;
  logic rd_take;

  assign aw_fire = req.aw_valid && aw_ready_i;
  assign w_fire = req.w_valid && w_ready_i;
  assign b_fire = b_valid_i && req.b_ready;
  assign ar_fire = req.ar_valid && ar_ready_i;
  assign r_fire = r_valid_i && req.r_ready;
  assign cmd_take = wr_cmd_valid_i & wr_cmd_ready;
  assign data_take = wr_data_valid_i & wr_data_ready;
  assign rd_take = rd_cmd_valid_i && rd_cmd_ready;

  // reference queue of write commands in the order they were taken
  typedef struct packed {
    logic writer;
    logic [WriteTagW-1:0] tag;
    logic [1:0] len;
    logic [11:0] addr;
  } write_t;

  write_t taken_q[Track];
  count_t taken_count_q;
  count_t aw_done_q;
  count_t w_done_q;
  count_t b_done_q;
  logic [1:0] w_beat_q;
  logic [1:0][7:0] w_client_beat_q;
  write_t take;
  write_t aw_write;
  write_t w_write;
  write_t b_write;
  logic b_pending_q;
  write_t b_write_q;

  always_comb begin
    take = '0;
    for (int c = Writers - 1; c >= 0; c--) begin
      if (cmd_take[c]) begin
        take.writer = 1'(c);
        take.tag = wr_cmd_i[c].tag;
        take.len = 2'(wr_cmd_i[c].len);
        take.addr = wr_cmd_i[c].addr[11:0];
      end
    end
  end

  // the queue shifts out a command once its address, data and response are all done
  logic retire;

  assign retire = taken_count_q != '0 && aw_done_q != '0 && w_done_q != '0 && b_done_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_count_q <= '0;
      aw_done_q <= '0;
      w_done_q <= '0;
      b_done_q <= '0;
      w_beat_q <= '0;
      w_client_beat_q <= '0;
      client_beats_q <= '0;
      b_pending_q <= 1'b0;
      b_write_q <= '0;
      for (int i = 0; i < Track; i++) begin
        taken_q[i] <= '0;
      end
    end else begin
      for (int c = 0; c < Writers; c++) begin
        if (data_take[c]) begin
          client_beats_q[c] <= client_beats_q[c] + 1'b1;
        end
      end
      if (retire) begin
        for (int i = 0; i < Track - 1; i++) begin
          taken_q[i] <= taken_q[i+1];
        end
      end
      if (cmd_take != '0) begin
        taken_q[taken_count_q-count_t'(retire)] <= take;
      end
      taken_count_q <= taken_count_q + count_t'(cmd_take != '0) - count_t'(retire);
      aw_done_q <= aw_done_q + count_t'(aw_fire) - count_t'(retire);
      w_done_q <= w_done_q + count_t'(w_fire && req.w.last) - count_t'(retire);
      b_done_q <= b_done_q + count_t'(b_fire) - count_t'(retire);
      if (w_fire) begin
        w_beat_q <= req.w.last ? '0 : w_beat_q + 1'b1;
        w_client_beat_q[w_write.writer] <= w_client_beat_q[w_write.writer] + 1'b1;
      end
      b_pending_q <= b_fire;
      b_write_q <= b_write;
    end
  end

  // the commands that AW, W and B serve next
  assign aw_write = taken_q[aw_done_q];
  assign w_write = taken_q[w_done_q];
  assign b_write = taken_q[b_done_q];

  // reads: commands in order, beats counted per burst
  typedef struct packed {
    logic [1:0] len;
    logic [11:0] addr;
  } read_t;

  read_t read_q[Track];
  count_t read_count_q;
  count_t ar_done_q;
  logic [1:0] r_beat_q;
  logic [3:0] rd_beats_q;
  logic read_retire;

  assign r_last = r_beat_q == read_q[0].len;
  assign read_retire = r_fire && r_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_count_q <= '0;
      ar_done_q <= '0;
      r_beat_q <= '0;
      r_beats_q <= '0;
      rd_beats_q <= '0;
      for (int i = 0; i < Track; i++) begin
        read_q[i] <= '0;
      end
    end else begin
      if (read_retire) begin
        for (int i = 0; i < Track - 1; i++) begin
          read_q[i] <= read_q[i+1];
        end
      end
      if (rd_take) begin
        read_q[read_count_q-count_t'(read_retire)] <= '{len: 2'(rd_cmd_i.len),
                                                        addr: rd_cmd_i.addr[11:0]};
      end
      read_count_q <= read_count_q + count_t'(rd_take) - count_t'(read_retire);
      ar_done_q <= ar_done_q + count_t'(ar_fire) - count_t'(read_retire);
      if (r_fire) begin
        r_beat_q <= r_last ? '0 : r_beat_q + 1'b1;
        r_beats_q <= r_beats_q + 1'b1;
      end
      if (rd_beat_valid && rd_beat_ready_i) begin
        rd_beats_q <= rd_beats_q + 1'b1;
      end
    end
  end

  // environment: clients hold requests, bursts stay short and inside a 4 KB page, the
  // subordinate answers only what was sent
  logic [1:0] cmd_stall_q;
  logic [1:0] data_stall_q;
  logic rd_stall_q;
  ff_mgr_wr_cmd_t [1:0] wr_cmd_q;
  ff_mgr_rd_cmd_t rd_cmd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_stall_q <= '0;
      data_stall_q <= '0;
      rd_stall_q <= 1'b0;
      wr_cmd_q <= '0;
      rd_cmd_q <= '0;
    end else begin
      cmd_stall_q <= wr_cmd_valid_i & ~wr_cmd_ready;
      data_stall_q <= wr_data_valid_i & ~wr_data_ready;
      rd_stall_q <= rd_cmd_valid_i && !rd_cmd_ready;
      wr_cmd_q <= wr_cmd_i;
      rd_cmd_q <= rd_cmd_i;
    end
  end

  always_comb begin
    if (!rst_ni) begin
      assume (wr_cmd_valid_i == '0 && wr_data_valid_i == '0 && !rd_cmd_valid_i);
      assume (!b_valid_i && !r_valid_i);
    end else begin
      for (int c = 0; c < Writers; c++) begin
        if (cmd_stall_q[c]) begin
          assume (wr_cmd_valid_i[c] && wr_cmd_i[c] == wr_cmd_q[c]);
        end
        if (data_stall_q[c]) begin
          assume (wr_data_valid_i[c]);
        end
        assume (wr_cmd_i[c].len <= 8'(LenMax));
        assume (14'(wr_cmd_i[c].addr[11:0]) + ((14'(wr_cmd_i[c].len) + 14'd1) << 4) <= 14'd4096);
        assume (wr_cmd_i[c].addr[3:0] == '0);
      end
      if (rd_stall_q) begin
        assume (rd_cmd_valid_i && rd_cmd_i == rd_cmd_q);
      end
      assume (rd_cmd_i.len <= 8'(LenMax));
      assume (14'(rd_cmd_i.addr[11:0]) + ((14'(rd_cmd_i.len) + 14'd1) << 4) <= 14'd4096);
      assume (rd_cmd_i.addr[3:0] == '0);
      assume (!b_valid_i || (b_done_q < aw_done_q && b_done_q < w_done_q));
      assume (!r_valid_i || ar_done_q != '0);
    end
  end

  // properties
  count_t writes_out;
  count_t reads_out;

  assign writes_out = aw_done_q - b_done_q;
  assign reads_out = ar_done_q;

  always_comb begin
    if (rst_ni && started_q) begin
      aw_in_order : assert (!req.aw_valid || (aw_done_q < taken_count_q &&
          req.aw.addr[11:0] == aw_write.addr && req.aw.len == 8'(aw_write.len) &&
          req.aw.id == AxiIdW'(1) && req.aw.burst == AxiBurstIncr));
      aw_in_page : assert (!req.aw_valid ||
          14'(req.aw.addr[11:0]) + ((14'(req.aw.len) + 14'd1) << 4) <= 14'd4096);
      w_in_order : assert (!req.w_valid || (w_done_q < taken_count_q &&
          req.w.last == (w_beat_q == w_write.len) &&
          req.w.data == AxiDataW'({w_write.writer, w_client_beat_q[w_write.writer]}) &&
          req.w.strb == '1));
      w_ahead_bounded : assert (w_done_q <= aw_done_q + count_t'(Limit));
      writes_bounded : assert (taken_count_q - b_done_q <= count_t'(Limit));
      response_routed : assert (wr_rsp_valid == (b_pending_q ? 2'(1) << b_write_q.writer : '0) &&
          (!b_pending_q || wr_rsp.tag == b_write_q.tag));
      ar_in_order : assert (!req.ar_valid || (ar_done_q < read_count_q &&
          req.ar.addr[11:0] == read_q[ar_done_q].addr && req.ar.len == 8'(read_q[ar_done_q].len) &&
          req.ar.id == '0));
      ar_in_page : assert (!req.ar_valid ||
          14'(req.ar.addr[11:0]) + ((14'(req.ar.len) + 14'd1) << 4) <= 14'd4096);
      reads_bounded : assert (read_count_q <= count_t'(Limit));
      read_beats_in_order : assert (!rd_beat_valid || rd_beat.data[7:4] == rd_beats_q);
    end
    if (!rst_ni && held_reset_q) begin
      quiet_in_reset : assert (!req.aw_valid && !req.w_valid && !req.ar_valid &&
          !req.b_ready && !req.r_ready && wr_cmd_ready == '0 && !rd_cmd_ready);
    end
  end

endmodule
