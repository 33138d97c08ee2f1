#!/usr/bin/env bash
# Build and run the rebuild walk bench; the first argument is the build folder
set -uo pipefail
export SF_ROOT="${SF_ROOT:-$(cd "$(dirname "$0")/../../.." && pwd)}"
BUILD="${1:-$SF_ROOT/build/rebuild_unit}"
mkdir -p "$BUILD"

# RUN_ONLY picks one run by name, and this bench has the one
if [ -n "${RUN_ONLY:-}" ] && [ "$RUN_ONLY" != rebuild ]; then
  echo "FAIL $RUN_ONLY: no such run"
  echo "0 passed, 1 failed"
  exit 1
fi

if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 2 \
    --Mdir "$BUILD/obj" -o Vtb_rebuild \
    -f "$SF_ROOT/rtl/common/common.f" \
    "$SF_ROOT/rtl/sched/sf_sched_pkg.sv" \
    "$SF_ROOT/rtl/sched/sf_sched_join.sv" \
    "$SF_ROOT/rtl/ras/sf_ras_state.sv" \
    "$SF_ROOT/rtl/rebuild/sf_rebuild_group.sv" \
    "$SF_ROOT/rtl/rebuild/sf_rebuild_walk.sv" \
    "$SF_ROOT/dv/unit/rebuild/tb_rebuild.sv" \
    --top-module tb_rebuild > "$BUILD/build.log" 2>&1; then
  tail -n 40 "$BUILD/build.log"
  echo "FAIL build"
  echo "0 passed, 1 failed"
  exit 1
fi

"$BUILD/obj/Vtb_rebuild" +verilator+seed+1 | tee "$BUILD/run.log"
grep -q "^PASS rebuild_unit" "$BUILD/run.log" && ! grep -q "Assertion failed" "$BUILD/run.log"
