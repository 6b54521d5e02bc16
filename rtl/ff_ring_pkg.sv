package ff_ring_pkg;

  localparam int unsigned BlockW = ff_pkg::SampleIndexW - ff_pkg::BlockLenW;
  localparam int unsigned BankDepth = ff_pkg::RingWords / 2;
  localparam int unsigned BankAddrW = ff_pkg::RingWordsW - 1;
  localparam int unsigned LaneW = 2 * ff_pkg::RingSampleW;
  localparam int unsigned WordW = ff_pkg::WordSamples * LaneW;

  typedef logic [BlockW-1:0] ff_block_t;
  typedef logic [ff_pkg::RingBlocksW:0] ff_block_count_t;
  typedef logic [WordW-1:0] ff_ring_word_t;

  function automatic ff_block_t block_of(ff_pkg::ff_sidx_t index);
    return BlockW'(index >> ff_pkg::BlockLenW);
  endfunction

  // a comes before b, by the sign of the wrapped difference
  function automatic logic index_before(ff_pkg::ff_sidx_t a, ff_pkg::ff_sidx_t b);
    ff_pkg::ff_sidx_t difference;
    difference = a - b;
    return difference[ff_pkg::SampleIndexW-1];
  endfunction

endpackage
