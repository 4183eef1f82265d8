#!/usr/bin/env bash
set -u

name=$1
shift
cov=${COV_BUILD:-build/cov}
mkdir -p "$cov/logs" "$cov/results" "$cov/dat" "$cov/times" "$cov/cpu" "$cov/obj"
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
obj=$cov/obj/$top
build_log=$cov/logs/build-$top.log
link=()
for lib in "${libs[@]}"; do
  link+=("$lib" -LDFLAGS "-Wl,-rpath,$(dirname "$lib")")
done
# COV_VL_FLAGS is split on purpose, so that it can hold several options.
# shellcheck disable=SC2206
command=(verilator --cc --exe --main --timing --assert --coverage-line --coverage-user
  --timescale 1ns/1ps --x-assign unique --x-initial unique
  -Wno-fatal -Wno-lint -Wno-style ${COV_VL_FLAGS:-} dv/coverage/coverage.vlt
  --top-module "$top" -Mdir "$obj" --output-groups "${COV_GROUPS:-8}"
  "${sources[@]}" "${link[@]}")
options="${command[*]} OPT_FAST=${COV_OPT:--O1}"

# A build is reused while its options are the same and no file that Verilator read is newer.
# The dependency file lists them after the colon, the Verilator binary included.
stale() {
  [ -f "$obj.built" ] || return 0
  [ "$(cat "$obj.options" 2>/dev/null)" = "$options" ] || return 0
  local file
  for file in $(sed -e 's/^.*://' -e 's/\\$//' "$obj/V${top}__ver.d" 2>/dev/null || echo "$obj.missing"); do
    [ "$file" -nt "$obj.built" ] && return 0
    [ -e "$file" ] || return 0
  done
  return 1
}

# The C++ is compiled by a make that takes its jobs from the job server of the calling make,
# so that builds and cases share one job count. Of the caller's flags it gets only those.
compile_flags=()
for word in ${MAKEFLAGS:-}; do
  case $word in
    --) break ;;
    -j* | --jobserver-auth=* | --jobserver-fds=*) compile_flags+=("$word") ;;
  esac
done
if [ ${#compile_flags[@]} -eq 0 ]; then
  compile_flags=(-j"${COV_BUILD_JOBS:-2}")
fi

# Verilator's runtime objects come out the same for every bench that compiles them with the
# same command, so each is compiled once and copied into the benches that need it.
share_runtime() {
  local object key missing=() kept=()
  mkdir -p "$cov/runtime"
  exec 8>"$cov/runtime/lock"
  flock 8
  for object in $(sed -n '/^VM_GLOBAL_/,/^$/{/^VM_GLOBAL_/d;s/[[:space:]\\]//g;/./s/$/.o/p}' "$obj/V${top}_classes.mk"); do
    key=$({
      verilator --version
      MAKEFLAGS= MAKEOVERRIDES= make -s -n -B -C "$obj" -f "V$top.mk" OPT_GLOBAL=-O1 "$object"
    } | sha1sum | cut -c1-16)
    if [ -f "$cov/runtime/${object%.o}-$key.o" ]; then
      cp "$cov/runtime/${object%.o}-$key.o" "$obj/$object" || return 1
      touch "$obj/$object"
      kept+=("$object")
    else
      missing+=("$object:$key")
    fi
  done
  if [ ${#missing[@]} -gt 0 ]; then
    MAKEFLAGS="${compile_flags[*]}" MAKEOVERRIDES= "${timer[@]}" make -C "$obj" -f "V$top.mk" \
      OPT_GLOBAL=-O1 "${missing[@]%%:*}" >>"$build_log" 2>&1 || return 1
    for object in "${missing[@]}"; do
      cp "$obj/${object%%:*}" "$cov/runtime/${object%%.o:*}-${object##*:}.o" || return 1
    done
  fi
  echo "runtime objects copied: ${kept[*]:-none}, compiled: ${missing[*]%%:*}" >>"$build_log"
  flock -u 8
}

# Peak memory in kB, then user and system CPU seconds, one line per timed command.
timer=()
run_timer=()
if [ -x /usr/bin/time ]; then
  timer=(/usr/bin/time -f '%M %U %S' -a -o "$cov/cpu/build-$top")
  run_timer=(/usr/bin/time -f '%M %U %S' -o "$cov/cpu/$name")
fi

# The first case of a bench builds it, and the lock holds back cases started beside it.
exec 9>"$obj.lock"
flock 9
if [ -f "$obj.failed" ]; then
  echo "build of $top failed earlier in this run" >"$log"
  fail "build of $top" "$build_log"
fi
if stale; then
  # Make does not see a change of compiler options, so the objects of other options go.
  if [ "$(cat "$obj.options" 2>/dev/null)" != "$options" ]; then
    rm -rf "$obj"
  fi
  rm -f "$obj.built" "$obj.options" "$cov/cpu/build-$top"
  start=$(date +%s)
  echo "verilator, optimization ${COV_OPT:--O1}, ${COV_GROUPS:-8} groups, make ${compile_flags[*]}" >"$build_log"
  if ! "${timer[@]}" "${command[@]}" >>"$build_log" 2>&1; then
    touch "$obj.failed"
    fail "build of $top" "$build_log"
  fi
  verilated=$(date +%s)
  if ! share_runtime; then
    touch "$obj.failed"
    fail "runtime objects for $top" "$build_log"
  fi
  if ! MAKEFLAGS="${compile_flags[*]}" MAKEOVERRIDES= "${timer[@]}" make -C "$obj" -f "V$top.mk" \
    OPT_FAST="${COV_OPT:--O1}" OPT_GLOBAL=-O1 >>"$build_log" 2>&1; then
    touch "$obj.failed"
    fail "build of $top" "$build_log"
  fi
  end=$(date +%s)
  echo "$((end - start))" >"$cov/times/build-$top"
  echo "verilator $((verilated - start)) s, C++ $((end - verilated)) s" >>"$build_log"
  if [ -f "$cov/cpu/build-$top" ]; then
    awk '{ peak = $1 > peak ? $1 : peak; cpu += $2 + $3 }
      END { printf "peak memory %d kB, CPU %d s\n", peak, cpu }' "$cov/cpu/build-$top" >>"$build_log"
  fi
  echo "$options" >"$obj.options"
  touch "$obj.built"
fi
flock -u 9

# RUN
# At most COV_RUN_JOBS cases simulate at once, each holding one of as many slot locks.
slots=${COV_RUN_JOBS:-1000}
while :; do
  for ((slot = 0; slot < slots; slot++)); do
    exec 7>"$cov/obj/run-slot-$slot.lock"
    flock -n 7 && break 2
  done
  sleep 1
done

# Verilator seeds $urandom and the random initial state from +verilator+seed.
dat=$cov/dat/$name.dat
rm -f "$dat"
start=$(date +%s)
"${run_timer[@]}" "$obj/V$top" +verilator+seed+"$seed" +verilator+coverage+file+"$dat" "${plusargs[@]}" >"$log" 2>&1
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
