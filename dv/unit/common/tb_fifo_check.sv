module tb_fifo_check #(
    parameter type DataT = logic [7:0],
    parameter int unsigned Depth = 4,
    parameter int unsigned Cycles = 3000
) (
    input  logic clk_i,
    output logic done_o,
    output int   errors_o
);

  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned DataW = $bits(DataT);
  localparam int unsigned RefSize = 64;
  localparam int unsigned PhaseCycles = 400;
  localparam int unsigned ResetCycle = 1700;

  logic              rst_n;
  logic              flush;
  logic              in_valid;
  logic              in_ready;
  DataT              in_data;
  logic              out_valid;
  logic              out_ready;
  DataT              out_data;
  logic [CountW-1:0] count;

  DataT              ref_q       [RefSize];
  int                head;
  int                used;
  bit                ready_model;
  int                accepted;
  int                delivered;
  int                flushes;
  int                in_percent;
  int                out_percent;
  bit                taken;

  ff_fifo #(
      .T    (DataT),
      .Depth(Depth)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .flush_i    (flush),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_data_i  (in_data),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o (out_data),
      .count_o    (count)
  );

  task automatic fail(input string what);
    errors_o++;
    if (errors_o <= 5) begin
      $display("fifo depth %0d at %0t: %s", Depth, $time, what);
    end
  endtask

  task automatic new_word();
    logic [DataW-1:0] raw;
    raw = DataW'($urandom);
    in_data = raw;
  endtask

  // outputs seen between clock edges against the model
  task automatic check_outputs();
    if (in_ready !== ready_model) begin
      fail($sformatf("in_ready %b, model %b", in_ready, ready_model));
    end
    if (out_valid !== (used != 0)) begin
      fail($sformatf("out_valid %b with %0d entries", out_valid, used));
    end
    if (count !== CountW'(used)) begin
      fail($sformatf("count %0d, model %0d", count, used));
    end
    if (used != 0 && out_data !== ref_q[head]) begin
      fail($sformatf("out_data %h, expected %h", out_data, ref_q[head]));
    end
  endtask

  task automatic reset_model();
    head = 0;
    used = 0;
    ready_model = 1'b0;
  endtask

  task automatic hold_reset(input int cycles);
    for (int k = 0; k < cycles; k++) begin
      @(negedge clk_i);
      if (in_ready !== 1'b0 || out_valid !== 1'b0) begin
        fail("handshake output high in reset");
      end
      in_valid = 1'b1;
      new_word();
      out_ready = 1'b1;
    end
  endtask

  initial begin
    errors_o = 0;
    done_o = 1'b0;
    accepted = 0;
    delivered = 0;
    flushes = 0;
    rst_n = 1'b1;
    flush = 1'b0;
    in_valid = 1'b0;
    out_ready = 1'b0;
    new_word();
    reset_model();
    taken = 1'b0;

    #1 rst_n = 1'b0;
    hold_reset(3);
    @(negedge clk_i);
    rst_n = 1'b1;
    in_valid = 1'b0;
    ready_model = 1'b1;

    for (int cycle = 0; cycle < Cycles; cycle++) begin
      // traffic profiles: balanced, filling, draining, streaming
      case ((cycle / PhaseCycles) % 4)
        0: begin
          in_percent  = 50;
          out_percent = 50;
        end
        1: begin
          in_percent  = 90;
          out_percent = 25;
        end
        2: begin
          in_percent  = 25;
          out_percent = 90;
        end
        default: begin
          in_percent  = 100;
          out_percent = 100;
        end
      endcase

      if (cycle == ResetCycle) begin
        // asynchronous reset in mid-traffic, then an access in the first cycle after it
        #2 rst_n = 1'b0;
        #1;
        if (in_ready !== 1'b0 || out_valid !== 1'b0 || count !== '0) begin
          fail("reset did not clear the fifo at once");
        end
        reset_model();
        flush = 1'b0;
        hold_reset(2);
        @(negedge clk_i);
        rst_n = 1'b1;
        in_valid = 1'b1;
        taken = 1'b0;
        check_outputs();
      end else begin
        @(negedge clk_i);
        check_outputs();

        // a producer keeps its word until it is taken
        if (taken) begin
          new_word();
          in_valid = $urandom_range(99, 0) < in_percent;
        end else if (!in_valid) begin
          in_valid = $urandom_range(99, 0) < in_percent;
        end
        out_ready = $urandom_range(99, 0) < out_percent;
        flush = $urandom_range(199, 0) == 0;
      end

      // model of the coming clock edge
      taken = in_valid && in_ready;
      if (flush) begin
        flushes++;
        head = 0;
        used = 0;
      end else begin
        if (out_valid && out_ready) begin
          head = (head + 1) % RefSize;
          used--;
          delivered++;
        end
        if (taken) begin
          ref_q[(head+used)%RefSize] = in_data;
          used++;
        end
      end
      if (taken) begin
        accepted++;
      end
      ready_model = used != Depth;
    end

    @(negedge clk_i);
    in_valid = 1'b0;
    out_ready = 1'b0;
    flush = 1'b0;
    if (accepted < Cycles / 4 || delivered < Cycles / 4 || flushes == 0) begin
      fail($sformatf(
           "too little traffic: %0d in, %0d out, %0d flushes", accepted, delivered, flushes));
    end
    done_o = 1'b1;
  end

endmodule
