#!/usr/bin/env bash
# usage: synth.sh BUILD_DIR CONFIG TOP [TOP...]
# CONFIG is default or 16k; each top gets BUILD_DIR/TOP with netlist, stages and reports
set -u
build=$1 config=$2
shift 2
tops=("$@")

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/.." && pwd)
. "$here/inputs.sh"
threads=${SYNTH_THREADS:-4}
clock_name=clk_i
clock_period=1667
units="hfps_clocks hfps_regs hfps_pwr hfps_mport hfps_ingest hfps_build hfps_cube hfps_pcache hfps_dist hfps_max hfps_topk hfps_seq hfps_out"

defines=$(config_defines "$config") || exit 2
if ! command -v gatesyn > /dev/null; then
  echo "synth.sh: gatesyn is not on PATH" >&2
  exit 2
fi
if [ ${#tops[@]} -eq 0 ]; then
  echo "synth.sh: no top given" >&2
  exit 2
fi

mkdir -p "$build"
build=$(cd "$build" && pwd)

# a copy of the sources, so that later checks read what was synthesized
rm -rf "$build/src"
mkdir -p "$build/src"
cp -r "$root/rtl" "$build/src/"
write_file_list "$build/src" > "$build/files.f"
write_lib_list > "$build/libs.txt"

summary=$build/summary.txt
printf '%-12s %9s %9s %12s %10s %10s %8s %8s\n' top cells registers area est_slack wns ends_late seconds > "$summary"
status=0

for top in "${tops[@]}"; do
  out=$build/$top
  rm -rf "$out"
  mkdir -p "$out"
  keep=""
  if [ "$top" = hfps_top ]; then
    keep=$units
  fi

  start=$(date +%s)
  gatesyn "$here/synth.tcl" "$top" "$out" "$root/syn/hfps.sdc" "$build/files.f" "$build/libs.txt" \
    "$dont_use" "$defines" "$threads" "$keep" > "$out/synth.log" 2>&1
  rc=$?
  seconds=$(( $(date +%s) - start ))

  note=$(grep -h '\[FLOW-040\]' "$out/synth.log" | tail -1)
  if [ $rc -ne 0 ] || [ -z "$note" ] || [ ! -s "$out/$top.v" ] || [ ! -s "$out/results.txt" ]; then
    printf '%-12s failed (exit %s), see %s\n' "$top" "$rc" "$out/synth.log" >> "$summary"
    status=2
    continue
  fi

  cells=$(awk '$1 == "cells" {print $2}' "$out/results.txt")
  registers=$(awk '$1 == "registers" {print $2}' "$out/results.txt")
  area=$(awk '$1 == "area" {print $2}' "$out/results.txt")
  wns=$(awk '$1 == "worst" && $2 == "slack" {print $3}' "$out/results.txt")
  # the estimate either meets the clock with some time to spare or misses it by some time
  est=$(echo "$note" | sed -n -e 's/.* met with \([0-9.]*\) ps.*/\1/p' -e 's/.* missed by \([0-9.]*\) ps.*/-\1/p' | head -1)
  note_period=$(echo "$note" | sed -n 's/.* the clock of \([0-9.]*\) ps .*/\1/p')

  # every failing endpoint on a line of its own, or the note that there is none
  late=?
  if [ -f "$out/failing_ends.txt" ]; then
    if [ "$(cat "$out/failing_ends.txt")" = "no path is found" ]; then
      late=0
    elif ! grep -q -v -E '^Endpoint .+, slack -?[0-9.]+, from .+$' "$out/failing_ends.txt"; then
      late=$(grep -c . "$out/failing_ends.txt")
    fi
  fi

  for figure in cells registers area est wns late note_period; do
    if ! [[ ${!figure} =~ ^-?[0-9]+(\.[0-9]+)?$ ]]; then
      echo "synth.sh: $top: no figure for $figure" >&2
      printf -v "$figure" '?'
      status=2
    fi
  done

  # exactly one clock, at the period of the requirement
  clocks=$(cat "$out/clocks.txt" 2>/dev/null)
  if [ "$note_period" = "?" ] || [ "$(grep -c . <<< "$clocks")" -ne 1 ] ||
     ! awk -v found="$note_period" -v period="$clock_period" 'BEGIN { exit !(found == period) }' ||
     ! awk -v name="$clock_name" -v period="$clock_period" \
       'NF == 3 && $1 == name && $2 == period + 0 && $3 == name { found = 1 } END { exit !found }' <<< "$clocks"; then
    echo "synth.sh: $top: not timed with $clock_name at $clock_period ps" >&2
    est="$est(clock)"
    status=2
  fi
  printf '%-12s %9s %9s %12s %10s %10s %8s %8s\n' "$top" "$cells" "$registers" "$area" "$est" "$wns" "$late" "$seconds" >> "$summary"

  # units kept apart inside the top
  if [ -n "$keep" ]; then
    awk '/^=== / { module = $2 } $NF == "cells" && module ~ /^hfps_/ && module != "'"$top"'" {
           printf "  %-10s %9s %9s %12s\n", module, $1, "", $2 }' "$out/cells.txt" >> "$summary"
  fi
  if [ "$late" != "?" ] && [ "$late" -gt 0 ] && [ $status -eq 0 ]; then
    status=1
  fi
done

cat "$summary"
exit $status
