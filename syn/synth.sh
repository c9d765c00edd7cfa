#!/usr/bin/env bash
# Synthesis of kf_tm_top and its timing at the slow and fast corners
set -euo pipefail

root="$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)"
work="${KF_SYNTH_DIR:-$root/build/synth}"
export TMPDIR=/tmp

: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow directory}"
: "${PDK_ROOT:?PDK_ROOT must point at the PDK installation}"
for tool in yosys openroad make; do
  command -v "$tool" >/dev/null || { echo "synth.sh: $tool not found" >&2; exit 1; }
done

flow=(make -C "$FLOW_HOME" --no-print-directory
  DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work")
reports="$work/reports/ihp-sg13g2/kf_tm/base"
mkdir -p "$work"

# Synthesis from scratch, then the floorplan step, whose timing repair
# removes the synthesis buffers and sizes the netlist before it is timed
"${flow[@]}" clean_synth clean_floorplan
"${flow[@]}" synth
"${flow[@]}" do-2_1_floorplan

# Timing per corner
cat > "$work/timing.tcl" <<'TCL'
source $::env(SCRIPTS_DIR)/load.tcl
load_design $::env(KF_TIMING_ODB) 1_synth.sdc
set out $::env(KF_TIMING_DIR)
set stage $::env(KF_TIMING_STAGE)
set fields {fanout cap slew}

proc slack_ns { corner min_max } {
  return [format %.3f [sta::time_sta_ui [sta::worst_slack_scene $corner $min_max]]]
}

# Reset paths go in their own report and then leave the figures. Before
# placement i_rst_n has no buffer tree and drives tens of thousands of gates,
# so its delay says nothing about the RTL. Layout buffers it and times it.
foreach corner $::env(CORNERS) {
  report_checks -scenes $corner -path_delay max -from [get_ports i_rst_n] \
    -group_path_count 5 -fields $fields -digits 3 > $out/${stage}_reset_$corner.rpt
}
set_false_path -from [get_ports i_rst_n]

foreach corner $::env(CORNERS) {
  report_checks -scenes $corner -path_delay max -group_path_count 200 \
    -endpoint_path_count 1 -fields $fields -digits 3 > $out/${stage}_setup_$corner.rpt
  report_checks -scenes $corner -path_delay min -group_path_count 50 \
    -endpoint_path_count 1 -fields $fields -digits 3 > $out/${stage}_hold_$corner.rpt
  report_checks -scenes $corner -path_delay max -group_path_count 100000 \
    -endpoint_path_count 1 -slack_max 0 -format end -digits 3 > $out/${stage}_violators_$corner.rpt
  set fh [open $out/${stage}_slack_$corner.txt w]
  puts $fh "corner $corner setup [slack_ns $corner max] hold [slack_ns $corner min]"
  close $fh
}

# Instance count, macro count and area of the netlist that was timed
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set macros 0
set macro_area 0.0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set inst_area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  set area [expr {$area + $inst_area}]
  if { [$master isBlock] } {
    incr macros
    set macro_area [expr {$macro_area + $inst_area}]
  }
}
set fh [open $out/${stage}_design.txt w]
puts $fh "instances [llength [$block getInsts]] macros $macros area [format %.0f $area] macro_area [format %.0f $macro_area]"
close $fh
TCL

# The raw synthesis netlist is timed for reference only
for stage in 1_synth 2_1_floorplan; do
  KF_TIMING_DIR="$reports" KF_TIMING_STAGE="$stage" KF_TIMING_ODB="$stage.odb" \
    "${flow[@]}" run RUN_SCRIPT="$work/timing.tcl" RUN_LOG_NAME_STEM="${stage}_timing"
done
