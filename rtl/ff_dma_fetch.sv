module ff_dma_fetch (
    input  logic                        clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertions sample the reset, no flop takes it as data
    input  logic                        rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                        awake_i,
    input  ff_pkg::ff_addr_t            job_base_i,
    input  logic                        stop_i,
    input  logic                        fetch_valid_i,
    output logic                        fetch_ready_o,
    input  ff_pkg::ff_ring_index_t      fetch_index_i,
    output logic                        desc_valid_o,
    input  logic                        desc_ready_i,
    output ff_pkg::ff_descriptor_t      desc_o,
    output logic                        desc_error_o,
    output logic                        desc_word0_ok_o,
    output logic                        rd_cmd_valid_o,
    input  logic                        rd_cmd_ready_i,
    output ff_dma_pkg::ff_mgr_rd_cmd_t  rd_cmd_o,
    input  logic                        rd_beat_valid_i,
    output logic                        rd_beat_ready_o,
    input  ff_dma_pkg::ff_mgr_rd_beat_t rd_beat_i,
    output logic                        idle_o
);

  import ff_pkg::*;
  import ff_dma_pkg::*;

  localparam int unsigned DescShift = $clog2(DescriptorBytes);
  localparam int unsigned BeatW = $clog2(DescriptorBeats);

  logic busy_q;
  logic cmd_pending_q;
  logic done_q;
  logic error_q;
  logic word0_ok_q;
  logic [BeatW-1:0] beat_q;
  logic [AxiAddrW-1:DescShift] addr_q;
  logic [$bits(ff_descriptor_t)-1:0] desc_q;
  logic fetch_take;
  logic beat_take;

  assign fetch_ready_o = awake_i && !busy_q && !stop_i;
  assign fetch_take = fetch_valid_i && fetch_ready_o;
  assign beat_take = rd_beat_valid_i && rd_beat_ready_o;

  // a descriptor is 128 bytes at a 128-byte aligned address, so one burst never crosses 4 KB
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      cmd_pending_q <= 1'b0;
      done_q <= 1'b0;
      error_q <= 1'b0;
      word0_ok_q <= 1'b0;
      beat_q <= '0;
      addr_q <= '0;
    end else begin
      if (fetch_take) begin
        busy_q <= 1'b1;
        cmd_pending_q <= 1'b1;
        error_q <= 1'b0;
        word0_ok_q <= 1'b0;
        beat_q <= '0;
        addr_q <= job_base_i[AxiAddrW-1:DescShift] + (AxiAddrW - DescShift)'(fetch_index_i);
      end

      if (rd_cmd_valid_o && rd_cmd_ready_i) begin
        cmd_pending_q <= 1'b0;
      end

      if (beat_take) begin
        beat_q  <= beat_q + 1'b1;
        error_q <= error_q || rd_beat_i.error;
        if (beat_q == '0) begin
          word0_ok_q <= !rd_beat_i.error;
        end
        if (rd_beat_i.last) begin
          done_q <= 1'b1;
        end
      end

      if (desc_valid_o && desc_ready_i) begin
        busy_q <= 1'b0;
        done_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_take) begin
      desc_q[AxiDataW*beat_q+:AxiDataW] <= rd_beat_i.data;
    end
  end

  assign rd_cmd_valid_o = cmd_pending_q;
  assign rd_cmd_o.addr = {addr_q, {DescShift{1'b0}}};
  assign rd_cmd_o.len = AxiLenW'(DescriptorBeats - 1);
  assign rd_beat_ready_o = busy_q && !done_q;
  assign desc_valid_o = done_q;
  assign desc_o = desc_q;
  assign desc_error_o = error_q;
  assign desc_word0_ok_o = word0_ok_q;
  assign idle_o = !busy_q;

  logic unused_base_low;
  assign unused_base_low = ^job_base_i[DescShift-1:0];

  // assertions
  logic fetch_stall;
  logic desc_stall;

  assign fetch_stall = fetch_valid_i && !fetch_ready_o && !stop_i;
  assign desc_stall  = desc_valid_o && !desc_ready_i;

  a_last_on_eighth_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !beat_take || (rd_beat_i.last == (beat_q == BeatW'(DescriptorBeats - 1))));

  a_no_beat_before_command :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !beat_take || !cmd_pending_q);

  // Icarus 13 cannot parse an implication and checks no concurrent assertion
`ifndef __ICARUS__
  a_fetch_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fetch_stall |=> fetch_valid_i);

  a_desc_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) desc_stall |=> desc_valid_o);

  a_desc_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) desc_stall |=> $stable(desc_o));
`endif

endmodule
