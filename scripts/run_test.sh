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

# A test on the known-failure list must still fail, with its reason
known=$(sed -n "s/^$name[[:space:]]*#[[:space:]]*//p" dv/tests/known_failures.list 2>/dev/null)
if [ -n "$known" ]; then
  if grep -q '^PASS' "$result"; then
    echo "FAIL $name: passed but is listed in dv/tests/known_failures.list" >"$result"
  else
    echo "KNOWN $name: $known" >"$result"
  fi
fi
exit 0
