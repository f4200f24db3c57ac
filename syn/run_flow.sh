#!/usr/bin/env bash
# Runs the synthesis of the stock OpenROAD flow (ASAP7) on elb_ddrc for one configuration:
#   syn/run_flow.sh synth <cfg> <work dir>
# synthesis, then a setup timing report at the slow corner (WC) of the unplaced netlist. The
# layout runs unit by unit from this netlist (syn/pnr_units.sh).
# The file list rtl/elb_ddrc.f is expanded into VERILOG_FILES; every output stays in the work dir.
# NUM_CORES is taken from the environment, else from nproc, at most 4 while the machine is busy;
# ELB_ABC_JOBS (default NUM_CORES) modules are mapped at once.
set -euo pipefail

if [ $# -ne 3 ]; then
  echo "usage: run_flow.sh synth <cfg> <work dir>" >&2
  exit 2
fi
step=$1
cfg=$2
case "$cfg" in
  vision_main | dashcam_lite) ;;
  *)
    echo "run_flow: unknown configuration '$cfg'" >&2
    exit 2
    ;;
esac
root=$(cd "$(dirname "$0")/.." && pwd)
: "${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow folder}"
mkdir -p "$3"
work=$(cd "$3" && pwd)
# Yosys's ABC hangs with a long TMPDIR.
export TMPDIR=/tmp

# Expand the nested file list (paths relative to the repository root).
expand() {
  local line
  while read -r line; do
    case "$line" in
      '' | '#'* | +incdir+*) ;;
      -f\ *) expand "$root/${line#-f }" ;;
      *) echo "$root/$line" ;;
    esac
  done <"$1"
}
ELB_VERILOG_FILES="$(expand "$root/rtl/elb_ddrc.f" | tr '\n' ' ')"
ELB_INCLUDE_DIRS="$(sed -n 's|^+incdir+||p' "$root/rtl/elb_ddrc.f" | sed "s|^|$root/|" |
  tr '\n' ' ')"
export ELB_VERILOG_FILES ELB_INCLUDE_DIRS
export ELB_CFG="$cfg"
export ELB_SDC="$root/syn/elb_ddrc.sdc"

# Cores: all of them on an idle machine; at most 4 while other builds load it.
if [ -z "${NUM_CORES:-}" ]; then
  NUM_CORES=$(nproc)
  busy=$(awk '{ print ($1 >= 1.0) }' /proc/loadavg)
  if [ "$busy" = 1 ] && [ "$NUM_CORES" -gt 4 ]; then
    NUM_CORES=4
  fi
fi
export NUM_CORES
# The logic mapping runs on this many modules at once (syn/synth.tcl).
export ELB_ABC_JOBS=${ELB_ABC_JOBS:-$NUM_CORES}

flow() {
  make -C "$work" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
    WORK_HOME="$work" "$@"
}

# Timing summary (syn/timing_report.tcl): before placement the reset trees are not buffered, so
# the synthesis report times data pins only (no recovery or removal checks).
report_tcl="$root/syn/timing_report.tcl"

case "$step" in
  synth)
    flow synth
    # The netlist before placement, slow corner only.
    ELB_ODB=1_synth.odb ELB_ODB_SDC=1_synth.sdc ELB_DATA_PINS_ONLY=1 ELB_CHECKS=max \
      ELB_SPEF= ELB_REPORT="$work/synth_timing_$cfg.rpt" \
      flow run RUN_SCRIPT="$report_tcl" RUN_LOG_NAME_STEM=elb_synth_timing CORNERS= CORNER=WC
    grep -A3 "Chip area" "$work/reports/asap7/elb_ddrc_$cfg/base/synth_stat.txt" | tail -4 || true
    echo "run_flow: timing report in $work/synth_timing_$cfg.rpt"
    ;;
  *)
    echo "run_flow: unknown step '$step'" >&2
    exit 2
    ;;
esac
