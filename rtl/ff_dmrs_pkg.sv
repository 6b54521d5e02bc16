package ff_dmrs_pkg;

  localparam int unsigned NumHyp = 8;
  localparam int unsigned WaitW = 5;
  localparam int unsigned DrainCycles = 16;
  localparam int unsigned OwnDrainCycles = 20;
  localparam int unsigned OwnSkip = 7;

  typedef enum logic [3:0] {
    StIdle,
    StSetup,
    StScan,
    StScanDrain,
    StPilot,
    StPilotDrain,
    StOwn,
    StOwnDrain,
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
