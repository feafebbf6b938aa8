#!/usr/bin/env bash
# Yosys elaboration of each shipped build: no latch outside the clock-gate wrapper,
# no combinational loop, no undriven or multiply driven net.
set -u
status=0
build=${BUILD:-build}
mkdir -p "$build"
for pair in "$@"; do
  top=${pair%%:*}
  list=${pair#*:}
  if [ ! -f "$list" ]; then
    echo "FAIL elab $top: missing $list"; status=1; continue
  fi
  log=$build/elab_$top.log
  if TMPDIR=/tmp yosys -q -l "$log" -p "read_slang -DSYNTHESIS -f rtl/ppn_common.f -f $list --top $top; \
      hierarchy -check -top $top; proc; opt_clean; check -assert; \
      select -assert-none t:\$dlatch t:\$adlatch %u t:\$dlatchsr %u t:\$sr %u ppn_clk_gate %n %i" > /dev/null 2>&1; then
    echo "PASS elab $top"
  else
    grep -iE "error|warning|assert" "$log" | head -30; echo "FAIL elab $top"; status=1
  fi
done
exit $status
