#!/usr/bin/env bash
# usage: run.sh BUILD_DIR NETLIST [LIST]
# runs the gate-level list on a synthesized netlist; a line is: NAME TOP SEED [ARGS...]
set -u
out=$1 netlist=$2
list=${3:-dv/gate/tests.list}
sim=${GATE_SIM_SCRIPT:?gate-level simulator script not set}
cells=${FLOW_HOME:?FLOW_HOME not set}/platforms/asap7/verilog/stdcell

if [ ! -s "$netlist" ]; then
  echo "no netlist at $netlist (run make synth first)"
  exit 2
fi

# the package comes from the source copy that was synthesized, beside the netlist
package=$(dirname "$(dirname "$netlist")")/src/rtl/hfps_pkg.sv
if [ ! -s "$package" ]; then
  echo "no synthesized source copy at $package"
  exit 2
fi

mkdir -p "$out"
out=$(cd "$out" && pwd)
files=$out/files.f
{
  echo "$package"
  ls "$cells"/*_RVT_*.v
  echo "$cells/empty.v"
  cat dv/macros.f
  echo "$netlist"
  grep -v -e '^rtl/' -e '^dv/macros/' -e '^-f ' dv/tb/top.f
  ls dv/gate/tb_*.sv
} > "$files"

summary=$out/summary.txt
printf '%-24s %-6s %9s %8s\n' test result cycles seconds > "$summary"
status=0

while read -r name top seed args; do
  case $name in '' | '#'*) continue ;; esac
  log=$out/$name.log
  start=$(date +%s)
  # shellcheck disable=SC2086
  timeout "${GATE_TIMEOUT:-14400}" "$sim" "$out/$name" "$files" "$top" "$seed" $args > "$log" 2>&1
  rc=$?
  seconds=$(( $(date +%s) - start ))
  cycles=$(sed -n 's/.* \([0-9]*\) cycles$/\1/p' "$log" | tail -1)
  if [ $rc -eq 0 ] && grep -q "TEST PASSED" "$log" && ! grep -q "TEST FAILED" "$log"; then
    result=PASS
  else
    result=FAIL
    status=1
  fi
  printf '%-24s %-6s %9s %8s\n' "$name" "$result" "${cycles:-?}" "$seconds" >> "$summary"
  echo "$result $name (${seconds} s, log $log)"
done < "$list"

cat "$summary"
exit $status
