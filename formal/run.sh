#!/usr/bin/env bash
# Run every task of the cluster table proof; fails unless each one reports PASS
set -u
cd "$(dirname "$0")"
out=../build/formal
export TMPDIR=/tmp
mkdir -p "$out"

tasks=$(sed -n '/^\[tasks\]/,/^\[/{/^\[/d;/^$/d;p}' bsq_uf_table.sby)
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
  if [ "$result" = PASS ]; then
    echo "PASS $task (${seconds} s)"
  else
    echo "FAIL $task: ${result:-no status} (${seconds:-?} s, see $out/bsq_uf_table_$task.log)"
    status=1
  fi
done
exit $status
