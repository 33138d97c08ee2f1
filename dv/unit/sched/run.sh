#!/usr/bin/env bash
# Scheduler unit bench: build once, run the fixed-seed regression, print one PASS or FAIL line per run
set -uo pipefail

SF_ROOT=${SF_ROOT:-$(cd "$(dirname "$0")/../../.." && pwd)}
export SF_ROOT
BUILD=${1:-${SF_ROOT}/build/sched_unit}
JOBS=${JOBS:-2}
mkdir -p "${BUILD}"

# The flattened scheduler is a very large C++ model. gcc builds it at -O1 in well under half the
# time it takes at Verilator's default -Os, and the runs are within a few percent as fast.
# Functions and files split at 3,000 statements build in about a fifth less CPU time than at
# Verilator's default, and the runs lose about 5%.
build() {
  local dir=$1
  shift
  if ! verilator --binary --timing --assert -j "${JOBS}" \
      -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O1 -MAKEFLAGS OPT_GLOBAL=-O1 \
      --output-split 3000 --output-split-cfuncs 3000 \
      -Wno-fatal -Wno-lint -Wno-style "$@" \
      -f "${SF_ROOT}/dv/unit/sched/sched_tb.f" \
      --top-module tb_sched -Mdir "${BUILD}/${dir}" -o tb_sched > "${BUILD}/${dir}.log" 2>&1; then
    tail -n 40 "${BUILD}/${dir}.log"
    echo "FAIL build (${dir})"
    echo "0 passed, 1 failed"
    exit 1
  fi
}

# The product's depths, the reduced depths of the layout, and those depths with the one rank that
# the layout's bank-state piece holds. RUN_ONLY builds only the one it needs.
reduced=(-GReadDepth=16 -GWriteDepth=8 -GMaintReadDepth=4 -GMaintWriteDepth=4 -GStepDepth=8)
case "${RUN_ONLY:-}" in
  "")
    build obj
    build obj_reduced "${reduced[@]}"
    build obj_one_rank "${reduced[@]}" -GRanks=1
    ;;
  reduced_*) build obj_reduced "${reduced[@]}" ;;
  one_rank_*) build obj_one_rank "${reduced[@]}" -GRanks=1 ;;
  *) build obj ;;
esac
model=${BUILD}/obj/tb_sched

passed=0
failed=0
selected=0
run() {
  local name=$1
  shift
  # RUN_ONLY picks one run by name
  if [ -n "${RUN_ONLY:-}" ] && [ "${name}" != "${RUN_ONLY}" ]; then
    return
  fi
  selected=$((selected + 1))
  local log="${BUILD}/${name}.log"
  local start=${SECONDS}
  timeout 600 "${model}" +verilator+rand+reset+2 "$@" > "${log}" 2>&1
  local code=$?
  # A wall-clock time-out is no result, so it is said so apart from a failing check
  if (( code == 124 )); then
    echo "wall-clock time-out after 600 s" >> "${log}"
    echo "  ${name}: wall-clock time-out after 600 s"
  fi
  grep -E "^(RESULT|ERROR|TIMING|sched bench)|Assertion failed" "${log}" | head -n 12 | sed "s/^/  ${name}: /"
  if grep -q "^PASS" "${log}" && ! grep -q "Assertion failed" "${log}"; then
    echo "PASS ${name} ($((SECONDS - start)) s)"
    passed=$((passed + 1))
  else
    echo "FAIL ${name} ($((SECONDS - start)) s)"
    failed=$((failed + 1))
    # A planted fault needs only one failing run to show
    if [ -n "${SF_MUTANT:-}" ]; then
      echo "${passed} passed, ${failed} failed"
      exit 1
    fi
  fi
}

# Sparse requests that meet ranks on their way into power-down or a pulled-in refresh
for seed in 18 19; do
  run "sparse_${seed}" +mode=sparse +seed=${seed} +verilator+seed+${seed} +cycles=20000
done

# Random parameter sets, populations, page policies and traffic; even seeds park rank 1 in self-refresh.
# 14,000 cycles hold one park window (cycles 5,000 to 6,500) and put the mid-run quiesce after it.
for seed in 1 2 3 4 5 6 7 8; do
  park=""
  if (( seed % 2 == 0 )); then park="+park"; fi
  run "random_${seed}" +mode=random +seed=${seed} +verilator+seed+${seed} +cycles=14000 ${park}
done

# Retry: stop, return every command in the alert window, close the banks
for seed in 11 12 13; do
  run "retry_${seed}" +mode=random +seed=${seed} +verilator+seed+${seed} +cycles=10000 +retry=2000
done

# Retry right after write commands: no read may go out before the returned writes
for seed in 14 15; do
  run "retry_write_${seed}" +mode=random +seed=${seed} +verilator+seed+${seed} +cycles=10000 +retry_write
done

# A host read of a step's line in the cycle the step's data arrives meets the write-back in the
# enqueue stage, and must not go out before it
run collide_24 +mode=random +seed=24 +verilator+seed+24 +cycles=10000 +collide

# The same with reads only and a step every 100 cycles: a batch of one write-back ends before its
# WR, and a read that met it in the enqueue stage waits through the next read phase
run collide_read_only_24 +mode=random +seed=24 +verilator+seed+24 +cycles=10000 +collide \
  +rd_rate=40 +wr_rate=0 +mnt_rate=1 +age_cap=128

# The same with the read of the oldest waiting line sent in write-mode cycles only, so it meets
# most drains. Drawn in a quarter of all cycles, reads of that line pile up while it waits, and
# the read that meets the drain sits behind them in its bank until the write-back it met passes
# the age cap, so the WR goes first whatever the read's blocker says.
run collide_drain_24 +mode=random +seed=24 +verilator+seed+24 +cycles=10000 +collide +collide_drain \
  +rd_rate=40 +wr_rate=0 +mnt_rate=1 +age_cap=128

# Power-down and self-refresh programmed before enable, which holds them off
for seed in 16 17; do
  run "late_enable_${seed}" +mode=random +seed=${seed} +verilator+seed+${seed} +cycles=10000 +late_enable=3000
done

# A full write stream in short batches beside over-age reads: every read phase that ends while reads
# are over age has sent four minimum batches
run aged_25 +mode=aged +seed=25 +verilator+seed+25 +cycles=10000

# Closed-page reads to one bank group: ACTs and RDs back to back, refresh closes right behind a RD
for seed in 26 27; do
  run "onebg_${seed}" +mode=onebg +seed=${seed} +verilator+seed+${seed} +cycles=10000
done

# One write-back held in the step table through a self-refresh of 2^16 + 100 cycles beside queued
# host reads. Past SRX it is over the age cap of 2,000, although its age modulo 2^16 is not.
run wb_wrap_28 +mode=wrap +seed=28 +verilator+seed+28 +cycles=70000 +wrap_hold=65636 +age_cap=2000

# Urgent refresh at the postponement limit behind a stream of fresh row hits (all-bank and same-bank)
for seed in 48 49; do
  run "fresh_${seed}" +mode=fresh +seed=${seed} +verilator+seed+${seed} +cycles=20000
done

# A read to the open row one cycle behind a host or maintenance read that misses in its bank
run behind_50 +mode=behind +seed=50 +verilator+seed+50 +cycles=10000

# Walk steps and reads past the age cap in rank 1 against a stream of row hits in rank 0
run switch_51 +mode=switch +seed=51 +verilator+seed+51 +cycles=20000

# Reads and writes to one bank group with short batches and urgent refresh: picks to one bank
# across a mode turn or a refresh close
for seed in 52 53; do
  run "turn_${seed}" +mode=turn +seed=${seed} +verilator+seed+${seed} +cycles=10000
done

# Same-bank refresh at the postponement limit beside hot-row RFMs of other bank indices: no ACT to a
# bank index that any urgent REF or RFM of the rank covers
for seed in 54 55; do
  run "urgent_${seed}" +mode=urgent +seed=${seed} +verilator+seed+${seed} +cycles=20000
done

# A quiesce every 600 cycles under random traffic, also beside retries: the acknowledge comes only
# after every row command has retired or been returned
for seed in 56 57; do
  run "quiesce_${seed}" +mode=random +seed=${seed} +verilator+seed+${seed} +cycles=14000 +quiesce_every=600
done
run quiesce_retry_58 +mode=random +seed=58 +verilator+seed+58 +cycles=14000 +quiesce_every=600 +retry=300

# Throughput: sequential lines, and random closed-page lines per rank count. These keep 20,000
# cycles, because their figures still move between 10,000 and 20,000.
run seq_read +mode=seq +seed=21 +verilator+seed+21 +cycles=20000
run seq_write +mode=seq +write +seed=22 +verilator+seed+22 +cycles=20000
run seq_mix +mode=mix +seed=23 +verilator+seed+23 +cycles=20000
for ranks in 1 2 4; do
  run "closed_${ranks}rank" +mode=closed +ranks=${ranks} +seed=3${ranks} +verilator+seed+3${ranks} +cycles=20000
done

# The layout's reduced depths: random traffic, and host reads beside frequent steps, whose
# write-backs must start batches by the trigger of half the step table
model=${BUILD}/obj_reduced/tb_sched
for seed in 41 42; do
  run "reduced_${seed}" +mode=random +seed=${seed} +verilator+seed+${seed} +cycles=14000 +mnt_rate=30
done
for seed in 43 44; do
  run "reduced_trigger_${seed}" +mode=seq +seed=${seed} +verilator+seed+${seed} +cycles=14000 +mnt_rate=30 \
    +want_trigger
done

# One rank held: random traffic and retries with a population of one rank
model=${BUILD}/obj_one_rank/tb_sched
for seed in 45 46; do
  run "one_rank_${seed}" +mode=random +ranks=1 +seed=${seed} +verilator+seed+${seed} +cycles=14000 +mnt_rate=30
done
run one_rank_retry_47 +mode=random +ranks=1 +seed=47 +verilator+seed+47 +cycles=10000 +retry=2000

if [ -n "${RUN_ONLY:-}" ] && (( selected == 0 )); then
  echo "FAIL ${RUN_ONLY}: no such run"
  failed=1
fi
echo "${passed} passed, ${failed} failed"
(( failed == 0 ))
