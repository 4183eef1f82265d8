#!/usr/bin/env bash
# Apply each mutant of the table to a copy of the repository and run its test there.
# These are deliberate test bugs; the product is never changed.
# A mutant is killed when its test fails; a build error is reported, never counted as a kill.
set -u
table=dv/mutants/mutants.tsv
enabled=${MUTANT_UNITS:-$(grep -v '^#' dv/mutants/enabled.txt 2>/dev/null | tr '\n' ' ')}
root=$PWD
killed=0
survived=0
broken=0
mkdir -p build/mutants
tail -n +2 "$table" | while IFS=$'\t' read -r id file line unit kind op old new test; do
  case " $enabled " in *" $unit "*) ;; *) continue ;; esac
  work=build/mutants/$id
  rm -rf "$work"
  mkdir -p "$work"
  git ls-files -z | xargs -0 cp --parents -t "$work"
  current=$(sed -n "${line}p" "$work/$file")
  if [ "$(echo "$current" | sed 's/^ *//')" != "$old" ]; then
    echo "GONE      $id $file:$line"
    continue
  fi
  indent=$(echo "$current" | sed 's/[^ ].*//')
  python3 - "$work/$file" "$line" "$indent$new" <<'PY'
import sys
path, number, text = sys.argv[1], int(sys.argv[2]), sys.argv[3]
lines = open(path).read().split("\n")
lines[number - 1] = text
open(path, "w").write("\n".join(lines))
PY
  (cd "$work" && make --no-print-directory "$test" >/dev/null 2>&1)
  result=$(cat "$work/build/results/${test#test-}" 2>/dev/null || echo none)
  log="$work/build/logs/${test#test-}.log"
  if [ "$result" = pass ]; then
    echo "SURVIVED  $id $unit $file:$line $op"
  elif grep -q -E '^[^ :]+:[0-9]+:([0-9]+:)? error:' "$log" 2>/dev/null; then
    echo "NOBUILD   $id $unit $file:$line"
  else
    echo "KILLED    $id $unit $file:$line $op"
  fi
done | tee build/mutants/summary.txt
grep -q '^SURVIVED' build/mutants/summary.txt && exit 1
exit 0
