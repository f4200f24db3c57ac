#!/usr/bin/env bash
# Place and route of elb_ddrc unit by unit (both shipped configurations are past the 40,000 cells
# up to which the design is laid out whole):
#   syn/pnr_units.sh <cfg> <build dir> [<name> ...]
# Synthesizes the configuration first when its netlist is missing (syn/run_flow.sh synth), derives
# the units' port budgets from it (syn/unit_budget.sh, once per netlist), lays out every named
# unit of syn/pnr_units.txt (all of them by default) with syn/pnr_unit.sh, and prints the summary
# of syn/pnr_report.py. PNR_JOBS units are laid out at a time (default 1), the largest first (by
# their cells in the synthesized netlist), each with NUM_CORES cores (default: the machine's
# cores divided by PNR_JOBS). Fails when a unit's flow fails or a unit misses sign-off.
set -uo pipefail
if [ $# -lt 2 ]; then
  echo "usage: pnr_units.sh <cfg> <build dir> [<name> ...]" >&2
  exit 2
fi
cfg=$1
build=$2
shift 2
root=$(cd "$(dirname "$0")/.." && pwd)
list=$root/syn/pnr_units.txt
names=("$@")
if [ ${#names[@]} -eq 0 ]; then
  mapfile -t names < <(sed -e 's/#.*//' "$list" | awk 'NF { print $2 }')
fi
synth_dir=$build/flow
mkdir -p "$build/pnr"
if [ ! -f "$synth_dir/results/asap7/elb_ddrc_$cfg/base/1_2_yosys.v" ]; then
  bash "$root/syn/run_flow.sh" synth "$cfg" "$synth_dir" || exit 1
fi
# The port budgets of every unit, from this netlist (syn/unit_budget.sh), once per netlist.
budget=$build/pnr/budget
if [ ! -s "$budget/budget.txt" ] ||
  [ "$synth_dir/results/asap7/elb_ddrc_$cfg/base/1_2_yosys.v" -nt "$budget/budget.txt" ]; then
  bash "$root/syn/unit_budget.sh" "$cfg" "$synth_dir" "$budget" || exit 1
fi
# Largest units first: leaf cells below each unit's instance in the synthesized netlist.
order=$(python3 - "$synth_dir/results/asap7/elb_ddrc_$cfg/base/1_2_yosys.v" "$list" \
  "${names[@]}" <<'PY'
import re, sys
netlist, unit_list, names = sys.argv[1], sys.argv[2], sys.argv[3:]
insts = {}
for line in open(unit_list):
    f = line.split("#")[0].split()
    if len(f) == 2:
        insts[f[1]] = f[0]
ident = r"(?:\\\S+|[A-Za-z_][A-Za-z0-9_$]*)"
children, mod = {}, None
for line in open(netlist):
    m = re.match(rf"^module\s+({ident})\s*\(", line)
    if m:
        mod = m.group(1).lstrip("\\")
        children[mod] = []
    elif mod is not None:
        m = re.match(rf"^  ({ident})\s+{ident}\s*\($", line.rstrip())
        if m:
            children[mod].append(m.group(1).lstrip("\\"))
size = {}
def cells(mod):
    if mod not in size:
        size[mod] = sum(cells(c) if c in children else 1 for c in children[mod])
    return size[mod]
def unit_cells(name):
    mods = [m for m in children if name in insts and m.endswith("$elb_ddrc." + insts[name])]
    return cells(mods[0]) if mods else 0
sys.setrecursionlimit(10000)
for name in sorted(names, key=lambda n: -unit_cells(n)):
    print(name)
PY
) || exit 1
mapfile -t names <<<"$order"
jobs=${PNR_JOBS:-1}
if [ -z "${NUM_CORES:-}" ]; then
  NUM_CORES=$(($(nproc) / jobs))
  [ "$NUM_CORES" -ge 1 ] || NUM_CORES=1
fi
export NUM_CORES
rc=0
declare -A job_name=() job_t0=()
# Waits for one of the running layouts and reports it.
finish_one() {
  local pid st name
  wait -n -p pid
  st=$?
  name=${job_name[$pid]:-}
  [ -n "$name" ] || return 0
  if [ "$st" -ne 0 ]; then
    echo "pnr_units: $name failed after $((SECONDS - job_t0[$pid])) s" \
      "(log $build/pnr/$name.log)" >&2
    rc=1
  else
    echo "pnr_units: $name done in $((SECONDS - job_t0[$pid])) s"
  fi
  unset "job_name[$pid]" "job_t0[$pid]"
}
for name in "${names[@]}"; do
  inst=$(sed -e 's/#.*//' "$list" | awk -v n="$name" 'NF && $2 == n { print $1 }')
  if [ -z "$inst" ]; then
    echo "pnr_units: unit $name is not in $list" >&2
    rc=1
    continue
  fi
  while [ ${#job_name[@]} -ge "$jobs" ]; do
    finish_one
  done
  echo "pnr_units: $name started ($NUM_CORES cores)"
  bash "$root/syn/pnr_unit.sh" "$cfg" "$inst" "$name" "$synth_dir" "$build/pnr/$name" \
    >"$build/pnr/$name.log" 2>&1 &
  job_name[$!]=$name
  job_t0[$!]=$SECONDS
done
while [ ${#job_name[@]} -gt 0 ]; do
  finish_one
done
python3 "$root/syn/pnr_report.py" "$cfg" "$build/pnr" "${names[@]}" || rc=1
exit $rc
