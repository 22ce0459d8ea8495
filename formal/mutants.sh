#!/usr/bin/env bash
# Deliberate test bugs in copies of the cluster table: mutants.sh [sim | formal DEPTH]
# Each bug is applied to a copy under build/formal/mutants and must be caught.
set -u
cd "$(dirname "$0")/.."
mode=${1:-sim}
depth=${2:-13}
out=build/formal/mutants
export TMPDIR=/tmp
mkdir -p "$out"

# Name, original text, replacement (deliberate test bugs, never in rtl/)
bugs=(
  "tie_break|e_q.a < e_q.b);|e_q.a > e_q.b);"
  "parity|parity: attr_a.parity ^ attr_b.parity,|parity: attr_a.parity,"
  "size_drop|size: attr_a.size + attr_b.size,|size: attr_a.size \| attr_b.size,"
  "no_par_fwd|if (fwd_par_valid_q && fwd_par_label_q == e_q.a) parent_a = label_t'(fwd_par_value_q);|"
  "no_attr_fwd|if (fwd_attr_valid_q && fwd_attr_label_q == e_q.b) attr_b = fwd_attr_value_q;|"
  "hazard_off|&& word_clash(iss_op, e_q);|&& 1'b0;"
  "compress_self|par_wr_value = entry_t'(e_q.a);\n          end|par_wr_value = entry_t'(e_q.a_orig);\n          end"
  "compress_cycle|par_wr_label = e_q.a_orig;\n            par_wr_value = entry_t'(e_q.a);|par_wr_label = e_q.a;\n            par_wr_value = entry_t'(e_q.a_orig);"
  "active_drop|active_next   = active_count_q + ClusterSizeW'(active(e_q.attr));|active_next   = active_count_q;"
)

survived=0
for bug in "${bugs[@]}"; do
  IFS='|' read -r name from to <<<"$bug"
  dir=$out/$name
  mkdir -p "$dir"
  if ! python3 - "$from" "$to" rtl/bsq_uf_table.sv "$dir/bsq_uf_table.sv" <<'PY'; then
import sys
old, new, src, dst = sys.argv[1:]
old = old.replace('\\n', '\n').replace('\\|', '|')
new = new.replace('\\n', '\n').replace('\\|', '|')
text = open(src).read()
if text.count(old) != 1:
    sys.exit(f"text to mutate found {text.count(old)} times")
open(dst, 'w').write(text.replace(old, new))
PY
    echo "FAIL $name: not applied"
    survived=1
    continue
  fi

  if [ "$mode" = formal ]; then
    sed -e "s#^\.\./rtl/bsq_uf_table.sv#$name/bsq_uf_table.sv#" -e "s#^\.\./rtl/#../../../rtl/#" \
      -e "s#^bsq_uf_table_\(shadow\|props\).sv#../../../formal/&#" -e "s/^depth .*/depth $depth/" \
      formal/bsq_uf_table.sby >"$out/$name.sby"
    (cd "$out" && sby -f "$name.sby" bmc >"$name.formal.log" 2>&1)
    seen=$(grep -m1 -o "Assert failed in .*" "$out/$name.formal.log")
    if grep -q "DONE (FAIL" "$out/$name.formal.log" && [ -n "$seen" ]; then
      echo "KILLED $name: $seen"
    else
      echo "SURVIVED $name: $(grep -m1 -o 'DONE (.*)' "$out/$name.formal.log")"
      survived=1
    fi
  else
    sed "s#rtl/bsq_uf_table.sv#$dir/bsq_uf_table.sv#" dv/unit/uf_formal_props/tb.f >"$dir/tb.f"
    OPT=-O0 scripts/vl_build.sh "$dir/sim" -f "$dir/tb.f"
    if [ "$(cat "$dir/sim/build.status")" != 0 ]; then
      echo "FAIL $name: build error, not a kill"
      survived=1
      continue
    fi
    scripts/run_test.sh "$dir/sim.result" "$dir/sim"
    seen=$(grep -m1 -o "Assertion failed in [^:]*" "$dir/sim.log")
    if grep -q "^FAIL" "$dir/sim.result" && [ -n "$seen" ]; then
      echo "KILLED $name: $seen"
    else
      echo "SURVIVED $name: $(cat "$dir/sim.result")"
      survived=1
    fi
  fi
done
exit $survived
