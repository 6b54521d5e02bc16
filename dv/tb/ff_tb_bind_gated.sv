module ff_tb_bind_gated (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  test_mode_i,
    input ff_pkg::ff_gate_mask_t gate_en_i,
    input logic                  rebuf_en_i
);

  import ff_pkg::*;

  // closed gates
  ff_gate_mask_t closed;
  logic rebuf_closed;

  assign closed = ~gate_en_i & {NumGates{!test_mode_i}};
  assign rebuf_closed = !rebuf_en_i && !test_mode_i;

  // closed cycles per gate
  int unsigned closed_cycles[NumGates];
  int unsigned rebuf_closed_cycles;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      closed_cycles <= '{default: 0};
      rebuf_closed_cycles <= 0;
    end else begin
      for (int gate = 0; gate < NumGates; gate++) begin
        if (closed[gate]) begin
          closed_cycles[gate] <= closed_cycles[gate] + 1;
        end
      end
      if (rebuf_closed) begin
        rebuf_closed_cycles <= rebuf_closed_cycles + 1;
      end
    end
  end

  final begin
    $display("GATED closed cycles: ingress %0d ring %0d fft %0d fine_sync %0d demod %0d",
             closed_cycles[GateIngress], closed_cycles[GateRing], closed_cycles[GateFft],
             closed_cycles[GateFineSync], closed_cycles[GateDemod]);
    $display("GATED closed cycles: sss %0d dmrs %0d meas %0d pss %0d cand %0d rebuf %0d",
             closed_cycles[GateSss], closed_cycles[GateDmrs], closed_cycles[GateMeas],
             closed_cycles[GatePss], closed_cycles[GateCand], rebuf_closed_cycles);
  end

  // The unit names below are not ports of this module. They resolve upward
  // into the ff_cell_search instance that the bind places this checker in.
  // Outputs that a unit forms from its inputs without a flop are left out
  // (rd_req_ready_o of the ring, for one), because they follow the inputs
  // while the gate is closed.

  a_ingress_gated :
  assert property (@(posedge clk_i) disable iff (!rst_ni) closed[GateIngress] |=> $stable(
      {
        u_ingress.sample_valid_o,
        u_ingress.sample_o,
        u_ingress.search_valid_o,
        u_ingress.search_o,
        u_ingress.drop_o,
        u_ingress.saturation_count_o,
        u_ingress.idle_o
      }
  ))
  else $error("ingress changed state while its clock gate was closed");

  a_ring_gated :
  assert property (@(posedge clk_i) disable iff (!rst_ni) closed[GateRing] |=> $stable(
      {
        u_ring.win_open_ok_o,
        u_ring.win_open_stale_o,
        u_ring.win_complete_o,
        u_ring.win_drop_o,
        u_ring.write_index_o,
        u_ring.rd_valid_o,
        u_ring.rd_beat_o,
        u_ring.idle_o
      }
  ))
  else $error("capture ring changed state while its clock gate was closed");

  a_fft_gated :
  assert property (@(posedge clk_i) disable iff (!rst_ni) closed[GateFft] |=> $stable(
      {u_fft.out_valid_o, u_fft.out_beat_o, u_fft.idle_o}
  ))
  else $error("FFT engine changed state while its clock gate was closed");

  a_fine_sync_gated :
  assert property (@(posedge clk_i) disable iff (!rst_ni) closed[GateFineSync] |=> $stable(
      {
        u_fine_sync.cand_ready_o,
        u_fine_sync.res_valid_o,
        u_fine_sync.res_o,
        u_fine_sync.end_o,
        u_fine_sync.rd_req_o,
        u_fine_sync.rd_ready_o,
        u_fine_sync.idle_o
      }
  ))
  else $error("fine sync changed state while its clock gate was closed");

  a_demod_gated :
  assert property (@(posedge clk_i) disable iff (!rst_ni) closed[GateDemod] |=> $stable(
      {
        u_demod.sync_ready_o,
        u_demod.rd_req_o,
        u_demod.rd_ready_o,
        u_demod.fft_in_beat_o,
        u_demod.fft_out_ready_o,
        u_demod.release_valid_o,
        u_demod.release_slot_o,
        u_demod.rebuf_wr_valid_o,
        u_demod.rebuf_wr_o,
        u_demod.res_valid_o,
        u_demod.res_o,
        u_demod.idle_o
      }
  ))
  else $error("demodulator changed state while its clock gate was closed");

  a_rebuf_gated :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rebuf_closed |=> $stable(
      {u_rebuf.sss_rdata_o, u_rebuf.dmrs_rdata_o}
  ))
  else $error("RE buffer changed state while its clock gate was closed");

  a_sss_gated :
  assert property (@(posedge clk_i) disable iff (!rst_ni) closed[GateSss] |=> $stable(
      {
        u_sss.in_ready_o,
        u_sss.rebuf_req_o,
        u_sss.res_valid_o,
        u_sss.res_o,
        u_sss.end_o,
        u_sss.rebuf_free_o,
        u_sss.idle_o
      }
  ))
  else $error("SSS detector changed state while its clock gate was closed");

  a_dmrs_gated :
  assert property (@(posedge clk_i) disable iff (!rst_ni) closed[GateDmrs] |=> $stable(
      {
        u_dmrs.in_ready_o,
        u_dmrs.rebuf_req_o,
        u_dmrs.res_valid_o,
        u_dmrs.res_o,
        u_dmrs.soft_valid_o,
        u_dmrs.soft_o,
        u_dmrs.end_o,
        u_dmrs.rebuf_free_o,
        u_dmrs.idle_o
      }
  ))
  else $error("DMRS detector changed state while its clock gate was closed");

  a_meas_gated :
  assert property (@(posedge clk_i) disable iff (!rst_ni) closed[GateMeas] |=> $stable(
      {u_meas.in_ready_o, u_meas.out_valid_o, u_meas.out_o, u_meas.idle_o}
  ))
  else $error("measurement unit changed state while its clock gate was closed");

  a_pss_gated :
  assert property (@(posedge clk_i) disable iff (!rst_ni) closed[GatePss] |=> $stable(
      {
        u_pss_search.fft_in_valid_o,
        u_pss_search.fft_in_beat_o,
        u_pss_search.out_valid_o,
        u_pss_search.out_o,
        u_pss_search.overflow_o,
        u_pss_search.idle_o
      }
  ))
  else $error("PSS search changed state while its clock gate was closed");

  a_cand_gated :
  assert property (@(posedge clk_i) disable iff (!rst_ni) closed[GateCand] |=> $stable(
      {
        u_cand_mgr.dispatch_valid_o,
        u_cand_mgr.dispatch_o,
        u_cand_mgr.done_o,
        u_cand_mgr.retired_count_o,
        u_cand_mgr.settled_o,
        u_cand_mgr.idle_o
      }
  ))
  else $error("candidate manager changed state while its clock gate was closed");

endmodule

bind ff_cell_search ff_tb_bind_gated u_tb_bind_gated (
    .clk_i      (clk_i),
    .rst_ni     (rst_n),
    .test_mode_i(test_mode_i),
    .gate_en_i  (gate_en),
    .rebuf_en_i (rebuf_en)
);
