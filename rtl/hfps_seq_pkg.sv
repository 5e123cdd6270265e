package hfps_seq_pkg;

  import hfps_pkg::*;

  // sample slot
  typedef enum logic [4:0] {
    StIdle,
    StClear,
    StClearWait,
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

  // build slot
  typedef enum logic [3:0] {
    BIdle,
    BSerial,
    BClear,
    BClearWait,
    BBuild,
    BFence,
    BHand,
    BDrain,
    BDrainClear,
    BDrainWait,
    BHold
  } bstate_e;

  // the entry clear of the sample slot reports the build phase, and the drop after grouping
  // the finish phase
  function automatic phase_e phase_of(state_e state, logic group_pending);
    unique case (state)
      StIdle: return PhaseIdle;
      StClear, StClearWait, StOutCmd: return PhaseBuild;
      StIterate, StWalk, StFlush, StFlushWait, StPaused: return PhaseSample;
      StDrop, StDropWait: return group_pending ? PhaseGroup : PhaseFinish;
      StGroupCmd, StGroup: return PhaseGroup;
      StDrain, StDrainClear, StDrainWait: return PhaseDrain;
      default: return PhaseFinish;
    endcase
  endfunction

  function automatic phase_e bld_phase_of(bstate_e state);
    unique case (state)
      BIdle: return PhaseIdle;
      BClear, BClearWait: return PhaseClear;
      BBuild, BFence: return PhaseBuild;
      BDrain, BDrainClear, BDrainWait: return PhaseDrain;
      default: return PhaseWait;
    endcase
  endfunction

  // a job waiting in the build slot shows the build phase in the job phase field
  function automatic phase_e job_phase_of(phase_e bld_phase);
    unique case (bld_phase)
      PhaseIdle: return PhaseIdle;
      PhaseClear: return PhaseClear;
      PhaseDrain: return PhaseDrain;
      default: return PhaseBuild;
    endcase
  endfunction

endpackage
