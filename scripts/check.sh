#!/usr/bin/env bash
# Run one check and record it: check.sh RESULT_FILE COMMAND...
# The command output goes to RESULT_FILE with .log in place of .result.
result=$1
shift
name=$(basename "$result" .result)
log=${result%.result}.log
mkdir -p "$(dirname "$result")"

TIMEFORMAT="%0R %0U %0S check $name"
if { time "$@" >"$log" 2>&1; } 2>>"${TIME_LOG:-/dev/null}"; then
  echo "PASS $name" >"$result"
else
  echo "FAIL $name: exit $? (see $log)" >"$result"
fi
exit 0
