package hfps_seq_pkg;

  import hfps_pkg::*;

  typedef enum logic [4:0] {
    StIdle,
    StClear,
    StClearWait,
    StBuild,
    StFence,
    StOutCmd,
    StIterate,
    StWalk,
    StFlush,
    StFlushWait,
    StPaused,
    StDrop,
    StDropWait,
    StGroupCmd,
    StGroup,
    StFinish,
    StCpl,
    StCplWait,
    StDrain,
    StDrainClear,
    StDrainWait
  } state_e;

  // the drop after grouping reports the finish phase
  function automatic phase_e phase_of(state_e state, logic group_pending);
    unique case (state)
      StIdle: return PhaseIdle;
      StClear, StClearWait: return PhaseClear;
      StBuild, StFence, StOutCmd: return PhaseBuild;
      StIterate, StWalk, StFlush, StFlushWait, StPaused: return PhaseSample;
      StDrop, StDropWait: return group_pending ? PhaseGroup : PhaseFinish;
      StGroupCmd, StGroup: return PhaseGroup;
      StDrain, StDrainClear, StDrainWait: return PhaseDrain;
      default: return PhaseFinish;
    endcase
  endfunction

endpackage
