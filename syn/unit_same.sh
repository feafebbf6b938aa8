#!/usr/bin/env bash
# make unit-same: whether a layout unit elaborates to the same logic at an earlier commit as
# in this tree, so that a layout made there stands for this tree.
# Arguments: build folder, commit, then units.
set -u -o pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
out=$(realpath -m "${1:?build folder}")
commit=${2:?commit}
shift 2
[ $# -gt 0 ] || { echo "FAIL unit-same: name the units"; exit 1; }
command -v yosys > /dev/null || { echo "FAIL unit-same: missing tool yosys"; exit 1; }
git -C "$root" rev-parse -q --verify "$commit^{commit}" > /dev/null || { echo "FAIL unit-same: no commit $commit"; exit 1; }

old=$out/tree_$commit
if [ ! -d "$old" ]; then
  mkdir -p "$old"
  git -C "$root" archive "$commit" | tar -x -C "$old" || { echo "FAIL unit-same: cannot unpack $commit"; exit 1; }
fi

# the sources, defines and top parameters that the tree's own layout configuration gives the unit
config() {
  printf 'unit-config:\n\t@echo $(VERILOG_DEFINES) $(VERILOG_FILES)\n\t@echo $(VERILOG_TOP_PARAMS)\n' |
    make -s --no-print-directory -f "$1/syn/pnr_config.mk" -f - DESIGN_CONFIG="$1/syn/pnr_config.mk" UNIT="$2" unit-config
}

# elaborated, processes to netlists, unused wires gone, generated names numbered in order,
# written without source attributes, so that only the logic is compared
elaborate() {
  local tree=$1 unit=$2 netlist=$3 lines params=""
  lines=$(config "$tree" "$unit") || { echo "no layout configuration of $unit"; return 1; }
  set -- $(sed -n 2p <<< "$lines")
  while [ $# -ge 2 ]; do
    params+=" -G $1=$2"
    shift 2
  done
  TMPDIR=/tmp yosys -q -l "$netlist.log" -p "read_slang $(sed -n 1p <<< "$lines") --top $unit $params; \
    proc; opt_clean -purge; rename -enumerate; write_verilog -noattr $netlist" > /dev/null
}

status=0
for unit in "$@"; do
  if ! elaborate "$old" "$unit" "$out/${unit}_$commit.v" || ! elaborate "$root" "$unit" "$out/$unit.v"; then
    echo "FAIL unit-same: $unit does not elaborate (logs in $out)"
    status=1
  elif cmp -s "$out/${unit}_$commit.v" "$out/$unit.v"; then
    echo "unit-same: $unit elaborates to the same logic at $commit"
  else
    echo "DIFF unit-same: $unit differs from $commit ($(diff "$out/${unit}_$commit.v" "$out/$unit.v" | grep -c '^[<>]') lines)"
    status=1
  fi
done
exit $status
