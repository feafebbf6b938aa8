#!/usr/bin/env bash
# make synth-macros: the RAM wrappers' macro branches against their behavioural branches.
# Argument: the build folder. The single-port macros run on the platform's own Verilog
# models, read where the flow keeps them; the register file runs on the stand-in here.
set -u -o pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
out=$(realpath -m "${1:-build/syn_macros}")
seed=${SEED:-1}
jobs=${JOBS:-2}

platform=${FLOW_HOME:-}/platforms/asap7/verilog
for macro in fakeram7_2048x39 fakeram_256x64; do
  if [ ! -f "$platform/$macro.v" ]; then
    echo "FAIL tb_ram_macro: no platform model of $macro (is FLOW_HOME set?)"
    exit 1
  fi
done

common=(--binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j "$jobs" -CFLAGS -O1
        -I"$root/syn/macro_check"
        --x-initial 0 --x-assign unique --top-module tb_ram_macro
        "$root/rtl/common/ppn_ram_sp.sv" "$root/rtl/common/ppn_ram_1r1w.sv"
        "$root/syn/macro_check/ram_sp_check.sv" "$root/syn/macro_check/ram_1r1w_check.sv"
        "$root/syn/macro_check/tb_ram_macro.sv")
macro_files=(-DPPN_ASAP7_MACROS "$platform/fakeram7_2048x39.v" "$platform/fakeram_256x64.v"
             "$root/syn/macro_check/fakeregfile_128x64.sv")

# the same stimulus through both branches; X from an idle macro becomes noise
status=0
for branch in model macro; do
  dir=$out/$branch
  mkdir -p "$dir"
  extra=()
  [ "$branch" = macro ] && extra=("${macro_files[@]}")
  if ! verilator "${common[@]}" "${extra[@]}" -Mdir "$dir" -o Vtb_ram_macro > "$dir/build.log" 2>&1; then
    tail -20 "$dir/build.log"
    echo "FAIL tb_ram_macro: $branch branch did not build"
    exit 1
  fi
  "$dir/Vtb_ram_macro" +verilator+seed+"$seed" +verilator+rand+reset+2 +seed="$seed" +trace="$dir/trace.txt" \
    > "$dir/run.log" 2>&1
  rc=$?
  sed "s/^/$branch: /" "$dir/run.log"
  if [ $rc -ne 0 ] || ! grep -q '^PASS tb_ram_macro' "$dir/run.log"; then
    status=1
  fi
done

if [ $status -ne 0 ]; then
  echo "FAIL tb_ram_macro: a branch failed"
  exit 1
fi
# the three checkers print in either order within a cycle
if ! cmp -s <(sort "$out/model/trace.txt") <(sort "$out/macro/trace.txt"); then
  echo "FAIL tb_ram_macro: the two branches read different words"
  exit 1
fi
echo "PASS tb_ram_macro: macro branches equal to the behavioural ones, seed $seed"
