#!/usr/bin/env bash
# Applies each mutant of dv/mutants/mutants.tsv to a copy of the tree and runs its test.
# A mutant is killed when its test fails (a check, an assertion or the cycle watchdog).
# A build error or a line that no longer matches is an error, never a kill.
set -u
build=${BUILD:-build}
root=$(pwd)
jobs=${JOBS:-$(nproc)}
only=${1:-}
out=$build/mutants
mkdir -p "$out"
selected=$(grep -v '^#' dv/mutants/mutants.tsv | grep -v '^\s*$' | awk -F'\t' -v u="$only" 'u == "" || $2 == u {print $1}')
for id in $selected; do rm -f "$out/$id.result"; done

run_one() {
  local id=$1 unit=$2 file=$3 line=$4 old=$5 new=$6 test=$7
  local dir=$out/$id
  rm -rf "$dir"; mkdir -p "$dir"
  cp -r "$root/rtl" "$root/dv" "$root/Makefile" "$dir/"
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
  if ! make -s -C "$dir" "unit-build-$test" BUILD=build JOBS=2 > "$dir/build.log" 2>&1; then
    echo "$id error build" > "$out/$id.result"; return
  fi
  if (cd "$dir" && timeout 600 "build/unit/$test/Vtb_$test" +SEED=1 +verilator+seed+1 +verilator+rand+reset+2 > run.log 2>&1) \
      && grep -q "^PASS tb_$test" "$dir/run.log"; then
    echo "$id survived" > "$out/$id.result"
  else
    echo "$id killed" > "$out/$id.result"
  fi
}
export -f run_one
export out root

grep -v '^#' dv/mutants/mutants.tsv | grep -v '^\s*$' | while IFS=$'\t' read -r id unit kind file line old new test; do
  if [ -z "$only" ] || [ "$only" = "$unit" ]; then
    printf '%s\0%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$unit" "$file" "$line" "$old" "$new" "$test"
  fi
done | xargs -0 -n 7 -P "$jobs" bash -c 'run_one "$@"' _

killed=0; survived=0; errors=0
for id in $selected; do
  result=$out/$id.result
  if [ ! -e "$result" ]; then echo "ERROR $id (no result)"; errors=$((errors + 1)); continue; fi
  read -r id verdict detail < "$result"
  waived=$(awk -F'\t' -v id="$id" '$1 == id {print $2}' dv/mutants/waivers.tsv 2>/dev/null)
  case $verdict in
    killed) echo "KILLED $id"; killed=$((killed + 1)) ;;
    survived)
      if [ -n "$waived" ]; then echo "WAIVED $id ($waived)"; killed=$((killed + 1))
      else echo "SURVIVED $id"; survived=$((survived + 1)); fi ;;
    *) echo "ERROR $id ($detail)"; errors=$((errors + 1)) ;;
  esac
done
total=$((killed + survived + errors))
[ $total -gt 0 ] || { echo "no mutants ran"; exit 1; }
echo "mutants: $killed killed, $survived survived, $errors errors"
[ $survived = 0 ] && [ $errors = 0 ]
