#!/usr/bin/env bash
# Gate-level checks of the synthesized netlist

set -euo pipefail
cd "$(dirname "$0")/.."
root=$PWD
top=${GATES_TOP:-dmp_top}
out=build/gates/$top

# Pick the top-level test and its testbench top
case $top in
  dmp_top)
    test=top_smoke
    bench_top=tb_top
    ;;
  dmp_hsr_top)
    test=hsr_top_smoke
    bench_top=tb_hsr_top
    ;;
  dmp_tc_top)
    test=tc_top_smoke
    bench_top=tb_tc_top
    ;;
  *)
    echo "gates: GATES_TOP must be dmp_top, dmp_hsr_top or dmp_tc_top"
    exit 1
    ;;
esac

# Yosys abc can hang on a long TMPDIR or an unset TERM
export TMPDIR=/tmp TERM=xterm
[ -d "${PDK_ROOT:-}/ihp-sg13g2" ] || { echo "gates: PDK_ROOT does not hold ihp-sg13g2"; exit 1; }
[ -f "${FLOW_HOME:-}/Makefile" ] || { echo "gates: FLOW_HOME does not hold the layout flow"; exit 1; }
for tool in yosys iverilog vvp verilator timeout; do
  command -v "$tool" > /dev/null || { echo "gates: $tool is not installed"; exit 1; }
done
cells=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_stdcell
for file in "$cells/verilog/sg13g2_stdcell.v" "$cells/verilog/sg13g2_udp.v" \
    "$cells/lib/sg13g2_stdcell_typ_1p20V_25C.lib"; do
  [ -f "$file" ] || { echo "gates: $file is missing"; exit 1; }
done
mkdir -p "$out"

# Check that a netlist is newer than every source it was built from
fresh() {
  [ -f "$1" ] && [ -z "$(find rtl syn/config.mk syn/constraint.sdc -newer "$1" -print -quit)" ]
}

# Take the netlist of make synth, or run the same flow step here
netlist=build/synth/results/ihp-sg13g2/$top/base/1_2_yosys.v
if fresh "$netlist"; then
  echo "gates: netlist from make synth"
else
  netlist=$out/synth/results/ihp-sg13g2/$top/base/1_2_yosys.v
  if fresh "$netlist"; then
    echo "gates: netlist from an earlier run of this target"
  else
    echo "gates: no current netlist, yosys through the layout flow, log in $out/synth/synth.log"
    rm -rf "$out/synth"
    mkdir -p "$out/synth"
    if ! make -C "$out/synth" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
        DMP_ROOT="$root" DMP_TOP=$top NUM_CORES=2 synth > "$out/synth/synth.log" 2>&1 ||
        [ ! -f "$netlist" ]; then
      grep -B2 -A4 -i "error" "$out/synth/synth.log" | head -n 40
      echo "gates: the flow synthesis failed, see $out/synth/synth.log"
      exit 1
    fi
  fi
fi
echo "gates: netlist $netlist"

# Count cells, flops, flops whose reset pin is tied high and SRAM macros
read -r cell_count flops unreset macros < <(awk '
  $1 ~ /^(sg13g2_|RM_IHPSG13)/ && /\($/ {
    type = $1; count++
    if (type ~ /^RM_IHPSG13/) macros++
    if (type ~ /^sg13g2_s?df/) flops++
    next
  }
  /^ *\);/ { type = ""; next }
  type ~ /^sg13g2_tiehi/ && /\.L_HI\(/ { net = $0; sub(/.*\.L_HI\(/, "", net); sub(/\).*/, "", net); high[net] = 1 }
  type ~ /^sg13g2_s?df/ && /\.RESET_B\(/ { net = $0; sub(/.*\.RESET_B\(/, "", net); sub(/\).*/, "", net); reset[net]++ }
  END {
    for (net in reset) if (net in high || net == "1'"'"'h1") unreset += reset[net]
    print count + 0, flops + 0, unreset + 0, macros + 0
  }' "$netlist")
[ "${cell_count:-0}" -gt 0 ] && [ "${flops:-0}" -gt 0 ] || { echo "gates: no cells or flops found in the netlist"; exit 1; }
echo "gates: $cell_count cells, $flops flops ($unreset without reset), $macros SRAM macros"

passed=0
failed=0

# Reset from unknown state in Icarus with the PDK cell models
echo "gates: reset from X, icarus, log in $out/reset.log"
reset_ok=0
if iverilog -g2012 -gno-specify -o "$out/reset.vvp" -s tb_gates_reset \
    -I dv/gates -DGATES_TOP_FILE=\"${top}_reset.vh\" \
    dv/gates/tb_gates_reset.v dv/gates/dmp_sram_models.v "$netlist" \
    "$cells/verilog/sg13g2_stdcell.v" "$cells/verilog/sg13g2_udp.v" > "$out/reset_build.log" 2>&1; then
  # Icarus cannot model the ifnone paths of three cells, which -gno-specify drops anyway
  grep -v "sorry: ifnone with an edge-sensitive path" "$out/reset_build.log" || true
  set +e
  timeout 1200 vvp -n "$out/reset.vvp" 2>&1 | tee "$out/reset.log" | grep --line-buffered -E "^\[|checks"
  status=${PIPESTATUS[0]}
  set -e
  [ "$status" = 124 ] && echo "gates: the reset run timed out"
  if [ "$status" = 0 ] && grep -q "^TEST PASSED" "$out/reset.log" &&
      ! grep -q "ERROR\|TEST FAILED" "$out/reset.log"; then
    reset_ok=1
  fi
else
  tail -n 20 "$out/reset_build.log"
  echo "gates: the reset bench did not compile"
fi
if [ $reset_ok = 1 ]; then
  echo "gates: PASS reset from X"
  passed=$((passed + 1))
else
  echo "gates: FAIL reset from X, see $out/reset.log"
  failed=$((failed + 1))
fi

# Give every cell its Liberty function, because Verilator cannot run the PDK primitives
echo "gates: $test, verilator on the netlist with Liberty cell functions, log in $out/$test.log"
smoke_ok=0
if yosys -q -l "$out/cells.log" -p "read_liberty -ignore_miss_func $cells/lib/sg13g2_stdcell_typ_1p20V_25C.lib;
    read_verilog -lib dv/gates/dmp_sram_models.v; read_verilog $netlist;
    hierarchy -check -top $top; flatten; opt_clean -purge; stat;
    write_verilog -noattr $out/netlist_cells.v" > /dev/null 2>&1; then
  if grep -q '\bsg13g2_' "$out/netlist_cells.v"; then
    echo "gates: cells without a Liberty function are left in $out/netlist_cells.v"
  else
    echo "gates: building the top-level bench, log in $out/${test}_build.log"
    if timeout 5400 verilator --binary --timing --assert -Wno-fatal --x-assign unique --x-initial unique \
        -j 2 -Mdir "$out/bench" -f dv/gates/${test%_smoke}_gates.f > "$out/${test}_build.log" 2>&1; then
      set +e
      DMP_BUILD=$out timeout 3600 "$out/bench/V$bench_top" +TEST=$test +verilator+seed+1 +verilator+rand+reset+2 2>&1 |
        tee "$out/$test.log" | grep --line-buffered -E "^\[[0-9]+\]|TEST"
      status=${PIPESTATUS[0]}
      set -e
      [ "$status" = 124 ] && echo "gates: $test timed out"
      if [ "$status" = 0 ] && grep -q "TEST PASSED" "$out/$test.log" &&
          ! grep -q "TEST FAILED\|%Error\|Assertion failed" "$out/$test.log"; then
        smoke_ok=1
      fi
    else
      grep "^%Error" "$out/${test}_build.log" | head -n 10 || tail -n 10 "$out/${test}_build.log"
      echo "gates: the top-level bench did not build"
    fi
  fi
else
  grep -i "error" "$out/cells.log" | head -n 10 || true
  echo "gates: yosys could not map the netlist to Liberty functions, see $out/cells.log"
fi
if [ $smoke_ok = 1 ]; then
  echo "gates: PASS $test on the netlist"
  passed=$((passed + 1))
else
  echo "gates: FAIL $test on the netlist, see $out/$test.log"
  failed=$((failed + 1))
fi

echo "gates: run time $((SECONDS / 60)) min $((SECONDS % 60)) s"
echo "$passed passed, $failed failed"
[ $failed = 0 ]
