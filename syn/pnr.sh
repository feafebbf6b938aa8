#!/usr/bin/env bash
# make pnr: one unit through the OpenROAD flow, then its line of results.
# Arguments: unit, build folder, flow target (synth, finish or a step between them).
set -u -o pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
unit=${1:?unit}
out=$(realpath -m "${2:-build/pnr}")
target=${3:-finish}

if [ -z "${FLOW_HOME:-}" ] || [ ! -f "$FLOW_HOME/Makefile" ]; then
  echo "FAIL pnr: FLOW_HOME does not name the OpenROAD flow"
  exit 1
fi
for tool in yosys openroad python3; do
  command -v "$tool" > /dev/null || { echo "FAIL pnr: missing tool $tool"; exit 1; }
done

# Yosys's ABC hangs under a long TMPDIR when TERM is unset
export TMPDIR=/tmp
export TERM=${TERM:-dumb}
export NUM_CORES=${NUM_CORES:-2}

mkdir -p "$out"
log=$out/$unit.log
echo "pnr: $unit to $target, $NUM_CORES cores, log in $log"
start=$(date +%s)
(cd "$out" && make --no-print-directory -f "$FLOW_HOME/Makefile" \
   DESIGN_CONFIG="$root/syn/pnr_config.mk" WORK_HOME="$out" UNIT="$unit" "$target") > "$log" 2>&1
status=$?
echo "pnr: $unit flow exit $status after $(( $(date +%s) - start )) s"
if [ $status -ne 0 ]; then
  tail -20 "$log"
fi

# a run stopped at an intermediate step has no line of results, only the flow's reports
case $target in
  synth|finish)
    python3 "$root/syn/pnr_summary.py" --work "$out" --stage "$target" "$unit" || status=1 ;;
  *)
    echo "pnr: $unit stopped after $target, no summary; reports in $out/reports/asap7/$unit/base" ;;
esac
exit $status
