#!/usr/bin/env python3
"""Functional Verilog models of the ASAP7 standard cells, their sequential self-check, and the
netlist flattened onto them.

Usage: gl_models.py <netlist.v> <out_dir>

Reads the RVT slow-corner Liberty files of the AO, OA, INVBUF, SIMPLE and SEQ libraries under
$FLOW_HOME/platforms/asap7/lib/NLDM, has Yosys (read_liberty without -lib, write_verilog) write
functional models into <out_dir>/asap7_cells.v, and fails when
  - a cell type that the netlist instantiates has no model (for example an ICG clock gate, whose
    Liberty function Yosys cannot model), or
  - a model of a sequential cell (every ff or latch cell of the SEQ library that has a model)
    differs from the behaviour of its Liberty ff/latch group: a testbench generated here drives
    each cell through clock edges, data values and asynchronous clear/preset (alone, together,
    released in either order) and compares every output with the value that this script computes
    from the Liberty group (next_state, clocked_on, clear, preset, clear_preset_var1/2, enable,
    data_in and the output pin functions). The testbench runs in Icarus Verilog.
Then it writes <out_dir>/elb_ddrc_flat.v: Yosys reads the same Liberty files (the same models),
the netlist, flattens the netlist's unit modules and cell instances into one module of gates and
flops (flatten; opt_clean -purge drops only cells and wires that drive nothing) and writes it.
Both simulators of the gate-level checks read that file by default: Verilator did not finish
the hierarchical netlist's about 290,000 cell instances in 27 minutes, and verilates the flattened
file in 904 s (Icarus is not faster on it). The flattened file is generated, never committed.
"""
import gzip
import os
import random
import re
import subprocess
import sys
import time

LIBS = ['asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz', 'asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz',
        'asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz',
        'asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz', 'asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib']
SEQ_LIB = LIBS[-1]
STEPS = 600


def die(msg):
    sys.exit('gl-models: FAIL: ' + msg)


def read_text(path):
    opener = gzip.open if path.endswith('.gz') else open
    with opener(path, 'rt') as f:
        return f.read()


def groups(text, kind):
    """Yields (name, body) of every `kind (name) { ... }` group, braces balanced."""
    for m in re.finditer(r'\b%s\s*\(\s*"?([^)"]*)"?\s*\)\s*\{' % kind, text):
        depth, i = 1, m.end()
        while depth:
            depth += {'{': 1, '}': -1}.get(text[i], 0)
            i += 1
        yield m.group(1).strip(), text[m.end():i - 1]


def attr(body, name):
    m = re.search(r'\b%s\s*:\s*"?([^";]*)"?\s*;' % name, body)
    return m.group(1).strip() if m else None


class Expr:
    """Liberty boolean expression: ! ' & * space | + ^ parentheses, 0 and 1."""

    def __init__(self, text):
        self.toks = re.findall(r"[A-Za-z_][A-Za-z0-9_]*|[01]|[!'&*|+^()]", text)
        self.pos = 0
        self.tree = self.parse_or()
        if self.pos != len(self.toks):
            die('cannot parse Liberty expression "%s"' % text)

    def peek(self):
        return self.toks[self.pos] if self.pos < len(self.toks) else None

    def take(self):
        self.pos += 1
        return self.toks[self.pos - 1]

    def parse_or(self):
        t = self.parse_xor()
        while self.peek() in ('|', '+'):
            self.take()
            t = ('|', t, self.parse_xor())
        return t

    def parse_xor(self):
        t = self.parse_and()
        while self.peek() == '^':
            self.take()
            t = ('^', t, self.parse_and())
        return t

    def parse_and(self):
        t = self.parse_not()
        while self.peek() is not None and self.peek() not in ('|', '+', '^', ')', "'"):
            if self.peek() in ('&', '*'):
                self.take()
            t = ('&', t, self.parse_not())
        return t

    def parse_not(self):
        if self.peek() == '!':
            self.take()
            return ('!', self.parse_not())
        tok = self.take()
        if tok == '(':
            t = self.parse_or()
            if self.take() != ')':
                die('unbalanced Liberty expression')
        else:
            t = ('v', tok)
        while self.peek() == "'":
            self.take()
            t = ('!', t)
        return t

    def eval(self, env, t=None):
        t = self.tree if t is None else t
        if t[0] == 'v':
            return int(t[1]) if t[1] in ('0', '1') else env[t[1]]
        if t[0] == '!':
            return 1 - self.eval(env, t[1])
        a, b = self.eval(env, t[1]), self.eval(env, t[2])
        return {'&': a & b, '|': a | b, '^': a ^ b}[t[0]]


def seq_cells(text):
    """Sequential cells of a Liberty file: name, inputs, outputs {pin: Expr}, state group."""
    cells = []
    for name, body in groups(text, 'cell'):
        st = list(groups(body, 'ff')) or list(groups(body, 'latch'))
        if not st:
            continue
        kind = 'ff' if list(groups(body, 'ff')) else 'latch'
        ins, outs = [], {}
        for pin, pbody in groups(body, 'pin'):
            d = attr(pbody, 'direction')
            if d == 'input':
                ins.append(pin)
            elif d == 'output':
                outs[pin] = Expr(attr(pbody, 'function'))
        vars_, sbody = st[0]
        g = {k: attr(sbody, k) for k in ('clocked_on', 'next_state', 'clear', 'preset',
                                           'clear_preset_var1', 'clear_preset_var2',
                                           'enable', 'data_in')}
        cells.append(dict(name=name, kind=kind, ins=sorted(ins), outs=outs,
                          vars=[v.strip() for v in vars_.split(',')], g=g))
    return cells


def expected_trace(cell, rng):
    """Input vectors and expected outputs (None where the state is not yet known)."""
    g = cell['g']
    ex = {k: Expr(v) for k, v in g.items() if v and k not in ('clear_preset_var1',
                                                                 'clear_preset_var2')}
    clk_expr = ex.get('clocked_on') or ex.get('enable')
    clk_pins = [p for p in cell['ins'] if re.search(r'\b%s\b' % p, g['clocked_on'] or
                                                    g['enable'])]
    async_pins = [p for p in cell['ins'] if p not in clk_pins and any(
        g[k] and re.search(r'\b%s\b' % p, g[k]) for k in ('clear', 'preset'))]
    data_pins = [p for p in cell['ins'] if p not in clk_pins and p not in async_pins]
    env = {p: 0 for p in cell['ins']}
    for p in async_pins:  # start with clear and preset inactive
        for v in (0, 1):
            env[p] = v
            if not any(ex[k].eval(env) for k in ('clear', 'preset') if k in ex):
                break
    seen = set()
    state, rows = None, [(dict(env), {p: None for p in cell['outs']})]
    for step in range(STEPS):
        prev_clk = clk_expr.eval(env)
        r = rng.random()
        if r < 0.4 and clk_pins:  # clock change alone: data is stable around the edge
            p = rng.choice(clk_pins)
            env[p] ^= 1
        elif r < 0.55 and async_pins:
            p = rng.choice(async_pins)
            env[p] ^= 1
        else:
            for p in data_pins:
                env[p] = rng.randint(0, 1)
        clr = ex['clear'].eval(env) if 'clear' in ex else 0
        pre = ex['preset'].eval(env) if 'preset' in ex else 0
        case = ('clear+preset' if clr and pre else 'clear' if clr else 'preset' if pre else
                'edge' if cell['kind'] == 'ff' and clk_expr.eval(env) and not prev_clk else
                'transparent' if cell['kind'] == 'latch' and clk_expr.eval(env) else 'hold')
        seen.add(case)
        if clr and pre:
            v1 = g['clear_preset_var1']
            state = None if v1 not in ('L', 'H') else int(v1 == 'H')
        elif clr:
            state = 0
        elif pre:
            state = 1
        elif cell['kind'] == 'ff':
            if clk_expr.eval(env) and not prev_clk:
                state = ex['next_state'].eval(env)
        elif clk_expr.eval(env):
            state = ex['data_in'].eval(env)
        exp = {}
        for pin, f in cell['outs'].items():
            if state is None:
                exp[pin] = None
            else:
                sv = {cell['vars'][0]: state, cell['vars'][1]: 1 - state}
                if clr and pre and g['clear_preset_var2'] in ('L', 'H'):
                    sv[cell['vars'][1]] = int(g['clear_preset_var2'] == 'H')
                exp[pin] = f.eval({**env, **sv})
        rows.append((dict(env), exp))
    want = {'hold', 'edge' if cell['kind'] == 'ff' else 'transparent'}
    want |= {'clear'} if 'clear' in ex else set()
    want |= {'preset'} if 'preset' in ex else set()
    want |= {'clear+preset'} if 'clear' in ex and 'preset' in ex else set()
    if want - seen:
        die('%s: the generated sequence misses %s' % (cell['name'], ' '.join(want - seen)))
    return rows


def self_check_tb(cells, rng):
    lines = ['`timescale 1ns/1ps', 'module gl_seq_check;', '  integer errors = 0;',
             '  integer checks = 0;']
    for i, c in enumerate(cells):
        for p in c['ins']:
            lines.append('  reg c%d_%s;' % (i, p))
        for p in c['outs']:
            lines.append('  wire c%d_%s;' % (i, p))
        conns = ', '.join('.%s(c%d_%s)' % (p, i, p) for p in c['ins'] + list(c['outs']))
        lines.append('  %s u%d (%s);' % (c['name'], i, conns))
    lines.append('  initial begin')
    for i, c in enumerate(cells):
        for env, exp in expected_trace(c, rng):
            lines.append('    ' + ' '.join('c%d_%s = %d;' % (i, p, v) for p, v in env.items())
                         + ' #1;')
            for pin, v in exp.items():
                if v is None:
                    continue
                lines.append('    checks = checks + 1; if (c%d_%s !== %d) begin errors = errors'
                             ' + 1; $display("MISMATCH %s %s=%%b expected %d at %%0t", c%d_%s,'
                             ' $time); end' % (i, pin, v, c['name'], pin, v, i, pin))
    lines += ['    $display("gl-models: %0d checks, %0d mismatches", checks, errors);',
              '    if (errors != 0 || checks == 0) $fatal(1, "gl-models: self-check FAIL");',
              '    $finish;', '  end', 'endmodule']
    return '\n'.join(lines) + '\n'


def main():
    if len(sys.argv) != 3:
        die('usage: gl_models.py <netlist.v> <out_dir>')
    netlist, out = sys.argv[1:]
    flow = os.environ.get('FLOW_HOME')
    if not flow:
        die('FLOW_HOME is not set (the OpenROAD flow folder with platforms/asap7)')
    libdir = os.path.join(flow, 'platforms/asap7/lib/NLDM')
    libs = [os.path.join(libdir, f) for f in LIBS]
    for f in libs:
        if not os.path.isfile(f):
            die('Liberty file missing: ' + f)
    if not os.path.isfile(netlist):
        die('netlist missing: %s (run make synth CFG=dashcam_lite, or set GL_NETLIST)' % netlist)
    os.makedirs(out, exist_ok=True)
    flat = os.path.join(out, 'elb_ddrc_flat.v')
    if os.path.exists(flat):
        os.remove(flat)  # written last, only once every check above it has passed
    models = os.path.join(out, 'asap7_cells.v')
    script = ''.join('read_liberty -ignore_miss_func %s; ' % f for f in libs)
    script += 'write_verilog -noattr %s' % models
    r = subprocess.run(['yosys', '-q', '-l', os.path.join(out, 'yosys_models.log'), '-p', script])
    if r.returncode:
        die('yosys could not write the cell models')
    with open(models) as f:
        modeled = set(re.findall(r'^module (\S+)\(', f.read(), re.M))
    with open(netlist) as f:
        used = set(re.findall(r'^\s+(\w+_ASAP7_75t_\w+)\s', f.read(), re.M))
    missing = sorted(used - modeled)
    print('gl-models: %d cell models, netlist uses %d cell types' % (len(modeled), len(used)))
    if missing:
        die('no model for cell types used by the netlist: ' + ' '.join(missing))
    cells = [c for c in seq_cells(read_text(libs[-1])) if c['name'] in modeled]
    print('gl-models: self-check of %d sequential cells (%s used by the netlist)' % (
        len(cells), ' '.join(sorted(c['name'] for c in cells if c['name'] in used)) or 'none'))
    tb = os.path.join(out, 'gl_seq_check.v')
    with open(tb, 'w') as f:
        f.write(self_check_tb(cells, random.Random(1)))
    sim = os.path.join(out, 'gl_seq_check.vvp')
    r = subprocess.run(['iverilog', '-g2012', '-o', sim, tb, models])
    if r.returncode:
        die('iverilog could not compile the self-check')
    r = subprocess.run(['vvp', '-n', sim], capture_output=True, text=True)
    print(r.stdout, end='')
    if r.returncode or 'MISMATCH' in r.stdout or ' 0 mismatches' not in r.stdout:
        die('a sequential cell model differs from its Liberty function')
    script = ''.join('read_liberty -ignore_miss_func %s; ' % f for f in libs)
    script += ('read_verilog %s; hierarchy -check -top elb_ddrc; setattr -mod -unset '
               'keep_hierarchy; flatten; opt_clean -purge; stat; write_verilog -noattr %s'
               % (netlist, flat))
    t0 = time.time()
    r = subprocess.run(['yosys', '-q', '-l', os.path.join(out, 'yosys_flat.log'), '-p', script])
    if r.returncode or not os.path.isfile(flat):
        die('yosys could not flatten the netlist onto the cell models')
    with open(flat) as f:
        mods = re.findall(r'^module (\S+)\(', f.read(), re.M)
    if mods != ['elb_ddrc']:
        die('the flattened netlist has modules %s, expected elb_ddrc alone' % ' '.join(mods))
    print('gl-models: flattened netlist %s written in %.0f s' % (flat, time.time() - t0))
    print('gl-models: PASS')


if __name__ == '__main__':
    main()
