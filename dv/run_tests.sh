#!/usr/bin/env bash
# Builds the top-level testbench once and runs the listed tests: run_tests.sh <build-dir> [test ...]
# SF_VERILATOR_ARGS adds Verilator options to the build (-G on tb_top, +define+), split at spaces.
set -u

if [ $# -lt 1 ]; then
  echo "usage: $0 <build-dir> [test ...]" >&2
  exit 2
fi

export SF_ROOT="${SF_ROOT:-$(cd "$(dirname "$0")/.." && pwd)}"
build="$(mkdir -p "$1" && cd "$1" && pwd)"
shift
# Seeds come from every dv/tests/*_tests.txt, or from the lists named in SF_TEST_LISTS
if [ -n "${SF_TEST_LISTS:-}" ]; then
  read -r -a lists <<< "$SF_TEST_LISTS"
else
  lists=("$SF_ROOT"/dv/tests/*_tests.txt)
fi
jobs="${SF_BUILD_JOBS:-2}"
parallel="${SF_TEST_JOBS:-$jobs}"
limit="${SF_TEST_TIMEOUT:-1200}"
read -r -a extra_args <<< "${SF_VERILATOR_ARGS:-}"

# Tables and register constants from the register description and galois
if ! python3 "$SF_ROOT/scripts/gen_tb_tables.py" "$build/gen" > "$build/gen.log" 2>&1; then
  cat "$build/gen.log"
  echo "FAIL build (table generation)"
  echo "0 passed, 1 failed"
  exit 1
fi

# gcc at -O1 builds the testbench in well under half the time of Verilator's default -Os, and
# the runs are about as fast. Functions and files split at 3,000 statements build in about a
# quarter less CPU time than at Verilator's default, with the runs as fast.
start=$(date +%s)
if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O1 -MAKEFLAGS OPT_GLOBAL=-O1 \
    --output-split 3000 --output-split-cfuncs 3000 \
    --x-assign unique --x-initial unique --timescale 1ps/1ps -j "$jobs" \
    -f "$SF_ROOT/dv/tb/tb.f" +incdir+"$build/gen" --top-module tb_top "${extra_args[@]}" \
    -Mdir "$build/obj" -o Vtb_top > "$build/build.log" 2>&1; then
  grep -m 20 -E "%Error" "$build/build.log"
  echo "FAIL build (see $build/build.log)"
  echo "0 passed, 1 failed"
  exit 1
fi
echo "build: $(( $(date +%s) - start )) s"

# Tests and seeds: the arguments, or every line of the list
runs=()
while read -r name seeds; do
  [ -z "$name" ] && continue
  case "$name" in \#*) continue ;; esac
  if [ $# -gt 0 ]; then
    selected=0
    for want in "$@"; do [ "$want" = "$name" ] && selected=1; done
    [ $selected -eq 0 ] && continue
  fi
  for seed in ${seeds:-1}; do runs+=("$name:$seed"); done
done < <(cat "${lists[@]}")
for want in "$@"; do
  found=0
  for run in "${runs[@]}"; do [ "${run%%:*}" = "$want" ] && found=1; done
  [ $found -eq 0 ] && runs+=("$want:1")
done

# One run: its result line goes to the console and to a file for the count
run_one() {
  local name="$1" seed="$2"
  local log="$build/$name.$seed.log"
  local start code seconds reason line
  start=$(date +%s)
  timeout "$limit" "$build/obj/Vtb_top" +TEST="$name" +SEED="$seed" +TABLES="$build/gen" \
    +verilator+rand+reset+2 +verilator+seed+"$seed" > "$log" 2>&1
  code=$?
  seconds=$(( $(date +%s) - start ))
  if [ $code -eq 0 ] && grep -q "^TEST PASSED: $name" "$log"; then
    line="PASS $name seed $seed ($seconds s)"
  else
    reason="$(grep -m 1 "^TEST FAILED" "$log" | cut -c 1-200)"
    # An assertion stops the run before the test can print its result
    [ -z "$reason" ] && reason="$(grep -m 1 "%Error" "$log" | cut -c 1-200)"
    [ $code -eq 124 ] && reason="wall-clock time-out after $limit s"
    [ -z "$reason" ] && reason="exit $code, no result line"
    line="FAIL $name seed $seed ($seconds s): $reason"
  fi
  echo "$line" > "$build/$name.$seed.result"
  echo "$line"
}

# Runs side by side, at most $parallel at once
for run in "${runs[@]}"; do
  rm -f "$build/${run%%:*}.${run##*:}.result"
done
for run in "${runs[@]}"; do
  while [ "$(jobs -rp | wc -l)" -ge "$parallel" ]; do wait -n; done
  run_one "${run%%:*}" "${run##*:}" &
done
wait

passed=0
failed=0
for run in "${runs[@]}"; do
  result="$build/${run%%:*}.${run##*:}.result"
  if grep -q "^PASS" "$result" 2>/dev/null; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
done

echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
