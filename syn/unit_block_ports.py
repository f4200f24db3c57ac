#!/usr/bin/env python3
"""Port bits of one unit of elb_ddrc that are wired only to ports of the block.

    syn/unit_block_ports.py <synthesized netlist> <instance> <unit netlist> <unit module> <out>

Reads the top module elb_ddrc of the synthesized hierarchical netlist (Yosys write_verilog) and
follows every net bit through the top module's assign statements. An input bit of the unit is a
block bit when its net is driven by an input port of the block; an output bit when its net
reaches an output port of the block and no other instance. Writes a Tcl file that sets
elb_block_ports (syn/elb_unit.sdc gives those bits the block's port budget, every other bit the
budget of a crossing between units). Fails when the instance or a port cannot be read.
"""
import re
import sys

IDENT = r"(?:\\\S+|[A-Za-z_][A-Za-z0-9_$]*)"
DECL = re.compile(rf"^\s*(input|output|inout|wire|reg)\s+(?:signed\s+)?(?:\[(-?\d+):(-?\d+)\]\s*)?"
                  rf"({IDENT})\s*;")
CONST = re.compile(r"^(\d+)'[sS]?[bhdoBHDO][0-9a-fA-FxXzZ_?]+$")
SIGNAL = re.compile(rf"^({IDENT})\s*(?:\[(-?\d+)(?::(-?\d+))?\])?$")


def clean(name):
    return name[1:] if name.startswith("\\") else name


def module_text(path, name):
    lines, inside = [], False
    with open(path, encoding="utf-8") as f:
        for line in f:
            if not inside and re.match(rf"^module\s+\\?{re.escape(name)}\s*\(", line):
                inside = True
            if inside:
                lines.append(line)
                if line.startswith("endmodule"):
                    return lines
    sys.exit(f"unit_block_ports: module {name} not found in {path}")


def declarations(lines):
    decl = {}
    for line in lines:
        m = DECL.match(line)
        if m:
            kind, msb, lsb, name = m.groups()
            rng = None if msb is None else (int(msb), int(lsb))
            if clean(name) not in decl or kind in ("input", "output", "inout"):
                decl[clean(name)] = (kind, rng)
    return decl


def bits_of_range(rng):
    if rng is None:
        return [None]
    msb, lsb = rng
    step = -1 if msb >= lsb else 1
    return list(range(msb, lsb + step, step))


def split_concat(expr):
    expr = expr.strip()
    if expr.startswith("{") and expr.endswith("}"):
        parts, depth, cur = [], 0, ""
        for ch in expr[1:-1]:
            if ch == "{":
                depth += 1
            elif ch == "}":
                depth -= 1
            if ch == "," and depth == 0:
                parts.append(cur)
                cur = ""
            else:
                cur += ch
        parts.append(cur)
        out = []
        for p in parts:
            out.extend(split_concat(p))
        return out
    return [expr]


def expr_bits(expr, decl):
    """Net bits of an expression, most significant first; a constant bit is None."""
    out = []
    for part in split_concat(expr):
        part = part.strip()
        if not part:
            continue
        c = CONST.match(part)
        if c:
            out.extend([None] * int(c.group(1)))
            continue
        m = SIGNAL.match(part)
        if not m:
            raise ValueError(f"cannot read connection '{part}'")
        name, hi, lo = clean(m.group(1)), m.group(2), m.group(3)
        if name not in decl:
            raise ValueError(f"undeclared net '{name}'")
        if hi is None:
            out.extend((name, i) for i in bits_of_range(decl[name][1]))
        elif lo is None:
            out.append((name, int(hi)))
        else:
            out.extend((name, i) for i in bits_of_range((int(hi), int(lo))))
    return out


def main(argv):
    if len(argv) != 6:
        print(__doc__.strip().splitlines()[2].strip(), file=sys.stderr)
        return 2
    synth, inst, unit_netlist, unit_module, out_path = argv[1:]
    top = module_text(synth, "elb_ddrc")
    decl = declarations(top)
    parent = {}

    def find(b):
        while parent.get(b, b) != b:
            parent[b] = parent.get(parent[b], parent[b])
            b = parent[b]
        return b

    def union(a, b):
        if a is not None and b is not None:
            parent[find(a)] = find(b)

    text = "".join(top)
    body = text[text.index(");") + 2:]
    for lhs, rhs in re.findall(r"^\s*assign\s+(.+?)\s*=\s*(.+?)\s*;", body, re.M):
        lb, rb = expr_bits(lhs, decl), expr_bits(rhs, decl)
        if len(lb) != len(rb):
            raise SystemExit(f"unit_block_ports: width mismatch in assign {lhs} = {rhs}")
        for a, b in zip(lb, rb):
            union(a, b)
    # Instances: "<type> <name> (" then ".<pin>(<expr>)," lines up to ");".
    pins = []  # (instance, pin, [bits])
    inst_re = re.compile(rf"^\s*({IDENT})\s+({IDENT})\s*\((.*?)\);", re.M | re.S)
    for m in inst_re.finditer(body):
        name = clean(m.group(2))
        for pm in re.finditer(rf"\.({IDENT})\s*\(((?:[^()]|\([^()]*\))*)\)", m.group(3)):
            pins.append((name, clean(pm.group(1)), expr_bits(pm.group(2), decl)))
    if not any(p[0] == inst for p in pins):
        raise SystemExit(f"unit_block_ports: no instance {inst} in the top module of {synth}")
    loads = {}  # net root -> instances connected
    for name, _, bits in pins:
        for b in bits:
            if b is not None:
                loads.setdefault(find(b), set()).add(name)
    top_in, top_out = set(), set()
    for name, (kind, rng) in decl.items():
        for i in bits_of_range(rng):
            if kind == "input":
                top_in.add(find((name, i)))
            elif kind == "output":
                top_out.add(find((name, i)))
    unit_decl = declarations(module_text(unit_netlist, unit_module))
    block, crossing = [], 0
    for name, pin, bits in pins:
        if name != inst:
            continue
        if pin not in unit_decl or unit_decl[pin][0] not in ("input", "output"):
            raise SystemExit(f"unit_block_ports: {pin} is not a port of {unit_module}")
        kind, rng = unit_decl[pin]
        idx = bits_of_range(rng)
        if len(idx) != len(bits):
            raise SystemExit(f"unit_block_ports: {inst}.{pin} has {len(bits)} bits connected, "
                             f"{len(idx)} declared")
        for i, b in zip(idx, bits):
            bit = pin if i is None else f"{pin}[{i}]"
            if b is None:
                crossing += 1
                continue
            root = find(b)
            if kind == "input":
                is_block = root in top_in
            else:
                is_block = root in top_out and loads.get(root, set()) == {inst}
            if is_block:
                block.append(bit)
            else:
                crossing += 1
    with open(out_path, "w", encoding="utf-8") as f:
        f.write("# Port bits of the unit wired only to ports of the block "
                "(syn/unit_block_ports.py).\n")
        f.write("set elb_block_ports {\n")
        for bit in block:
            f.write(f"  {{{bit}}}\n")
        f.write("}\n")
    print(f"unit_block_ports: {inst}: {len(block)} port bits wired to block ports, "
          f"{crossing} to other units or constants")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
