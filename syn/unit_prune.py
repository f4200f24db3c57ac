#!/usr/bin/env python3
"""Port bits of one unit of elb_ddrc that need no pin in its layout (syn/pnr_unit.sh).

    syn/unit_prune.py <flattened unit, Yosys JSON> <unit module> <Yosys script out> <list out>

Reads the unit's synthesized netlist flattened (every leaf cell with its pin directions) and
finds the input bits that drive nothing (no cell input and no output port of the unit is on
their net: configuration fields the unit does not use) and the output bits tied to a constant
(a constant or a tie cell drives them). Writes the Yosys commands that take those bits out of
the unit module's port list in the hierarchical netlist (a bus with some bits removed becomes
one port per remaining bit, named "<port>[<index>]", which OpenSTA reads as the bus bit of
that name), and the list of removed bits, one "<bit> <input|output>" per line. The nets stay
inside the unit: a removed input bit only reaches submodule ports that use it nowhere, a
removed output bit keeps its tie cell while another load uses it. Clock ports are kept. Fails
when the module or a port cannot be read.
"""
import json
import sys

TIE_CELLS = ("TIEHIx1_ASAP7_75t_R", "TIELOx1_ASAP7_75t_R")
KEEP = ("clk", "aclk", "pclk")


def bit_names(name, port):
    """Names of a port's bits in the order of its JSON bit list (least significant first)."""
    bits = port["bits"]
    if len(bits) == 1 and "offset" not in port:
        return [name]
    offset, upto = port.get("offset", 0), port.get("upto", 0)
    width = len(bits)
    return [f"{name}[{offset + width - 1 - k if upto else offset + k}]" for k in range(width)]


def main(argv):
    if len(argv) != 5:
        print(__doc__.strip().splitlines()[2].strip(), file=sys.stderr)
        return 2
    flat_path, top, script_path, list_path = argv[1:]
    with open(flat_path, encoding="utf-8") as f:
        modules = json.load(f)["modules"]
    if top not in modules:
        sys.exit(f"unit_prune: module {top} not in {flat_path}")
    mod = modules[top]
    loads, tied = set(), set()
    for name, cell in mod["cells"].items():
        dirs = cell.get("port_directions")
        if dirs is None:
            sys.exit(f"unit_prune: cell {name} ({cell['type']}) has no pin directions")
        for pin, bits in cell["connections"].items():
            if dirs.get(pin) == "output":
                if cell["type"] in TIE_CELLS:
                    tied.update(b for b in bits if isinstance(b, int))
            else:
                loads.update(b for b in bits if isinstance(b, int))
    out_bits = set()
    for port in mod["ports"].values():
        if port["direction"] == "output":
            out_bits.update(b for b in port["bits"] if isinstance(b, int))
    split, gone_wires, removed = [], [], []
    total = 0
    for name, port in mod["ports"].items():
        direction = port["direction"]
        if direction not in ("input", "output"):
            sys.exit(f"unit_prune: port {name} of {top} is {direction}")
        names = bit_names(name, port)
        total += len(names)
        if name in KEEP:
            continue
        gone = []
        for bit, b in zip(names, port["bits"]):
            if direction == "input":
                unused = isinstance(b, int) and b not in loads and b not in out_bits
            else:
                unused = not isinstance(b, int) or b in tied
            if unused:
                gone.append(bit)
                removed.append(f"{bit} {direction}")
        if len(gone) == len(names):
            gone_wires.append(name)
        elif gone:
            split.append(name)
            gone_wires.extend(gone)
    # One command each: a selection argument per wire (Yosys's pattern characters escaped).
    def arg(wire):
        return f"{top}/w:" + wire.replace("[", "\\[").replace("]", "\\]")
    commands = []
    if split:
        commands.append("splitnets -ports " + " ".join(arg(w) for w in split))
    if gone_wires:
        commands.append("delete -port " + " ".join(arg(w) for w in gone_wires))
    with open(script_path, "w", encoding="utf-8") as f:
        f.write("# Port bits of the unit that need no pin (syn/unit_prune.py).\n")
        f.write("".join(c + "\n" for c in commands))
    with open(list_path, "w", encoding="utf-8") as f:
        f.write("".join(r + "\n" for r in removed))
    n_in = sum(r.endswith(" input") for r in removed)
    print(f"unit_prune: {top}: {total} port bits, {total - len(removed)} kept; removed "
          f"{n_in} inputs that drive nothing, {len(removed) - n_in} outputs tied to a constant")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
