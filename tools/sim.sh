#!/usr/bin/env bash
# usage: sim.sh BUILD_DIR FILELIST TOP SEED [ARGS...]
set -u
build=$1 files=$2 top=$3 seed=$4
shift 4
mkdir -p "$build"
# one simulation thread and one build thread, because tests run side by side and the extra threads
# cost processor time under load (45 to 65 % more in two top-level tests)
exec poppy sim --threads 1 --build-threads 1 -f "$files" --top "$top" --seed "$seed" "$@"
