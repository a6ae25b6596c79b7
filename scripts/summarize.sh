#!/usr/bin/env bash
# Test summary
logs=$1
shift
known=" ${KNOWN_FAIL:-} "
passed=0
failed=0
errors=0
known_seen=""

# List the failing checks of one log
show_failure() {
  local log=$1
  local limit=$2
  if [ ! -f "$log" ]; then
    echo "  no log"
    return
  fi
  grep -E "FAILED|Error|Assertion|fatal|^EXIT" "$log" | head -n "$limit" | sed 's/^/  /'
}

# Judge every test from its log
for test in "$@"; do
  log="$logs/${test//:/_}.log"
  name=${test%%@*}
  verdict=FAILED
  if [ -f "$log" ] && grep -q "^EXIT 0$" "$log" && ! grep -q "FAILED" "$log"; then
    if grep -Eq "^TEST $name PASSED|^(ipnlms_float: )?[1-9][0-9]* passed, 0 failed$" "$log"; then
      verdict=PASSED
    fi
  fi

  is_known=false
  case "$known" in
    *" $test "*) is_known=true ;;
  esac

  # A known failure that passes must leave the list, so it fails the summary
  if [ "$verdict" = PASSED ] && $is_known; then
    failed=$((failed + 1))
    errors=$((errors + 1))
    echo "FAILED: $test is listed in KNOWN_FAIL but passed, remove it from the list"
  elif [ "$verdict" = PASSED ]; then
    passed=$((passed + 1))
  elif $is_known && [ -f "$log" ]; then
    known_seen="$known_seen $test"
    echo "known failure: $test ($log)"
    show_failure "$log" 1000
  else
    failed=$((failed + 1))
    errors=$((errors + 1))
    if $is_known; then
      echo "FAILED: $test is listed in KNOWN_FAIL but did not run ($log)"
    else
      echo "FAILED: $test ($log)"
    fi
    show_failure "$log" 40
  fi
  printf '%-32s %s\n' "$test" "$verdict"
done

# Fail on a known failure that is not in the test list
for test in ${KNOWN_FAIL:-}; do
  case " $* " in
    *" $test "*) ;;
    *)
      failed=$((failed + 1))
      errors=$((errors + 1))
      echo "FAILED: $test is listed in KNOWN_FAIL but did not run"
      ;;
  esac
done

echo "known failures:${known_seen:- none}"
echo "$passed passed, $failed failed"
[ "$errors" -eq 0 ]
