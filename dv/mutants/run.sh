#!/usr/bin/env bash
# Applies each mutant of dv/mutants/mutants.tsv to a copy of the tree and runs its test.
# A mutant is killed when its test fails (a check, an assertion or the cycle watchdog).
# A build error, a crash, a wall-clock time-out or a line that no longer matches is an
# error, never a kill. A survivor counts only when its row in dv/mutants/waivers.tsv names
# eqy proofs and every one of them proves the copy equivalent to the original.
set -u
build=${BUILD:-build}
root=$(pwd)
jobs=${JOBS:-$(nproc)}
only=${1:-}
out=$build/mutants
run_limit=600
# pass the COVERAGE of the last make test, so that the baselines reuse its binaries and the
# copies its cached objects; instrumentation does not change what a test checks
coverage=${COVERAGE:-0}
mkdir -p "$out"
# one compiler cache for every copy, also when this script runs without make
export CCACHE_DIR=${CCACHE_DIR:-$(cd "$build" && pwd)/ccache}
rows() { grep -v '^#' dv/mutants/mutants.tsv | grep -v '^\s*$' | awk -F'\t' -v u="$only" 'u == "" || $2 == u'; }
selected=$(rows | cut -f1)
tests=$(rows | cut -f8 | sort -u)
for id in $selected; do rm -f "$out/$id.result" "$out/$id.eqy"; done
for test in $tests; do rm -f "$out/original_$test.result"; done

# runs one unit test binary of the given build folder; prints pass, fail, time-out or crash
run_test() {
  local test=$1 dir=$2 log=$3 status=0 data=()
  [ "$coverage" = 1 ] && data=("+verilator+coverage+file+${log%.log}.dat")
  timeout "$run_limit" "$dir/unit/$test/Vtb_$test" +SEED=1 +verilator+seed+1 +verilator+rand+reset+2 \
    "${data[@]}" > "$log" 2>&1 || status=$?
  if [ $status = 124 ]; then echo time-out
  elif [ $status -gt 128 ]; then echo crash
  elif [ $status = 0 ] && grep -q "^PASS tb_$test" "$log"; then echo pass
  else echo fail; fi
}

# unmutated baseline: every test must pass on the original tree, built by the rule and flags
# of the copies; the rule leaves a binary of make test as it is when nothing has changed
run_original() {
  local test=$1
  if ! make -s "unit-build-$test" BUILD="$build" JOBS=2 COVERAGE="$coverage" \
      > "$out/original_$test.build.log" 2>&1; then
    echo "build" > "$out/original_$test.result"; return
  fi
  run_test "$test" "$build" "$out/original_$test.log" > "$out/original_$test.result"
}

run_one() {
  local id=$1 unit=$2 file=$3 line=$4 old=$5 new=$6 test=$7
  local dir=$out/$id verdict
  rm -rf "$dir"; mkdir -p "$dir"
  cp -r "$root/rtl" "$root/dv" "$root/sw" "$root/Makefile" "$dir/"
  python3 - "$dir/$file" "$line" "$old" "$new" <<'PY' || { echo "$id error line-gone" > "$out/$id.result"; return; }
import sys
path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
if number > len(lines) or lines[number - 1].strip() != old:
    # the line moved: follow it only where its text is still unique
    matches = [i + 1 for i, text in enumerate(lines) if text.strip() == old]
    if len(matches) != 1:
        sys.exit(1)
    number = matches[0]
indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
lines[number - 1] = indent + new
open(path, "w").write("\n".join(lines))
PY

  # equivalence proofs read the original from gold/ and the mutant from the copy
  proofs=$(awk -F'\t' -v id="$id" '$1 == id && $2 ~ /^eqy / {sub(/^eqy /, "", $2); print $2}' "$root/dv/mutants/waivers.tsv")
  if [ -n "$proofs" ]; then
    mkdir -p "$dir/gold"
    cp -r "$root/rtl" "$dir/gold/"
    local proof name status=PASS
    for proof in $proofs; do
      name=$(basename "$proof" .eqy)
      (cd "$dir" && eqy -f "$root/$proof" -d "eqy_$name" > "eqy_$name.log" 2>&1)
      grep -q "DONE (PASS, rc=0)" "$dir/eqy_$name.log" || status=FAIL
      echo "$name $(grep -ho 'DONE ([A-Z]*' "$dir/eqy_$name.log" | tail -1 | cut -c7-)" >> "$out/$id.eqy"
    done
    echo "$status" >> "$out/$id.eqy"
  fi

  if ! make -s -C "$dir" "unit-build-$test" BUILD=build JOBS=2 COVERAGE="$coverage" > "$dir/build.log" 2>&1; then
    echo "$id error build" > "$out/$id.result"; return
  fi
  verdict=$(run_test "$test" "$dir/build" "$dir/run.log")
  case $verdict in
    pass) echo "$id survived" > "$out/$id.result" ;;
    fail) echo "$id killed" > "$out/$id.result" ;;
    *) echo "$id error $verdict" > "$out/$id.result" ;;
  esac
}
export -f run_one run_test
export out root run_limit coverage build

# baselines first, so that the copies find their unchanged objects in the compiler cache
export -f run_original
printf '%s\0' $tests | xargs -0 -n 1 -P "$jobs" bash -c 'run_original "$@"' _

rows | while IFS=$'\t' read -r id unit kind file line old new test; do
  printf '%s\0%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$unit" "$file" "$line" "$old" "$new" "$test"
done | xargs -0 -n 7 -P "$jobs" bash -c 'run_one "$@"' _

killed=0; equivalent=0; waived=0; survived=0; errors=0
declare -A original
for test in $tests; do
  original[$test]=$(cat "$out/original_$test.result" 2>/dev/null || echo "no result")
  [ "${original[$test]}" = pass ] || echo "ERROR original $test (${original[$test]}, log: $out/original_$test.log)"
done
for id in $selected; do
  result=$out/$id.result
  test=$(rows | awk -F'\t' -v id="$id" '$1 == id {print $8}')
  if [ "${original[$test]}" != pass ]; then
    echo "ERROR $id (unmutated $test does not pass)"; errors=$((errors + 1)); continue
  fi
  if [ ! -e "$result" ]; then echo "ERROR $id (no result)"; errors=$((errors + 1)); continue; fi
  read -r id verdict detail < "$result"
  evidence=$(awk -F'\t' -v id="$id" '$1 == id {print $2}' dv/mutants/waivers.tsv)
  proofs=$(tail -1 "$out/$id.eqy" 2>/dev/null)
  case $verdict in
    killed)
      if [ -n "$proofs" ]; then
        echo "ERROR $id (killed although waived as equivalent)"; errors=$((errors + 1))
      else
        echo "KILLED $id"; killed=$((killed + 1))
      fi ;;
    survived)
      if [ "$proofs" = PASS ]; then
        echo "EQUIVALENT $id ($evidence: $(head -n -1 "$out/$id.eqy" | tr '\n' ' ' | sed 's/ $//'))"
        equivalent=$((equivalent + 1))
      elif [ -n "$proofs" ]; then
        echo "SURVIVED $id (proof not passed: $(head -n -1 "$out/$id.eqy" | tr '\n' ' ' | sed 's/ $//'), logs: $out/$id)"
        survived=$((survived + 1))
      elif [ "$evidence" = reasoning ]; then
        echo "WAIVED $id (no proof, see dv/mutants/waivers.tsv)"; waived=$((waived + 1))
      else
        echo "SURVIVED $id"; survived=$((survived + 1))
      fi ;;
    *) echo "ERROR $id ($detail)"; errors=$((errors + 1)) ;;
  esac
done
total=$((killed + equivalent + waived + survived + errors))
[ $total -gt 0 ] || { echo "no mutants ran"; exit 1; }
echo "mutants: $killed killed, $equivalent proved equivalent, $waived waived, $survived survived, $errors errors"
[ $survived = 0 ] && [ $errors = 0 ] && [ $waived -le 2 ]
