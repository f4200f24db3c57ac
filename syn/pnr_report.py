#!/usr/bin/env python3
"""Summary of the unit-by-unit layout of one configuration (syn/pnr_unit.sh).

    syn/pnr_report.py <cfg> <pnr dir> <unit> [<unit> ...]

Reads, for every unit, the flow's metrics of the finished layout and the timing summaries of
syn/timing_report.tcl at the slow (WC, setup) and fast (BC, hold) corner, and prints one row per
unit: standard cells (without fill), their area, utilization, worst and total setup slack, worst hold slack, router DRC
violations, unrouted nets and the make target that ran it. Fails (exit 1) when a report, a
metric or a section is missing or a line cannot be parsed, and when a unit misses sign-off
(a failing setup or hold endpoint, a DRC violation or an unrouted net).
"""
import json
import re
import sys


class ReportError(Exception):
    pass


def read(path):
    try:
        with open(path, encoding="utf-8") as f:
            return f.read()
    except OSError as err:
        raise ReportError(f"missing report {path}: {err.strerror}") from err


def metric(metrics, path, key):
    if key not in metrics:
        raise ReportError(f"metric {key} missing in {path}")
    return metrics[key]


def timing(path, kind):
    text = read(path)
    m = re.search(r"^unrouted signal nets: (\d+)$", text, re.M)
    if not m:
        raise ReportError(f"no unrouted-net line in {path}")
    unrouted = int(m.group(1))
    section = re.search(rf"^==== {kind} \((max|min)\) ====$(.*?)(^====|\Z)", text, re.M | re.S)
    if not section:
        raise ReportError(f"no {kind} section in {path}")
    body = section.group(2)
    worst = re.search(rf"^worst {kind} slack per capturing clock \(ps\):\n((?:  \S+ +-?[0-9.]+\n)+)",
                      body, re.M)
    if not worst:
        raise ReportError(f"no worst {kind} slack per clock in {path}")
    slacks = [float(line.split()[1]) for line in worst.group(1).splitlines()]
    fail = re.search(rf"^failing {kind} endpoints: (\d+), total negative slack (-?[0-9.]+) ps$",
                     body, re.M)
    if not fail:
        raise ReportError(f"no failing {kind} endpoint line in {path}")
    return unrouted, min(slacks), int(fail.group(1)), float(fail.group(2))


def unit_row(cfg, pnr_dir, unit):
    work = f"{pnr_dir}/{unit}"
    logs = f"{work}/logs/asap7/elb_{cfg}_{unit}/base"
    route_path = f"{logs}/5_2_route.json"
    route = json.loads(read(route_path))
    drc = int(metric(route, route_path, "detailedroute__route__drc_errors"))
    final_path = f"{logs}/6_report.json"
    final = json.loads(read(final_path))
    util = float(metric(final, final_path, "finish__design__instance__utilization"))
    cells = int(metric(final, final_path, "finish__design__instance__count__stdcell"))
    area = float(metric(final, final_path, "finish__design__instance__area__stdcell"))
    unrouted, wns, nfail_s, tns = timing(f"{work}/final_timing_WC.rpt", "setup")
    _, whs, nfail_h, _ = timing(f"{work}/final_timing_BC.rpt", "hold")
    ok = nfail_s == 0 and nfail_h == 0 and drc == 0 and unrouted == 0
    return (unit, cells, area, util * 100.0, wns, tns, whs, drc, unrouted, ok)


def main(argv):
    if len(argv) < 4:
        print(__doc__.strip().splitlines()[2].strip(), file=sys.stderr)
        return 2
    cfg, pnr_dir, units = argv[1], argv[2], argv[3:]
    print(f"layout of {cfg}, unit by unit (make pnr CFG={cfg}); slack in ps, WC setup, BC hold")
    print(f"{'unit':<12} {'cells':>8} {'area um2':>10} {'util %':>7} {'WNS':>8} {'TNS':>10} "
          f"{'WHS':>8} {'DRC':>5} {'unrouted':>8}  result  make target")
    rc = 0
    for unit in units:
        try:
            u, cells, area, util, wns, tns, whs, drc, unrouted, ok = unit_row(cfg, pnr_dir, unit)
        except (ReportError, ValueError, json.JSONDecodeError) as err:
            print(f"{unit:<12} ERROR {err}")
            rc = 1
            continue
        print(f"{u:<12} {cells:>8} {area:>10.1f} {util:>7.1f} {wns:>8.1f} {tns:>10.1f} "
              f"{whs:>8.1f} {drc:>5} {unrouted:>8}  {'met' if ok else 'MISS'}  "
              f"make pnr CFG={cfg} PNR_UNITS={u}")
        if not ok:
            rc = 1
    return rc


if __name__ == "__main__":
    sys.exit(main(sys.argv))
