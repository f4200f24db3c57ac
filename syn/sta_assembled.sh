#!/usr/bin/env bash
# Timing of elb_ddrc assembled from its laid-out units, in OpenSTA at the slow (WC) and the fast
# (BC) corner:
#   syn/sta_assembled.sh <cfg> <build dir>
# Takes the synthesized netlist of the whole design (make synth CFG=<cfg>, in <build dir>/flow)
# for the top level's own cells and the connections between units, and every unit of
# syn/pnr_units.txt from its layout (make pnr CFG=<cfg>, in <build dir>/pnr/<name>): the routed
# netlist 6_final.v and its extracted parasitics 6_final.spef, read onto each instance of the
# unit (the one port layout onto every port). A unit without a finished layout fails the run.
# The top level is not laid out: the nets between units and the top level's own cells (the core
# reset synchronizer) have no wire parasitics, and the clock reaches each unit's clock port with
# no top-level tree, so the skew between units is the difference of their own tree latencies.
# Times the block with syn/elb_ddrc.sdc and syn/sta_assembled.tcl: setup, hold, recovery and
# removal at both corners, the port budgets; the report is <build dir>/sta/assembled_timing.rpt.
# Fails when a unit, a file or a section is missing, or when any endpoint fails.
# STA_SYNTH_UNITS="<name> ..." takes the named units from the synthesized netlist instead (no
# layout, no parasitics, no clock tree): a trial of the script, labelled so in the report, which
# always ends in failure, as it is no sign-off.
set -euo pipefail
if [ $# -ne 2 ]; then
  echo "usage: sta_assembled.sh <cfg> <build dir>" >&2
  exit 2
fi
cfg=$1
root=$(cd "$(dirname "$0")/.." && pwd)
: "${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow folder}"
build=$(cd "$2" && pwd)
synth=$build/flow/results/asap7/elb_ddrc_$cfg/base/1_2_yosys.v
if [ ! -f "$synth" ]; then
  echo "sta_assembled: no synthesized netlist $synth (run make synth CFG=$cfg first)" >&2
  exit 1
fi
work=$build/sta
mkdir -p "$work"
trial=" ${STA_SYNTH_UNITS:-} "

# Laid-out units: "<instance> <name> <netlist> <spef>", one line per instance of the top level
# (every port instance takes the port's layout).
units=$work/units.txt
: >"$units"
missing=()
ports=$(grep -o '^module \\elb_port\$elb_ddrc\.g_port\[[0-9]*\]\.u_port ' "$synth" |
  sed 's/.*\$elb_ddrc\.//; s/ $//')
while read -r inst name; do
  if [[ "$trial" == *" $name "* ]]; then
    continue
  fi
  res=$build/pnr/$name/results/asap7/elb_${cfg}_$name/base
  if [ ! -f "$res/6_final.v" ] || [ ! -f "$res/6_final.spef" ]; then
    missing+=("$name")
    continue
  fi
  insts=$inst
  [ "$name" = port ] && insts=$ports
  for i in $insts; do
    echo "$i $name $res/6_final.v $res/6_final.spef" >>"$units"
  done
done < <(sed -e 's/#.*//' "$root/syn/pnr_units.txt" | awk 'NF')
if [ ${#missing[@]} -gt 0 ]; then
  echo "sta_assembled: units without a finished layout (make pnr CFG=$cfg PNR_UNITS=<name>):" \
    "${missing[*]}" >&2
  exit 1
fi

# The top level with each laid-out unit's module replaced by elb_unit_<name>; every module of the
# synthesized netlist that belongs to a laid-out instance is left out. A unit's layout lacks the
# port bits that syn/pnr_unit.sh removed (inputs that drive nothing, outputs tied to a constant):
# its connections are rewritten bit by bit to the ports of its routed netlist, and the removed
# bits' connections are dropped, so a net of the top level that fed only removed inputs, or was
# driven only by a removed output, has no pin of that unit.
python3 - "$root/syn" "$synth" "$units" "$work/assembled_top.v" <<'PY'
import re, sys
sys.path.insert(0, sys.argv[1])
from unit_block_ports import CONST, IDENT, SIGNAL, bits_of_range, clean, declarations, \
    module_text, split_concat
synth, units_path, out_path = sys.argv[2:]
units, netlists = {}, {}
for line in open(units_path):
    inst, name, netlist, _ = line.split()
    units[inst] = name
    netlists[name] = netlist
def owner(module):
    m = re.match(r"^\\?\S*?\$elb_ddrc\.(\S+)$", module)
    if not m:
        return None
    path = m.group(1)
    for inst in units:
        if path == inst or path.startswith(inst + "."):
            return inst
    return None
def ref(name):
    return name if re.fullmatch(r"[A-Za-z_][A-Za-z0-9_$]*", name) else "\\" + name + " "
def bit_texts(expr, decl):
    """Verilog text of every bit of a connection, most significant first."""
    out = []
    for part in split_concat(expr):
        part = part.strip()
        c = CONST.match(part)
        if c:
            width, digits = int(c.group(1)), part.split("'")[1].lstrip("sS")
            base, value = {"b": 1, "h": 4, "o": 3, "d": 0}[digits[0].lower()], digits[1:]
            value = value.replace("_", "")
            if base == 0:
                bits = format(int(value), "b")
            else:
                bits = "".join(ch * base if ch in "xXzZ?" else format(int(ch, 16), f"0{base}b")
                               for ch in value)
            bits = bits.rjust(width, bits[0] if bits[0] in "xXzZ" else "0")[-width:]
            out.extend(f"1'b{b}" for b in bits)
            continue
        m = SIGNAL.match(part)
        if not m or clean(m.group(1)) not in decl:
            sys.exit(f"sta_assembled: cannot read connection '{part}'")
        name, hi, lo = clean(m.group(1)), m.group(2), m.group(3)
        rng = decl[name][1] if hi is None else (int(hi), int(lo if lo is not None else hi))
        if rng is None:
            out.append(ref(name))
        else:
            out.extend(f"{ref(name)}[{i}]" for i in bits_of_range(rng))
    return out
unit_ports = {}
for name, netlist in netlists.items():
    decl = declarations(module_text(netlist, f"elb_unit_{name}"))
    unit_ports[name] = {n: rng for n, (kind, rng) in decl.items() if kind in ("input", "output")}
# The top module and the port declarations of the laid-out instances' modules, in one pass.
top_lines, unit_lines, cur = [], {}, None
for line in open(synth):
    m = re.match(r"^module\s+(\S+?)\s*\(", line)
    if m:
        path = re.match(r"^\\?\S*?\$elb_ddrc\.(\S+)$", m.group(1))
        cur = "" if m.group(1) == "elb_ddrc" else path.group(1) if path else None
        if cur is not None and cur not in units and cur != "":
            cur = None
    if cur == "":
        top_lines.append(line)
    elif cur is not None and re.match(r"^\s*(input|output|inout)\s", line):
        unit_lines.setdefault(cur, []).append(line)
    if line.startswith("endmodule"):
        cur = None
top_decl = declarations(top_lines)
conn_re = re.compile(rf"^\s*\.({IDENT})\((.*)\),?$")
def rewrite(inst, body):
    """The connections of one laid-out instance to the ports of its unit's routed netlist."""
    ports = unit_ports[units[inst]]
    orig = declarations(unit_lines.get(inst, []))
    conns, seen = [], set()
    for line in body:
        m = conn_re.match(line.rstrip("\n"))
        if not m:
            sys.exit(f"sta_assembled: cannot read the connection {line.strip()} of {inst}")
        pin, expr = clean(m.group(1)), m.group(2)
        if pin in ports:
            conns.append(f"    .{ref(pin)}({expr})")
            seen.add(pin)
            continue
        if pin not in orig:
            sys.exit(f"sta_assembled: {inst} connects {pin}, not a port of its module")
        idx, texts = bits_of_range(orig[pin][1]), bit_texts(expr, top_decl)
        if len(idx) != len(texts):
            sys.exit(f"sta_assembled: {inst}.{pin}: {len(texts)} bits for {len(idx)}")
        for i, text in zip(idx, texts):
            bit = pin if i is None else f"{pin}[{i}]"
            if bit in ports:
                conns.append(f"    .{ref(bit)}({text})")
                seen.add(bit)
    lost = sorted(set(ports) - seen)
    if lost:
        sys.exit(f"sta_assembled: ports of elb_unit_{units[inst]} not connected at {inst}: "
                 + " ".join(lost[:10]))
    return ",\n".join(conns) + "\n"
out = open(out_path, "w")
keep, in_top, replaced, body, cur = True, False, set(), None, None
for line in open(synth):
    m = re.match(r"^module\s+(\S+?)\s*\(", line)
    if m:
        keep = owner(m.group(1)) is None
        in_top = m.group(1) == "elb_ddrc"
    if body is not None:
        if line.strip() == ");":
            out.write(rewrite(cur, body) + line)
            body = None
        else:
            body.append(line)
        continue
    if in_top:
        m = re.match(r"^(\s*)(\\\S+)(\s+)(\\?\S+)(\s*\()$", line.rstrip("\n"))
        if m:
            inst = m.group(4).lstrip("\\")
            if inst in units and owner(m.group(2)) == inst:
                line = f"{m.group(1)}elb_unit_{units[inst]}{m.group(3)}{m.group(4)}{m.group(5)}\n"
                replaced.add(inst)
                body, cur = [], inst
    if keep:
        out.write(line)
    if line.startswith("endmodule"):
        keep, in_top = True, False
out.close()
lost = sorted(set(units) - replaced)
if lost:
    sys.exit("sta_assembled: no instance in the top level for " + " ".join(lost))
print(f"sta_assembled: {len(replaced)} instances from their layouts")
PY

flow_var() {
  make -s -C "$work" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
    ELB_CFG="$cfg" WORK_HOME="$work" "print-$1" | sed -n "s/^$1: //p"
}
export ELB_WC_LIBS ELB_BC_LIBS
ELB_WC_LIBS=$(flow_var WC_LIB_FILES)
ELB_BC_LIBS=$(flow_var BC_LIB_FILES)
if [ -z "$ELB_WC_LIBS" ] || [ -z "$ELB_BC_LIBS" ]; then
  echo "sta_assembled: the flow gave no Liberty files for WC or BC" >&2
  exit 1
fi
export ELB_SYN_DIR=$root/syn ELB_CFG=$cfg ELB_UNITS=$units ELB_TOP_NETLIST=$work/assembled_top.v
export ELB_REPORT=$work/assembled_timing.rpt ELB_TRIAL="${STA_SYNTH_UNITS:-}"
sta -no_init -no_splash -exit "$root/syn/sta_assembled.tcl" 2>&1 | tee "$work/sta.log"
exit "${PIPESTATUS[0]}"
