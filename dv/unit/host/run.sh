#!/usr/bin/env bash
# Build the sf_host smoke bench and run it on a few seeds: run.sh [build folder]
set -uo pipefail
here=$(cd "$(dirname "$0")" && pwd)
export SF_ROOT=${SF_ROOT:-$(cd "$here/../../.." && pwd)}
build=${1:-$SF_ROOT/build/unit_host}
mkdir -p "$build"

if ! verilator --binary --timing --assert -j 2 --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
    --top-module tb_host -Mdir "$build/obj" \
    -f "$SF_ROOT/rtl/common/common.f" -f "$SF_ROOT/rtl/host/host.f" \
    "$SF_ROOT/dv/unit/host/tb_host_setup_pkg.sv" "$SF_ROOT/dv/unit/host/tb_host.sv" \
    > "$build/build.log" 2>&1; then
  tail -40 "$build/build.log"
  echo "FAIL host_build"
  echo "0 passed, 1 failed"
  exit 1
fi

passed=0
failed=0
selected=0
for seed in 1 2 3 4; do
  # RUN_ONLY picks one run by name
  [ -n "${RUN_ONLY:-}" ] && [ "$RUN_ONLY" != "host_smoke_seed$seed" ] && continue
  selected=$((selected + 1))
  log="$build/seed$seed.log"
  if "$build/obj/Vtb_host" +verilator+seed+"$seed" +verilator+rand+reset+2 > "$log" 2>&1 && grep -q '^PASS' "$log"; then
    echo "PASS host_smoke_seed$seed"
    passed=$((passed + 1))
  else
    grep -m 10 'ERROR\|Error\|FAIL' "$log"
    echo "FAIL host_smoke_seed$seed"
    failed=$((failed + 1))
    # A planted fault needs only one failing run to show
    if [ -n "${SF_MUTANT:-}" ]; then
      break
    fi
  fi
  grep 'beats/cycle\|lines checked' "$log"
done
# A line of one group behind a steady stream of the other
if [ -z "${RUN_ONLY:-}" ] || [ "$RUN_ONLY" = host_return_bound ]; then
  selected=$((selected + 1))
  log="$build/return.log"
  if verilator --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style --top-module tb_host_return \
      -Mdir "$build/obj_return" -f "$SF_ROOT/rtl/common/common.f" -f "$SF_ROOT/rtl/host/host.f" \
      "$SF_ROOT/dv/unit/host/tb_host_setup_pkg.sv" "$SF_ROOT/dv/unit/host/tb_host_return.sv" \
      > "$build/build_return.log" 2>&1 \
      && "$build/obj_return/Vtb_host_return" > "$log" 2>&1 && grep -q '^PASS' "$log"; then
    echo "PASS host_return_bound"
    passed=$((passed + 1))
  else
    grep -m 10 'ERROR\|Error\|FAIL' "$log" "$build/build_return.log" 2> /dev/null
    echo "FAIL host_return_bound"
    failed=$((failed + 1))
  fi
  grep 'ID 1 read' "$log" 2> /dev/null
fi

if [ -n "${RUN_ONLY:-}" ] && [ "$selected" -eq 0 ]; then
  echo "FAIL $RUN_ONLY: no such run"
  failed=1
fi
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
