#!/usr/bin/env bash
# Count test results; known failures are listed in dv/known_failures.txt with their reasons.
set -u
shopt -s nullglob
known=dv/known_failures.txt
pass=0
fail=0
kfail=0
klist=""
flist=""
for f in build/results/*; do
  name=$(basename "$f")
  if [ "$(cat "$f")" = pass ]; then
    pass=$((pass + 1))
  elif [ -f "$known" ] && grep -q "^$name " "$known"; then
    kfail=$((kfail + 1))
    klist="$klist $name"
  else
    fail=$((fail + 1))
    flist="$flist $name"
  fi
done
[ -n "$klist" ] && echo "known failures, listed in dv/known_failures.txt:$klist"
[ -n "$flist" ] && echo "unexpected failures:$flist"
if [ $((pass + fail + kfail)) -eq 0 ]; then
  echo "no test ran"
  exit 1
fi
echo "$pass passed, $((fail + kfail)) failed"
[ $fail -eq 0 ]
