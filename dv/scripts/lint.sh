#!/usr/bin/env bash
# Verilator -Wall and slang on each shipped build; arguments are top:filelist pairs.
set -u
status=0
mkdir -p "${BUILD:-build}"
for pair in "$@"; do
  top=${pair%%:*}
  list=${pair#*:}
  if [ ! -f "$list" ]; then
    echo "FAIL lint $top: missing $list"; status=1; continue
  fi
  if verilator --lint-only -Wall dv/lint/waivers.vlt -f rtl/ppn_common.f -f "$list" --top-module "$top" > /dev/null 2> "${BUILD:-build}/lint_$top.log"; then
    echo "PASS verilator lint $top"
  else
    cat "${BUILD:-build}/lint_$top.log"; echo "FAIL verilator lint $top"; status=1
  fi
  out=$(slang -f rtl/ppn_common.f -f "$list" --top "$top" 2>&1)
  if echo "$out" | grep -q "Build succeeded: 0 errors, 0 warnings"; then
    echo "PASS slang $top"
  else
    echo "$out" | tail -30; echo "FAIL slang $top"; status=1
  fi
done
exit $status
