#!/usr/bin/env bash
# Yosys elaboration of each shipped build: no latch, no combinational loop, no undriven or
# multiply driven net.
# The builds are elaborated side by side, JOBS at a time, and reported in argument order.
set -u
build=${BUILD:-build}
jobs=${JOBS:-$(nproc)}
mkdir -p "$build/elab"

elab_one() {
  local top=$1 list=$2 report=$build/elab/$1.txt log=$build/elab_$1.log
  : > "$report"
  if [ ! -f "$list" ]; then
    echo "FAIL elab $top: missing $list" >> "$report"; return
  fi
  if TMPDIR=/tmp yosys -q -l "$log" -p "read_slang -DSYNTHESIS -f rtl/ppn_common.f -f $list --top $top; \
      hierarchy -check -top $top; proc; opt_clean; check -assert; \
      select -assert-none t:\$dlatch t:\$adlatch %u t:\$dlatchsr %u t:\$sr %u" > /dev/null 2>&1; then
    echo "PASS elab $top" >> "$report"
  else
    { grep -iE "error|warning|assert" "$log" | head -30; echo "FAIL elab $top"; } >> "$report"
  fi
}

source "$(dirname "$0")/side_by_side.sh"
side_by_side elab "$@"
