#!/usr/bin/env bash
# Deliberate test bugs in copies of the cluster table: mutants.sh [sim | formal DEPTH] [NAME...]
# Each bug is applied to a copy under build/formal/mutants and must be caught.
set -u
cd "$(dirname "$0")/.."
mode=${1:-sim}
shift
depth=13
if [ "$mode" = formal ]; then
  depth=${1:-13}
  shift
fi
only=" $* "
out=build/formal/mutants
export TMPDIR=/tmp
mkdir -p "$out"

# Name, original text, replacement (deliberate test bugs, never in rtl/)
bugs=(
  "tie_break|s3_parent_q[LaneA] < s3_parent_q[LaneB]);|s3_parent_q[LaneA] > s3_parent_q[LaneB]);"
  "parity|parity: attr[LaneA].parity ^ attr[LaneB].parity,|parity: attr[LaneA].parity,"
  "size_drop|size: attr[LaneA].size + attr[LaneB].size,|size: attr[LaneA].size \\| attr[LaneB].size,"
  "no_parent_forward|if (own_new) s1_parent[lane] = par_wr_value_q;|"
  "no_parent_met|if (own_old) s1_parent[lane] = par_old_value_q;|"
  "no_attr_forward|if (own_new) s2_attr[lane] = attr_wr_value_q;|"
  "no_late_forward|if (attr_wr_live_q && attr_wr_label_q == s3_parent_q[lane]) attr[lane] = attr_wr_value_q;|"
  "no_parent_collision|s1_dirty[lane] = met && !s1_taken[lane]|s1_dirty[lane] = 1'b0 && met && !s1_taken[lane]"
  "no_attr_collision|(met && !s2_taken[lane] && !s2_moved[lane] && s2_op_q.kind != OpAlloc)|1'b0"
  "no_moved_check|s2_moved[lane] = union_q && par_wr_label_q == parent;|s2_moved[lane] = 1'b0;"
  "no_joined_check|s2_joined[lane] = union_now && (|s2_joined[lane] = 1'b0 && ("
  "no_fresh_check|return valid && !ghost && op.kind == OpAlloc && !op.full && op.lane[LaneA].label == label;|return 1'b0;"
  "ghost_executes|s3_live = s3_valid_q && !s3_ghost_q;|s3_live = s3_valid_q;"
  "loser_stays_root|.lose_i      (union_q),|.lose_i      (1'b0),"
  "held_self|held_value = joined ? winner : s3_parent_q[LaneB];|held_value = held_label;"
  "compress_self|value: s3_parent_q[compress_lane]|value: s3_op_q.lane[compress_lane].orig"
  "active_drop|active_q + ClusterSizeW'(active(attr_wr.value))|active_q + ClusterSizeW'(s3_op_q.kind != OpAlloc && active(attr_wr.value))"
)

survived=0
for bug in "${bugs[@]}"; do
  IFS='|' read -r name from to <<<"$bug"
  if [ "$only" != "  " ] && [[ "$only" != *" $name "* ]]; then
    continue
  fi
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
      -e "s#^\(bsq_uf_table_\|model/\)#../../../formal/\1#" -e "s/^bmc: depth .*/bmc: depth $depth/" \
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
