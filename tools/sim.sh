#!/usr/bin/env bash
# usage: sim.sh BUILD_DIR FILELIST TOP SEED [ARGS...]
#        sim.sh --list OUT_DIR JOBS TIMEOUT LIST
set -u

# one simulation thread and one build thread, because tests run side by side and the extra threads
# cost processor time under load (45 to 65 % more in two top-level tests)
threads=(--threads 1 --build-threads 1)

if [ "$1" != --list ]; then
  build=$1 files=$2 top=$3 seed=$4
  shift 4
  mkdir -p "$build"
  exec poppy sim "${threads[@]}" -f "$files" --top "$top" --seed "$seed" "$@"
fi

# every line of LIST (NAME TOP FILELIST SEED [ARGS...]) in one batch, which compiles each testbench
# once for the lines of the same file list, top and build options and forks every run from it;
# prints NAME STATUS SECONDS a line and leaves OUT_DIR/NAME.log
out=$2 jobs=$3 timeout=$4 list=$5
mkdir -p "$out"
out=$(cd "$out" && pwd)
work=$out/batch
rm -rf "$work"
names=()
lines=()
while read -r name top files seed args; do
  names+=("$name")
  lines+=("$top $files $seed $args")
  echo "-f $files --top $top --seed $seed $args"
done < "$list" > "$out/lanes.txt"

poppy batch --plain "${threads[@]}" -j "$jobs" --timeout "$timeout" --compile-timeout "$timeout" \
  --lanes "$out/lanes.txt" --out "$work" > "$out/batch.log" 2>&1 &
batch=$!

# the batch reports no processor time of a row, so its processes are sampled every second and each is
# counted to the row whose output it writes; the process that holds a build and forks its rows writes
# the output of the first row that needs it, and a row may lose up to a second at its end
declare -A cpu
while kill -0 "$batch" 2> /dev/null; do
  pids=$(ps -e -o pid= -o ppid= | awk -v root="$batch" '{ parent[$1] = $2 }
    END { for (pid in parent) for (up = parent[pid]; up > 1; up = parent[up]) if (up == root) { print "/proc/" pid "/fd/1"; break } }')
  while read -r link _ target; do
    target=${target//\'/}
    case $target in
      "$work"/rows/*/stdout) row=${target#"$work"/rows/} row=${row%/stdout} ;;
      "$work"/.*.out) row=${target#"$work"/.} row=${row%%.*} ;;
      *) continue ;;
    esac
    pid=${link#\'/proc/}
    pid=${pid%%/*}
    read -r -a stat < "/proc/$pid/stat" 2> /dev/null || continue
    cpu[$pid $row]=$((stat[13] + stat[14]))
  done < <([ -n "$pids" ] && stat -c %N $pids 2> /dev/null)
  sleep 1
done
wait "$batch"
ticks=$(getconf CLK_TCK)

declare -A seconds
for key in "${!cpu[@]}"; do
  row=${key#* }
  seconds[$row]=$((${seconds[$row]:-0} + cpu[$key]))
done

# a row's file writes land in its own folder of the batch, where the test's C code cannot read them
# back (the idle toggle check reads its own dump), so a row that wrote a file runs again on its own
for index in "${!names[@]}"; do
  if [ -n "$(ls -A "$work/rows/$index/files" 2> /dev/null)" ]; then
    (
      read -r top files seed args <<< "${lines[$index]}"
      TIMEFORMAT="%U %S"
      { time timeout "$timeout" poppy sim "${threads[@]}" -f "$files" --top "$top" --seed "$seed" $args \
          > "$work/rows/$index/alone.log" 2>&1
        echo $? > "$work/rows/$index/alone.status"; } 2> "$work/rows/$index/alone.time"
    ) &
  fi
done
wait

for index in "${!names[@]}"; do
  name=${names[$index]}
  if [ -f "$work/rows/$index/alone.status" ]; then
    cp "$work/rows/$index/alone.log" "$out/$name.log"
    status=$(cat "$work/rows/$index/alone.status")
    used=$(awk -v ticks="$ticks" -v row="${seconds[$index]:-0}" '{ printf "%d", row + ($1 + $2) * ticks }' \
      "$work/rows/$index/alone.time")
    echo "ran on its own, as its batch row wrote files" >> "$out/$name.log"
  else
    cat "$work/rows/$index/stdout" "$work/rows/$index/stderr" > "$out/$name.log" 2> /dev/null
    status=$(awk -v row="$index" '$1 == row { print ($3 == "EXIT" && $4 ~ /^status=/) ? substr($4, 8) : $3 "-" $4 }' \
      "$work/records.txt" 2> /dev/null)
    used=${seconds[$index]:-0}
  fi
  awk -v name="$name" -v status="${status:-none}" -v used="$used" -v ticks="$ticks" \
    'BEGIN { printf "%s %s %.2f\n", name, status, used / ticks }'
done
