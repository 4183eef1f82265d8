#!/usr/bin/env bash
set -u

name=$1
shift
cov=${COV_BUILD:-build/cov}
mkdir -p "$cov/logs" "$cov/results" "$cov/dat" "$cov/times" "$cov/obj"
log=$cov/logs/$name.log
result=$cov/results/$name

fail() {
  echo fail >"$result"
  printf 'FAIL  %-40s %s (log %s)\n' "$name" "$1" "$2"
  tail -n 4 "$2" | sed 's/^/      /'
  exit 0
}

# Table and header checks run no simulation and measure nothing.
if [ "${1:-}" != --sim ]; then
  echo "no simulation, not run" >"$log"
  echo skip >"$result"
  printf 'SKIP  %-40s (no simulation)\n' "$name"
  exit 0
fi
top=$2
seed=$3
shift 3

# ARGUMENTS
sources=()
libs=()
plusargs=()
while [ $# -gt 0 ]; do
  case $1 in
    -f)
      sources+=(-f "$2")
      shift 2
      ;;
    +*)
      plusargs+=("$1")
      shift
      ;;
    *.so)
      libs+=("$(realpath "$1")")
      shift
      ;;
    *.sv | *.v | *.svh | *.vlt | *.c | *.cc | *.cpp)
      sources+=("$1")
      shift
      ;;
    *)
      echo "argument '$1' not understood" >"$log"
      fail "bad argument" "$log"
      ;;
  esac
done

# BUILD
# The first case of a bench builds it and later cases reuse the binary. The fragment
# clears the marks before each run, and the lock serializes cases started in parallel.
# Verilator joins its C++ files into one group per job unless told otherwise. With two
# jobs the inner decoder would make two groups of about 80 MB, and gcc took over 17 GB for
# one group of that size, so the count is fixed per bench (eight by default).
obj=$cov/obj/$top
build_log=$cov/logs/build-$top.log
link=()
for lib in "${libs[@]}"; do
  link+=("$lib" -LDFLAGS "-Wl,-rpath,$(dirname "$lib")")
done
timer=()
if [ -x /usr/bin/time ]; then
  timer=(/usr/bin/time -f 'peak memory %M kB' -a -o "$build_log")
fi

exec 9>"$obj.lock"
flock 9
if [ -f "$obj.failed" ]; then
  echo "build of $top failed earlier in this run" >"$log"
  fail "build of $top" "$build_log"
fi
if [ ! -f "$obj.built" ]; then
  start=$(date +%s)
  echo "verilator, optimization ${COV_OPT:--O1}, ${COV_BUILD_JOBS:-2} jobs, ${COV_GROUPS:-8} groups" >"$build_log"
  # COV_VL_FLAGS is split on purpose, so that it can hold several options.
  # shellcheck disable=SC2086
  if ! "${timer[@]}" verilator --binary --timing --assert --coverage-line --coverage-user \
    --timescale 1ns/1ps --x-assign unique --x-initial unique \
    -Wno-fatal -Wno-lint -Wno-style ${COV_VL_FLAGS:-} dv/coverage/coverage.vlt \
    --top-module "$top" -Mdir "$obj" --build-jobs "${COV_BUILD_JOBS:-2}" --output-groups "${COV_GROUPS:-8}" \
    -MAKEFLAGS "OPT_FAST=${COV_OPT:--O1} OPT_GLOBAL=-O1" \
    "${sources[@]}" "${link[@]}" >>"$build_log" 2>&1; then
    touch "$obj.failed"
    fail "build of $top" "$build_log"
  fi
  echo $(($(date +%s) - start)) >"$cov/times/build-$top"
  touch "$obj.built"
fi
flock -u 9

# RUN
# Verilator seeds $urandom and the random initial state from +verilator+seed.
dat=$cov/dat/$name.dat
rm -f "$dat"
start=$(date +%s)
"$obj/V$top" +verilator+seed+"$seed" +verilator+coverage+file+"$dat" "${plusargs[@]}" >"$log" 2>&1
rc=$?
secs=$(($(date +%s) - start))
echo "$secs" >"$cov/times/$name"
if [ $rc -ne 0 ] || ! grep -q '^TEST PASSED' "$log"; then
  fail "exit $rc, ${secs}s" "$log"
fi
if [ ! -s "$dat" ]; then
  fail "no coverage file" "$log"
fi
echo pass >"$result"
printf 'PASS  %-40s %4ds\n' "$name" "$secs"
