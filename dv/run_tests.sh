#!/usr/bin/env bash
# runs every line of the given test lists; a line is: NAME TOP FILELIST SEED [ARGS...]
set -u
sim=${SIM_SCRIPT:?simulator script not set}
out=${BUILD_DIR:-build}/tests
jobs=${JOBS:-$(nproc)}
known=${KNOWN_ISSUES:-doc/known_issues.txt}
mkdir -p "$out"
grep -hv '^\s*#' "$@" | grep -v '^\s*$' > "$out/list.txt"

run_one() {
  local name=$1 top=$2 files=$3 seed=$4
  shift 4
  local log=$out/$name.log
  if timeout "${TEST_TIMEOUT:-1800}" "$sim" "$out/$name" "$files" "$top" "$seed" "$@" > "$log" 2>&1 \
      && grep -q "TEST PASSED" "$log" && ! grep -q "TEST FAILED" "$log"; then
    echo "PASS $name"
  else
    echo "FAIL $name"
  fi
  # processor time of the simulator; times runs in this shell, as a pipeline would see no children
  times > "$out/$name.times"
  tail -1 "$out/$name.times" | awk -v name="$name" '{ gsub(/[ms]/, " "); print name, $1 * 60 + $2 + $3 * 60 + $4 }' \
    >> "$out/times.txt"
}
export -f run_one
export sim out
rm -f "$out/times.txt"

xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _ < "$out/list.txt" | tee "$out/results.txt"

passed=$(grep -c '^PASS' "$out/results.txt")
failed=0
known_failed=0
while read -r status name; do
  [ "$status" = FAIL ] || continue
  if [ -f "$known" ] && grep -q "^test $name " "$known"; then
    known_failed=$((known_failed + 1))
    echo "known failure: $name"
  else
    failed=$((failed + 1))
    echo "failed: $name (log $out/$name.log)"
  fi
done < "$out/results.txt"
echo "$passed passed, $failed failed, $known_failed known failures"
awk '{ total += $2 } END { printf "processor time of the tests: %.1f min\n", total / 60 }' "$out/times.txt"
[ "$failed" -eq 0 ]
