#!/usr/bin/env bash
# Runs unit, model and top-level tests; prints one line per test and a summary.
# Builds run side by side, then the tests run side by side.
set -u
build=${BUILD:-build}
seed=${SEED:-1}
only=${1:-}
logs=$build/logs
jobs=${JOBS:-$(nproc)}
# with COVERAGE=1 the builds are instrumented and every run writes its own data file for make coverage
coverage=${COVERAGE:-0}
covdir=$build/coverage
mkdir -p "$logs" "$covdir"
rm -f "$logs"/*.status
if [ -z "$only" ]; then rm -f "$covdir"/*.dat; else rm -f "$covdir/unit_$only.dat" "$covdir/top_$only".dat "$covdir/top_$only".*.dat; fi
cov_arg() { if [ "$coverage" = 1 ]; then echo "+verilator+coverage+file+$covdir/$1.dat"; fi; }

unit_tests=$(ls dv/unit/*/tb.f 2>/dev/null | xargs -n1 dirname | xargs -n1 basename | sort)
top_tests=$(grep -v '^#' dv/tb/tests.txt 2>/dev/null | awk '{print $1}')
# a test listed with shards=N runs as N processes side by side and a final <name>_table run that merges them
shards_of() { grep -v '^#' dv/tb/tests.txt | awk -v t="$1" '$1 == t {for (i = 2; i <= NF; i++) if ($i ~ /^shards=/) {sub("shards=", "", $i); print $i}}'; }
known=$(grep -v '^#' dv/known_failures.txt 2>/dev/null | awk '{print $1}')
# a test listed with the word long runs only when named: make test TEST=<name>
long_tests=$(grep -v '^#' dv/tb/tests.txt 2>/dev/null | awk '{for (i = 2; i <= NF; i++) if ($i == "long") print $1}')

is_long() { echo "$long_tests" | grep -qx "$1"; }
selected() { if [ -z "$only" ]; then ! is_long "$1"; else [ "$only" = "$1" ]; fi; }

run_unit() {
  local t=$1 status=0 start=$SECONDS built
  make -s "unit-build-$t" JOBS=2 COVERAGE="$coverage" > "$logs/$t.log" 2>&1 || status=1
  built=$SECONDS
  if [ $status = 0 ]; then
    "$build/unit/$t/Vtb_$t" +SEED="$seed" +verilator+seed+"$seed" +verilator+rand+reset+2 $(cov_arg "unit_$t") \
      >> "$logs/$t.log" 2>&1 || status=1
    grep -q "^PASS tb_$t" "$logs/$t.log" || status=1
  fi
  echo "build $((built - start)) s, run $((SECONDS - built)) s" > "$logs/$t.time"
  echo $status > "$logs/$t.status"
}

run_model() {
  local status=0 start=$SECONDS
  make -s model-test > "$logs/model.log" 2>&1 || status=1
  grep -Eq '^[0-9]+ passed, 0 failed' "$logs/model.log" || status=1
  echo "build and run $((SECONDS - start)) s" > "$logs/model.time"
  echo $status > "$logs/model.status"
}

run_shard() {
  local t=$1 i=$2 n=$3 status=0
  make -s tb-run TEST="$t" SEED="$seed" TB_ARGS="+SHARD=$i +SHARDS=$n +SWEEP_OUT=$logs/$t.shard$i.txt $(cov_arg "top_$t.shard$i")" \
    > "$logs/$t.shard$i.log" 2>&1 || status=1
  grep -q "^PASS $t" "$logs/$t.shard$i.log" || status=1
  echo $status > "$logs/$t.shard$i.status"
}

run_top() {
  local t=$1 status=0 n start=$SECONDS
  n=$(shards_of "$t")
  if [ "$(cat "$logs/tb-build.status" 2>/dev/null)" = 0 ] && [ -n "$n" ]; then
    rm -f "$logs/$t".shard*
    local running=0
    for i in $(seq 0 $((n - 1))); do
      run_shard "$t" "$i" "$n" &
      running=$((running + 1))
      if [ $running -ge "$jobs" ]; then wait -n; running=$((running - 1)); fi
    done
    wait
    for i in $(seq 0 $((n - 1))); do
      [ "$(cat "$logs/$t.shard$i.status")" = 0 ] || status=1
      cat "$logs/$t.shard$i.log" >> "$logs/$t.log"
    done
    make -s tb-run TEST="${t}_table" SEED="$seed" TB_ARGS="+SWEEP_DIR=$logs +SHARDS=$n $(cov_arg "top_$t.table")" \
      >> "$logs/$t.log" 2>&1 || status=1
    grep -q "^PASS ${t}_table" "$logs/$t.log" || status=1
  elif [ "$(cat "$logs/tb-build.status" 2>/dev/null)" = 0 ]; then
    make -s tb-run TEST="$t" SEED="$seed" TB_ARGS="$(cov_arg "top_$t")" > "$logs/$t.log" 2>&1 || status=1
    grep -q "^PASS $t" "$logs/$t.log" || status=1
  else
    status=1
    cp "$logs/tb-build.log" "$logs/$t.log" 2>/dev/null
  fi
  echo "run $((SECONDS - start)) s" > "$logs/$t.time"
  echo $status > "$logs/$t.status"
}

build_top() {
  local status=0 start=$SECONDS
  make -s tb-build JOBS="$jobs" COVERAGE="$coverage" > "$logs/tb-build.log" 2>&1 || status=1
  echo "top-level build $((SECONDS - start)) s" > "$logs/tb-build.time"
  echo $status > "$logs/tb-build.status"
}

# processor time (user and system) of the processes waited for, from the output of times, which
# must run in this shell and not in a subshell
cpu_seconds() { tail -1 "$1" | awk '{ t = 0; for (i = 1; i <= 2; i++) { split($i, p, /[ms]/); t += p[1] * 60 + p[2] } printf "%d", t }'; }

# builds and unit tests side by side with the top-level build
pids=()
want_top=0
for t in $top_tests; do selected "$t" && want_top=1; done
if [ $want_top = 1 ]; then build_top & pids+=($!); fi
running=0
for t in $unit_tests; do
  selected "$t" || continue
  run_unit "$t" & pids+=($!)
  running=$((running + 1))
  if [ $running -ge $((jobs / 2 > 0 ? jobs / 2 : 1)) ]; then wait -n; running=$((running - 1)); fi
done
if selected model; then run_model & pids+=($!); fi
wait "${pids[@]}" 2> /dev/null
times > "$logs/builds.cpu"

# top-level tests side by side
if [ $want_top = 1 ]; then
  running=0
  for t in $top_tests; do
    selected "$t" || continue
    run_top "$t" &
    running=$((running + 1))
    if [ $running -ge "$jobs" ]; then wait -n; running=$((running - 1)); fi
  done
  wait
fi
times > "$logs/all.cpu"
build_cpu=$(cpu_seconds "$logs/builds.cpu")
run_cpu=$(($(cpu_seconds "$logs/all.cpu") - build_cpu))

passed=0; failed=0; known_failed=0
for t in $unit_tests model $top_tests; do
  selected "$t" || continue
  status=$(cat "$logs/$t.status" 2>/dev/null || echo 1)
  if [ "$status" = 0 ]; then
    echo "PASS $t ($(cat "$logs/$t.time" 2>/dev/null))"; passed=$((passed + 1))
  elif echo "$known" | grep -qx "$t"; then
    echo "KNOWN-FAIL $t (known issue, see README)"; known_failed=$((known_failed + 1))
  else
    echo "FAIL $t (log: $logs/$t.log)"; failed=$((failed + 1))
  fi
done

for t in $long_tests; do
  [ -z "$only" ] && echo "NOT RUN $t (long; make test TEST=$t runs it)"
done

total=$((passed + failed + known_failed))
if [ $total = 0 ]; then
  echo "no test matched '$only'"
  exit 1
fi
[ $want_top = 0 ] || cat "$logs/tb-build.time" 2>/dev/null
echo "processor time: ${build_cpu} s for the unit builds and runs, the model test and the top-level build, ${run_cpu} s for the top-level runs"
[ $known_failed = 0 ] || echo "$known_failed known failures, listed in README"
echo "$passed passed, $failed failed"
[ $failed = 0 ]
