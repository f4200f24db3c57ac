#!/usr/bin/env python3
"""Summary of the unit-by-unit layout of one configuration (syn/pnr_unit.sh).

    syn/pnr_report.py <cfg> <pnr dir> <unit> [<unit> ...]

Reads, for every unit, the flow's metrics of the finished layout and the timing summary of
syn/timing_report.tcl (final_timing.rpt), and prints one row per unit: standard cells (without
fill), their area, utilization, worst and total setup slack and worst hold slack at the slow (WC)
and the fast (BC) corner, worst recovery and removal slack over both corners, ports without a
maximum and minimum delay, router DRC violations, unrouted nets and the make target that ran it.
Fails (exit 1) when a report, a metric or any of the sections (setup, hold, recovery, removal at
each corner; port budgets) is missing or a line cannot be parsed, and when a unit misses
sign-off (a failing endpoint in any section, a port without delays, a DRC violation or an
unrouted net).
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


CORNERS = ("WC", "BC")
KINDS = (("setup", "max"), ("hold", "min"), ("recovery", "max"), ("removal", "min"))


def section(text, path, kind, check, corner):
    """Worst slack, failing endpoints and total negative slack of one section of a report."""
    m = re.search(rf"^==== {kind} \({check}\) at {corner} ====$(.*?)(?=^====|\Z)", text,
                  re.M | re.S)
    if not m:
        raise ReportError(f"no {kind} section at {corner} in {path}")
    body = m.group(1)
    n = re.search(r"^endpoints timed: (\d+)$", body, re.M)
    if not n:
        raise ReportError(f"no endpoint count in the {kind} section at {corner} in {path}")
    if int(n.group(1)) == 0:
        raise ReportError(f"no {kind} endpoint timed at {corner} in {path}")
    worst = re.search(rf"^worst {kind} slack per capturing clock \(ps\):\n"
                      r"((?:  \S+ +-?[0-9.]+\n)+)", body, re.M)
    if not worst:
        raise ReportError(f"no worst {kind} slack per clock at {corner} in {path}")
    slacks = [float(line.split()[1]) for line in worst.group(1).splitlines()]
    fail = re.search(rf"^failing {kind} endpoints: (\d+), total negative slack (-?[0-9.]+) ps$",
                     body, re.M)
    if not fail:
        raise ReportError(f"no failing {kind} endpoint line at {corner} in {path}")
    return min(slacks), int(fail.group(1)), float(fail.group(2))


def timing(path):
    """Sections of a report: {(kind, corner): (worst, failing, tns)}, unrouted nets, ports
    without delays."""
    text = read(path)
    m = re.search(r"^unrouted signal nets: (\d+)$", text, re.M)
    if not m:
        raise ReportError(f"no unrouted-net line in {path}")
    unrouted = int(m.group(1))
    result = {}
    for corner in CORNERS:
        for kind, check in KINDS:
            result[(kind, corner)] = section(text, path, kind, check, corner)
    if not re.search(r"^==== port budgets ====$", text, re.M):
        raise ReportError(f"no port budget section in {path}")
    nd = re.search(r"^ports without a maximum and minimum delay: (\d+)$", text, re.M)
    if not nd:
        raise ReportError(f"no count of ports without delays in {path}")
    return result, unrouted, int(nd.group(1))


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
    sections, unrouted, no_delay = timing(f"{work}/final_timing.rpt")
    failing = sum(v[1] for v in sections.values())
    ok = failing == 0 and no_delay == 0 and drc == 0 and unrouted == 0
    return (unit, cells, area, util * 100.0, sections, no_delay, drc, unrouted, ok)


def main(argv):
    if len(argv) < 4:
        print(__doc__.strip().splitlines()[2].strip(), file=sys.stderr)
        return 2
    cfg, pnr_dir, units = argv[1], argv[2], argv[3:]
    print(f"layout of {cfg}, unit by unit (make pnr CFG={cfg}); slack in ps; WNS/TNS setup,"
          " WHS hold, per corner; recovery and removal: worst of both corners; no delay: ports"
          " without a maximum and minimum delay")
    print(f"{'unit':<12} {'cells':>8} {'area um2':>10} {'util %':>7} {'WNS WC':>8} {'TNS WC':>10} "
          f"{'WHS WC':>8} {'WNS BC':>8} {'TNS BC':>10} {'WHS BC':>8} {'recov':>8} {'remov':>8} "
          f"{'no delay':>8} {'DRC':>5} {'unrouted':>8}  result  make target")
    rc = 0
    for unit in units:
        try:
            u, cells, area, util, sec, no_delay, drc, unrouted, ok = unit_row(cfg, pnr_dir, unit)
        except (ReportError, ValueError, json.JSONDecodeError) as err:
            print(f"{unit:<12} ERROR {err}")
            rc = 1
            continue
        recov = min(sec[("recovery", c)][0] for c in CORNERS)
        remov = min(sec[("removal", c)][0] for c in CORNERS)
        print(f"{u:<12} {cells:>8} {area:>10.1f} {util:>7.1f} "
              f"{sec[('setup', 'WC')][0]:>8.1f} {sec[('setup', 'WC')][2]:>10.1f} "
              f"{sec[('hold', 'WC')][0]:>8.1f} {sec[('setup', 'BC')][0]:>8.1f} "
              f"{sec[('setup', 'BC')][2]:>10.1f} {sec[('hold', 'BC')][0]:>8.1f} "
              f"{recov:>8.1f} {remov:>8.1f} {no_delay:>8} {drc:>5} {unrouted:>8}  "
              f"{'met' if ok else 'MISS'}  make pnr CFG={cfg} PNR_UNITS={u}")
        if not ok:
            rc = 1
    return rc


if __name__ == "__main__":
    sys.exit(main(sys.argv))
