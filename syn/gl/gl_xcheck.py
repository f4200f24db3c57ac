#!/usr/bin/env python3
"""X check of the synthesized netlist in Icarus Verilog, started from X.

Usage: gl_xcheck.py <out_dir> <netlist.v> [<models.v>]

Takes the flattened netlist of gl_models.py (the synthesized netlist on the cell models generated
from Liberty, one module of gates and flops), or the hierarchical netlist and the cell models,
and generates a testbench from the port list of the top module elb_ddrc: every flop starts
at X (no initial values), core_clk runs at 400 MHz, every aclk at 500 MHz, pclk at 100 MHz; every
input other than a clock or reset is held at its idle value (1 for an active-low name, *_n or
*n, else 0); core_rst_n, aresetn and presetn are asserted from time 0 for RESET_NS and released
together. From CHECK_FROM core cycles after the release to CHECK_TO core cycles after it, every
checked output is sampled at each falling core_clk edge and the test fails on any X or Z bit.

Checked outputs, by rule: every output of the top except payload fields that a valid, enable or
chip select qualifies, i.e. names ending in id (not valid), resp, data, last, address, bank, bg, mask,
parity_in or wakeup (AXI B/R payload, APB prdata, DFI address and write data, low-power wakeup
time). A new control output is so checked without a change here.
"""
import os
import re
import subprocess
import sys
import time

RESET_NS = 200
CHECK_FROM = 64
CHECK_TO = 256
PAYLOAD = re.compile(r'((?<!val)id|resp|data|last|address|bank|bg|mask|parity_in|wakeup)$')
CLOCKS = {'core_clk': 1250, 'aclk': 1000, 'pclk': 5000}  # half periods in ps
RESETS = ('core_rst_n', 'aresetn', 'presetn')


def die(msg):
    sys.exit('gl-xcheck: FAIL: ' + msg)


def top_ports(netlist):
    with open(netlist) as f:
        text = f.read()
    m = re.search(r'^module elb_ddrc\(.*?^endmodule', text, re.M | re.S)
    if not m:
        die('no module elb_ddrc in ' + netlist)
    ports = []
    for d, w, n in re.findall(r'^\s*(input|output)\s+(?:\[(\d+):0\]\s+)?(\w+)\s*;', m.group(0),
                              re.M):
        ports.append((d, int(w) + 1 if w else 1, n))
    if not ports:
        die('no ports parsed from elb_ddrc')
    return ports


def testbench(ports):
    checked = [(w, n) for d, w, n in ports if d == 'output' and not PAYLOAD.search(n)]
    lines = ['`timescale 1ps/1ps', 'module gl_xcheck;']
    for d, w, n in ports:
        lines.append('  %s [%d:0] %s;' % ('reg' if d == 'input' else 'wire', w - 1, n))
    lines.append('  elb_ddrc u_dut (%s);' % ', '.join('.%s(%s)' % (n, n) for _, _, n in ports))
    lines.append('  integer cyc = 0;')
    lines.append('  integer bad = 0;')
    lines.append('  initial begin')
    for d, w, n in ports:
        if d != 'input':
            continue
        if n in CLOCKS or n in RESETS:
            lines.append("    %s = '0;" % n)
        else:
            lines.append("    %s = '%d;" % (n, 1 if re.search(r'(_n|n)$', n) else 0))
    lines.append('    #%d;' % (RESET_NS * 1000))
    for n in RESETS:
        lines.append("    %s = '1;" % n)
    lines.append('  end')
    for n, half in CLOCKS.items():
        lines.append('  always #%d %s = ~%s;' % (half, n, n))
    lines.append('  always @(negedge core_clk) if (core_rst_n === 1\'b1) begin')
    lines.append('    cyc = cyc + 1;')
    lines.append('    if (cyc >= %d) begin' % CHECK_FROM)
    for w, n in checked:
        lines.append('      if ((^%s) === 1\'bx) begin bad = bad + 1; if (bad <= 20) '
                     '$display("X at cycle %%0d: %s = %%b", cyc, %s); end' % (n, n, n))
    lines.append('    end')
    lines.append('    if (cyc == %d) begin' % CHECK_TO)
    for w, n in checked:
        lines.append('      $display("  %-24s %%b", %s);' % (n, n))
    lines.append('      $display("gl-xcheck: %d outputs (%d bits) checked from core cycle %d to'
                 ' %d after reset release, %%0d unknown samples", bad);' % (
                     len(checked), sum(w for w, _ in checked), CHECK_FROM, CHECK_TO))
    lines.append('      if (bad != 0) $fatal(1, "gl-xcheck: FAIL");')
    lines.append('      $display("gl-xcheck: PASS");')
    lines.append('      $finish;')
    lines.append('    end')
    lines.append('  end')
    lines.append('  initial begin')
    lines.append('    #%d;' % ((RESET_NS + 4 * CHECK_TO * 5) * 1000))
    lines.append('    $fatal(1, "gl-xcheck: FAIL: time-out, core_clk did not reach cycle %d");'
                 % CHECK_TO)
    lines.append('  end')
    lines.append('endmodule')
    skipped = [n for d, _, n in ports if d == 'output' and PAYLOAD.search(n)]
    return '\n'.join(lines) + '\n', checked, skipped


def main():
    if len(sys.argv) not in (3, 4):
        die('usage: gl_xcheck.py <out_dir> <netlist.v> [<models.v>]')
    out, netlist = sys.argv[1:3]
    srcs = sys.argv[2:]
    for f in srcs:
        if not os.path.isfile(f):
            die('missing %s (make gl-models)' % f)
    os.makedirs(out, exist_ok=True)
    tb_text, checked, skipped = testbench(top_ports(netlist))
    print('gl-xcheck: checked outputs: ' + ' '.join(n for _, n in checked))
    print('gl-xcheck: payload outputs not checked: ' + ' '.join(skipped))
    tb = os.path.join(out, 'gl_xcheck.v')
    with open(tb, 'w') as f:
        f.write(tb_text)
    sim = os.path.join(out, 'gl_xcheck.vvp')
    t0 = time.time()
    if subprocess.run(['iverilog', '-g2012', '-o', sim, '-s', 'gl_xcheck', tb]
                      + srcs).returncode:
        die('iverilog could not compile the netlist')
    t1 = time.time()
    r = subprocess.run(['vvp', '-n', sim], capture_output=True, text=True)
    print(r.stdout + r.stderr, end='')
    print('gl-xcheck: compile %.0f s, run %.0f s' % (t1 - t0, time.time() - t1))
    if r.returncode or 'gl-xcheck: PASS' not in r.stdout:
        die('unknown control output after reset, or the simulation did not finish')


if __name__ == '__main__':
    main()
