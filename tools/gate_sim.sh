#!/usr/bin/env bash
# usage: gate_sim.sh BUILD_DIR FILELIST TOP SEED [ARGS...]
# netlist simulation with zero-delay cell models: specify blocks and timing checks are off
set -u
build=$1 files=$2 top=$3 seed=$4
shift 4
mkdir -p "$build"
exec poppy sim -nospecify -f "$files" --top "$top" --seed "$seed" "$@"
