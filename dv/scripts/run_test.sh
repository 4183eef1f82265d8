#!/usr/bin/env bash
# Run one test command, keep its log and record pass or fail.
# A test passes only when the command exits 0 and its log holds the line "TEST PASSED".
set -u
name=$1
shift
mkdir -p build/logs build/results
log=build/logs/$name.log
start=$(date +%s)
"$@" >"$log" 2>&1
rc=$?
secs=$(($(date +%s) - start))
if [ $rc -eq 0 ] && grep -q '^TEST PASSED' "$log"; then
  echo pass >"build/results/$name"
  printf 'PASS  %-40s %4ds\n' "$name" "$secs"
else
  echo fail >"build/results/$name"
  printf 'FAIL  %-40s %4ds  (exit %d, log %s)\n' "$name" "$secs" "$rc" "$log"
  tail -n 15 "$log" | sed 's/^/      /'
fi
exit 0
