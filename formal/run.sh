#!/usr/bin/env bash
# usage: run.sh BUILD_DIR [NAME...]; runs the default tasks of formal/NAME.sby, all files if none given
set -u
cd "$(dirname "$0")/.."
build=${1:?build folder}
shift
jobs=${JOBS:-$(nproc)}
known=${KNOWN_ISSUES:-doc/known_issues.txt}
names=("$@")
if [ ${#names[@]} -eq 0 ]; then
  for file in formal/*.sby; do
    names+=("$(basename "$file" .sby)")
  done
fi
mkdir -p "$build"

if ! command -v sby > /dev/null; then
  echo "sby not found"
  echo "0 passed, ${#names[@]} failed"
  exit 1
fi

# the files run side by side, each within the task limit, because a file of one or two long tasks
# (regs) would otherwise leave the other cores idle
for name in "${names[@]}"; do
  (
    start=$SECONDS
    rm -rf "$build/$name"_*
    sby -f -j "$jobs" --prefix "$build/$name" "formal/$name.sby" > "$build/$name.log" 2>&1
    echo "$name: $((SECONDS - start)) s"
  ) &
done
wait

# a task passes only on PASS; a failure, an unknown result or a missing status all fail
passed=0
failed=0
known_failed=0
for name in "${names[@]}"; do
  for task in $(sby --dumpdefaults "formal/$name.sby"); do
    status=$(cut -d' ' -f1 "$build/${name}_$task/status" 2>/dev/null)
    if [ "$status" = PASS ]; then
      passed=$((passed + 1))
      echo "PASS ${name}_$task"
    elif [ -f "$known" ] && grep -q "^formal ${name}_$task " "$known"; then
      known_failed=$((known_failed + 1))
      echo "known failure: ${name}_$task (${status:-no status})"
    else
      failed=$((failed + 1))
      echo "FAIL ${name}_$task (${status:-no status}, log $build/${name}_$task/logfile.txt)"
    fi
  done
done
echo "$passed passed, $failed failed, $known_failed known failures"
[ "$failed" -eq 0 ]
