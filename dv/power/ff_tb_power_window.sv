module ff_tb_power_window (
    input logic            clk_i,
    input logic            rst_ni,
    input longint unsigned cycle_i,
    input logic            datapath_active_i,
    input logic            active_clear_i,
    input int unsigned     cells_i
);

  typedef enum logic [1:0] {
    WindowIdle,
    WindowOpen,
    WindowClosed
  } window_state_e;

  string saif_file;
  string window_kind;
  longint unsigned window_cycles;
  longint unsigned span_start;
  longint unsigned span_stop;
  window_state_e state = WindowIdle;
  longint unsigned start_cycle;
  longint unsigned start_time;
  longint unsigned active_cycles;
  longint unsigned first_active;
  longint unsigned last_active;
  int unsigned start_cells;
  bit seen_active;

  initial begin
    if (!$value$plusargs("saif=%s", saif_file)) saif_file = "";
    if (!$value$plusargs("saif_window=%s", window_kind)) window_kind = "job";
    if (!$value$plusargs("saif_cycles=%d", window_cycles)) window_cycles = 0;
    if (!$value$plusargs("saif_start=%d", span_start)) span_start = 0;
    if (!$value$plusargs("saif_stop=%d", span_stop)) span_stop = 0;
    if (saif_file != "" && window_kind != "job" && window_kind != "period" && window_kind != "span") begin
      $fatal(1, "unknown SAIF window %s", window_kind);
    end
    if (saif_file != "" && window_kind == "period" && window_cycles == 0) begin
      $fatal(1, "a period window needs +saif_cycles");
    end
    if (saif_file != "" && window_kind == "span" && span_stop <= span_start) begin
      $fatal(1, "a span window needs +saif_start below +saif_stop");
    end
  end

  function automatic bit window_opens();
    case (window_kind)
      "job": return rst_ni && datapath_active_i;
      "period": return active_clear_i;
      default: return cycle_i == span_start;
    endcase
  endfunction

  function automatic bit window_closes();
    case (window_kind)
      "period": return cycle_i - start_cycle == window_cycles;
      "span": return cycle_i == span_stop;
      default: return 1'b0;
    endcase
  endfunction

  task automatic report_window();
    $display("SAIF window %s cycles %0d to %0d, time %0d to %0d ps", window_kind, start_cycle, cycle_i,
             start_time, $time);
    $display("SAIF datapath active %0d cycles, first %0d last %0d, cell records %0d", active_cycles,
             seen_active ? first_active : 0, seen_active ? last_active : 0, cells_i - start_cells);
  endtask

  // The dump starts and ends on a clock edge, so the window holds whole
  // cycles. Verilator writes the SAIF file only when the simulation ends.
  always @(posedge clk_i) begin
    if (saif_file != "") begin
      case (state)
        WindowIdle: begin
          if (window_opens()) begin
            state = WindowOpen;
            start_cycle = cycle_i;
            start_time = $time;
            start_cells = cells_i;
            active_cycles = 0;
            seen_active = 0;
            $dumpfile(saif_file);
            $dumpvars(0);
          end
        end
        WindowOpen: begin
          if (window_closes()) begin
            state = WindowClosed;
            report_window();
            $finish;
          end else if (datapath_active_i) begin
            active_cycles++;
            if (!seen_active) first_active = cycle_i;
            seen_active = 1;
            last_active = cycle_i;
          end
        end
        default: ;
      endcase
    end
  end

  final begin
    if (saif_file != "" && state == WindowOpen) report_window();
    if (saif_file != "" && state == WindowIdle) $display("SAIF window %s never opened", window_kind);
  end

endmodule

bind ff_tb_top ff_tb_power_window u_power_window (
    .clk_i            (clk),
    .rst_ni           (u_dut.rst_n),
    .cycle_i          (cycle),
    .datapath_active_i(u_dut.seq_datapath_active),
    .active_clear_i   (u_dut.u_csr.write_active_cycles),
    .cells_i          (sb_cells)
);
