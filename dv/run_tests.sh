#!/usr/bin/env bash
# runs every line of the given test lists; a line is: NAME TOP FILELIST SEED [ARGS...]
set -u
sim=${SIM_SCRIPT:?simulator script not set}
out=${BUILD_DIR:-build}/tests
jobs=${JOBS:-$(nproc)}
known=${KNOWN_ISSUES:-doc/known_issues.txt}
mkdir -p "$out"
grep -hv '^\s*#' "$@" | grep -v '^\s*$' > "$out/list.txt"
rm -f "$out/times.txt" "$out/results.txt" "$out/status.txt"

# the simulator script builds each testbench once for the lines that share its file list, top and
# build options, runs every line on that build and prints NAME STATUS SECONDS for each line, where
# STATUS is the exit code of the run; a failed build gives every line that needs it a failing status
"$sim" --list "$out" "$jobs" "${TEST_TIMEOUT:-1800}" "$out/list.txt" > "$out/status.txt"
times > "$out/processor.times"

while read -r name _; do
  status=$(awk -v name="$name" '$1 == name { print $2 }' "$out/status.txt")
  log=$out/$name.log
  if [ "$status" = 0 ] && grep -q "TEST PASSED" "$log" && ! grep -q "TEST FAILED" "$log"; then
    echo "PASS $name"
  else
    echo "FAIL $name"
  fi
  awk -v name="$name" '$1 == name { print name, $3 }' "$out/status.txt" >> "$out/times.txt"
done < "$out/list.txt" | tee "$out/results.txt"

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

# the whole simulator run is timed exactly, while the times of single tests are sampled
tail -1 "$out/processor.times" | awk '{ gsub(/[ms]/, " "); printf "processor time of the tests: %.1f min\n", ($1 * 60 + $2 + $3 * 60 + $4) / 60 }'
[ "$failed" -eq 0 ]
