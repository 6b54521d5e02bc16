module tb_gate_pss_lag;

  import ff_pkg::*;
  import ff_pss_pkg::*;

  localparam int unsigned NumAnt = 1;
  localparam int unsigned Lanes = LagsPerBeat;
  localparam int unsigned EntryW = PowerW + HypW;
  localparam int unsigned BestAddrW = Nid2W + GroupW;
  localparam int unsigned ResetCycles = 4;
  localparam int unsigned Hypotheses = 5;
  localparam int unsigned DrainCycles = 20;

  // one pass per hypothesis and N_ID2, the last antenna combined with those stored before it
  localparam int unsigned Writes = Hypotheses * NumNid2 * LagGroups;

  logic clk;
  logic rst_n;
  logic valid;
  logic [GroupW-1:0] group;
  ff_pss_nid2_t nid2;
  ff_pss_hyp_t hyp;
  logic store;
  logic combine;
  ff_pss_exp_t align;
  ff_iq16_t [Lanes-1:0] lags;
  logic best_re;
  logic [BestAddrW-1:0] best_raddr;
  logic best_we;
  logic [BestAddrW-1:0] best_waddr;
  logic [Lanes*EntryW-1:0] best_wdata;
  logic busy;
  logic [2:0] control;
  int errors;
  int writes;

  ff_pss_lag u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .valid_i       (valid),
      .group_i       (group),
      .nid2_i        (nid2),
      .hyp_i         (hyp),
      .store_i       (store),
      .combine_i     (combine),
      .align_stored_i(align),
      .align_own_i   (align),
      .align_new_i   (align),
      .align_old_i   (align),
      .lag_i         (lags),
      .best_re_o     (best_re),
      .best_raddr_o  (best_raddr),
      .best_rdata_i  ('x),
      .best_we_o     (best_we),
      .best_waddr_o  (best_waddr),
      .best_wdata_o  (best_wdata),
      .busy_o        (busy)
  );

  // Icarus misreads $isunknown of a concatenation, so the outputs are gathered first
  assign control = {best_re, best_we, busy};

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(negedge clk) begin
    if (rst_n) begin
      if ($isunknown(
              control
          ) || (best_re === 1'b1 && $isunknown(
              best_raddr
          )) || (best_we === 1'b1 && $isunknown(
              best_waddr
          ))) begin
        if (errors < 10) begin
          $display("control output unknown at %0t: read %b %h write %b %h busy %b", $time, best_re,
                   best_raddr, best_we, best_waddr, busy);
        end
        errors++;
      end
      writes += int'(best_we === 1'b1);
    end
  end

  // lag samples and the best buffer's read data stay unknown
  initial begin
    rst_n = 1'b0;
    valid = 1'b0;
    group = 'x;
    nid2 = 'x;
    hyp = 'x;
    store = 'x;
    combine = 'x;
    align = 'x;
    lags = 'x;
    errors = 0;
    writes = 0;
    repeat (ResetCycles) @(posedge clk);
    #1 rst_n = 1'b1;

    for (int unsigned hypothesis = 0; hypothesis < Hypotheses; hypothesis++) begin
      for (int unsigned nid2_index = 0; nid2_index < NumNid2; nid2_index++) begin
        for (int unsigned antenna = 0; antenna < NumAnt; antenna++) begin
          for (int unsigned lag_group = 0; lag_group < LagGroups; lag_group++) begin
            @(negedge clk);
            valid = 1'b1;
            group = GroupW'(lag_group);
            nid2 = ff_pss_nid2_t'(nid2_index);
            hyp = ff_pss_hyp_t'(hypothesis);
            store = antenna < NumAnt - 1;
            combine = antenna == NumAnt - 1;
            align = ff_pss_exp_t'(antenna);
          end
        end
      end
    end
    @(negedge clk);
    valid = 1'b0;
    repeat (DrainCycles) @(negedge clk);

    if (errors == 0 && writes == Writes && busy === 1'b0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED %0d errors, %0d of %0d best-buffer writes, busy %b", errors, writes,
               Writes, busy);
    end
    $finish;
  end

endmodule
