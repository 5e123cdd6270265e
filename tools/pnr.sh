#!/usr/bin/env bash
# usage: pnr.sh BUILD_DIR CONFIG TOP [TOP...]
# synthesizes each block, lays it out with the stock flow and checks the routed netlist
set -u
build=$1 config=$2
shift 2
tops=("$@")

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/.." && pwd)
. "$here/inputs.sh"
cores=${PNR_CORES:-$(nproc)}
clock_name=clk_i
clock_period=1667.000
# ports whose paths the constraints may leave untimed
false_path_ports="rst_ni qreqn_i"

for tool in gatesyn laypnr eqcheck make; do
  if ! command -v "$tool" > /dev/null; then
    echo "pnr.sh: $tool is not on PATH" >&2
    exit 2
  fi
done
if [ ! -f "$FLOW_HOME/Makefile" ]; then
  echo "pnr.sh: no flow at $FLOW_HOME" >&2
  exit 2
fi
if [ ${#tops[@]} -eq 0 ]; then
  echo "pnr.sh: no top given" >&2
  exit 2
fi

mkdir -p "$build"
build=$(cd "$build" && pwd)
status=0

"$here/synth.sh" "$build/synth" "$config" "${tops[@]}"
synth_status=$?
if [ $synth_status -ge 2 ]; then
  echo "pnr.sh: synthesis did not finish" >&2
  status=1
fi

summary=$build/summary.txt
format='%-12s %8s %9s %9s %9s %9s %6s %6s %8s %8s  %s\n'
printf "$format" top cells setup_wc hold_wc setup_bc hold_bc drc opens eqcheck minutes checks > "$summary"

is_number() {
  [[ $1 =~ ^-?[0-9]+(\.[0-9]+)?$ ]]
}

for top in "${tops[@]}"; do
  netlist=$build/synth/$top/$top.v
  work=$build/$top
  rm -rf "$work"
  if [ ! -s "$netlist" ]; then
    printf '%-12s no netlist\n' "$top" >> "$summary"
    status=1
    continue
  fi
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

  logs=$work/logs/asap7/$top/base
  results=$work/results/asap7/$top/base
  reports=$work/reports/asap7/$top/base
  checks=$logs/6_report.log
  if [ $rc -ne 0 ] || ! grep -q -x 'hfps_check end' "$checks" 2>/dev/null; then
    printf '%-12s flow failed (exit %s), see %s\n' "$top" "$rc" "$work/flow.log" >> "$summary"
    status=1
    continue
  fi

  failed=()
  value() {
    awk -v key="$1" '$1 == "hfps_check" && $2 == key { $1 = ""; $2 = ""; sub(/^ +/, ""); print }' "$checks" | tail -1
  }
  expect() {
    local found
    found=$(value "$1")
    if [ "$found" != "$2" ]; then
      failed+=("$1")
    fi
  }

  # clock, corners and constraints of the final timing
  expect recovery_removal 1

  # recovery and removal timed in every step from the resizer on
  logs=$work/logs/asap7/$top/base
  for step in 3_4_place_resized 3_5_place_dp 4_1_cts 5_1_grt 5_2_route 5_3_fillcell 6_report; do
    if ! grep -q '^recovery_removal_checks 1$' "$logs/$step.log" 2>/dev/null \
      || grep -q '^recovery_removal_checks 0$' "$logs/$step.log"; then
      failed+=("recovery_removal_$step")
    fi
  done
  expect clocks 1
  expect clock "$clock_name $clock_period $clock_name"
  expect constraint_clocks 1
  expect constraint_clock "$clock_name $clock_period $clock_name"
  expect time_unit 1e-12
  expect corners "WC BC"
  for corner in WC BC; do
    expect "setup_clock_$corner" "$clock_name:$clock_period"
    expect "hold_clock_$corner" "$clock_name:$clock_period"
  done
  false_from=$(value false_path_from)
  [ -n "$false_from" ] || failed+=(false_path_from)
  for port in ${false_from//,/ }; do
    if [ "$port" != none ] && [[ " $false_path_ports " != *" $port "* ]]; then
      failed+=(false_path_from)
    fi
  done
  for key in constraints_unparsed inputs_without_delay outputs_without_delay constraint_check_unparsed \
             constraint_warnings unconstrained; do
    expect "$key" 0
  done

  # slack per corner
  cells=$(value cells)
  setup_wc=$(value setup_WC) hold_wc=$(value hold_WC)
  setup_bc=$(value setup_BC) hold_bc=$(value hold_BC)
  is_number "$cells" || failed+=(cells)
  for name in setup_wc hold_wc setup_bc hold_bc; do
    number=${!name}
    if ! is_number "$number" || awk -v slack="$number" 'BEGIN { exit !(slack < 0) }'; then
      failed+=("$name")
    fi
  done

  # violations of the last iteration of the router
  route_log=$logs/5_2_route.log
  drc=$(grep -h 'Number of violations = ' "$route_log" 2>/dev/null | tail -1 |
    sed -n 's/^\[INFO DRT-0199\] *Number of violations = \([0-9][0-9]*\)\.$/\1/p')
  if ! grep -q 'Complete detail routing' "$route_log" 2>/dev/null || [ -z "$drc" ]; then
    drc="?"
    failed+=(drc_report)
  elif [ "$drc" != 0 ]; then
    failed+=(drc)
  elif [ ! -f "$reports/5_route_drc.rpt" ] || [ -s "$reports/5_route_drc.rpt" ]; then
    failed+=(drc_report)
  fi

  # opens: nets without wire, faults of the metal itself, and nets the router left
  no_wire=$(value opens)
  expect routed 1
  cat > "$work/wiring.tcl" <<EOF
read_db $results/6_final.odb
puts "wiring_faults [check_wiring -verbose]"
EOF
  (cd "$work" && laypnr -exit -no_splash wiring.tcl) > "$work/wiring.log" 2>&1
  wiring=$(sed -n 's/^wiring_faults \([0-9][0-9]*\)$/\1/p' "$work/wiring.log" | tail -1)
  if is_number "$no_wire" && is_number "$wiring"; then
    opens=$(( no_wire + wiring ))
    [ "$opens" -eq 0 ] || failed+=(opens)
  else
    opens="?"
    failed+=(opens)
  fi
  unrouted=$(cat "$logs"/5_*.log "$logs"/6_*.log | grep -c -i -E 'unrouted|not routed|unconnected')
  [ "$unrouted" -eq 0 ] || failed+=(router_unrouted)

  "$here/eqcheck.sh" "$work/eqcheck" "$config" "$top" "$results/6_final.v" \
    "$build/synth/$top/stages" "$build/synth/files.f" > "$work/eqcheck.log" 2>&1
  eq_rc=$?
  case $eq_rc in
    0) eq=pass ;;
    1) eq=differ ;;
    *) eq="none($eq_rc)" ;;
  esac
  [ "$eq" = pass ] || failed+=(eqcheck)

  if [ ${#failed[@]} -eq 0 ]; then
    result=ok
  else
    result=$(IFS=,; echo "${failed[*]}")
    status=1
  fi
  printf "$format" "$top" "$cells" "$setup_wc" "$hold_wc" "$setup_bc" "$hold_bc" "$drc" "$opens" "$eq" \
    "$minutes" "$result" >> "$summary"
done

# one complete row for every top
for top in "${tops[@]}"; do
  row=$(awk -v top="$top" '$1 == top' "$summary")
  read -r -a fields <<< "$row"
  complete=1
  if [ "$(grep -c . <<< "$row")" -ne 1 ] || [ ${#fields[@]} -ne 11 ]; then
    complete=0
  else
    for index in 1 2 3 4 5 6 7 9; do
      is_number "${fields[$index]}" || complete=0
    done
    [ "${fields[8]}" = pass ] && [ "${fields[10]}" = ok ] || complete=0
  fi
  if [ $complete -eq 0 ]; then
    echo "pnr.sh: $top did not pass" >&2
    status=1
  fi
done

cat "$summary"
exit $status
