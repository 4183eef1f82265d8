#!/usr/bin/env bash
# Run the simulator and fail on any error or fatal line it printed, whatever its exit status.
# Under --two-state=random the simulator has been seen to print a failed assertion and exit 0.
set -u
out=$(mktemp)
trap 'rm -f "$out"' EXIT
"$@" 2>&1 | tee "$out"
rc=${PIPESTATUS[0]}
errors=$(grep -cE '^(ERROR|FATAL): ' "$out")
if [ "$errors" -gt 0 ]; then
  echo "sim_check: $errors error lines from the simulator, run failed (exit was $rc)"
  [ "$rc" -eq 0 ] && rc=1
fi
exit "$rc"
