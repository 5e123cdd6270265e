# team tools; every command that names them lives here
SIM_SCRIPT := tools/sim.sh
GATE_SIM_SCRIPT := tools/gate_sim.sh
SYN_LINT = gatesyn lint --top $(TOP) --rules chip --no-latches --blackbox hfps_clkgate -f $(1)
ELAB_SCRIPT := tools/elab.sh
SYNTH_SCRIPT := tools/synth.sh
PNR_SCRIPT := tools/pnr.sh
EQ_SCRIPT := tools/eqcheck.sh
