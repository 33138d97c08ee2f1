#!/usr/bin/env bash
# SymbiYosys proofs: run_formal.sh <build-dir>; every task must end in PASS
set -uo pipefail
root="$(cd "$(dirname "$0")/.." && pwd)"
out="$(mkdir -p "${1:-$root/build/formal}" && cd "${1:-$root/build/formal}" && pwd)"
status=0

for sby in "$root"/formal/*/*.sby; do
  name="$(basename "$sby" .sby)"
  dir="$out/$name"
  mkdir -p "$dir"
  cp "$sby" "$dir/"
  sed "s|\${SF_ROOT}|$root|g" "$(dirname "$sby")/files.f" > "$dir/files.f"
  for task in $(sed -n '/^\[tasks\]/,/^\[/{/^\[/d;/^$/d;p}' "$sby"); do
    start=$(date +%s)
    (cd "$dir" && TMPDIR=/tmp timeout "${SF_FORMAL_TIMEOUT:-1800}" sby -f "$name.sby" "$task" > "$task.log" 2>&1)
    result="$(grep -o 'DONE (\(PASS\|FAIL\|UNKNOWN\|ERROR\)' "$dir/$task.log" | tail -n 1 | cut -c 7-)"
    seconds=$(( $(date +%s) - start ))
    if [ "$result" = "PASS" ]; then
      echo "PASS $name/$task ($seconds s)"
    else
      echo "FAIL $name/$task (${result:-no result}, $seconds s, see $dir/$task.log)"
      status=1
    fi
  done
done
# The same properties as concurrent SVA in Verilator, under random legal stimulus
for tb in "$root"/formal/*/tb_*.sv; do
  name="$(basename "$tb" .sv)"
  dir="$out/$name"
  mkdir -p "$dir"
  sed "s|\${SF_ROOT}|$root|g" "$(dirname "$tb")/files.f" > "$dir/files.f"
  if verilator --binary --assert -Wno-fatal -Wno-lint -Wno-style -j 2 -f "$dir/files.f" "$tb" \
       --top-module "$name" -Mdir "$dir/obj" -o "V$name" > "$dir/build.log" 2>&1 &&
     "$dir/obj/V$name" > "$dir/run.log" 2>&1 && grep -q "^PASS $name" "$dir/run.log"; then
    echo "PASS $name"
  else
    echo "FAIL $name (see $dir)"
    status=1
  fi
done
exit $status
