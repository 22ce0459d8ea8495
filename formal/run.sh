#!/usr/bin/env bash
# Run every task of the cluster table proof; fails unless each one reports PASS,
# so an undecided induction or a bounded counterexample fails
set -u
cd "$(dirname "$0")"
out=../build/formal
export TMPDIR=/tmp
mkdir -p "$out"

tasks=$(sed -n '/^\[tasks\]/,/^\[/{/^\[/d;/^$/d;p}' bsq_uf_table.sby | awk '{print $1}')
if [ -z "$tasks" ]; then
  echo "FAIL no tasks found in bsq_uf_table.sby"
  exit 1
fi

# Tasks run side by side
for task in $tasks; do
  rm -f "$out/bsq_uf_table_$task/status"
  (
    start=$(date +%s)
    sby -f -d "$out/bsq_uf_table_$task" bsq_uf_table.sby "$task" >"$out/bsq_uf_table_$task.log" 2>&1
    echo $(($(date +%s) - start)) >"$out/bsq_uf_table_$task.seconds"
  ) &
done
wait

status=0
for task in $tasks; do
  result=$(awk '{print $1}' "$out/bsq_uf_table_$task/status" 2>/dev/null)
  seconds=$(cat "$out/bsq_uf_table_$task.seconds" 2>/dev/null)
  group=$(awk -v task="$task" '$1 == task {print $2}' bsq_uf_table.sby)
  mode=$(sed -n "s/^\($task\|${group:-$task}\): mode //p" bsq_uf_table.sby)
  depth=$(sed -n "s/^\($task\|${group:-$task}\): depth //p" bsq_uf_table.sby)
  case $mode in
    prove) kind="unbounded, k-induction of depth $depth" ;;
    bmc) kind="bounded to $depth steps, not a proof beyond them" ;;
    *) kind="every cover reached within $depth steps" ;;
  esac
  if [ "$result" = PASS ]; then
    echo "PASS $task ($kind, ${seconds} s)"
  else
    echo "FAIL $task: ${result:-no status} (${seconds:-?} s, see $out/bsq_uf_table_$task.log)"
    status=1
  fi
done
exit $status
