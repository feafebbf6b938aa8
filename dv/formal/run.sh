#!/usr/bin/env bash
# usage: run.sh <output folder> <jobs> <name:task>...
set -u
out=$1
jobs=$2
shift 2
mkdir -p "$out"
command -v "${SBY:-sby}" > /dev/null || { echo "FAIL formal: sby not found"; exit 1; }

depth_of() {
  local name=$1 task=$2 mode depth
  mode=$(awk -v t="$task:" '$1 == t && $2 == "mode" {print $3}' "dv/formal/$name.sby")
  depth=$(awk -v t="$task:" '$1 == t && $2 == "depth" {print $3}' "dv/formal/$name.sby")
  case $mode in
    bmc) echo "depth $depth" ;;
    cover) echo "cover to depth $depth" ;;
    *) echo unbounded ;;
  esac
}

run_one() {
  local name=${1%%:*} task=${1##*:} dir start status
  dir=$out/${name}_$task
  start=$(date +%s)
  "${SBY:-sby}" -f "dv/formal/$name.sby" "$task" -d "$dir" > "$dir.log" 2>&1
  status=$(grep -ho 'DONE ([A-Z]*' "$dir.log" | tail -1 | cut -c7-)
  echo "${status:-ERROR} $(( $(date +%s) - start ))" > "$dir.status"
}

running=0
for run in "$@"; do
  rm -f "$out/${run%%:*}_${run##*:}.status"
  run_one "$run" &
  running=$((running + 1))
  if [ "$running" -ge "$jobs" ]; then wait -n; running=$((running - 1)); fi
done
wait

fail=0
for run in "$@"; do
  name=${run%%:*}
  task=${run##*:}
  read -r status seconds < "$out/${name}_$task.status"
  if [ "$status" = PASS ]; then
    echo "PASS formal $name $task ($(depth_of "$name" "$task"), ${seconds} s)"
  else
    echo "FAIL formal $name $task ($(depth_of "$name" "$task"), $status after ${seconds} s, log: $out/${name}_$task.log)"
    fail=1
  fi
done
exit $fail
