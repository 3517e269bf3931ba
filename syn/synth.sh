#!/usr/bin/env bash
# Synthesis and timing at full size

set -euo pipefail
cd "$(dirname "$0")/.."
out=build/synth

# Yosys abc can hang on a long TMPDIR or an unset TERM
export TMPDIR=/tmp TERM=xterm
[ -d "${PDK_ROOT:-}/ihp-sg13g2" ] || { echo "synth: PDK_ROOT does not hold ihp-sg13g2"; exit 1; }
for tool in yosys sta; do
  command -v "$tool" > /dev/null || { echo "synth: $tool is not installed"; exit 1; }
done
rm -rf "$out"
mkdir -p "$out"

echo "synth: yosys, log in $out/yosys.log"
if ! yosys -q -l "$out/yosys.log" -c syn/synth.tcl; then
  grep -A4 "error:" "$out/yosys.log" | head -n 40
  exit 1
fi

echo "synth: sta at the slow and fast corners"
DMP_MACROS=$(grep -o 'RM_IHPSG13_[A-Za-z0-9_]*' "$out/dmp_top.v" | sort -u | tr '\n' ' ') \
  sta -no_splash -exit syn/sta.tcl > "$out/sta.log" 2>&1 || { cat "$out/sta.log"; exit 1; }
if grep -E "^(Error|Warning)" "$out/sta.log"; then
  echo "synth: sta reported problems, see $out/sta.log"
  exit 1
fi

# Summarize
cells=$(awk '$NF == "cells" { print $1; exit }' "$out/area.rpt")
total=$(awk '/Chip area/ { print $NF; exit }' "$out/area.rpt")
macro=$(awk '/Chip area/ { print $NF; exit }' "$out/area_macros.rpt")
macros=$(awk '$NF == "cells" { print $1; exit }' "$out/area_macros.rpt")
[ -n "$cells" ] && [ -n "$total" ] || { echo "synth: no cell count or area in $out/area.rpt"; exit 1; }
echo
printf 'cells          %s (%s SRAM macros)\n' "$cells" "${macros:-0}"
awk -v total="$total" -v macro="${macro:-0}" 'BEGIN {
  printf "logic area     %.0f um2\nmacro area     %.0f um2\n", total - macro, macro }'
echo
printf '%-12s %12s %12s %12s %12s\n' group "setup slow" "setup fast" "hold slow" "hold fast"
groups=$(awk 'NR > 2 && NF == 2 { print $1 }' "$out/slack_max_slow.rpt")
for group in $groups; do
  row=$(printf '%-12s' "$group")
  for report in max_slow max_fast min_slow min_fast; do
    slack=$(awk -v group="$group" '$1 == group { print $2 }' "$out/slack_$report.rpt")
    row+=$(printf ' %12s' "${slack:-none}")
  done
  echo "$row"
done
echo

# Fail on negative setup slack, because hold is fixed by buffering in the layout flow
negative=$(awk 'NR > 2 && NF == 2 && $2 < 0' "$out/slack_max_slow.rpt" "$out/slack_max_fast.rpt")
if [ -n "$negative" ]; then
  echo "synth: negative setup slack, see $out/setup_slow.rpt"
  exit 1
fi
echo "synth: setup met at both corners, hold is checked after placement by make pnr"
