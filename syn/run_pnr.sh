#!/usr/bin/env bash
# Place and route units with the stock OpenROAD flow on ASAP7: run_pnr.sh <build-dir> [unit...]
# The whole block is far above 40,000 cells, so the flow runs unit by unit from one config and SDC.
set -euo pipefail
out="${1:-build/pnr}"
shift || true
root="${SF_ROOT:-$(cd "$(dirname "$0")/.." && pwd)}"
: "${FLOW_HOME:?FLOW_HOME must point at OpenROAD-flow-scripts}"
cores="${NUM_CORES:-$(nproc)}"
mkdir -p "$out"
out="$(cd "$out" && pwd)"

# Layout pieces and their sizes, the one place that sets them. A unit without parameters runs at
# full size, and the larger units run at reduced depths. Where the size is in the data path and
# not in a depth, the unit is laid out by its own submodules, and a piece may name its top module
# when that differs from the piece. sf_raim whole has no entry: on the die that its 12,434 pins
# need, detailed routing passed 20 GB, so it is laid out as one slice of two codewords of its
# data path, and its control outside the slices is timed in make synth only.
declare -A sizes=(
  [sf_csr]=""
  [sf_rebuild]=""
  [sf_refresh]=""
  [sf_ecc_dec]="Channel 0"
  [sf_ecc_encoders]="NumDecoders 0"
  [sf_issue]="ReplayEntries 16"
  [sf_align]="RecordDepth 16"
  [sf_raim_slice]="FirstCodeword 0 Codewords 2"
  [sf_host_rd_table]="Depth 8"
  [sf_host_rd_out]=""
  [sf_host_wr_port]="Depth 8"
  [sf_host_rd_group]="Depth 128"
  [sf_host_wr_group]="Depth 8"
  [sf_ras_bucket]=""
  [sf_ras_dev]=""
  [sf_ras_mark]=""
  [sf_ras_log]="Depth 8"
  [sf_ras_scrub]=""
  [sf_sched_queue]="N 20 IsWrite 0 MaintN 4 IdxWidth 8 CountWidth 8"
  [sf_sched_queue_wr]="N 12 IsWrite 1 MaintN 4 IdxWidth 7 CountWidth 7"
  [sf_sched_bank]="Ranks 1"
  [sf_sched_pick]="RdEntries 20 WrEntries 12"
  # Stage 2 at the product's 160 read and 96 write candidates. It is placed and timed on
  # placement parasitics only, to measure the pick at full size, and never routed.
  [sf_sched_pick_full]=""
  [sf_sched_enq]="ReadDepth 16 WriteDepth 8"
  [sf_sched_maint]="Depth 8 RdDepth 4 WrDepth 4"
  [sf_sched_mode]="WriteDepth 8 MaintWriteDepth 4 StepDepth 8"
  [sf_sched_ctrl]=""
)
# Floorplan settings that differ from the config for one piece, with the reason beside each.
# Settings are separated by ';', and an empty value removes the config's line.
#
# A piece that carries whole lines is bound by its pins rather than its cells. A square die of
# side S has 2S/0.048 + 2S/0.064 track ends on M4 and M6 (left and right) and the same on M5 and
# M7 (top and bottom), 145.8 per micrometre of S. With pins two tracks apart and a tenth more
# for the corners, S = 2 * 1.1 * pins / 145.8, rounded up to a whole micrometre.
two_tracks="PLACE_PINS_ARGS=-min_distance 2 -min_distance_in_tracks"
pin_die() {
  local core
  core=$(awk -v side="$1" 'BEGIN { printf "%.2f", side - 1.08 }')
  echo "CORE_UTILIZATION=;DIE_AREA=0 0 $1 $1;CORE_AREA=1.08 1.08 $core $core;$two_tracks"
}
#
# The pieces whose buffers are register-file macros written straight from their ports missed
# hold on the macros' write data after clock tree synthesis. The macros' clock arrived up to
# 140 ps after the flops', because the blockage of a 2 um halo left no cell site between the
# macros, so the leaf buffers of the macro tree were moved tens of micrometres away during
# legalization, and the clock pin at a corner put 150 um of bare wire before the macro tree.
# These pieces keep cell sites between their macros, with a halo of 6 um (less on the dies of
# sf_align and sf_host_wr_group, which their macros nearly fill) and a blockage of 1 um, and take
# the clock at the middle of the bottom edge.
macro_channels="MACRO_PLACE_HALO=6 6;MACRO_BLOCKAGE_HALO=1;IO_CONSTRAINTS=$root/syn/clock_pin.tcl"
# The same with a halo of 4 um, for a die that its macros nearly fill
narrow_channels="${macro_channels/6 6/4 4}"
# Every write-data bit of such a macro needs hold buffers (syn/hold_buffers.tcl gives why), more
# than the repair's default budget on a piece with few other cells
hold_buffers="PRE_CTS_TCL=$root/syn/hold_buffers.tcl;SF_HOLD_BUFFER_PERCENT=40"
declare -A floorplans=(
  # 32 fakeregfile tiles take the die's edges, and the 154 port buffers found no free site
  # near their pins at 45%, so detailed placement failed. With the channels the spread of the
  # macros' clock, from clusters of one to four macros over unequal wires, still left -27.3 ps
  # of hold, so the macros stand in one regular array.
  [sf_host_rd_group]="CORE_UTILIZATION=30;${macro_channels};MACRO_PLACEMENT_TCL=$root/syn/macro_array.tcl"
  # Four leaf clock buffers found no site beside the FIFO macros at 45% in clock tree synthesis.
  # At 30% 3,200 write-data pins of the macros missed hold by up to 517.3 ps, because a leaf of
  # the macro tree moved away from its macros drove them over a long wire, and the hold repair
  # stopped at its buffer limit. The macros now keep channels (of 4 um, to fit the die at 45%)
  # and stand in one array as above.
  [sf_align]="${narrow_channels};MACRO_PLACEMENT_TCL=$root/syn/macro_array.tcl;${hold_buffers}"
  # 10,434 pins: at 45% the die had fewer track ends than pins, and global routing overflowed.
  # On the pin die the hold repair after the clock tree stopped at its buffer limit, with
  # -18.9 ps left even with the channels and the clock pin at mid-edge, so the macros stand in
  # the array as above and the repair takes the larger budget. The halo is 5 um, because the
  # power grid keeps 2 um from every macro. With a halo of 4 um its core grid between two
  # macros was 4 um wide, less than its strap pitch of 5.4 um, and one channel's ground strap
  # fell on the edge, lost its vias and left the channel's cells without ground (PSM-0069).
  # The 32 tiles make 8 columns and 4 rows of 136.9 by 142.0 um in the core of 155.8 um.
  [sf_host_wr_group]="$(pin_die 158);${macro_channels/6 6/5 5};MACRO_PLACEMENT_TCL=$root/syn/macro_array.tcl;${hold_buffers}"
  # 12,805 pins: at 45% two input pins on adjacent M4 tracks left a short and three end-of-line
  # violations at the die edge
  [sf_ecc_encoders]="$(pin_die 194);PLACE_DENSITY=0.35"
  # With pins one track apart, the clock pin and the two input pins on the M5 tracks beside it
  # left two spacing violations at the die edge
  [sf_refresh]="$two_tracks"
  # 13,362 pins: at 45% they took nearly every track, and global routing ran for hours. At
  # density 0.60 the cells gathered in the middle of the larger die under the wires of every
  # pin, and global placement diverged after inflating them by 217% for routability. At 0.35
  # global routing overflowed on 990 edges near the lower left corner, where the macro placer
  # had put the replay buffer's tile, against the pins of two edges, so the tile now stands at
  # the centre. There routability-driven global placement diverged at 0.35 and at 0.30 after
  # inflating the cells by 95% and 72%, so it is off, and global routing then ended with no
  # overflow.
  [sf_issue]="$(pin_die 202);PLACE_DENSITY=0.35;GPL_ROUTABILITY_DRIVEN=0;MACRO_PLACEMENT_TCL=$root/syn/macro_array.tcl"
  # 2,496 pins, far fewer than the track ends of its die at 45%, but pins on adjacent tracks left
  # spacing violations at the die edge on sf_refresh and sf_ecc_encoders, so they go two apart
  [sf_raim_slice]="$two_tracks"
  # Its one combinational path from wb_addr_i through the row lookup of its bank to wr_alloc_o
  # missed setup at the slow corner by 26.9 ps after routing, where the repair on placement
  # parasitics had seen it met, so the repair keeps a margin of 50 ps for setup
  [sf_sched_enq]="SETUP_SLACK_MARGIN=50"
  # Its 32 register-file tiles with a 2 um halo left a power channel on M2 between two of them
  # that the power grid could not repair. With the channels of the buffers above they no longer
  # fitted the macro placer's area at 45%, so they stand in the same array at 30%. There the
  # hold repair after the clock tree stopped at its budget of 4,181 buffers with -6.0 ps left on
  # the 2,048 write-data bits, so it takes the larger budget.
  [sf_sched_maint]="CORE_UTILIZATION=30;${macro_channels};MACRO_PLACEMENT_TCL=$root/syn/macro_array.tcl;${hold_buffers}"
  # Placed only, to time the pick at full size. The floorplan's setup repair is skipped
  # (REMOVE_ABC_BUFFERS) to keep the run short on a design of this size; the placement's own
  # repair_design buffers and sizes for slew, capacitance and fanout before the timing.
  [sf_sched_pick_full]="REMOVE_ABC_BUFFERS=1"
)
declare -A tops=(
  [sf_ecc_encoders]="sf_ecc"
  [sf_sched_queue_wr]="sf_sched_queue"
  [sf_sched_pick_full]="sf_sched_pick"
)
all_units="sf_csr sf_ecc_dec sf_ecc_encoders sf_refresh sf_rebuild sf_issue sf_align sf_raim_slice \
sf_host_rd_table sf_host_rd_out sf_host_wr_port sf_host_rd_group sf_host_wr_group sf_ras_bucket sf_ras_dev \
sf_ras_mark sf_ras_log sf_ras_scrub sf_sched_queue sf_sched_queue_wr sf_sched_bank sf_sched_pick sf_sched_enq \
sf_sched_maint sf_sched_mode sf_sched_ctrl"

if [ "$#" -gt 0 ]; then
  units=("$@")
else
  read -r -a units <<< "${PNR_UNIT:-$all_units}"
fi
for unit in "${units[@]}"; do
  [ -n "${sizes[$unit]+set}" ] || { echo "no layout size for $unit"; exit 1; }
done

# PNR_TARGET stops the flow at an earlier step (synth gives the cell count in a few minutes)
target="${PNR_TARGET:-}"

# Pieces that stop after global placement and its repair_design, and are timed there, with no
# gate-level checks
placed_only=" sf_sched_pick_full "

# Pieces mapped by make synth's recipe (syn/run_synth.sh with SYNTH_VARIANT) and handed to the flow
# as a netlist. The flow's own ABC delay script on the flattened sf_sched_pick at full size ran for
# over 100 minutes without finishing; make synth's recipe maps it in under three.
premapped=" sf_sched_pick_full "

# Flattened file list of sf_top.f without the top itself, for the flow's slang front end
expand() {
  local line
  while read -r line; do
    line="${line//\$\{SF_ROOT\}/$root}"
    case "$line" in
      "" | +incdir*) ;;
      "-f "*) expand "${line#-f }" ;;
      */rtl/top/*) ;;
      *) echo "$line" ;;
    esac
  done < "$1"
}

run_unit() {
  local unit="$1" dir="$out/$1" top="${tops[$1]:-$1}" goal="$target"
  mkdir -p "$dir"
  expand "$root/rtl/sf_top.f" > "$dir/files.txt"
  cp -p "$root/syn/sf_top.sdc" "$dir/constraint.sdc"
  # The flow repairs hold on global-route parasitics, and the detailed routes of sf_csr moved its
  # RAM data inputs by up to 14 ps at the fast corner. Hold is therefore repaired to +20 ps.
  # Line-wide units have more pins (13,359 on sf_issue) than two-track spacing on M4 and M5
  # leaves room for around the die, so pins take every track of M4 to M7.
  cat > "$dir/config.new" <<CFG
export DESIGN_NAME          = $top
export DESIGN_NICKNAME      = $unit
export PLATFORM             = asap7
export VERILOG_FILES        = $(tr '\n' ' ' < "$dir/files.txt")
export VERILOG_INCLUDE_DIRS = $root/rtl/common
export VERILOG_DEFINES      = -DSYNTHESIS -DSF_ASAP7_MACROS
export SDC_FILE             = $dir/constraint.sdc
export SF_LAYOUT            = 1
export SYNTH_HDL_FRONTEND   = slang
export SYNTH_ARGS           = -noabc
export ADDER_MAP_FILE       =
export CORNER               = WC
export CORNERS              = WC BC
export WC_LIB_FILES         = \$(WC_NLDM_LIB_FILES) \$(ADDITIONAL_LIBS)
export BC_LIB_FILES         = \$(BC_NLDM_LIB_FILES) \$(ADDITIONAL_LIBS)
export ADDITIONAL_LEFS      = \$(PLATFORM_DIR)/lef/fakeregfile_64x64.lef \$(PLATFORM_DIR)/lef/fakeregfile_128x64.lef \$(PLATFORM_DIR)/lef/fakeram_256x64.lef
export ADDITIONAL_LIBS      = \$(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib \$(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib \$(PLATFORM_DIR)/lib/NLDM/fakeram_256x64.lib
export MACRO_PLACE_HALO     = 2 2
export GDS_ALLOW_EMPTY      = fake.*
export CORE_UTILIZATION     = 45
export PLACE_DENSITY        = 0.60
export HOLD_SLACK_MARGIN    = 20
export IO_PLACER_H          = M4 M6
export IO_PLACER_V          = M5 M7
export PLACE_PINS_ARGS      = -min_distance 1 -min_distance_in_tracks
CFG
  if [ -n "${sizes[$unit]}" ]; then
    echo "export VERILOG_TOP_PARAMS   = ${sizes[$unit]}" >> "$dir/config.new"
  fi
  if [[ "$premapped" == *" $unit "* ]]; then
    # Mapped again only when a source is newer than the netlist, so that a rerun resumes
    local netlist="$dir/premap/$top/$top.v"
    if [ ! -s "$netlist" ] || [ -n "$(find $(cat "$dir/files.txt") -newer "$netlist" | head -1)" ]; then
      SYNTH_VARIANT="$top $top" SYNTH_JOBS=1 bash "$root/syn/run_synth.sh" "$dir/premap" \
        || { echo "mapping of $unit failed (see $dir/premap/$top)"; return 1; }
    fi
    echo "export SYNTH_NETLIST_FILES  = $netlist" >> "$dir/config.new"
    # The flow copies the netlist with its time and writes clock_period.txt after it, which
    # would send every rerun back to synthesis, so the period file takes the netlist's time
    local period="$dir/results/asap7/$unit/base/clock_period.txt"
    [ ! -f "$period" ] || touch -r "$netlist" "$period"
  fi
  if [ -f "$root/syn/budgets/$unit.tcl" ]; then
    echo "export SF_BUDGET_FILE       = $root/syn/budgets/$unit.tcl" >> "$dir/config.new"
  fi
  IFS=';' read -r -a settings <<< "${floorplans[$unit]:-}"
  for setting in "${settings[@]}"; do
    sed -i "/^export ${setting%%=*} /d" "$dir/config.new"
    [ -z "${setting#*=}" ] || printf "export %-20s = %s\n" "${setting%%=*}" "${setting#*=}" >> "$dir/config.new"
  done

  # Keep an unchanged config, so a rerun resumes where the flow stopped
  if cmp -s "$dir/config.new" "$dir/config.mk"; then
    rm "$dir/config.new"
  else
    mv "$dir/config.new" "$dir/config.mk"
  fi

  local placed=0
  if [[ "$placed_only" == *" $unit "* ]]; then
    placed=1
    [ -n "$goal" ] || goal="$dir/results/asap7/$unit/base/3_4_place_resized.odb"
  fi

  (
    cd "$dir"
    /usr/bin/time -f "%e s %M kB" -o "$dir/resources.txt" \
      make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$dir/config.mk" WORK_HOME="$dir" \
      NUM_CORES="$cores" TMPDIR=/tmp $goal > "$dir/flow.log" 2>&1
  ) || { echo "layout of $unit failed (see $dir/flow.log)"; return 1; }
  [ -z "$target" ] || return 0

  # Setup timing on placement parasitics for a piece that is placed only
  if [ "$placed" = 1 ]; then
    mkdir -p "$dir/placed"
    (
      cd "$dir"
      SF_PLACED_DIR="$dir/placed" make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$dir/config.mk" \
        WORK_HOME="$dir" RUN_SCRIPT="$root/syn/time_placed.tcl" RUN_LOG_NAME_STEM=placed run \
        > "$dir/placed.log" 2>&1
    ) || { echo "placement timing of $unit failed (see $dir/placed.log)"; return 1; }
    return 0
  fi

  # Sign-off figures per corner on the routed database with extracted parasitics
  mkdir -p "$dir/signoff"
  cat > "$dir/signoff.tcl" <<'TCL'
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef
set reports $::env(SF_SIGNOFF_DIR)

foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    set name $reports/${corner}_$delay
    report_checks -scenes $corner -path_delay $delay -group_path_count 1000000 \
      -endpoint_path_count 1 -slack_max 0 -format end -digits 1 > $name.failing.rpt
    report_checks -scenes $corner -path_delay $delay -group_path_count 5 \
      -endpoint_path_count 1 -fields {fanout} -digits 1 > $name.worst.rpt
    report_checks -scenes $corner -path_delay $delay -group_path_count 1 \
      -endpoint_path_count 1 -format json > $name.json
  }
  report_clock_latency -scenes $corner -digits 1 > $reports/${corner}_latency.rpt
}

# Logic cells, macros and nets with pins on more than one instance but no wire
set cells 0
set macros 0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {![$master isFiller] && ![string match {TAPCELL*} [$master getName]] \
    && ![string match {DECAP*} [$master getName]]} {
    incr cells
  }
}
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] == "NULL"} {
    incr unrouted
  }
}
set counts [open $reports/counts.txt w]
puts $counts "cells $cells"
puts $counts "macros $macros"
puts $counts "unrouted $unrouted"
close $counts
TCL
  (
    cd "$dir"
    SF_SIGNOFF_DIR="$dir/signoff" make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$dir/config.mk" \
      WORK_HOME="$dir" RUN_SCRIPT="$dir/signoff.tcl" RUN_LOG_NAME_STEM=signoff run \
      > "$dir/signoff.log" 2>&1
  ) || { echo "sign-off timing of $unit failed (see $dir/signoff.log)"; return 1; }
}

# Reset from X on the routed netlist, with the fake RAMs as their simulation models. Data
# outputs, a RAM word or the payload beside a valid, may stay unknown until they are written.
declare -A data_outputs=(
  [sf_csr]="init_rd_data_o"
  [sf_ecc_dec]="data_o"
  [sf_issue]="rd_retire_o wr_retire_o col_requeue_o player_retire_pos_o phy_wrdata_o"
  [sf_ecc_encoders]="enc_out_data_o"
  [sf_raim_slice]="enc_data_o line_o"
  [sf_host_wr_group]="wdb_rd_data_o"
  [sf_host_rd_group]="rrb_rd_data_o"
  [sf_host_rd_out]="free_entry_o"
  [sf_host_wr_port]="line_data_o"
  [sf_ras_log]="head_o"
  # The write-back head's step, address and flags are read from the wait FIFO and the step table,
  # and go with wb_valid_o
  [sf_sched_maint]="mdb_rd_data_o wb_slot_o wb_addr_o wb_poison_o wb_walk_o wb_drop_o"
)
# The block's depths, or ranks held, in test_smoke for each piece laid out at a reduced size, as
# sf_top parameters
sched_depths="SchedReadDepth 16 WriteBufferDepth 8 SchedMaintReadDepth 4 SchedMaintWriteDepth 4
  SchedStepDepth 8"
declare -A smoke_params=(
  [sf_issue]="ReplayEntries 16"
  [sf_align]="AlignRecordDepth 16"
  [sf_host_rd_table]="ReadTableDepth 8"
  [sf_host_wr_port]="AwFifoDepth 8"
  [sf_host_wr_group]="WriteBufferDepth 8"
  [sf_ras_log]="ErrorLogEntries 8"
  [sf_sched_queue]="$sched_depths"
  [sf_sched_queue_wr]="$sched_depths"
  [sf_sched_bank]="$sched_depths SchedRanks 1"
  [sf_sched_pick]="$sched_depths"
  [sf_sched_enq]="$sched_depths"
  [sf_sched_maint]="$sched_depths"
  [sf_sched_mode]="$sched_depths"
)

# PNR_STEPS picks what runs for each piece: its layout, the reset check of its routed netlist,
# test_smoke with that netlist in the block, and the summary over the pieces
steps=" ${PNR_STEPS:-layout reset smoke summary} "
gate_units="${PNR_GATE-$all_units}"
status=0
for unit in "${units[@]}"; do
  netlist="$out/$unit/results/asap7/$unit/base/6_final.v"
  if [[ "$steps" == *" layout "* ]]; then
    run_unit "$unit" || { status=1; continue; }
  fi
  [ -z "$target" ] || continue
  [[ "$placed_only" != *" $unit "* ]] || continue
  [[ " $gate_units " == *" $unit "* ]] || continue
  if [[ "$steps" == *" reset "* ]]; then
    # shellcheck disable=SC2086
    python3 "$root/syn/gate_reset.py" "$netlist" "${tops[$unit]:-$unit}" "$out/$unit/gate" \
      --data ${data_outputs[$unit]:-} > "$out/$unit/gate.log" 2>&1 \
      || { echo "gate-level reset check of $unit failed (see $out/$unit/gate.log)"; status=1; }
  fi
  if [[ "$steps" == *" smoke "* ]]; then
    rm -rf "$out/$unit/smoke"
    SF_BUILD_JOBS="${SF_BUILD_JOBS:-2}" /usr/bin/time -f "%e s %M kB" -o "$out/$unit/smoke_resources.txt" \
      python3 "$root/syn/gate_smoke.py" "$out/$unit/smoke" "$unit" "$netlist" --params "${sizes[$unit]}" \
      --top-params "$(echo ${smoke_params[$unit]:-})" test_smoke > "$out/$unit/smoke.log" 2>&1 \
      || { echo "test_smoke with the routed $unit failed (see $out/$unit/smoke.log)"; status=1; }
  fi
done
[ -z "$target" ] || exit "$status"
routed=()
for unit in "${units[@]}"; do
  [[ "$placed_only" == *" $unit "* ]] || routed+=("$unit")
done
if [[ "$steps" == *" summary "* ]] && [ "${#routed[@]}" -gt 0 ]; then
  # shellcheck disable=SC2086
  python3 "$root/syn/pnr_summary.py" "$out" "${routed[@]}" --gate $gate_units | tee "$out/summary.txt" \
    || status=1
fi
exit "$status"
