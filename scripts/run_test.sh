#!/usr/bin/env bash
# Run one test on a built model: run_test.sh RESULT_FILE MODEL_DIR [PLUSARGS...]
# A test passes when the simulation exits with 0 and prints TEST PASSED.
result=$1
model=$2
shift 2
name=$(basename "$result" .result)
log=${result%.result}.log
mkdir -p "$(dirname "$result")"

status=$(cat "$model/build.status" 2>/dev/null)
if [ "$status" != 0 ]; then
  echo "FAIL $name: model build failed (see $model/build.log)" >"$result"
  exit 0
fi

TIMEFORMAT="%0R %0U %0S run $name"
{ time timeout "${TEST_TIMEOUT:-300}" "$model/obj/sim" +verilator+rand+reset+2 +verilator+seed+1 "$@" \
  </dev/null >"$log" 2>&1; } 2>>"${TIME_LOG:-/dev/null}"
code=$?

# A listed test must fail exactly as its entry pins it
if scripts/known_failures.py listed "$name"; then
  scripts/known_failures.py judge "$name" "$log" "$code" >"$result"
  [ -s "$result" ] || echo "FAIL $name: no verdict on its known failure" >"$result"
  exit 0
fi

if [ "$code" -eq 124 ]; then
  echo "FAIL $name: wall-clock time-out after ${TEST_TIMEOUT:-300} s" >"$result"
elif [ "$code" -ne 0 ]; then
  echo "FAIL $name: exit $code (see $log)" >"$result"
elif grep -q "TEST FAILED" "$log"; then
  echo "FAIL $name: TEST FAILED printed (see $log)" >"$result"
elif ! grep -q "TEST PASSED" "$log"; then
  echo "FAIL $name: no TEST PASSED line (see $log)" >"$result"
else
  echo "PASS $name" >"$result"
fi
exit 0
