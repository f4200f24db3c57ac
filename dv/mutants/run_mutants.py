#!/usr/bin/env python3
"""Apply each planted fault of dv/mutants/mutants.txt to a copy of the tree and run its test.

For each row: rtl/, dv/, lint/ and the Makefile are copied into <build>/<id>/src, the row's old
text is replaced by its new text on its line (the row is an error when the line does not hold
the old text exactly: a stale table), the test's binary is built in the copy with its own build
folder and the test is run with the plusargs of make test / make utest. Killed: the test ran
and failed (exit status, an assertion, a checker or scoreboard error, the testbench's cycle
watchdog, or no passing summary line). A build error or a wall-clock time-out is an error row,
never a kill. A row whose test is "auto" tries the unit's candidate tests in order (unit
testbenches that compile the file, then dashcam_lite top-level tests, one top build for all of
them) and, with --fill, records the first that kills in the table. Prints a table (mutant,
test, result, time) and a summary; fails on an error row, on a survivor that is not waived and
on more than two waivers. Rows run ELB_JOBS at a time, each build with one compiler job.
Python 3, standard library.
"""

import argparse
import os
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.txt"
COPY = ["rtl", "dv", "lint", "Makefile"]
BUILD_TMO = int(os.environ.get("ELB_MUTANT_BUILD_TIMEOUT", "1500"))
RUN_TMO = int(os.environ.get("ELB_MUTANT_RUN_TIMEOUT", "900"))
MAX_WAIVERS = 2
SMALL_CFG = "dashcam_lite"
# Top-level tests tried per unit (after the unit testbenches), in order.
TOP_TESTS = {
    "ecc": ["ecc_error", "partial_write", "scrub"],
    "refresh": ["refresh", "dfi_update", "smoke"],
    "power": ["power_down", "quiesce", "sr_r_backpressure"],
    "safety": ["ca_parity_replay", "fault_inject", "fault_detect"],
    "regs": ["apb_regs", "counters", "smoke"],
    "init": ["init_mr", "training", "smoke"],
    "arb": ["display_latency", "interference", "all_ports_random"],
    "port": ["single_port_random", "excl_access", "decode_error"],
    "txn": ["all_ports_random", "grouping", "raw_cross_port"],
}
DEFAULT_TOP = ["smoke", "single_port_random", "all_ports_random"]


def read_table():
    head, rows = [], []
    for line in TABLE.read_text().splitlines():
        if line.startswith("#") or not line.strip():
            head.append(line)
            continue
        c = line.split("\t")
        while len(c) < 10:
            c.append("")
        rows.append(c)
    return head, rows


def write_table(head, rows):
    TABLE.write_text("\n".join(head + ["\t".join(r) for r in rows]) + "\n")


def known_failures():
    out = set()
    for f, width in (("dv/tests/known_fail.txt", 2), ("dv/unit/known_fail.txt", 1)):
        for line in (ROOT / f).read_text().splitlines():
            w = line.split("#", 1)[0].split()
            if len(w) >= width:
                out.add(":".join(w[:width]))
    return out


def unit_benches(path):
    """Unit testbenches that compile the file: those that list it first, then through a list."""
    direct, listed = [], []
    for fl in sorted((ROOT / "dv" / "unit").glob("*/files.f")):
        words = fl.read_text().split()
        if path in words:
            direct.append(fl.parent.name)
        elif f"rtl/{path.split('/')[1]}/{path.split('/')[1]}.f" in words:
            listed.append(fl.parent.name)
    return direct + listed


def candidates(path):
    unit = path.split("/")[1]
    skip = known_failures()
    tests = [f"utest:{n}:1" for n in unit_benches(path) if n not in skip]
    tops = TOP_TESTS.get(unit, DEFAULT_TOP)
    tests += [f"{SMALL_CFG}:{t}:1" for t in tops if f"{SMALL_CFG}:{t}" not in skip]
    return tests


def sh(cmd, cwd, log, tmo):
    with open(log, "w") as f:
        try:
            return subprocess.run(cmd, cwd=cwd, stdout=f, stderr=subprocess.STDOUT,
                                  timeout=tmo).returncode
        except subprocess.TimeoutExpired:
            return None


def passed(test, log, rc):
    text = Path(log).read_text(errors="replace")
    kind, name = test.split(":")[0], test.split(":")[1]
    if rc != 0 or "%Error" in text or "Assertion failed" in text or "ELB_TB_ERROR" in text:
        return False
    if kind == "utest":
        return re.search(rf"^{name}: (PASS [1-9]|[1-9][0-9]* passed, 0 failed)", text, re.M)
    return re.search(rf"^{name}: [1-9][0-9]* passed, 0 failed", text, re.M) is not None


def run_row(row, work, fill):
    mid, path, num, old, new, test = row[0], row[2], int(row[3]), row[4], row[5], row[7]
    t0 = time.time()
    wdir = work / mid
    src = wdir / "src"
    if wdir.exists():
        shutil.rmtree(wdir)
    src.mkdir(parents=True)
    for p in COPY:
        (shutil.copytree if (ROOT / p).is_dir() else shutil.copy)(ROOT / p, src / p)
    lines = (src / path).read_text().split("\n")
    if num > len(lines) or lines[num - 1].strip() != old:
        return mid, test, "ERROR(stale row: old text not on the line)", time.time() - t0, None
    lines[num - 1] = lines[num - 1].replace(old, new, 1)
    (src / path).write_text("\n".join(lines))

    tests = candidates(path) if test == "auto" else [test]
    built = {}
    for t in tests:
        kind, name, seed = t.split(":")
        if kind == "utest":
            binary = f"b/unit/{name}/Vtb"
            cmd = [str(src / binary), f"+SEED={seed}", f"+verilator+seed+{seed}",
                   "+verilator+rand+reset+2"]
        else:
            binary = f"b/{kind}/sim/Velb_tb_top"
            cmd = [str(src / binary), f"+TEST={name}", f"+SEED={seed}", f"+CFG={kind}",
                   f"+verilator+seed+{seed}", "+verilator+rand+reset+2"]
        if binary not in built:
            rc = sh(["make", "-s", "BUILD_ROOT=b", "NPROC=1", binary], src,
                    wdir / f"build_{kind}_{name}.log", BUILD_TMO)
            built[binary] = rc == 0 and (src / binary).exists()
            if rc is None:
                return mid, t, "ERROR(build time-out)", time.time() - t0, None
        if not built[binary]:
            return mid, t, "ERROR(build failed)", time.time() - t0, None
        rdir = wdir / f"run_{kind}_{name}"
        rdir.mkdir(exist_ok=True)
        log = wdir / f"run_{kind}_{name}.log"
        rc = sh(cmd, rdir, log, RUN_TMO)
        if rc is None:
            return mid, t, "ERROR(run time-out)", time.time() - t0, None
        if not passed(t, log, rc):
            shutil.rmtree(src / "b", ignore_errors=True)
            return mid, t, "KILLED", time.time() - t0, t
    shutil.rmtree(src / "b", ignore_errors=True)
    return mid, ",".join(tests) if test == "auto" else test, "SURVIVED", time.time() - t0, None


def main():
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("--build", default="build/mutants")
    ap.add_argument("--only", nargs="*", help="mutant ids to run")
    ap.add_argument("--fill", action="store_true", help="record the killing test of auto rows")
    args = ap.parse_args()
    work = (ROOT / args.build).resolve()
    work.mkdir(parents=True, exist_ok=True)
    jobs = int(os.environ.get("ELB_JOBS", "2"))
    head, rows = read_table()
    if len(rows) == 0:
        print("mutants: the table is empty")
        return 1
    sel = [r for r in rows if not args.only or r[0] in args.only]
    t0 = time.time()
    with ThreadPoolExecutor(max_workers=jobs) as ex:
        results = list(ex.map(lambda r: run_row(r, work, args.fill), sel))
    waivers = sum(1 for r in rows if r[9].startswith("waived:"))
    by_id = {r[0]: r for r in rows}
    counts = {"KILLED": 0, "SURVIVED": 0, "WAIVED": 0, "ERROR": 0}
    print(f"{'mutant':7s} {'result':10s} {'time':>6s}  test")
    bad = False
    for mid, test, res, secs, killer in results:
        row = by_id[mid]
        if res == "SURVIVED" and row[9].startswith("waived:"):
            res = "WAIVED"
        key = res.split("(")[0]
        counts[key] += 1
        bad |= key in ("SURVIVED", "ERROR")
        print(f"{mid:7s} {res:10s} {secs:5.0f}s  {test}")
        if args.fill and killer and row[7] == "auto":
            row[7] = killer
    if args.fill:
        write_table(head, rows)
    if waivers > MAX_WAIVERS:
        print(f"mutants: {waivers} waivers, at most {MAX_WAIVERS} allowed")
        bad = True
    print(f"mutants: {counts['KILLED']} killed, {counts['SURVIVED']} survived, "
          f"{counts['WAIVED']} waived, {counts['ERROR']} errors of {len(results)}, "
          f"{time.time() - t0:.0f} s on {jobs} jobs")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
