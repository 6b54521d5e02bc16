package ff_ingress_pkg;

  // chain word and index
  localparam int unsigned ChainW = 18;
  localparam int unsigned ChainIndexW = 39;
  localparam int unsigned MaxDecStages = 6;
  localparam int unsigned NumHbStages = 6;

  typedef logic signed [ChainW-1:0] ff_chain_word_t;

  typedef struct packed {
    ff_chain_word_t im;
    ff_chain_word_t re;
  } ff_iq18_t;

  typedef logic [ChainIndexW-1:0] ff_chain_idx_t;

  // validity flags travelling with a chain sample
  typedef struct packed {
    logic fresh;
    logic start;
    logic dirty;
  } ff_chain_flags_t;

  // block floating point decision, carried through the search stage
  typedef struct packed {
    logic [ff_pkg::SampleIndexW:0] ssb_index;
    logic emit;
    logic bad;
    ff_pkg::ff_bexp_t exp;
  } ff_bfp_meta_t;

  // input pacing in cycles per beat
  localparam int unsigned GuardCycles = 12;

  function automatic logic [3:0] read_interval(logic [2:0] dec_stages);
    case (dec_stages)
      3'd0: return 4'd12;
      3'd1: return 4'd6;
      default: return 4'd3;
    endcase
  endfunction

  function automatic logic [3:0] sample_spacing(logic [2:0] dec_stages);
    case (dec_stages)
      3'd0: return 4'd6;
      3'd1: return 4'd3;
      default: return 4'd1;
    endcase
  endfunction

  // group delay of the chain in input samples
  function automatic logic [15:0] group_delay(logic [2:0] dec_stages);
    case (dec_stages)
      3'd0: return 16'd0;
      3'd1: return 16'd27;
      3'd2: return 16'd61;
      3'd3: return 16'd125;
      3'd4: return 16'd253;
      3'd5: return 16'd509;
      3'd6: return 16'd1021;
      default: return 16'd0;
    endcase
  endfunction

  // lead in input samples from run to the first whole block with a known exponent
  function automatic logic [23:0] warmup_samples(logic [2:0] dec_stages);
    logic [23:0] block;
    block = 24'd256 << dec_stages;
    return block + {7'd0, group_delay(dec_stages), 1'b0};
  endfunction

endpackage
