#!/usr/bin/env bash
# Elaborate one build in Yosys: elab.sh BUILD OUT_DIR
# Fails on a latch, a combinational loop, an undriven or a multiply driven net.
build=$1
out=$2
log=$out/elab_$build.yosys.log
netlist=$out/elab_$build.il
mkdir -p "$out"

# The growth pipeline's forwarding functions nest their lane, bit and column
# loops deeper than slang's default unroll limit of 4000, so we raise it
if ! yosys -q -l "$log" -p "
    read_slang --unroll-limit=65536 --top bsq_decoder -f rtl/bsq_$build.f
    hierarchy -check -top bsq_decoder
    proc
    flatten
    check -assert -nolatches
    write_rtlil $netlist"; then
  grep -E -i -m 20 "error|problem" "$log"
  echo "FAIL: yosys stopped, see $log"
  exit 1
fi

if ! grep -q "Found and reported 0 problems" "$log"; then
  echo "FAIL: no clean check report in $log"
  exit 1
fi

if grep -i "latch inferred" "$log"; then
  echo "FAIL: latch inferred"
  exit 1
fi

# The slang front end drives undriven bits from an all-x buffer, which check
# does not report, so we list the targets of such buffers here.
undriven=$(awk '
  $1 == "cell" { buffer = ($2 == "$buf"); source_x = 0; next }
  buffer && $1 == "connect" && $2 == "\\A" && $3 ~ /^[0-9]+'"'"'x+$/ { source_x = 1; next }
  buffer && source_x && $1 == "connect" && $2 == "\\Y" { $1 = ""; $2 = ""; print; next }
  $1 == "end" { buffer = 0 }
' "$netlist")
if [ -n "$undriven" ]; then
  echo "FAIL: undriven nets:"
  echo "$undriven"
  exit 1
fi

echo "elaboration of $build clean"
