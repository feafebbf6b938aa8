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

# the parameters that syn/pnr_config.mk gives a unit's synthesis
params() {
  case $1 in
    ppn_regs | ppn_regs_mgr) echo "-G RecordsW=5" ;;
    ppn_ni_eject) echo "-G CollectReports=1" ;;
  esac
}

# elaborated, processes to netlists, unused wires gone, generated names numbered in order,
# written without source attributes, so that only the logic is compared
elaborate() {
  local tree=$1 unit=$2 netlist=$3 list extra=""
  list=$(cd "$tree" && grep -l "/$unit.sv\$" rtl/ppn_*.f | grep -v -e ppn_top.f -e ppn_common.f | head -1)
  if [ -f "$tree/syn/afifo/$unit.sv" ]; then
    list=rtl/ppn_ni.f
    extra=syn/afifo/$unit.sv
  fi
  # a tile is elaborated from the block's file list, as make pnr synthesizes it
  [ -n "$list" ] || list=$(cd "$tree" && grep -l "/$unit.sv\$" rtl/ppn_top.f)
  [ -n "$list" ] || { echo "no file list holds $unit"; return 1; }
  (cd "$tree" && TMPDIR=/tmp yosys -q -l "$netlist.log" -p "read_slang -D PPN_ASAP7_MACROS \
      -f rtl/ppn_common.f -f $list $extra syn/asap7_macros.sv --top $unit $(params "$unit"); \
      proc; opt_clean -purge; rename -enumerate; write_verilog -noattr $netlist" > /dev/null)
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
