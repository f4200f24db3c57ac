#!/usr/bin/env bash
# Place and route of one unit of elb_ddrc with the stock OpenROAD flow (ASAP7), for a
# configuration too large to lay out whole:
#   syn/pnr_unit.sh <cfg> <instance> <name> <synth dir> <work dir>
# <instance> is a top-level instance of elb_ddrc (u_regs, g_port[0].u_port, ...), <name> its
# short name (syn/pnr_units.txt). The unit's
# netlist is taken from the synthesized netlist of the whole design (`make synth CFG=<cfg>`,
# hierarchical, in <synth dir>), so every unit is laid out from the same synthesis and the same
# configuration; the module is renamed elb_unit_<name>, loses the port bits that need no pin
# (inputs that drive nothing, outputs tied to a constant) and is laid out with syn/elb_unit.sdc
# (its ports delayed against their clocks: the bits wired only to block ports, found by
# syn/unit_block_ports.py, by the block's budget, the others by the budget of a crossing between
# units; its crossings bounded as at the top). Writes the flow's results under <work dir>, then
# the timing summary of the finished layout (final_timing.rpt: setup, hold, recovery and removal
# at the slow and the fast corner, and the port budgets); syn/pnr_report.py reads it. A finished
# layout of the identical unit netlist is kept and only timed anew with the budgets of the
# netlist given. Fails when a step of the flow fails.
set -euo pipefail
if [ $# -ne 5 ]; then
  echo "usage: pnr_unit.sh <cfg> <instance> <name> <synth dir> <work dir>" >&2
  exit 2
fi
cfg=$1
inst=$2
name=$3
root=$(cd "$(dirname "$0")/.." && pwd)
: "${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow folder}"
synth=$4/results/asap7/elb_ddrc_$cfg/base/1_2_yosys.v
if [ ! -f "$synth" ]; then
  echo "pnr_unit: no synthesized netlist $synth (run make synth CFG=$cfg first)" >&2
  exit 1
fi
mkdir -p "$5"
work=$(cd "$5" && pwd)
export TMPDIR=/tmp

# The unit's module in the hierarchical netlist: elb_<unit>$elb_ddrc.<instance>.
mod=$(grep '^module ' "$synth" | grep -F "\$elb_ddrc.$inst " | head -1 | awk '{ print $2 }' |
  sed 's/^\\//')
if [ -z "$mod" ]; then
  echo "pnr_unit: instance $inst has no module of its own in $synth" >&2
  exit 1
fi
top=elb_unit_$name
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
libs=$(
  for l in AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 \
    SIMPLE_RVT_SS_nldm_211120; do
    [ -f "$work/$l.lib" ] || gunzip -c "$lib_dir/asap7sc7p5t_$l.lib.gz" >"$work/$l.lib"
    echo "read_liberty -lib $work/$l.lib"
  done
  echo "read_liberty -lib $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
  for l in "$lib_dir"/fakeram7_*.lib "$lib_dir"/fakeregfile_*.lib; do
    [ -f "$l" ] && echo "read_liberty -lib $l"
  done
)
# The unit as synthesized (every port: $top.full.v), then without the port bits that need no pin
# (syn/unit_prune.py, from the unit flattened: input bits that drive nothing, output bits tied
# to a constant; removed.txt lists them). The die, the budgets and the layout take the pruned
# netlist; syn/sta_assembled.sh drops the top level's connections to the removed bits.
{
  echo "$libs"
  echo "read_verilog $synth"
  echo "hierarchy -top \\$mod"
  echo "rename \\$mod $top"
  echo "write_verilog -noattr $work/$top.full.v"
  echo "tee -q -o $work/stat.txt stat $(sed -n 's/^read_liberty -lib /-liberty /p' <<<"$libs" | tr '\n' ' ')"
  echo "design -save unit"
  echo "flatten"
  echo "write_json $work/flat.json"
  echo "!python3 $root/syn/unit_prune.py $work/flat.json $top $work/prune.ys" \
    "$work/removed.txt >$work/prune.txt"
  echo "design -load unit"
  echo "script $work/prune.ys"
  echo "write_verilog -noattr $work/$top.extracted.v"
} >"$work/extract.ys"
yosys -q -l "$work/extract.log" -s "$work/extract.ys"
rm -f "$work/flat.json"
cat "$work/prune.txt"
# A finished layout of the same unit netlist (identical to the letter) is not laid out again: it
# is timed anew against this netlist's port budgets (PNR_REUSE=0 lays it out anyway).
nick=elb_${cfg}_$name
final_odb=$work/results/asap7/$nick/base/6_final.odb
reuse=0
if [ "${PNR_REUSE:-1}" = 1 ] && [ -f "$final_odb" ] && [ -f "$work/$top.v" ] &&
  cmp -s "$work/$top.extracted.v" "$work/$top.v"; then
  reuse=1
fi
mv -f "$work/$top.extracted.v" "$work/$top.v"
# The block ports are found on every port of the unit (the top level connects them all); the
# bits removed above have no port in the layout, and the unit SDC delays only the ports there.
python3 "$root/syn/unit_block_ports.py" "$synth" "$inst" "$work/$top.full.v" "$top" \
  "$work/block_ports.tcl"

# Floorplan: a square die of 45 % utilization, enlarged where the unit's remaining port bits
# need a longer perimeter (the units take wide configuration and status buses). The pin placer
# puts one pin on every other track of M4 and M5 (about 0.1 um of perimeter per pin); the core
# keeps the flow's usual 1 um margin inside the die.
side=$(python3 - "$work/stat.txt" "$work/$top.v" "$top" <<'PY'
import math, re, sys
stat, netlist, top = sys.argv[1:]
areas = re.findall(r"Chip area for (top )?module .*: *([0-9.]+)", open(stat).read())
if not areas:
    sys.exit("pnr_unit: no chip area in " + stat)
top_areas = [a for is_top, a in areas if is_top]  # the hierarchy summary, when printed
area = float((top_areas or [a for _, a in areas])[-1])
pins, inside = 0, False
for line in open(netlist):
    if line.startswith("module " + top + "("):
        inside = True
    elif inside and line.startswith("endmodule"):
        break
    elif inside:
        m = re.match(r"\s*(input|output|inout)\s+(\[(\d+):(\d+)\])?", line)
        if m:
            pins += abs(int(m.group(3)) - int(m.group(4))) + 1 if m.group(2) else 1
if pins == 0:
    sys.exit("pnr_unit: no ports of " + top + " in " + netlist)
print(math.ceil(max(math.sqrt(area / 0.45), pins * 0.1 / 4 * 1.15) + 2))
PY
)
export ELB_DIE_AREA="0 0 $side $side" ELB_CORE_AREA="1 1 $((side - 1)) $((side - 1))"

export ELB_CFG=$cfg ELB_UNIT=$name ELB_UNIT_TOP=$top ELB_UNIT_NETLIST=$work/$top.v
# Port budgets of the unit from the whole design's timing (syn/unit_budget.sh, in the folder
# beside the unit's work folder).
cuts=$(dirname "$work")/budget/$name.tcl
if [ ! -s "$cuts" ]; then
  echo "pnr_unit: no port budget $cuts (syn/unit_budget.sh)" >&2
  exit 1
fi
export ELB_SDC=$root/syn/elb_unit.sdc ELB_UNIT_BLOCK_PORTS=$work/block_ports.tcl
export ELB_UNIT_CUTS=$cuts
export NUM_CORES=${NUM_CORES:-$(nproc)}
flow() {
  make -C "$work" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
    WORK_HOME="$work" "$@"
}
sdc=6_final.sdc
if [ "$reuse" = 1 ]; then
  # The routed layout with the constraints of this netlist: the unit SDC read again (budgets,
  # block ports), the clocks propagated through the unit's tree as after clock tree synthesis.
  sdc=elb_signoff.sdc
  { cat "$root/syn/elb_unit.sdc"; echo "set_propagated_clock [all_clocks]"; } \
    >"$work/results/asap7/$nick/base/$sdc"
  echo "pnr_unit: $name: the layout of this unit netlist is reused, timed with its budgets"
else
  # A fresh layout: the flow's make would otherwise keep steps of an earlier floorplan.
  rm -rf "$work/results" "$work/logs" "$work/objects" "$work/reports"
  flow finish
fi
# Both corners of the flow (config.mk: CORNERS), setup and hold at each.
ELB_ODB=6_final.odb ELB_ODB_SDC=$sdc ELB_DATA_PINS_ONLY=0 ELB_CHECKS="max min" \
  ELB_SIGNOFF=0 ELB_SPEF="$work/results/asap7/$nick/base/6_final.spef" \
  ELB_REPORT="$work/final_timing.rpt" \
  flow run RUN_SCRIPT="$root/syn/timing_report.tcl" RUN_LOG_NAME_STEM=elb_final_timing
echo "pnr_unit: $inst ($top) finished in $work"
