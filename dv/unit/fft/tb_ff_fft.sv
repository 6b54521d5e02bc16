module tb_ff_fft;

  import ff_pkg::*;

  localparam int unsigned NumClients = 2;
  localparam int unsigned MaxFrames = 128;
  localparam int unsigned MaxPhases = 8;
  localparam int unsigned WatchdogCycles = 100000;
  localparam int unsigned ResetDelay = 120;
  localparam int unsigned ResetCycles = 4;
  localparam int unsigned IdleWait = 400;
  localparam int unsigned GapPercent = 25;
  localparam int unsigned FrameLatency = 117;

  logic clk;
  logic rst_n;
  logic [NumClients-1:0] in_valid;
  logic [NumClients-1:0] in_ready;
  ff_fft_beat_t [NumClients-1:0] in_beat;
  logic [NumClients-1:0] out_valid;
  logic [NumClients-1:0] out_ready;
  ff_fft_beat_t out_beat;
  logic idle;
  logic active;

  ff_fft #(
      .NumClients(NumClients)
  ) u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .test_mode_i(1'b0),
      .in_valid_i(in_valid),
      .in_ready_o(in_ready),
      .in_beat_i(in_beat),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_beat_o(out_beat),
      .idle_o(idle),
      .active_o(active)
  );

  // vectors
  int unsigned num_frames;
  int unsigned num_phases;
  int unsigned reset_phase;
  int unsigned frame_phase[MaxFrames];
  int unsigned frame_client[MaxFrames];
  int unsigned frame_tag[MaxFrames];
  int unsigned frame_inverse[MaxFrames];
  int unsigned frame_exp[MaxFrames];
  int unsigned expect_exp[MaxFrames];
  logic [31:0] frame_data[MaxFrames*FftLen];
  logic [31:0] expect_data[MaxFrames*FftLen];
  int unsigned phase_gaps[MaxPhases];
  int unsigned phase_ready[MaxPhases];
  int unsigned phase_frames[MaxPhases];
  int unsigned client_list[NumClients][MaxFrames];
  int unsigned client_count[NumClients];

  // run state
  int unsigned phase;
  logic running;
  int unsigned errors;
  longint unsigned cycle;
  int unsigned checked_frames[MaxPhases];
  int unsigned send_ptr[NumClients];
  int unsigned send_beat[NumClients];
  int unsigned check_ptr[NumClients];
  int unsigned check_beat[NumClients];
  logic owner_active;
  int unsigned owner;
  int unsigned owner_beats;
  int unsigned priority_conflicts;
  longint unsigned start_cycles[MaxFrames];
  int unsigned starts;
  longint unsigned first_output;
  logic output_seen;
  longint unsigned active_cycles;

  task automatic fail(input string reason);
    errors++;
    if (errors <= 10) begin
      $display("ERROR cycle %0d: %s", cycle, reason);
    end
  endtask

  task automatic load_frames(input string name, input logic expected);
    int fd;
    int unsigned count;
    int unsigned phase_value;
    int unsigned client_value;
    int unsigned tag_value;
    int unsigned inverse_value;
    int unsigned exp_value;
    logic [31:0] lane_word[FftLanes];
    int status;
    fd = $fopen(name, "r");
    if (fd == 0) begin
      $display("TEST FAILED cannot open %s", name);
      $finish;
    end
    status = $fscanf(fd, "%d\n", count);
    if (status != 1 || count > MaxFrames) begin
      $display("TEST FAILED bad frame count in %s", name);
      $finish;
    end
    num_frames = count;
    for (int unsigned frame = 0; frame < count; frame++) begin
      status = $fscanf(fd, "%d %d %d %d %d\n", phase_value, client_value, tag_value, inverse_value,
                       exp_value);
      if (status != 5) begin
        $display("TEST FAILED bad header of frame %0d in %s", frame, name);
        $finish;
      end
      if (expected) begin
        expect_exp[frame] = exp_value;
      end else begin
        frame_phase[frame] = phase_value;
        frame_client[frame] = client_value;
        frame_tag[frame] = tag_value;
        frame_inverse[frame] = inverse_value;
        frame_exp[frame] = exp_value;
      end
      for (int unsigned beat = 0; beat < FftBeats; beat++) begin
        status = $fscanf(
            fd,
            "%h %h %h %h %h %h %h %h\n",
            lane_word[0],
            lane_word[1],
            lane_word[2],
            lane_word[3],
            lane_word[4],
            lane_word[5],
            lane_word[6],
            lane_word[7]
        );
        if (status != FftLanes) begin
          $display("TEST FAILED bad beat %0d of frame %0d in %s", beat, frame, name);
          $finish;
        end
        for (int unsigned lane = 0; lane < FftLanes; lane++) begin
          if (expected) begin
            expect_data[frame*FftLen+beat*FftLanes+lane] = lane_word[lane];
          end else begin
            frame_data[frame*FftLen+beat*FftLanes+lane] = lane_word[lane];
          end
        end
      end
    end
    $fclose(fd);
  endtask

  task automatic load_phases(input string name);
    int fd;
    int status;
    fd = $fopen(name, "r");
    if (fd == 0) begin
      $display("TEST FAILED cannot open %s", name);
      $finish;
    end
    status = $fscanf(fd, "%d %d\n", num_phases, reset_phase);
    if (status != 2 || num_phases > MaxPhases || reset_phase + 1 >= num_phases) begin
      $display("TEST FAILED bad phase list in %s", name);
      $finish;
    end
    for (int unsigned index = 0; index < num_phases; index++) begin
      status = $fscanf(fd, "%d %d\n", phase_gaps[index], phase_ready[index]);
      if (status != 2) begin
        $display("TEST FAILED bad phase %0d in %s", index, name);
        $finish;
      end
    end
    $fclose(fd);
  endtask

  function automatic ff_fft_beat_t input_beat(input int unsigned frame, input int unsigned beat);
    ff_fft_beat_t value;
    logic [FftLanes-1:0][31:0] lanes;
    value.tag = FftTagW'(frame_tag[frame]);
    value.inverse = frame_inverse[frame] != 0;
    value.exp = ff_fexp_t'(frame_exp[frame]);
    value.last = beat == FftBeats - 1;
    for (int unsigned lane = 0; lane < FftLanes; lane++) begin
      lanes[lane] = frame_data[frame*FftLen+beat*FftLanes+lane];
    end
    value.data = lanes;
    return value;
  endfunction

  // clock and watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("TEST FAILED watchdog after %0d cycles in phase %0d", cycle, phase);
      $finish;
    end
  end

  // client drivers
  always @(posedge clk) begin
    for (int unsigned client = 0; client < NumClients; client++) begin
      int unsigned pointer;
      int unsigned beat;
      int unsigned frame;
      logic accepted;
      pointer = send_ptr[client];
      beat = send_beat[client];
      accepted = in_valid[client] && in_ready[client];
      if (!rst_n) begin
        // a frame may be offered while reset is still asserted, but not taken
        while (pointer < client_count[client] && frame_phase[client_list[client][pointer]] < phase)
        begin
          pointer++;
        end
        beat  = 0;
        frame = (pointer < client_count[client]) ? client_list[client][pointer] : 0;
        if (running && pointer < client_count[client] && frame_phase[frame] == phase) begin
          in_valid[client] <= 1'b1;
          in_beat[client]  <= input_beat(frame, 0);
        end else begin
          in_valid[client] <= 1'b0;
        end
      end else begin
        if (accepted) begin
          beat++;
          if (beat == FftBeats) begin
            beat = 0;
            pointer++;
          end
        end
        // frames of a phase cut short by reset are dropped
        while (pointer < client_count[client] && frame_phase[client_list[client][pointer]] < phase)
        begin
          pointer++;
          beat = 0;
        end
        frame = (pointer < client_count[client]) ? client_list[client][pointer] : 0;
        if (in_valid[client] && !accepted) begin
          in_valid[client] <= 1'b1;
        end else if (running && pointer < client_count[client] && frame_phase[frame] == phase) begin
          if (phase_gaps[phase] != 0 && $urandom_range(99) < GapPercent) begin
            in_valid[client] <= 1'b0;
          end else begin
            in_valid[client] <= 1'b1;
            in_beat[client]  <= input_beat(frame, beat);
          end
        end else begin
          in_valid[client] <= 1'b0;
        end
      end
      send_ptr[client]  <= pointer;
      send_beat[client] <= beat;
    end
  end

  // output ready
  always @(posedge clk) begin
    for (int unsigned client = 0; client < NumClients; client++) begin
      out_ready[client] <= $urandom_range(99) < phase_ready[phase];
    end
  end

  // input monitor, frame ownership and priority
  always @(posedge clk) begin
    if (rst_n) begin
      for (int unsigned client = 0; client < NumClients; client++) begin
        if (in_valid[client] && in_ready[client]) begin
          if (owner_active && owner != client) begin
            fail($sformatf("client %0d entered a frame of client %0d", client, owner));
          end
          if (!owner_active) begin
            for (int unsigned other = 0; other < client; other++) begin
              if (in_valid[other]) begin
                fail($sformatf("client %0d started ahead of client %0d", client, other));
              end
            end
            for (int unsigned other = client + 1; other < NumClients; other++) begin
              if (in_valid[other]) begin
                priority_conflicts++;
              end
            end
            if (phase == 0 && starts < MaxFrames) begin
              start_cycles[starts] <= cycle;
              starts <= starts + 1;
            end
          end
          owner = client;
          owner_beats++;
          owner_active = owner_beats != FftBeats;
          if (owner_beats == FftBeats) begin
            owner_beats = 0;
          end
        end
      end
    end else begin
      owner_active = 1'b0;
      owner_beats  = 0;
    end
  end

  // output checker
  always @(posedge clk) begin
    if (rst_n) begin
      for (int unsigned client = 0; client < NumClients; client++) begin
        if (out_valid[client] && out_ready[client]) begin
          int unsigned pointer;
          int unsigned beat;
          int unsigned frame;
          logic [FftLanes-1:0][31:0] lanes;
          lanes = out_beat.data;
          pointer = check_ptr[client];
          beat = check_beat[client];
          if (pointer >= client_count[client]) begin
            fail($sformatf("unexpected output for client %0d", client));
          end else begin
            frame = client_list[client][pointer];
            if (out_beat.tag != FftTagW'(frame_tag[frame])
                || out_beat.inverse != (frame_inverse[frame] != 0)
                || out_beat.exp != ff_fexp_t'(expect_exp[frame])
                || out_beat.last != (beat == FftBeats - 1)) begin
              fail($sformatf(
                   "frame %0d beat %0d: tag %0d inverse %0d exp %0d last %0d",
                   frame,
                   beat,
                   out_beat.tag,
                   out_beat.inverse,
                   out_beat.exp,
                   out_beat.last
                   ));
            end
            for (int unsigned lane = 0; lane < FftLanes; lane++) begin
              if (lanes[lane] !== expect_data[frame*FftLen+beat*FftLanes+lane]) begin
                fail($sformatf(
                     "frame %0d bin %0d: got %h expected %h",
                     frame,
                     beat * FftLanes + lane,
                     lanes[lane],
                     expect_data[frame*FftLen+beat*FftLanes+lane]
                     ));
              end
            end
            beat++;
            if (beat == FftBeats) begin
              beat = 0;
              pointer++;
              checked_frames[frame_phase[frame]] <= checked_frames[frame_phase[frame]] + 1;
            end
          end
          check_ptr[client]  <= pointer;
          check_beat[client] <= beat;
        end
      end
      if (out_valid != '0 && !output_seen) begin
        output_seen  <= 1'b1;
        first_output <= cycle;
      end
      if (idle && in_valid == '0 && active) begin
        fail("clock enable on while idle");
      end
      if (active) begin
        active_cycles <= active_cycles + 1;
      end
    end else begin
      if (in_ready != '0 || out_valid != '0) begin
        fail("handshake offered during reset");
      end
    end
  end

  // phases
  initial begin
    string vectors;
    logic  drained;
    errors = 0;
    cycle = 0;
    phase = 0;
    running = 1'b0;
    rst_n = 1'b0;
    owner_active = 1'b0;
    owner = 0;
    owner_beats = 0;
    priority_conflicts = 0;
    starts = 0;
    output_seen = 1'b0;
    first_output = 0;
    active_cycles = 0;
    in_valid = '0;
    in_beat = '0;
    out_ready = '0;
    for (int unsigned client = 0; client < NumClients; client++) begin
      send_ptr[client] = 0;
      send_beat[client] = 0;
      check_ptr[client] = 0;
      check_beat[client] = 0;
      client_count[client] = 0;
    end
    if (!$value$plusargs("vectors=%s", vectors)) begin
      $display("TEST FAILED no +vectors= directory given");
      $finish;
    end
    load_frames({vectors, "/frames.txt"}, 1'b0);
    load_frames({vectors, "/expected.txt"}, 1'b1);
    load_phases({vectors, "/phases.txt"});
    for (int unsigned index = 0; index < MaxPhases; index++) begin
      phase_frames[index]   = 0;
      checked_frames[index] = 0;
    end
    for (int unsigned frame = 0; frame < num_frames; frame++) begin
      client_list[frame_client[frame]][client_count[frame_client[frame]]] = frame;
      client_count[frame_client[frame]]++;
      phase_frames[frame_phase[frame]]++;
    end

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    while (phase < num_phases) begin
      running = 1'b1;
      if (phase == reset_phase) begin
        // reset in mid-traffic, then offer a frame in the first cycle after it
        repeat (ResetDelay) @(negedge clk);
        if (idle) begin
          fail("reset phase found the engine idle");
        end
        running = 1'b0;
        rst_n   = 1'b0;
        repeat (ResetCycles) @(negedge clk);
        for (int unsigned client = 0; client < NumClients; client++) begin
          check_ptr[client] = 0;
          while (check_ptr[client] < client_count[client]
                 && frame_phase[client_list[client][check_ptr[client]]] <= phase) begin
            check_ptr[client]++;
          end
          check_beat[client] = 0;
        end
        phase   = phase + 1;
        running = 1'b1;
        @(negedge clk);
        rst_n = 1'b1;
        @(negedge clk);
        if (!idle) begin
          fail("engine not idle after reset");
        end
      end
      while (checked_frames[phase] < phase_frames[phase]) begin
        @(negedge clk);
      end
      running = 1'b0;
      drained = 1'b0;
      for (int unsigned wait_cycle = 0; wait_cycle < IdleWait && !drained; wait_cycle++) begin
        @(negedge clk);
        drained = idle;
      end
      if (!drained) begin
        fail($sformatf("engine not idle after phase %0d", phase));
      end
      if (phase == 0) begin
        for (int unsigned index = 1; index < starts; index++) begin
          if (start_cycles[index] - start_cycles[index-1] != FftBeats) begin
            fail($sformatf(
                 "frame %0d started %0d cycles after the previous one",
                 index,
                 start_cycles[index] - start_cycles[index-1]
                 ));
          end
        end
        if (first_output - start_cycles[0] != FrameLatency) begin
          fail($sformatf(
               "first frame took %0d cycles from first beat in to first beat out",
               first_output - start_cycles[0]
               ));
        end
        if (starts != phase_frames[0]) begin
          fail($sformatf("%0d frame starts seen in the throughput phase", starts));
        end
      end
      $display("phase %0d done at cycle %0d, %0d frames", phase, cycle, phase_frames[phase]);
      phase = phase + 1;
    end

    if (priority_conflicts == 0) begin
      fail("no frame boundary with two clients waiting");
    end
    $display("%0d frames, %0d cycles, %0d with a clock enable, %0d priority conflicts", num_frames,
             cycle, active_cycles, priority_conflicts);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED %0d errors", errors);
    end
    $finish;
  end

endmodule
