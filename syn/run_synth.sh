#!/usr/bin/env bash
# Whole-block synthesis onto ASAP7 and timing at the slow corner: run_synth.sh <build-dir>
set -euo pipefail
out="${1:-build/synth}"
root="$(cd "$(dirname "$0")/.." && pwd)"
export SF_ROOT="$root"
platform="${FLOW_HOME:?FLOW_HOME must point at OpenROAD-flow-scripts}/platforms/asap7"
jobs="${SYNTH_JOBS:-2}"
mkdir -p "$out"
out="$(cd "$out" && pwd)"

# One netlist per unit variant. The flattened block does not fit in one Yosys run, so every
# variant is synthesized alone and sf_top links them. Inside a unit, every submodule is mapped on
# its own and the unit is flattened afterwards, to keep the memory of the largest units down.
variants=(
  "sf_sched sf_sched"
  "sf_host sf_host"
  "sf_ecc sf_ecc"
  "sf_ras sf_ras"
  "sf_refresh sf_refresh"
  "sf_raim sf_raim"
  "sf_issue sf_issue"
  "sf_align sf_align"
  "sf_rebuild sf_rebuild"
  "sf_csr sf_csr"
)
# SYNTH_VARIANT maps one variant alone and stops at its netlist (the reduced sf_top of make pnr)
if [ -n "${SYNTH_VARIANT:-}" ]; then
  variants=("$SYNTH_VARIANT")
fi
blackboxes="sf_host sf_csr sf_sched sf_refresh sf_issue sf_align sf_ecc sf_raim sf_ras sf_rebuild"

# Slow-corner libraries unpacked outside the repository
libs="$out/lib"
mkdir -p "$libs"
for lib in "$platform"/lib/NLDM/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_SS_nldm_2*.lib.gz; do
  name="$(basename "$lib" .gz)"
  [ -f "$libs/$name" ] || zcat "$lib" > "$libs/$name"
done
seq_lib="$platform/lib/NLDM/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
macros="fakeregfile_64x64 fakeregfile_128x64 fakeram_256x64"
dont_use="-dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*"
liberty_args="-liberty $seq_lib"
for lib in "$libs"/*.lib; do liberty_args="$liberty_args -liberty $lib"; done
macro_reads=""
macro_stat=""
for macro in $macros; do
  macro_reads="$macro_reads read_liberty -lib $platform/lib/NLDM/$macro.lib;"
  macro_stat="$macro_stat -liberty $platform/lib/NLDM/$macro.lib"
done

# Mapping recipe shared by the units and the glue. ABC maps for delay without choice computation,
# which the largest units need to finish, and sizing is left to OpenROAD.
map_cells="
  dfflibmap -liberty $seq_lib $dont_use
  opt
  setundef -zero
  abc -script +strash;dretime;map,{D} -D 2500 $liberty_args $dont_use
  splitnets
  opt_clean -purge
  hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L"

synth_variant() {
  local name="$1" unit="$2"
  shift 2
  local dir="$out/$name"
  mkdir -p "$dir"
  if [ -n "${SYNTH_REUSE:-}" ] && [ -s "$dir/$name.v" ]; then return; fi
  rm -f "$dir/$name.v"
  /usr/bin/time -f "%e s %M kB" -o "$dir/resources.txt" env TMPDIR=/tmp yosys -q -l "$dir/yosys.log" -p "
    $macro_reads
    read_slang -D SYNTHESIS -D SF_ASAP7_MACROS -f $root/rtl/sf_top.f --top $unit --keep-hierarchy $*
    synth -top $unit -noabc
    $map_cells
    tee -q -o $dir/stat_modules.txt stat $liberty_args $macro_stat
    flatten
    opt_clean -purge
    rename -top $name
    hierarchy -top $name
    tee -q -o $dir/stat.txt stat $liberty_args $macro_stat
    write_verilog -noattr $dir/$name.v
  " > /dev/null 2>&1 || echo "synthesis of $name failed (see $dir/yosys.log)"
}

# Units, at most $jobs Yosys runs at once
for variant in "${variants[@]}"; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n || true; done
  # shellcheck disable=SC2086
  synth_variant $variant &
done
wait

if [ -n "${SYNTH_VARIANT:-}" ]; then
  name="${variants[0]%% *}"
  [ -s "$out/$name/$name.v" ] || exit 1
  exit 0
fi

# Glue of sf_top with the units as black boxes. Instance parameters are dropped, so the
# instances bind to the unit netlists.
glue="$out/sf_top"
mkdir -p "$glue"
/usr/bin/time -f "%e s %M kB" -o "$glue/resources.txt" env TMPDIR=/tmp yosys -q -l "$glue/yosys.log" -p "
  $macro_reads
  read_slang -D SYNTHESIS -D SF_ASAP7_MACROS -f $root/rtl/sf_top.f --top sf_top \
    $(printf -- '--blackboxed-module %s ' $blackboxes)
  synth -top sf_top -flatten -noabc
  $map_cells
  write_rtlil $glue/glue.il
" > /dev/null
params="$(grep -o '^    parameter \\[A-Za-z_0-9]*' "$glue/glue.il" | sort -u | awk '{printf " -unset %s", substr($2, 2)}')"
TMPDIR=/tmp yosys -q -l "$glue/link.log" -p "
  read_rtlil $glue/glue.il
  setparam $params sf_top/*
  tee -q -o $glue/stat.txt stat $liberty_args
  write_verilog -noattr $glue/sf_top.v
" > /dev/null

# Timing runs. Cells are unplaced, so wires have no length, and only data pins are timed because
# the reset is not buffered yet.
read_libs="$(for lib in "$seq_lib" "$libs"/*.lib; do echo "read_liberty $lib"; done)
$(for macro in $macros; do echo "read_liberty $platform/lib/NLDM/$macro.lib"; done)"
read_lefs="read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
$(for macro in $macros; do echo "read_lef $platform/lef/$macro.lef"; done)"
reports() {
  cat <<TCL
report_worst_slack -max -digits 1 > $1/wns.rpt
report_tns -digits 1 > $1/tns.rpt
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 -fields {fanout} -digits 1 > $1/worst_paths.rpt
report_checks -path_delay max -group_path_count $2 -endpoint_path_count 1 -format json > $1/paths.json
report_checks -path_delay max -slack_max 0 -group_path_count 1000000 -endpoint_path_count 1 -format end -digits 1 > $1/failing.rpt
TCL
}

# Every unit variant is buffered alone in OpenROAD. Ports get a buffer each, so a net crossing
# into another unit fans out through that unit's own buffer tree in the linked block. OpenSTA
# then times the buffered unit with the clock alone, which leaves its register-to-register paths.
# The units named in SYNTH_MODELS also get an extracted timing model for the block.
models=" ${SYNTH_MODELS-sf_sched} "
time_variant() {
  local name="$1" dir="$out/$1"
  local model=""
  if [[ "$models" == *" $name "* ]]; then model="$dir/model.lib"; fi
  if [ -n "${SYNTH_REUSE:-}" ] && [ "$dir/timing/paths.json" -nt "$dir/$name.v" ] \
    && { [ -z "$model" ] || [ -s "$model" ]; }; then return; fi
  mkdir -p "$dir/timing"
  rm -f "$dir/timing/"* "$dir/model.lib"
  cat > "$dir/repair.tcl" <<TCL
$read_lefs
$read_libs
read_verilog $dir/$name.v
link_design $name
read_sdc $root/syn/sf_unit.sdc
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_dont_touch [get_nets rst_ni]
buffer_ports
repair_design -pre_placement
write_verilog $dir/buffered.v
set counts [open $dir/counts.txt w]
puts \$counts "cells [llength [get_cells *]]"
puts \$counts "area_um2 [format %.1f [expr {[rsz::design_area] * 1e12}]]"
close \$counts
TCL
  cat > "$dir/timing.tcl" <<TCL
$read_libs
read_verilog $dir/buffered.v
link_design $name
read_sdc $root/syn/sf_unit.sdc
$(reports "$dir/timing" 200)
${model:+write_timing_model -library_name ${name}_model -cell_name $name $model}
TCL
  /usr/bin/time -f "%e s %M kB" -o "$dir/repair_resources.txt" \
    openroad -no_init -exit "$dir/repair.tcl" > "$dir/repair.log" 2>&1 \
    && /usr/bin/time -f "%e s %M kB" -o "$dir/timing_resources.txt" \
      sta -no_init -exit "$dir/timing.tcl" > "$dir/timing.log" 2>&1 \
    || echo "timing of $name failed (see $dir)"
}
for variant in "${variants[@]}"; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n || true; done
  time_variant "${variant%% *}" &
done
wait

# The whole block in OpenSTA, with port budgets on sf_top alone. Each unit instance gets its own
# path group, so the reports list the worst paths ending in every unit.
timing="$out/timing"
mkdir -p "$timing"
rm -f "$timing/"*
block_reads=("read_verilog $glue/sf_top.v")
for variant in "${variants[@]}"; do
  name="${variant%% *}"
  for file in "$name.v" buffered.v counts.txt timing/paths.json; do
    [ -s "$out/$name/$file" ] || { echo "$name/$file is missing"; exit 1; }
  done
  if [[ "$models" == *" $name "* ]]; then
    [ -s "$out/$name/model.lib" ] || { echo "timing model of $name is missing"; exit 1; }
    block_reads+=("read_liberty $out/$name/model.lib")
  else
    block_reads+=("read_verilog $out/$name/buffered.v")
  fi
done
cat > "$timing/timing.tcl" <<TCL
$read_libs
$(printf '%s\n' "${block_reads[@]}")
link_design -no_black_boxes sf_top
read_sdc $root/syn/sf_top.sdc
foreach unit [get_cells * -filter is_hierarchical==1] {
  set name [get_full_name \$unit]
  group_path -name \$name -to [get_cells "[string map {[ \\\\[ ] \\\\]} \$name]/*"]
}
$(reports "$timing" 20)
TCL
/usr/bin/time -f "%e s %M kB" -o "$timing/resources.txt" \
  sta -no_init -exit "$timing/timing.tcl" > "$timing/timing.log" 2>&1 \
  || { echo "timing of the block failed (see $timing/timing.log)"; exit 1; }

python3 "$root/syn/summary.py" "$out" "${variants[@]%% *}" > "$out/summary.txt"
cat "$out/summary.txt"
