module ff_tb_axis_source #(
    parameter type axis_req_t = ff_pkg::ff_axis_req_t,
    parameter type axis_rsp_t = ff_pkg::ff_axis_rsp_t
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  longint unsigned cycle_i,
    output axis_req_t       req_o,
    input  axis_rsp_t       rsp_i
);
  import ff_tb_pkg::*;

  localparam int unsigned DataW = $bits(axis_req_t) - 1;

  logic [DataW-1:0] beats[];
  logic [DataW-1:0] staged[$];
  longint unsigned accept_cycle[];
  int unsigned num_beats = 0;
  int unsigned next_beat = 0;

  // rate control
  bit running = 0;
  int unsigned interval = 3;
  int unsigned depth = 1;
  int unsigned idle_percent = 0;
  int unsigned credit = 0;
  int seed = 1;

  int unsigned flood_left = 0;
  bit flood_restarts_rate = 0;
  longint unsigned flood_last_cycle = 0;
  bit presenting = 0;

  // deterministic random numbers from this model's own seed
  function automatic int unsigned draw(int unsigned range);
    int value;
    value = $random(seed);
    if (range == 0) return 0;
    return $unsigned(value) % range;
  endfunction

  function automatic bit chance(int unsigned percent);
    return draw(100) < percent;
  endfunction

  task automatic load(input string path);
    int fd;
    int code;
    logic [DataW-1:0] word;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      tb_error($sformatf("cannot open beat file %s", path));
      return;
    end
    while (!$feof(
        fd
    )) begin
      code = $fscanf(fd, "%h\n", word);
      if (code != 1) break;
      staged.push_back(word);
    end
    $fclose(fd);
    num_beats = staged.size();
    beats = new[num_beats];
    accept_cycle = new[num_beats];
    for (int i = 0; i < num_beats; i++) beats[i] = staged[i];
    staged.delete();
    next_beat = 0;
    if (num_beats == 0) tb_error($sformatf("beat file %s is empty", path));
  endtask

  // interval in cycles per beat on average, bursts of at most depth beats
  task automatic configure(input int unsigned beat_interval, input int unsigned burst_depth,
                           input int unsigned idle, input int stream_seed);
    interval = (beat_interval == 0) ? 1 : beat_interval;
    depth = (burst_depth == 0) ? 1 : burst_depth;
    idle_percent = idle;
    seed = stream_seed;
  endtask

  task automatic start();
    running = 1;
  endtask

  task automatic stop();
    running = 0;
  endtask

  // back-to-back beats beyond the rate limit
  task automatic flood(input int unsigned count);
    flood_left = count;
  endtask

  // back-to-back beats, after which the next beat follows the last one by the full interval
  task automatic burst(input int unsigned count);
    flood_left = count;
    flood_restarts_rate = 1;
  endtask

  function automatic bit flooding();
    return flood_left != 0;
  endfunction

  task automatic rewind();
    next_beat = 0;
    credit = 0;
  endtask

  function automatic bit finished();
    return next_beat >= num_beats;
  endfunction

  function automatic longint unsigned samples_sent();
    return 2 * longint'(next_beat);
  endfunction

  // cycle in which the beat holding an input sample was accepted
  function automatic longint unsigned sample_cycle(longint unsigned sample);
    longint unsigned beat;
    beat = sample / 2;
    if (beat >= next_beat) return 0;
    return accept_cycle[beat];
  endfunction

  task automatic wait_samples(input longint unsigned count);
    while (samples_sent() < count && !finished()) @(posedge clk_i);
  endtask

  // beat presentation
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      presenting <= 0;
      req_o <= '0;
    end else begin
      bit take;
      take = presenting && rsp_i.tready;
      if (take) begin
        accept_cycle[next_beat] = cycle_i;
        next_beat = next_beat + 1;
      end
      if (credit < interval * depth) credit = credit + 1;
      if ((!presenting || take) && running && next_beat < num_beats && flood_left > 0) begin
        flood_left = flood_left - 1;
        if (flood_left == 0 && flood_restarts_rate) begin
          credit = 0;
          flood_restarts_rate = 0;
          flood_last_cycle = cycle_i + 1;
        end
        presenting   <= 1;
        req_o.tvalid <= 1'b1;
        req_o.tdata  <= beats[next_beat];
      end else if ((!presenting || take) && running && next_beat < num_beats && credit >= interval &&
                   !chance(
              idle_percent
          )) begin
        credit = credit - interval;
        presenting   <= 1;
        req_o.tvalid <= 1'b1;
        req_o.tdata  <= beats[next_beat];
      end else if (!presenting || take) begin
        presenting   <= 0;
        req_o.tvalid <= 1'b0;
        req_o.tdata  <= {(DataW / 32) {32'hdead_beef}};
      end
    end
  end

endmodule
