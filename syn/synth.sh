#!/usr/bin/env bash
# Synthesis and timing at full size

set -euo pipefail
cd "$(dirname "$0")/.."
root=$PWD
out=build/synth
top=${SYNTH_TOP:-dmp_top}

# Yosys abc can hang on a long TMPDIR or an unset TERM
export TMPDIR=/tmp TERM=xterm
[ -d "${PDK_ROOT:-}/ihp-sg13g2" ] || { echo "synth: PDK_ROOT does not hold ihp-sg13g2"; exit 1; }
[ -f "${FLOW_HOME:-}/Makefile" ] || { echo "synth: FLOW_HOME does not hold the layout flow"; exit 1; }
for tool in yosys openroad; do
  command -v "$tool" > /dev/null || { echo "synth: $tool is not installed"; exit 1; }
done
rm -rf "$out"
mkdir -p "$out"

# Run the synthesis step of the layout flow, so both targets time one netlist
echo "synth: yosys through the layout flow, log in $out/synth.log"
if ! make -C "$out" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
    DMP_ROOT="$root" DMP_TOP=$top NUM_CORES=2 synth > "$out/synth.log" 2>&1; then
  grep -B2 -A4 -i "error" "$out/synth.log" | head -n 40
  echo "synth: the flow synthesis failed, see $out/synth.log"
  exit 1
fi
results=$out/results/ihp-sg13g2/$top/base
[ -f "$results/1_synth.odb" ] || { echo "synth: no netlist from the flow"; exit 1; }

echo "synth: timing at the slow and fast corners, log in $out/sta.log"
DMP_ODB=$results/1_synth.odb \
  DMP_MACROS=$(grep -o 'RM_IHPSG13_[A-Za-z0-9_]*' "$results/1_2_yosys.v" | sort -u | tr '\n' ' ') \
  openroad -no_splash -threads 2 -exit syn/sta.tcl > "$out/sta.log" 2>&1 || { tail -n 20 "$out/sta.log"; exit 1; }
if grep -E "^(Error|Warning|\[ERROR|\[WARNING)" "$out/sta.log"; then
  echo "synth: the timing run reported problems, see $out/sta.log"
  exit 1
fi

# Summarize
read -r cells macros logic_area macro_area < <(awk '{ value[$1] = $2 }
  END { print value["cells"], value["macros"], value["logic_area"], value["macro_area"] }' "$out/area.rpt")
[ -n "$macro_area" ] || { echo "synth: no cell count or area in $out/area.rpt"; exit 1; }
echo
printf 'cells          %s (%s SRAM macros)\nlogic area     %s um2\nmacro area     %s um2\n' \
  "$cells" "$macros" "$logic_area" "$macro_area"
echo
printf '%-12s %12s %12s %12s %12s\n' group "setup slow" "setup fast" "hold slow" "hold fast"
groups=$(awk 'NR > 2 && NF == 2 { print $1 }' "$out/slack_max_slow.rpt")
[ -n "$groups" ] || { echo "synth: no path groups in $out/slack_max_slow.rpt"; exit 1; }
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
