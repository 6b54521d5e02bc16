package ff_pss_pkg;

  // sizes
  localparam int unsigned NumNid2 = 3;
  localparam int unsigned Nid2W = 2;
  localparam int unsigned NumHyp = 5;
  localparam int unsigned HypW = 3;
  localparam int unsigned CenterHyp = 2;
  localparam int unsigned NumLags = 128;
  localparam int unsigned LagsPerBeat = 8;
  localparam int unsigned LagGroups = NumLags / LagsPerBeat;
  localparam int unsigned GroupW = 4;
  localparam int unsigned BlockSamples = 128;
  localparam int unsigned BlockSampleW = 7;
  localparam int unsigned SlotCount = 4;
  localparam int unsigned SlotW = 2;
  localparam int unsigned BlockNumW = ff_pkg::SampleIndexW - BlockSampleW;
  // clip loss of a sample in 1/128 of its amplitude, summed over at most 128 samples
  localparam int unsigned ClipUnit = 128;
  localparam int unsigned ClipLossW = 14;

  // numeric formats
  localparam int unsigned PowerW = 32;
  localparam int unsigned PowerExpW = 6;
  localparam int unsigned TableW = 12;
  localparam int unsigned ForwardGainShift = 6;
  localparam int unsigned ProductShiftBias = 4;
  localparam int unsigned MaxFrameExp = 54;

  typedef logic [PowerW-1:0] ff_pss_power_t;
  typedef logic [PowerExpW-1:0] ff_pss_exp_t;
  typedef logic [HypW-1:0] ff_pss_hyp_t;
  typedef logic [Nid2W-1:0] ff_pss_nid2_t;
  typedef logic [BlockNumW-1:0] ff_pss_block_t;
  typedef logic [ClipLossW-1:0] ff_pss_clip_loss_t;

  typedef struct packed {
    logic signed [TableW-1:0] im;
    logic signed [TableW-1:0] re;
  } ff_iq12_t;

  typedef ff_pkg::ff_clip_t [BlockSamples-1:0] ff_pss_clips_t;

  // clip fields of a frame, sample n of a block in field n, and the clip loss of the first block
  typedef struct packed {
    ff_pss_clip_loss_t loss_prev;
    ff_pss_clips_t prev;
    ff_pss_clips_t cur;
  } ff_pss_frame_clip_t;

  // a processed block waiting for its forward frames
  typedef struct packed {
    ff_pss_block_t block;
    ff_pkg::ff_bexp_t exp_prev;
    ff_pkg::ff_bexp_t exp_cur;
    ff_pss_frame_clip_t clip;
  } ff_pss_block_entry_t;

  // what the result side keeps of a block in the engine
  typedef struct packed {
    ff_pkg::ff_sidx_t   index;
    ff_pss_frame_clip_t clip;
  } ff_pss_block_info_t;

  // engine frame tag
  typedef struct packed {
    logic antenna;
    ff_pss_nid2_t nid2;
    ff_pss_hyp_t hyp;
  } ff_pss_tag_t;

  // one beat per 8 lags of one block and N_ID2, power P means P x 4^exp
  typedef struct packed {
    ff_pkg::ff_sidx_t index;
    ff_pss_nid2_t nid2;
    logic [GroupW-1:0] group;
    logic last;
    ff_pss_clip_loss_t [LagsPerBeat-1:0] clip_loss;
    ff_pss_exp_t exp;
    ff_pss_power_t [LagsPerBeat-1:0] power;
    ff_pss_hyp_t [LagsPerBeat-1:0] hyp;
  } ff_pss_out_t;

  // loss 128 - (128 >> c) of a sample of clip depth c, in 1/128 of its amplitude
  function automatic logic [6:0] sample_clip_loss(ff_pkg::ff_clip_t clip);
    logic [7:0] kept;
    kept = 8'(ClipUnit) >> clip;
    return 7'(8'(ClipUnit) - kept);
  endfunction

  // clip loss of a whole block, for the checks of the collector and the result side
  function automatic int unsigned fields_loss(ff_pss_clips_t clips);
    int unsigned sum;
    sum = 0;
    for (int n = 0; n < BlockSamples; n++) begin
      sum += int'(sample_clip_loss(clips[n]));
    end
    return sum;
  endfunction

endpackage
