#!/usr/bin/env bash
# Verilator -Wall and slang on each shipped build; arguments are top:filelist pairs.
# Every RTL file must also be as verible-verilog-format writes it.
# The builds are linted side by side, JOBS at a time, and reported in argument order.
set -u
build=${BUILD:-build}
jobs=${JOBS:-$(nproc)}
mkdir -p "$build/lint"

lint_one() {
  local top=$1 list=$2 report=$build/lint/$1.txt out
  : > "$report"
  if [ ! -f "$list" ]; then
    echo "FAIL lint $top: missing $list" >> "$report"; return
  fi
  if verilator --lint-only -Wall dv/lint/waivers.vlt -f rtl/ppn_common.f -f "$list" --top-module "$top" \
      > /dev/null 2> "$build/lint_$top.log"; then
    echo "PASS verilator lint $top" >> "$report"
  else
    cat "$build/lint_$top.log" >> "$report"; echo "FAIL verilator lint $top" >> "$report"
  fi
  out=$(slang -f rtl/ppn_common.f -f "$list" --top "$top" 2>&1)
  if echo "$out" | grep -q "Build succeeded: 0 errors, 0 warnings"; then
    echo "PASS slang $top" >> "$report"
  else
    { echo "$out" | tail -30; echo "FAIL slang $top"; } >> "$report"
  fi
}

source "$(dirname "$0")/side_by_side.sh"
side_by_side lint "$@"
status=$?

# formatting
unformatted=0
for file in $(find rtl -name '*.sv' | sort); do
  if ! verible-verilog-format --verify "$file" > /dev/null 2>&1; then
    echo "FAIL verible format $file"; unformatted=1
  fi
done
if [ $unformatted -eq 0 ]; then echo "PASS verible format rtl"; else status=1; fi
exit $status
