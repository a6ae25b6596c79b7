#!/usr/bin/env bash
# Run one simulation and decide its verdict from the exit status and the result line
log=$1
shift
name=$(basename "$log" .log)
test=${name%%@*}
# Allow the instrumented slot_2000 (about 40 minutes alone) a wide margin
limit=${TEST_TIMEOUT:-5400}
start=$(date +%s)

echo "run: $name started"
timeout --kill-after=30 "$limit" "$@" > "$log" 2>&1
status=$?
echo "EXIT $status" >> "$log"
seconds=$(($(date +%s) - start))

# Take the CPU time of the run, because wall time depends on the load of the machine
times > "$log.times"
cpu=$(tail -n 1 "$log.times" | awk '{
  total = 0
  for (i = 1; i <= 2; i++) {
    split($i, part, "m")
    total += part[1] * 60 + part[2]
  }
  printf "%d", total + 0.5
}')
rm -f "$log.times"

# A crash, a time-out or a missing result line is a failure
reason=""
if [ "$status" -eq 124 ] || [ "$status" -eq 137 ]; then
  reason="timed out after $limit s"
elif [ "$status" -ge 128 ]; then
  reason="killed by signal $((status - 128))"
elif [ "$status" -ne 0 ]; then
  reason="exit status $status"
elif grep -q "FAILED" "$log"; then
  reason="a check failed"
elif ! grep -Eq "^TEST $test PASSED|^[1-9][0-9]* passed, 0 failed$" "$log"; then
  reason="no result line"
fi

if [ -z "$reason" ]; then
  echo "RESULT PASSED" >> "$log"
  echo "run: $name passed in $seconds s ($cpu s CPU)"
  echo "1 passed, 0 failed"
else
  echo "RESULT FAILED: $reason" >> "$log"
  echo "run: $name FAILED in $seconds s, $cpu s CPU ($reason)"
  echo "0 passed, 1 failed"
fi
exit 0
