package ff_phasor_pkg;

  localparam int unsigned IndexW = 10;
  localparam int unsigned TrigW = ff_fine_sync_tables_pkg::SineW;

  typedef logic signed [TrigW-1:0] trig_t;

  typedef struct packed {
    trig_t re;
    trig_t im;
  } phasor_t;

  // cos + j sin of 2 pi index / 1024 from the quarter-wave table
  function automatic phasor_t phasor(logic [IndexW-1:0] index);
    logic [1:0] quarter;
    logic [8:0] offset;
    trig_t rising;
    trig_t falling;
    phasor_t result;
    quarter = index[IndexW-1-:2];
    offset  = {1'b0, index[7:0]};
    rising  = trig_t'(ff_fine_sync_tables_pkg::quarter_sine(offset));
    falling = trig_t'(ff_fine_sync_tables_pkg::quarter_sine(9'd256 - offset));
    case (quarter)
      2'd0: begin
        result.im = rising;
        result.re = falling;
      end
      2'd1: begin
        result.im = falling;
        result.re = -rising;
      end
      2'd2: begin
        result.im = -rising;
        result.re = -falling;
      end
      default: begin
        result.im = -falling;
        result.re = rising;
      end
    endcase
    return result;
  endfunction

endpackage
