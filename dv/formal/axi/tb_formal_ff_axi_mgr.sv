module formal_ff_axi_mgr_sva (
    input logic                        clk_i,
    input logic                        rst_ni,
    input ff_pkg::ff_axi_req_t         req,
    input logic                  [1:0] wr_rsp_valid,
    input ff_dma_pkg::ff_mgr_wr_rsp_t  wr_rsp,
    input logic                        rd_beat_valid,
    input ff_dma_pkg::ff_mgr_rd_beat_t rd_beat,
    input logic                  [1:0] wr_cmd_ready,
    input logic                        rd_cmd_ready,
    input logic                  [3:0] taken_count_q,
    input logic                  [3:0] aw_done_q,
    input logic                  [3:0] w_done_q,
    input logic                  [3:0] b_done_q,
    input logic                  [1:0] w_beat_q,
    input logic                  [1:0][7:0] w_client_beat_q,
    input logic                  [1:0] aw_len,
    input logic                  [11:0] aw_addr,
    input logic                        w_writer,
    input logic                  [1:0] w_len,
    input logic                        b_pending_q,
    input logic                        b_writer,
    input logic                  [1:0] b_tag,
    input logic                  [3:0] read_count_q,
    input logic                  [3:0] ar_done_q,
    input logic                  [1:0] ar_len,
    input logic                  [11:0] ar_addr,
    input logic                  [3:0] rd_beats_q
);

  import ff_pkg::*;

  localparam int unsigned Limit = 2;

  quiet_in_reset :
  assert property (@(posedge clk_i) !rst_ni ##1 !rst_ni |-> !req.aw_valid && !req.w_valid && !req.ar_valid &&
      !req.b_ready && !req.r_ready && wr_cmd_ready == '0 && !rd_cmd_ready);

  aw_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req.aw_valid |-> aw_done_q < taken_count_q && req.aw.addr[11:0] == aw_addr &&
      req.aw.len == 8'(aw_len) && req.aw.id == AxiIdW'(1) && req.aw.burst == AxiBurstIncr);

  aw_in_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req.aw_valid |-> 14'(req.aw.addr[11:0]) + ((14'(req.aw.len) + 14'd1) << 4) <= 14'd4096);

  w_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req.w_valid |-> w_done_q < taken_count_q && req.w.last == (w_beat_q == w_len) &&
      req.w.data == AxiDataW'({w_writer, w_client_beat_q[w_writer]}) && req.w.strb == '1);

  w_ahead_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_done_q <= aw_done_q + 4'(Limit));

  writes_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) taken_count_q - b_done_q <= 4'(Limit));

  response_routed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      b_pending_q |-> wr_rsp_valid == 2'(1) << b_writer && wr_rsp.tag == b_tag);

  response_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !b_pending_q |-> wr_rsp_valid == '0);

  ar_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req.ar_valid |-> ar_done_q < read_count_q && req.ar.addr[11:0] == ar_addr &&
      req.ar.len == 8'(ar_len) && req.ar.id == '0);

  ar_in_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req.ar_valid |-> 14'(req.ar.addr[11:0]) + ((14'(req.ar.len) + 14'd1) << 4) <= 14'd4096);

  reads_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_count_q <= 4'(Limit));

  read_beats_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_beat_valid |-> rd_beat.data[7:4] == rd_beats_q);

endmodule

module tb_formal_ff_axi_mgr;

  import ff_pkg::*;
  import ff_dma_pkg::*;

  localparam int unsigned Cycles = 6000;

  logic clk = 1'b0;
  logic rst_n;
  int cycle;

  always #5 clk = !clk;

  logic rd_cmd_valid;
  ff_mgr_rd_cmd_t rd_cmd;
  logic rd_beat_ready = 1'b0;
  logic [1:0] wr_cmd_valid;
  ff_mgr_wr_cmd_t [1:0] wr_cmd;
  logic [1:0] wr_data_valid;
  logic aw_ready = 1'b0;
  logic w_ready = 1'b0;
  logic b_valid;
  logic [1:0] b_resp = '0;
  logic ar_ready = 1'b0;
  logic r_valid;
  logic [1:0] r_resp = '0;
  logic [3:0] r_data = '0;

  formal_ff_axi_mgr u_formal (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .rd_cmd_valid_i (rd_cmd_valid),
      .rd_cmd_i       (rd_cmd),
      .rd_beat_ready_i(rd_beat_ready),
      .wr_cmd_valid_i (wr_cmd_valid),
      .wr_cmd_i       (wr_cmd),
      .wr_data_valid_i(wr_data_valid),
      .aw_ready_i     (aw_ready),
      .w_ready_i      (w_ready),
      .b_valid_i      (b_valid),
      .b_resp_i       (b_resp),
      .ar_ready_i     (ar_ready),
      .r_valid_i      (r_valid),
      .r_resp_i       (r_resp),
      .r_data_i       (r_data)
  );

  bind formal_ff_axi_mgr formal_ff_axi_mgr_sva u_sva (
      .aw_len (aw_write.len),
      .aw_addr(aw_write.addr),
      .w_writer(w_write.writer),
      .w_len  (w_write.len),
      .b_writer(b_write_q.writer),
      .b_tag  (b_write_q.tag),
      .ar_len (read_q[ar_done_q].len),
      .ar_addr(read_q[ar_done_q].addr),
      .*
  );

  // commands are drawn when the previous one was taken, so they are held until ready
  function automatic ff_mgr_wr_cmd_t draw_write();
    ff_mgr_wr_cmd_t command;
    command = '0;
    command.len = 8'($urandom_range(0, 3));
    command.addr = AxiAddrW'({$urandom_range(0, 255 - 4), 4'b0000});
    command.tag = 2'($urandom);
    return command;
  endfunction

  logic [7:0] pick = '0;
  logic [1:0] cmd_want = '0;
  logic rd_want = 1'b0;
  logic [1:0] data_want = '0;

  always_ff @(posedge clk) begin
    pick <= 8'($urandom);
    aw_ready <= $urandom_range(0, 2) != 0;
    w_ready <= $urandom_range(0, 2) != 0;
    ar_ready <= $urandom_range(0, 2) != 0;
    rd_beat_ready <= $urandom_range(0, 2) != 0;
    b_resp <= $urandom_range(0, 9) == 0 ? 2'b10 : 2'b00;
    r_resp <= $urandom_range(0, 9) == 0 ? 2'b11 : 2'b00;
    r_data <= 4'($urandom);
    if (!rst_n) begin
      cmd_want <= '0;
      rd_want <= 1'b0;
      data_want <= '0;
      wr_cmd <= '0;
      rd_cmd <= '0;
    end else begin
      for (int c = 0; c < 2; c++) begin
        if (!cmd_want[c] || u_formal.wr_cmd_ready[c]) begin
          cmd_want[c] <= $urandom_range(0, 3) == 0;
          wr_cmd[c] <= draw_write();
        end
        if (!data_want[c] || u_formal.wr_data_ready[c]) begin
          data_want[c] <= $urandom_range(0, 3) != 0;
        end
      end
      if (!rd_want || u_formal.rd_cmd_ready) begin
        rd_want <= $urandom_range(0, 3) == 0;
        rd_cmd.len <= 8'($urandom_range(0, 3));
        rd_cmd.addr <= AxiAddrW'({$urandom_range(0, 255 - 4), 4'b0000});
      end
    end
  end

  always_comb begin
    wr_cmd_valid = rst_n ? cmd_want : '0;
    wr_data_valid = rst_n ? data_want : '0;
    rd_cmd_valid = rst_n && rd_want;
    b_valid = rst_n && pick[0] && u_formal.b_done_q < u_formal.aw_done_q &&
        u_formal.b_done_q < u_formal.w_done_q;
    r_valid = rst_n && pick[1] && u_formal.ar_done_q != '0;
  end

  int writes_seen = 0;
  int reads_seen = 0;

  always_ff @(posedge clk) begin
    if (rst_n && u_formal.b_fire) begin
      writes_seen <= writes_seen + 1;
    end
    if (rst_n && u_formal.read_retire) begin
      reads_seen <= reads_seen + 1;
    end
  end

  initial begin
    rst_n = 1'b0;
    cycle = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (int i = 0; i < Cycles; i++) begin
      @(posedge clk);
      cycle <= i;
      if (i == Cycles / 2) begin
        rst_n <= 1'b0;
      end else if (i == Cycles / 2 + 2) begin
        rst_n <= 1'b1;
      end
    end
    $display("bursts answered: %0d writes, %0d reads", writes_seen, reads_seen);
    if (writes_seen == 0 || reads_seen == 0) begin
      $display("TEST FAILED: the stimulus completed no burst");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
