#!/usr/bin/env bash
# Layout of every unit at full size, from synthesis to routed timing
set -uo pipefail

root="$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)"
work="${KF_PNR_DIR:-$root/build/pnr}"
units="${KF_UNITS:-kf_ddt kf_admit kf_stats kf_buf_mgr kf_queue_mgr kf_regs kf_ing_port kf_ing_port_ring kf_egr_port kf_egr_port_ring kf_eof_pipe kf_sched}"
jobs="${KF_PNR_JOBS:-3}"
cores="${KF_PNR_CORES:-2}"
export TMPDIR=/tmp

: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow directory}"
: "${PDK_ROOT:?PDK_ROOT must point at the PDK installation}"
for tool in yosys openroad make; do
  command -v "$tool" >/dev/null || { echo "pnr.sh: $tool not found" >&2; exit 1; }
done

# One unit from a clean state, with its wall time beside its reports
run_unit() {
  local unit=$1
  local home="$work/$unit"
  local flow=(make -C "$FLOW_HOME" --no-print-directory
    DESIGN_CONFIG="$root/syn/config.mk" KF_UNIT="$unit" WORK_HOME="$home" NUM_CORES="$cores")
  local logs="$home/logs/ihp-sg13g2/$unit/base"
  local results="$home/results/ihp-sg13g2/$unit/base"
  local reports="$home/reports/ihp-sg13g2/$unit/base"
  local start
  start=$(date +%s)
  mkdir -p "$home"

  # The final report step extracts parasitics and writes 6_final.odb. The
  # merged GDS is not needed for timing, so the finish target is not used.
  "${flow[@]}" clean_all > "$home/pnr.log" 2>&1 &&
    "${flow[@]}" route >> "$home/pnr.log" 2>&1 &&
    "${flow[@]}" "$logs/6_report.log" "$results/6_final.sdc" >> "$home/pnr.log" 2>&1 &&
    "${flow[@]}" run RUN_SCRIPT="$root/syn/pnr_timing.tcl" RUN_LOG_NAME_STEM=pnr_timing \
      >> "$home/pnr.log" 2>&1
  local status=$?
  mkdir -p "$reports"
  echo "wall_seconds $(($(date +%s) - start)) status $status" > "$reports/pnr_time.txt"
  echo "pnr.sh: $unit finished with status $status after $(($(date +%s) - start)) s"
  return $status
}
export -f run_unit
export root work cores

# Units side by side, each with its own flow directory
printf '%s\n' $units | xargs -P "$jobs" -I {} bash -c 'run_unit {}'
