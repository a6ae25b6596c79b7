#!/usr/bin/env bash
# Summarize test logs and fail on any failure not listed as a known issue
logs=$1
shift
known=dv/known_failures.txt
passed=0
failed=0
unexpected=0

for test in "$@"; do
  log="$logs/${test//:/_}.log"
  name=${test%%@*}
  verdict=FAILED
  if [ -f "$log" ] && grep -q "^EXIT 0$" "$log" && ! grep -q "FAILED" "$log"; then
    if grep -Eq "^TEST $name PASSED|^(ipnlms_float: )?[1-9][0-9]* passed, 0 failed$" "$log"; then
      verdict=PASSED
    fi
  fi
  if [ "$verdict" = PASSED ]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
    if [ -f "$known" ] && grep -q "^$test " "$known"; then
      echo "known failure: $test ($log)"
    else
      unexpected=$((unexpected + 1))
      echo "FAILED: $test ($log)"
      if [ -f "$log" ]; then
        grep -E "FAILED|Error|Assertion|fatal|^EXIT" "$log" | head -5
      else
        echo "  no log"
      fi
    fi
  fi
  printf '%-32s %s\n' "$test" "$verdict"
done

echo "$passed passed, $failed failed"
[ "$unexpected" -eq 0 ]
