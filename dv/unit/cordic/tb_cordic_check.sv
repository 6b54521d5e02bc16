module tb_cordic_check #(
    parameter int unsigned InW = 18,
    parameter int unsigned OutW = InW + 1,
    parameter int unsigned ResetAt = 1500
) (
    input  logic clk_i,
    output logic done_o,
    output int   errors_o
);

  localparam int unsigned TagW = 16;
  localparam int unsigned MaxVectors = 8192;
  localparam int unsigned Latency = 25;
  localparam int unsigned PhaseSteps = 65536;
  localparam int unsigned ValidPercent = 85;

  // error bounds in output LSBs
  localparam real RotateBound = 1.25;
  localparam real MagnitudeBound = 0.75;
  localparam real AngleBound = 0.75;
  localparam real AngleScale = 1024.0;

  localparam real OutMax = 2.0 ** (OutW - 1) - 1.0;
  localparam real OutMin = -(2.0 ** (OutW - 1));

  logic                         rst_n;
  logic                         in_valid;
  logic                         in_vector;
  logic signed       [ InW-1:0] in_x;
  logic signed       [ InW-1:0] in_y;
  ff_pkg::ff_phase_t            in_phase;
  logic              [TagW-1:0] in_tag;
  logic                         out_valid;
  logic signed       [OutW-1:0] out_x;
  logic signed       [OutW-1:0] out_y;
  ff_pkg::ff_phase_t            out_phase;
  logic              [TagW-1:0] out_tag;

  int                           mode_v          [MaxVectors];
  int                           x_v             [MaxVectors];
  int                           y_v             [MaxVectors];
  int                           phase_v         [MaxVectors];
  real                          first_v         [MaxVectors];
  real                          second_v        [MaxVectors];
  int                           issue_cycle     [MaxVectors];
  int                           count;
  int                           next_issue;
  int                           next_expected;
  int                           cycle;
  real                          worst_rotate;
  real                          worst_magnitude;
  real                          worst_angle;

  ff_cordic #(
      .InW (InW),
      .OutW(OutW),
      .TagW(TagW)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid),
      .in_vector_i(in_vector),
      .in_x_i     (in_x),
      .in_y_i     (in_y),
      .in_phase_i (in_phase),
      .in_tag_i   (in_tag),
      .out_valid_o(out_valid),
      .out_x_o    (out_x),
      .out_y_o    (out_y),
      .out_phase_o(out_phase),
      .out_tag_o  (out_tag)
  );

  task automatic fail(input string what);
    errors_o++;
    if (errors_o <= 10) begin
      $display("cordic %0d to %0d bits: %s", InW, OutW, what);
    end
  endtask

  function automatic real clip(input real value);
    if (value > OutMax) begin
      return OutMax;
    end
    if (value < OutMin) begin
      return OutMin;
    end
    return value;
  endfunction

  function automatic real distance(input real value, input real target);
    return (value > target) ? value - target : target - value;
  endfunction

  task automatic load_vectors();
    string dir;
    int fd;
    int fields;
    if (!$value$plusargs("vectors=%s", dir)) begin
      dir = ".";
    end
    fd = $fopen($sformatf("%s/vectors_%0d.txt", dir, InW), "r");
    if (fd == 0) begin
      fail("vector file missing");
      return;
    end
    count  = 0;
    fields = 6;
    while (fields == 6 && count < MaxVectors) begin
      fields = $fscanf(
          fd,
          "%d %d %d %d %f %f\n",
          mode_v[count],
          x_v[count],
          y_v[count],
          phase_v[count],
          first_v[count],
          second_v[count]
      );
      if (fields == 6) begin
        count++;
      end
    end
    $fclose(fd);
    if (count < 1000) begin
      fail($sformatf("only %0d vectors read", count));
    end
  endtask

  task automatic check_output();
    int  index;
    real error;
    real bound;
    real angle_error;
    if (out_valid !== 1'b1) begin
      if (out_valid !== 1'b0) begin
        fail("out_valid unknown");
      end
      return;
    end
    index = int'(out_tag);
    if (index != next_expected) begin
      fail($sformatf("cycle %0d: tag %0d, expected %0d", cycle, index, next_expected));
      return;
    end
    if (cycle - issue_cycle[index] != Latency) begin
      fail($sformatf("vector %0d: latency %0d", index, cycle - issue_cycle[index]));
    end
    next_expected++;

    if (mode_v[index] == 0) begin
      error = distance(real'(out_x), clip(first_v[index]));
      if (distance(real'(out_y), clip(second_v[index])) > error) begin
        error = distance(real'(out_y), clip(second_v[index]));
      end
      if (error > worst_rotate) begin
        worst_rotate = error;
      end
      if (error > RotateBound) begin
        fail($sformatf(
             "rotate (%0d, %0d) by %0d: (%0d, %0d), expected (%f, %f)",
             x_v[index],
             y_v[index],
             phase_v[index],
             out_x,
             out_y,
             first_v[index],
             second_v[index]
             ));
      end
    end else begin
      error = distance(real'(out_x), clip(first_v[index]));
      if (error > worst_magnitude) begin
        worst_magnitude = error;
      end
      if (error > MagnitudeBound) begin
        fail($sformatf(
             "magnitude of (%0d, %0d): %0d, expected %f",
             x_v[index],
             y_v[index],
             out_x,
             first_v[index]
             ));
      end

      // the angle of a zero vector is not defined
      if (first_v[index] > 0.0) begin
        angle_error = real'(out_phase) - second_v[index];
        if (angle_error > PhaseSteps / 2) begin
          angle_error -= PhaseSteps;
        end
        if (angle_error < -(PhaseSteps / 2.0)) begin
          angle_error += PhaseSteps;
        end
        angle_error = distance(angle_error, 0.0);
        bound = AngleBound + AngleScale / first_v[index];
        if (angle_error / bound > worst_angle) begin
          worst_angle = angle_error / bound;
        end
        if (angle_error > bound) begin
          fail($sformatf(
               "angle of (%0d, %0d): %0d, expected %f",
               x_v[index],
               y_v[index],
               out_phase,
               second_v[index]
               ));
        end
      end
    end
  endtask

  task automatic drive_next();
    in_valid  = 1'b0;
    in_vector = 1'b0;
    in_x      = '0;
    in_y      = '0;
    in_phase  = '0;
    in_tag    = '0;
    if (next_issue < count && $urandom_range(99, 0) < ValidPercent) begin
      in_valid                = 1'b1;
      in_vector               = mode_v[next_issue] == 1;
      in_x                    = InW'(x_v[next_issue]);
      in_y                    = InW'(y_v[next_issue]);
      in_phase                = ff_pkg::ff_phase_t'(phase_v[next_issue]);
      in_tag                  = TagW'(next_issue);
      issue_cycle[next_issue] = cycle;
      next_issue++;
    end
  endtask

  initial begin
    errors_o = 0;
    done_o = 1'b0;
    count = 0;
    next_issue = 0;
    next_expected = 0;
    cycle = 0;
    worst_rotate = 0.0;
    worst_magnitude = 0.0;
    worst_angle = 0.0;
    in_valid = 1'b0;
    in_vector = 1'b0;
    in_x = '0;
    in_y = '0;
    in_phase = '0;
    in_tag = '0;
    load_vectors();

    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk_i);
    rst_n = 1'b1;

    while (next_expected < count && errors_o < 100) begin
      @(negedge clk_i);
      cycle++;
      check_output();

      if (cycle == ResetAt) begin
        // reset in mid-stream drops what is in flight, inputs in reset are ignored
        rst_n = 1'b0;
        #1;
        if (out_valid !== 1'b0) begin
          fail("out_valid survived the reset");
        end
        for (int k = 0; k < 3; k++) begin
          in_valid = 1'b1;
          in_tag   = TagW'(next_expected);
          @(negedge clk_i);
          cycle++;
          if (out_valid !== 1'b0) begin
            fail("out_valid high in reset");
          end
        end
        rst_n = 1'b1;
        next_issue = next_expected;
      end

      drive_next();
    end

    @(negedge clk_i);
    $display(
        "cordic %0d to %0d bits: %0d vectors, worst rotate %f, magnitude %f, angle %f of bound",
        InW, OutW, count, worst_rotate, worst_magnitude, worst_angle);
    done_o = 1'b1;
  end

endmodule
