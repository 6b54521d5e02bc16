package ff_dmrs_pkg;

  localparam int unsigned NumHyp = 8;
  localparam int unsigned WaitW = 5;
  localparam int unsigned DrainCycles = 16;

  typedef enum logic [3:0] {
    StIdle,
    StSetup,
    StScan,
    StScanDrain,
    StPilot,
    StPilotDrain,
    StDetect,
    StRatio,
    StVector,
    StRotate,
    StChan,
    StChanDrain,
    StEqual,
    StEqDrain
  } state_e;

endpackage
