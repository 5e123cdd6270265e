#!/usr/bin/env bash
# usage: split_equiv.sh WORK_DIR GOLD_RTL GATE_RTL TOP
# proves two copies of rtl/ sequentially equal at the ports of TOP, from the all-zero state
# with the reset as a free input; exits 0 only on a proof
set -u
work=$1 gold=$2 gate=$3 top=$4
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/.." && pwd)
mkdir -p "$work"
work=$(cd "$work" && pwd)
gold=$(cd "$gold" && pwd)
gate=$(cd "$gate" && pwd)
stubs=$(grep -oP '^module\s+\K\w+' "$root/syn/macro_stubs.sv" | sed 's/^/t:/' | tr '\n' ' ')

# each copy reads its own package, common modules and every file of the unit
{
  for side in gold gate; do
    dir=$gold
    [ "$side" = gate ] && dir=$gate
    files="$dir/hfps_pkg.sv $(ls "$dir"/common/*.sv | tr '\n' ' ') $(ls "$dir"/"$top"*.sv | tr '\n' ' ')"
    echo "read_slang -DSYNTHESIS --empty-blackboxes --unroll-limit 100000 --top $top $root/syn/macro_stubs.sv $files"
    echo "prep -flatten -top $top"
    echo "memory_map"
    echo "async2sync"
    echo "expose -evert $stubs"
    echo "opt_clean"
    echo "rename $top $side"
    echo "design -stash $side"
  done
  echo "design -copy-from gold -as gold gold"
  echo "design -copy-from gate -as gate gate"
  echo "miter -equiv -flatten gold gate miter"
  echo "hierarchy -top miter"
  echo "opt -fast"
  echo "techmap"
  echo "opt -fast"
  echo "setundef -zero"
  echo "setundef -init -zero"
  echo "opt -fast"
  echo "dffunmap"
  echo "aigmap"
  echo "write_aiger -zinit $work/miter.aig"
} > "$work/miter.ys"

yosys -q -l "$work/miter.log" "$work/miter.ys" > "$work/yosys.out" 2>&1 || { echo "split_equiv.sh: the miter was not built" >&2; exit 2; }
yosys-abc -c "read_aiger $work/miter.aig; print_stats; dprove" > "$work/abc.log" 2>&1 || { echo "split_equiv.sh: the prover failed" >&2; exit 2; }
if grep -q "Networks are equivalent" "$work/abc.log"; then
  echo "equivalent"
  exit 0
fi
if grep -q "Networks are not equivalent" "$work/abc.log"; then
  echo "not equivalent"
  exit 1
fi
echo "no answer"
exit 2
