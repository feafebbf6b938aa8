#!/usr/bin/env bash
# usage: run.sh MODEL [CONST VALUE MESSAGE]
set -euo pipefail

model=$1
out=${BUILD:-build}/murphi
threads=${MURPHI_THREADS:-2}
limit=${MURPHI_TIMEOUT:-300}
source_file=dv/murphi/$model.m

command -v rumur > /dev/null || { echo "FAIL $model: rumur not installed (apt-get install rumur)"; exit 1; }
mkdir -p "$out"

if [ $# -eq 1 ]; then
  name=$model
  cp "$source_file" "$out/$name.m"
else
  const=$2
  value=$3
  expected=$4
  name=${model}_${const}
  sed "s/^  $const: .*;\$/  $const: $value;/" "$source_file" > "$out/$name.m"
  if [ "$(grep -c "^  $const: $value;\$" "$out/$name.m")" != 1 ] || cmp -s "$source_file" "$out/$name.m"; then
    echo "FAIL $name: constant $const not found in $source_file"
    exit 1
  fi
fi

rumur --threads "$threads" --output "$out/$name.c" "$out/$name.m"
cc -std=c11 -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread

status=0
timeout "$limit" "$out/$name" > "$out/$name.log" 2>&1 || status=$?
summary=$(grep -E '^[[:space:]]*[0-9]+ states, [0-9]+ rules fired' "$out/$name.log" | tail -1 | sed 's/^[[:space:]]*//') || true

if [ "$status" -eq 124 ]; then
  echo "FAIL $name: no result within ${limit}s"
  exit 1
fi

if [ $# -eq 1 ]; then
  if [ "$status" -eq 0 ] && grep -q 'No error found' "$out/$name.log"; then
    echo "PASS $name: $summary"
  else
    grep -v 'states explored\|liveness constraints proved' "$out/$name.log" | tail -40
    echo "FAIL $name: exit $status, see $out/$name.log"
    exit 1
  fi
else
  if [ "$status" -ne 0 ] && grep -qF "$expected" "$out/$name.log"; then
    echo "PASS $name: counterexample found ($expected), $summary"
  else
    grep -v 'states explored\|liveness constraints proved' "$out/$name.log" | tail -40
    echo "FAIL $name: expected \"$expected\", exit $status, see $out/$name.log"
    exit 1
  fi
fi
