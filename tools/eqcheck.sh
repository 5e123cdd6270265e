#!/usr/bin/env bash
# usage: eqcheck.sh WORK_DIR CONFIG TOP NETLIST [HINTS_DIR [FILE_LIST]]
# proves NETLIST equal to the RTL of TOP; exits 0 only on a proof
# FILE_LIST is the source list that synthesis read, else the sources in rtl/
# EQ_RESET (such as 'rst_ni: 0') names a reset for the check, held for EQ_RESET_CYCLES ticks (2)
set -u
work=$1 config=$2 top=$3 netlist=$4 hints=${5:-} file_list=${6:-}

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/.." && pwd)
. "$here/inputs.sh"
defines=$(config_defines "$config") || exit 5

if [ ! -s "$netlist" ]; then
  echo "eqcheck.sh: no netlist at $netlist" >&2
  exit 5
fi

# the checker wants a real folder with its inputs one level below
mkdir -p "$work"
work=$(cd "$work" && pwd -P)
rm -rf "$work/in"
mkdir -p "$work/in"
cp "$netlist" "$work/in/net.v"
if [ -n "$hints" ] && [ -d "$hints" ]; then
  cp -r "$hints" "$work/in/hints"
fi

if [ -n "$file_list" ]; then
  cp "$file_list" "$work/files.f"
else
  write_file_list "$root" > "$work/files.f"
fi
write_lib_list > "$work/libs.txt"
lib_args=()
while read -r lib; do
  lib_args+=(--lib "$lib")
done < "$work/libs.txt"
define_args=()
for name in $defines; do
  define_args+=(-D "$name")
done

gatesyn ref --top "$top" "${lib_args[@]}" "${define_args[@]}" \
  -o "$work/in/ref.v" --findings "$work/in/ref.findings" -f "$work/files.f" > "$work/ref.log" 2>&1 || {
  echo "eqcheck.sh: the reference was not written, see $work/ref.log" >&2
  exit 5
}

# an x in the reference may take any value only where the RTL leaves one
golden_x=free
if awk '{print $1}' "$work/in/ref.findings" | grep -q -x -E 'x|undriven|full_case|parallel_case'; then
  golden_x=dont_care
fi

# the macros' libraries make them boxes that are compared at their pins
cells=$(sed "s/.*/'&'/" "$work/libs.txt" | paste -s -d, -)
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: $top"
  echo "verilog_design2_top: $top"
  echo "liberty_files: [$cells]"
  echo "mode: replace"
  echo "golden_x: $golden_x"
  echo "coarse_cells: true"
  echo "clock: [clk_i]"
  if [ -d "$work/in/hints" ]; then
    echo "hints: ['in/hints']"
  fi
  if [ -n "${EQ_RESET:-}" ]; then
    echo "reset: {$EQ_RESET}"
    echo "reset_cycles: ${EQ_RESET_CYCLES:-2}"
  fi
  echo "report_json: report.json"
  echo "log_file: eqcheck.log"
  echo "budget_wall_s: ${EQ_WALL_SECONDS:-3600}"
} > "$work/job.yaml"

cd "$work" && eqcheck --config job.yaml > run.log 2>&1
rc=$?
grep -h 'Verdict' run.log | tail -1
exit $rc
