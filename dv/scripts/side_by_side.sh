# sourced by lint.sh and elab.sh: runs <kind>_one for every top:list pair, JOBS at a time, and
# prints the reports from $build/<kind> in argument order; fails on a missing report or a FAIL line
side_by_side() {
  local kind=$1 pair report running=0 status=0
  shift
  for pair in "$@"; do
    rm -f "$build/$kind/${pair%%:*}.txt"
    "${kind}_one" "${pair%%:*}" "${pair#*:}" &
    running=$((running + 1))
    if [ $running -ge "$jobs" ]; then wait -n; running=$((running - 1)); fi
  done
  wait

  for pair in "$@"; do
    report=$build/$kind/${pair%%:*}.txt
    if [ -f "$report" ]; then cat "$report"; else echo "FAIL $kind ${pair%%:*}: no report"; status=1; fi
    grep -q "^FAIL" "$report" 2> /dev/null && status=1
  done
  return $status
}
