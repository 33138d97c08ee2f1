#!/usr/bin/env bash
# SymbiYosys proofs and their simulation benches: run_formal.sh <build-dir>
set -uo pipefail
root="$(cd "$(dirname "$0")/.." && pwd)"
out="$(mkdir -p "${1:-$root/build/formal}" && cd "${1:-$root/build/formal}" && pwd)"
export SF_ROOT="$root"
export TMPDIR=/tmp
# Each task is limited by its CPU time, which abc pdr spends the same way on every run, so a
# crowded machine can't fail a proof. The wall-clock limit only catches a hang.
cpu_limit="${SF_FORMAL_CPU_LIMIT:-240}"
wall_limit="${SF_FORMAL_TIMEOUT:-1800}"
status=0
begin=$(date +%s)

for tool in sby yosys yosys-abc bitwuzla verilator; do
  if ! command -v "$tool" > /dev/null; then
    echo "FAIL $tool is not installed"
    status=1
  fi
done
if ! command -v python3 > /dev/null; then
  echo "FAIL python3 is not installed"
  status=1
fi
[ $status -eq 0 ] || exit 1

# A proof without an answer is excused only by its own line in the known-issue list, which
# names the task and the result it gives ("formal/ecc/single: no result"). A counterexample
# is never excused.
known_undecided() {
  grep -qxF "formal/$1: $2" "$root/dv/tests/known_issues.txt" 2> /dev/null
}

# Engine and depth of one task, as its configuration gives them
describe() {
  local cfg mode depth engine
  cfg="$(sby --dumpcfg "$1" "$2")"
  mode="$(sed -n 's/^mode \+//p' <<< "$cfg")"
  depth="$(sed -n 's/^depth \+//p' <<< "$cfg")"
  engine="$(sed -n '/^\[engines\]/,/^\[/{/^\[/d;/^$/d;/^#/d;p}' <<< "$cfg" | head -n 1)"
  case "$mode:$engine" in
    prove:abc\ pdr*) echo "$engine, unbounded" ;;
    prove:*) echo "$engine, k-induction depth ${depth:-20}" ;;
    bmc:*) echo "$engine, bounded depth ${depth:-20}" ;;
    cover:*) echo "$engine, cover depth ${depth:-20}" ;;
    *) echo "$engine, $mode" ;;
  esac
}

for sby in "$root"/formal/*/*.sby; do
  name="$(basename "$sby" .sby)"
  dir="$out/$name"
  mkdir -p "$dir"
  cp "$sby" "$dir/"
  sed "s|\${SF_ROOT}|$root|g" "$(dirname "$sby")/files.f" > "$dir/files.f"
  for task in $(cd "$dir" && sby --dumptasks "$name.sby"); do
    how="$(cd "$dir" && describe "$name.sby" "$task")"
    start=$(date +%s)
    rm -f "$dir/$task.cpu"
    # ulimit -t stops any one process past the limit, and the sum over the task's processes,
    # those their parents never reaped included, is checked against it afterwards
    (cd "$dir" && ulimit -t "$cpu_limit" &&
      python3 "$root/formal/cpu_tree.py" "$task.cpu" timeout "$wall_limit" \
        sby -f "$name.sby" "$task" > "$task.log" 2>&1)
    done_line='DONE (\(PASS\|FAIL\|UNKNOWN\|ERROR\|TIMEOUT\)'
    result="$(grep -o "$done_line" "$dir/$task.log" | tail -n 1 | cut -c 7-)"
    seconds=$(($(date +%s) - start))
    cpu="$(tail -n 1 "$dir/$task.cpu" 2> /dev/null | awk 'NF == 2 { printf "%d", $1 + $2 + 0.5 }')"
    if [ -z "$cpu" ]; then
      result="no CPU time recorded"
    elif [ "$result" = "PASS" ] && [ "$cpu" -gt "$cpu_limit" ]; then
      result="CPU time past ${cpu_limit} s"
    elif [ "$result" != "PASS" ] && [ "$result" != "FAIL" ] && [ "$cpu" -ge "$cpu_limit" ]; then
      # ulimit stopped the solver, so sby ends with ERROR
      result="no answer within the CPU limit"
    fi
    if [ "$result" = "PASS" ]; then
      printf 'PASS %-16s %-40s %4d s, %4d s CPU\n' "$name/$task" "$how" "$seconds" "$cpu"
    elif [ "$result" != "FAIL" ] && known_undecided "$name/$task" "${result:-no result}"; then
      printf 'KNOWN %-15s %-40s %4d s, %4s s CPU  %s, a listed known issue\n' "$name/$task" \
        "$how" "$seconds" "${cpu:--}" "${result:-no result}"
    else
      printf 'FAIL %-16s %-40s %4d s, %4s s CPU  %s, see %s\n' "$name/$task" "$how" "$seconds" \
        "${cpu:--}" "${result:-no result}" "$dir/$task.log"
      status=1
    fi
  done
done

# The same properties as concurrent SVA in Verilator, under random legal stimulus
for tb in "$root"/formal/*/tb_*.sv; do
  [ -e "$tb" ] || continue
  name="$(basename "$tb" .sv)"
  dir="$out/$name"
  mkdir -p "$dir"
  sed "s|\${SF_ROOT}|$root|g" "$(dirname "$tb")/files.f" > "$dir/files.f"
  start=$(date +%s)
  # The benches are short, so an unoptimized C++ build is quicker overall
  if verilator --binary --assert -Wno-fatal -Wno-lint -Wno-style -j 1 -MAKEFLAGS OPT_FAST=-O0 \
    -f "$dir/files.f" "$tb" --top-module "$name" -Mdir "$dir/obj" -o "V$name" \
    > "$dir/build.log" 2>&1 &&
    "$dir/obj/V$name" > "$dir/run.log" 2>&1 && grep -q "^PASS $name" "$dir/run.log" &&
    ! grep -q "Assertion failed" "$dir/run.log"; then
    printf 'PASS %-16s %-40s %4d s\n' "$name" "Verilator, concurrent SVA" $(($(date +%s) - start))
  else
    printf 'FAIL %-16s %-40s %4d s  see %s\n' "$name" "Verilator, concurrent SVA" \
      $(($(date +%s) - start)) "$dir"
    status=1
  fi
done

echo "formal: $(($(date +%s) - begin)) s in all"
exit $status
