#!/usr/bin/env bash
# usage: elab.sh BUILD_DIR FILELIST TOP
# refuses latches, combinational loops, undriven and multiply driven nets
set -eu
build=$1 files=$2 top=$3
mkdir -p "$build"
gatesyn lint --top "$top" --rules chip --no-latches --blackbox hfps_clkgate \
  --ours syn/macro_stubs.sv --empty-blackboxes -f "$files" 2>&1 | tee "$build/elab.log"
exit "${PIPESTATUS[0]}"
