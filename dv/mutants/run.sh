#!/usr/bin/env bash
# Apply each mutant of the table to a copy of the repository and run its test there.
# These are deliberate test bugs; the product is never changed.
# A mutant is killed when its test fails; a build error is reported, never counted as a kill.
set -u
table=dv/mutants/mutants.tsv
enabled=${MUTANT_UNITS:-$(grep -v '^#' dv/mutants/enabled.txt | tr '\n' ' ')}
jobs=${MUTANT_JOBS:-$(nproc)}
out=build/mutants
mkdir -p "$out"
rm -f "$out"/*.result

one() {
  local id=$1 file=$2 line=$3 unit=$4 op=$5 old=$6 new=$7 test=$8
  local work=$out/$id current indent result log
  rm -rf "$work"
  mkdir -p "$work"
  git ls-files -z | xargs -0 cp --parents -t "$work"
  current=$(sed -n "${line}p" "$work/$file")
  if [ "$(echo "$current" | sed 's/^ *//')" != "$old" ]; then
    echo "GONE      $id $unit $file:$line" >"$out/$id.result"
    return
  fi
  indent=$(echo "$current" | sed 's/[^ ].*//')
  python3 - "$work/$file" "$line" "$indent$new" <<'PY'
import sys
path, number, text = sys.argv[1], int(sys.argv[2]), sys.argv[3]
lines = open(path).read().split("\n")
lines[number - 1] = text
open(path, "w").write("\n".join(lines))
PY
  (cd "$work" && make --no-print-directory "$test" >"make.log" 2>&1)
  result=$(cat "$work/build/results/${test#test-}" 2>/dev/null || echo none)
  log=$work/build/logs/${test#test-}.log
  if [ "$result" = pass ]; then
    echo "SURVIVED  $id $unit $file:$line $op" >"$out/$id.result"
  elif grep -q -E '^[^ :]+:[0-9]+:([0-9]+:)? error:' "$log" 2>/dev/null || [ "$result" = none ]; then
    echo "NOBUILD   $id $unit $file:$line" >"$out/$id.result"
  else
    echo "KILLED    $id $unit $file:$line $op" >"$out/$id.result"
    rm -rf "$work"
  fi
}
export -f one
export out

tail -n +2 "$table" | while IFS=$'\t' read -r id file line unit kind op old new test; do
  case " $enabled " in *" $unit "*) printf '%s\0' "$id" "$file" "$line" "$unit" "$op" "$old" "$new" "$test" ;; esac
done | xargs -0 -n 8 -P "$jobs" bash -c 'one "$@"' _

cat "$out"/*.result | sort -k2 | tee "$out/summary.txt"
killed=$(grep -c '^KILLED' "$out/summary.txt")
total=$(wc -l <"$out/summary.txt")
echo "mutants: $killed of $total killed"
bad=0
while read -r state id rest; do
  case $state in
    KILLED) ;;
    *)
      if grep -q "^$id " dv/mutants/waived.txt 2>/dev/null; then
        echo "waived: $(grep "^$id " dv/mutants/waived.txt)"
      else
        bad=$((bad + 1))
      fi
      ;;
  esac
done <"$out/summary.txt"
[ "$bad" -eq 0 ]
