package ff_sss_seq_pkg;

  localparam int unsigned LfsrW = 7;
  localparam int unsigned Period = 127;

  typedef logic [LfsrW-1:0] lfsr_t;

  // state bit b holds x(n + b), one step of x0 (taps 4, 0) or x1 (taps 1, 0)
  function automatic lfsr_t step_x0(lfsr_t s);
    return {s[4] ^ s[0], s[LfsrW-1:1]};
  endfunction

  function automatic lfsr_t step_x1(lfsr_t s);
    return {s[1] ^ s[0], s[LfsrW-1:1]};
  endfunction

  // both sequences start from x(0) = 1 and x(1) to x(6) = 0
  function automatic lfsr_t x0_at(int unsigned position);
    lfsr_t s;
    s = lfsr_t'(1);
    for (int unsigned i = 0; i < position; i++) begin
      s = step_x0(s);
    end
    return s;
  endfunction

  function automatic lfsr_t x1_at(int unsigned position);
    lfsr_t s;
    s = lfsr_t'(1);
    for (int unsigned i = 0; i < position; i++) begin
      s = step_x1(s);
    end
    return s;
  endfunction

  // N_ID1 (or a pass number) split into its group of three and the place in the group
  typedef struct packed {
    logic [1:0] group;
    logic [8:0] place;
  } group_t;

  function automatic group_t group_of(logic [8:0] value, int unsigned size);
    group_t split;
    if (value >= 9'(2 * size)) begin
      split.group = 2'd2;
      split.place = value - 9'(2 * size);
    end else if (value >= 9'(size)) begin
      split.group = 2'd1;
      split.place = value - 9'(size);
    end else begin
      split.group = 2'd0;
      split.place = value;
    end
    return split;
  endfunction

endpackage
