#!/usr/bin/env bash
# Runs unit, model and top-level tests; prints one line per test and a summary.
set -u
build=${BUILD:-build}
seed=${SEED:-1}
only=${1:-}
logs=$build/logs
mkdir -p "$logs"

unit_tests=$(ls dv/unit/*/tb.f 2>/dev/null | xargs -n1 dirname | xargs -n1 basename | sort)
top_tests=$(grep -v '^#' dv/tb/tests.txt 2>/dev/null | awk '{print $1}')
known=$(grep -v '^#' dv/known_failures.txt 2>/dev/null | awk '{print $1}')

passed=0; failed=0; known_failed=0; failed_names=""

record() {
  local name=$1 status=$2
  if [ "$status" = 0 ]; then
    echo "PASS $name"; passed=$((passed + 1))
  elif echo "$known" | grep -qx "$name"; then
    echo "KNOWN-FAIL $name (known issue, see README)"; known_failed=$((known_failed + 1))
  else
    echo "FAIL $name (log: $logs/$name.log)"; failed=$((failed + 1)); failed_names="$failed_names $name"
  fi
}

run_unit() {
  local t=$1 status=0
  make -s "unit-build-$t" > "$logs/$t.log" 2>&1 || status=1
  if [ $status = 0 ]; then
    "$build/unit/$t/Vtb_$t" +SEED="$seed" +verilator+seed+"$seed" +verilator+rand+reset+2 >> "$logs/$t.log" 2>&1 || status=1
    grep -q "^PASS tb_$t" "$logs/$t.log" || status=1
  fi
  record "$t" $status
}

run_model() {
  local status=0
  make -s model-test > "$logs/model.log" 2>&1 || status=1
  grep -Eq '^[0-9]+ passed, 0 failed' "$logs/model.log" || status=1
  record model $status
}

run_top() {
  local t=$1 status=0
  make -s tb-build > "$logs/tb-build.log" 2>&1 || status=1
  if [ $status = 0 ]; then
    make -s tb-run TEST="$t" SEED="$seed" > "$logs/$t.log" 2>&1 || status=1
    grep -q "^PASS $t" "$logs/$t.log" || status=1
  else
    cp "$logs/tb-build.log" "$logs/$t.log"
  fi
  record "$t" $status
}

for t in $unit_tests; do
  if [ -z "$only" ] || [ "$only" = "$t" ]; then run_unit "$t"; fi
done
if [ -z "$only" ] || [ "$only" = model ]; then run_model; fi
for t in $top_tests; do
  if [ -z "$only" ] || [ "$only" = "$t" ]; then run_top "$t"; fi
done

total=$((passed + failed + known_failed))
if [ $total = 0 ]; then
  echo "no test matched '$only'"
  exit 1
fi
[ $known_failed = 0 ] || echo "$known_failed known failures, listed in README"
echo "$passed passed, $failed failed"
[ $failed = 0 ]
