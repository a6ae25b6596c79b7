#!/usr/bin/env bash
# Run one simulation and record its exit status in the log
log=$1
shift
name=$(basename "$log" .log)
start=$(date +%s)
"$@" > "$log" 2>&1
status=$?
echo "EXIT $status" >> "$log"
echo "run: $name finished in $(( $(date +%s) - start )) s with exit $status"
exit 0
