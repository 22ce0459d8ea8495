#!/usr/bin/env bash
# Print the failures and the pass/fail count of a results folder
dir=$1
passed=0
failed=0
skipped=0
known=0
shopt -s nullglob
for file in "$dir"/*.result; do
  line=$(head -n 1 "$file")
  case $line in
    PASS*) passed=$((passed + 1)) ;;
    SKIP*)
      skipped=$((skipped + 1))
      echo "$line"
      ;;
    KNOWN*)
      known=$((known + 1))
      echo "$line"
      ;;
    *)
      failed=$((failed + 1))
      echo "${line:-FAIL $(basename "$file" .result): empty result}"
      ;;
  esac
done

# A run that checked nothing is a failure, not a pass
if [ $((passed + failed)) -eq 0 ]; then
  echo "FAIL $dir: no checks ran"
  failed=1
fi

# Known failures are listed in the README and counted apart
if [ "$known" -gt 0 ]; then
  echo "$known known failures, not counted below"
fi
if [ "$skipped" -gt 0 ]; then
  echo "$passed passed, $failed failed, $skipped skipped"
else
  echo "$passed passed, $failed failed"
fi
[ "$failed" -eq 0 ]
