#!/usr/bin/env bash
# usage: pnr.sh BUILD_DIR CONFIG TOP [TOP...]
# synthesizes each block, lays it out with the stock flow and checks the routed netlist
set -u
build=$1 config=$2
shift 2
tops=("$@")

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/.." && pwd)
mkdir -p "$build"
build=$(cd "$build" && pwd)
cores=${PNR_CORES:-$(nproc)}

"$here/synth.sh" "$build/synth" "$config" "${tops[@]}"
synth_status=$?
if [ $synth_status -ge 2 ]; then
  echo "pnr.sh: synthesis did not finish" >&2
fi

summary=$build/summary.txt
printf '%-12s %8s %9s %9s %9s %9s %9s %7s %8s %8s\n' \
  top cells setup_wc hold_wc setup_bc hold_bc drc opens eqcheck minutes > "$summary"
status=0

for top in "${tops[@]}"; do
  netlist=$build/synth/$top/$top.v
  work=$build/$top
  if [ ! -s "$netlist" ]; then
    printf '%-12s no netlist\n' "$top" >> "$summary"
    status=1
    continue
  fi
  rm -rf "$work"
  mkdir -p "$work"

  start=$(date +%s)
  make -f "$FLOW_HOME/Makefile" \
    DESIGN_CONFIG="$root/syn/config.mk" \
    WORK_HOME="$work" \
    DESIGN_NAME="$top" \
    SYNTH_NETLIST_FILES="$netlist" \
    OPENROAD_EXE="$(command -v laypnr)" \
    NUM_CORES="$cores" \
    finish > "$work/flow.log" 2>&1
  rc=$?
  minutes=$(( ($(date +%s) - start + 59) / 60 ))

  checks=$work/logs/asap7/$top/base/6_report.log
  if [ $rc -ne 0 ] || ! grep -q '^hfps_check ' "$checks" 2>/dev/null; then
    printf '%-12s flow failed (exit %s), see %s\n' "$top" "$rc" "$work/flow.log" >> "$summary"
    status=1
    continue
  fi
  value() { awk -v key="$1" '$1 == "hfps_check" && $2 == key {print $3}' "$checks" | tail -1; }
  cells=$(value cells)
  setup_wc=$(value setup_WC) hold_wc=$(value hold_WC)
  setup_bc=$(value setup_BC) hold_bc=$(value hold_BC)
  opens=$(value opens)
  drc=$(grep -o 'Number of violations = [0-9]*' "$work/logs/asap7/$top/base/5_2_route.log" | tail -1 | grep -o '[0-9]*$')
  [ -z "$drc" ] && drc="?"

  "$here/eqcheck.sh" "$work/eqcheck" "$config" "$top" "$work/results/asap7/$top/base/6_final.v" \
    "$build/synth/$top/stages" "$build/synth/files.f" > "$work/eqcheck.log" 2>&1
  eq_rc=$?
  case $eq_rc in
    0) eq=pass ;;
    1) eq=differ ;;
    *) eq="none($eq_rc)" ;;
  esac

  printf '%-12s %8s %9s %9s %9s %9s %9s %7s %8s %8s\n' \
    "$top" "$cells" "$setup_wc" "$hold_wc" "$setup_bc" "$hold_bc" "$drc" "$opens" "$eq" "$minutes" >> "$summary"
  for number in "$setup_wc" "$hold_wc" "$setup_bc" "$hold_bc"; do
    if [ -z "$number" ] || awk -v slack="$number" 'BEGIN { exit !(slack < 0) }'; then
      status=1
    fi
  done
  if [ "$drc" != 0 ] || [ "$opens" != 0 ] || [ "$eq" != pass ]; then
    status=1
  fi
done

cat "$summary"
exit $status
