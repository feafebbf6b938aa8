#!/usr/bin/env bash
# make netlist-test: the top-level testbench with units from synthesis netlists, one test.
# Arguments: build folder, test, then unit=netlist[:module][@Param=value,...] choices.
set -u -o pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
out=$(realpath -m "${1:?build folder}")
test=${2:?test}
shift 2
seed=${SEED:-1}
jobs=${JOBS:-2}

if [ -z "${FLOW_HOME:-}" ] || [ ! -d "$FLOW_HOME/platforms/asap7/verilog/stdcell" ]; then
  echo "FAIL netlist-test: FLOW_HOME does not name the OpenROAD flow"
  exit 1
fi
if [ $# -eq 0 ]; then
  echo "FAIL netlist-test: no unit chosen"
  exit 1
fi

mkdir -p "$out"
python3 "$root/syn/netlist_sim/mix.py" --out "$out/src" --flow "$FLOW_HOME" "$@" || exit 1

# the testbench as make tb-build compiles it, with the netlist sources in place of the
# units' RTL; --x-assign unique gives the cells' X outputs random values as well
model_c=()
for file in "$root"/dv/model/*.c; do
  case $(basename "$file") in main.c | test_model.c) ;; *) model_c+=("$file") ;; esac
done
# the peak is that of the largest single process, the front end or one compiler job
timer=()
if [ -x /usr/bin/time ]; then
  timer=(/usr/bin/time -f "%M" -o "$out/build.peak_kb")
fi

start=$(date +%s)
echo "netlist-test: verilator build, log in $out/build.log"
if ! (cd "$root" && "${timer[@]}" verilator --binary --timing --assert --x-initial unique --x-assign unique \
    -Wno-fatal -Wno-lint -Wno-style --timescale 1ps/1ps --top-module tb_top -j "$jobs" \
    -f "$out/src/files.f" -f dv/tb/tb.f "${model_c[@]}" dv/tb/tb_files.c \
    -CFLAGS -O1 -LDFLAGS -lz -Mdir "$out/obj" -o Vtb_top) > "$out/build.log" 2>&1; then
  tail -30 "$out/build.log"
  echo "FAIL netlist-test: the testbench does not build"
  exit 1
fi
peak=""
if [ -s "$out/build.peak_kb" ]; then
  peak=", largest process $(( $(tail -1 "$out/build.peak_kb") / 1024 )) MB"
fi
echo "netlist-test: built in $(( $(date +%s) - start )) s$peak"

start=$(date +%s)
(cd "$root" && "$out/obj/Vtb_top" +TEST="$test" +SEED="$seed" +verilator+rand+reset+2 \
  +verilator+seed+"$seed") > "$out/$test.log" 2>&1
status=$?
echo "netlist-test: $test ran in $(( $(date +%s) - start )) s, log in $out/$test.log"
if [ $status -ne 0 ] || ! grep -qx "PASS $test" "$out/$test.log"; then
  tail -20 "$out/$test.log"
  echo "FAIL netlist-test: $test"
  exit 1
fi
echo "PASS netlist-test: $test, seed $seed"
