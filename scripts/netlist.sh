#!/usr/bin/env bash
# Netlist test on a synthesized netlist: netlist.sh OUT_DIR NETLIST MODEL_DIR
# Writes OUT_DIR/result.txt, PASS or a FAIL line with the reason, and exits 0.
out=$1
netlist=$2
model=$3
result=$out/result.txt
mkdir -p "$out"

fail() {
  echo "FAIL $*" >"$result"
  exit 0
}

cells=${FLOW_HOME:-}/platforms/asap7/verilog/stdcell
cell_files=()
for group in AO INVBUF OA SEQ SIMPLE; do
  file=$(ls "$cells"/asap7sc7p5t_"${group}"_RVT_*.v 2>/dev/null | head -n 1)
  [ -n "$file" ] || fail "no ASAP7 $group cell models in $cells"
  cell_files+=("$file")
done
[ -f "$netlist" ] || fail "no netlist $netlist"
command -v iverilog >/dev/null && command -v vvp >/dev/null || fail "Icarus Verilog is not installed"

# The flops must start unknown, so no cell model or netlist may set a value
# at time 0
if grep -l -w initial "${cell_files[@]}" "$netlist" dv/gate/*.v dv/gate/bsq_gate_*.sv >"$out/initial.txt"; then
  fail "initial block in $(head -n 1 "$out/initial.txt")"
fi

# Flop cells
# The cell check covers two flop types. A netlist with any other sequential
# cell fails until the check covers it too.
seq_file=${cell_files[3]}
grep -o '^module [A-Za-z0-9_]*' "$seq_file" | awk '{ print $2 }' | sort -u >"$out/seq_cells.txt"
grep -oE '^ +[A-Za-z0-9_]+_ASAP7_75t_R ' "$netlist" | tr -d ' ' | sort -u >"$out/cells_used.txt"
unchecked=$(comm -12 "$out/seq_cells.txt" "$out/cells_used.txt" |
  grep -vx -e DFFHQx4_ASAP7_75t_R -e DFFASRHQNx1_ASAP7_75t_R | tr '\n' ' ')
[ -z "$unchecked" ] || fail "flop cells the cell check does not cover: $unchecked"

TIMEFORMAT="%0R %0U %0S check netlist_cells"
{ time iverilog -g2012 -o "$out/cells.vvp" dv/gate/tb_cells.sv "${cell_files[@]}" \
  >"$out/cells.log" 2>&1 && vvp -n "$out/cells.vvp" >>"$out/cells.log" 2>&1; } 2>>"${TIME_LOG:-/dev/null}"
grep -qx "CELLS PASS" "$out/cells.log" || fail "flop cell check, see $out/cells.log"

# Trace of the netlist line of the test list, run on the RTL model
args=$(awk '$1 == "netlist" { for (i = 2; i < NF; i++) printf "%s ", $i }' dv/tests/tests.list)
[ -n "$args" ] || fail "no netlist line in dv/tests/tests.list"
# shellcheck disable=SC2086
scripts/run_test.sh "$out/trace.result" "$model" $args +TRACE="$out/trace.txt"
grep -qx "PASS trace" "$out/trace.result" || fail "trace run: $(cat "$out/trace.result")"

# Netlist
TIMEFORMAT="%0R %0U %0S compile netlist"
{ time iverilog -g2012 -o "$out/gate.vvp" dv/gate/tb_gate.sv dv/gate/bsq_gate_ram.sv \
  dv/gate/bsq_gate_regfile.sv dv/gate/fake*.v "$netlist" "${cell_files[@]}" \
  >"$out/compile.log" 2>&1; } 2>>"${TIME_LOG:-/dev/null}" || fail "netlist compile, see $out/compile.log"

TIMEFORMAT="%0R %0U %0S run netlist"
{ time timeout "${NETLIST_TIMEOUT:-900}" vvp -n "$out/gate.vvp" +TRACE="$out/trace.txt" \
  </dev/null >"$out/gate.log" 2>&1; } 2>>"${TIME_LOG:-/dev/null}"
code=$?
[ "$code" -ne 124 ] || fail "netlist run: wall-clock time-out after ${NETLIST_TIMEOUT:-900} s"
[ "$code" -eq 0 ] || fail "netlist run: exit $code, see $out/gate.log"
verdict=$(grep -E '^GATE (PASS|FAIL)' "$out/gate.log" | tail -n 1)
case "$verdict" in
  "GATE PASS") echo PASS >"$result" ;;
  "GATE FAIL "*) fail "${verdict#GATE FAIL }, see $out/gate.log" ;;
  *) fail "netlist run: no verdict, see $out/gate.log" ;;
esac
