#!/usr/bin/env python3
"""Coverage report of a merged Verilator coverage data file (verilator_coverage --write).

Code coverage of rtl/ (Verilator --coverage-line): a line counts when a coverage point of kind
line or branch covers it (the point's source lines), and is hit when one of those points was hit;
a branch is an arm of a decision: an if/else arm (an implicit else included), an else-if arm, a
case item (default included) or an arm of the conditional operator, i.e. every point of kind
branch and every line point that is not a plain block. Points of every module and configuration
that share a source location are one point. Prints lines and branches per unit (rtl/<unit>) and
for the whole design, writes the uncovered lines and branches per file to the --uncovered file,
and fails below --min percent of lines or branches of the whole, naming every unit below it.
Exclusions (--exclusions), one per line with its reason: "<file>:<first>[-<last>] <reason>" (the
lines and branches in the range do not count) or "construct ifndef-SYNTHESIS <reason>" (every
`ifndef SYNTHESIS ... `endif region of the rtl/ files in the data); an exclusion that covers no
coverage point, or has no reason, is an error, and so is an exclusion whose reason is an
"unreachable default" but whose first line holds no case default item.

User coverage (Verilator --coverage-user): every bin of every cover point and cross; a bin never
hit must be listed in --known-miss ("<cover point or cross> <bin> <reason>", the names as
printed), else the report fails; a listed bin that was hit is reported as stale.
"""
import argparse
import os
import re
import sys
from collections import OrderedDict, defaultdict


def parse(path):
    """Yields (fields, count) of every point of a coverage data file."""
    try:
        f = open(path, encoding="latin-1")
    except OSError as e:
        sys.exit(f"cov_report: {e}")
    with f:
        for line in f:
            if not line.startswith("C '"):
                continue
            key, count = line[3:].rstrip("\n").rsplit("' ", 1)
            fields = {}
            for p in key.split("\x01"):
                if "\x02" in p:
                    k, v = p.split("\x02", 1)
                    fields[k] = v
            yield fields, int(count)


def expand(spec, first):
    """Source lines of a point: its S field ("6-7,9"), else its own line."""
    lines = set()
    if not spec:
        return {first}
    for part in spec.split(","):
        if "-" in part:
            a, b = part.split("-", 1)
            lines.update(range(int(a), int(b) + 1))
        elif part:
            lines.add(int(part))
    return lines


def norm(path):
    p = os.path.normpath(path)
    i = p.find("rtl/")
    if p.startswith("rtl/"):
        return p
    if i >= 0 and (i == 0 or p[i - 1] == "/"):
        return p[i:]
    return p


def read_exclusions(path):
    excl = []
    if not path:
        return excl
    with open(path, encoding="utf-8") as f:
        for n, line in enumerate(f, 1):
            s = line.split("#", 1)[0].strip() if line.lstrip().startswith("#") else line.strip()
            if not s:
                continue
            m = re.match(r"^construct\s+(ifndef-SYNTHESIS)\s+(\S.*)$", s)
            if m:
                excl.append([m.group(1), 0, 0, m.group(2), 0, n])
                continue
            m = re.match(r"^(\S+):(\d+)(?:-(\d+))?\s+(\S.*)$", s)
            if not m:
                sys.exit(f"cov_report: {path}:{n}: not '<file>:<first>[-<last>] <reason>': {s}")
            a = int(m.group(2))
            b = int(m.group(3) or a)
            if m.group(4).startswith("unreachable default"):
                check_default(path, n, m.group(1), a, b)
            excl.append([m.group(1), a, b, m.group(4), 0, n])
    return excl


def check_default(path, n, f, a, b):
    """An "unreachable default" exclusion must point at the default item of a case: every line
    of its range is the default item or its body, and the first line holds "default:"."""
    try:
        text = open(f, encoding="utf-8").read().split("\n")
    except OSError as e:
        sys.exit(f"cov_report: {path}:{n}: {e}")
    first = text[a - 1].split("//", 1)[0] if 0 < a <= len(text) else ""
    if not re.search(r"\bdefault\s*:", first) or b > len(text):
        sys.exit(f"cov_report: {path}:{n}: an 'unreachable default' exclusion, but {f}:{a} "
                 f"holds no default item: {first.strip()!r}")


def syn_regions(f):
    """Line ranges of the `ifndef SYNTHESIS ... `endif regions of a file."""
    out = []
    try:
        text = open(f, encoding="utf-8").read().split("\n")
    except OSError as e:
        sys.exit(f"cov_report: {e}")
    stack = []
    for i, line in enumerate(text, 1):
        s = line.strip()
        if s.startswith("`ifdef") or s.startswith("`ifndef"):
            stack.append((i, s.split()[:2] == ["`ifndef", "SYNTHESIS"]))
        elif s.startswith("`else") or s.startswith("`elsif"):
            if stack and stack[-1][1]:
                out.append((stack[-1][0], i))
                stack[-1] = (i, False)
        elif s.startswith("`endif") and stack:
            a, syn = stack.pop()
            if syn:
                out.append((a, i))
    return out


def read_known_miss(path):
    km = {}
    if not path:
        return km
    with open(path, encoding="utf-8") as f:
        for n, line in enumerate(f, 1):
            s = line.strip()
            if not s or s.startswith("#"):
                continue
            parts = s.split(None, 2)
            if len(parts) < 3:
                sys.exit(f"cov_report: {path}:{n}: not '<point> <bin> <reason>': {s}")
            km[(parts[0], parts[1])] = parts[2]
    return km


def ranges(nums):
    out = []
    for x in sorted(nums):
        if out and x == out[-1][1] + 1:
            out[-1][1] = x
        else:
            out.append([x, x])
    return ",".join(f"{a}" if a == b else f"{a}-{b}" for a, b in out)


def code_coverage(points, excl, args, out):
    # file -> line -> hit; file -> (line, col, kind) -> hit
    lines = defaultdict(dict)
    branches = defaultdict(dict)
    for fields, count in points:
        t = fields.get("t", "")
        if t not in ("line", "branch"):
            continue
        f = norm(fields.get("f", ""))
        if not f.startswith("rtl/"):
            continue
        first = int(fields.get("l", "0"))
        src = expand(fields.get("S", ""), first)
        o = fields.get("o", "")
        hit = count > 0
        for ln in src:
            lines[f][ln] = lines[f].get(ln, False) or hit
        if t == "branch" or o != "block":
            bkey = (first, int(fields.get("n", "0")), o)
            branches[f][bkey] = branches[f].get(bkey, False) or hit
    if not lines:
        sys.exit("cov_report: no line coverage of rtl/ in the data (simulators built without "
                 "--coverage-line?)")
    # Constructs become line ranges of every file in the data.
    ranged = []
    for e in excl:
        if e[0] != "ifndef-SYNTHESIS":
            ranged.append(e)
            continue
        for f in sorted(set(lines) | set(branches)):
            for a, b in syn_regions(f):
                ranged.append([f, a, b, e[3], 0, e[5], e])
    # Exclusions
    for e in ranged:
        f, a, b = e[0], e[1], e[2]
        for ln in [x for x in lines.get(f, {}) if a <= x <= b]:
            del lines[f][ln]
            e[4] += 1
        for k in [k for k in branches.get(f, {}) if a <= k[0] <= b]:
            del branches[f][k]
            e[4] += 1
    for e in ranged:
        if len(e) > 6:
            e[6][4] += e[4]
    bad = [e for e in excl if e[4] == 0]
    for e in bad:
        print(f"cov_report: exclusion line {e[5]} ({e[0]}:{e[1]}-{e[2]}) covers no coverage point")
    units = OrderedDict()
    for f in sorted(set(lines) | set(branches)):
        unit = "/".join(f.split("/")[:2])
        u = units.setdefault(unit, [0, 0, 0, 0])
        u[0] += sum(1 for h in lines[f].values() if h)
        u[1] += len(lines[f])
        u[2] += sum(1 for h in branches[f].values() if h)
        u[3] += len(branches[f])
    pct = lambda h, n: 100.0 * h / n if n else 100.0
    print(f"{'unit':<14} {'lines':>15} {'%':>7} {'branches':>15} {'%':>7}")
    tot = [0, 0, 0, 0]
    low = []
    for unit, u in units.items():
        for i in range(4):
            tot[i] += u[i]
        pl, pb = pct(u[0], u[1]), pct(u[2], u[3])
        flag = "  BELOW" if pl < args.min or pb < args.min else ""
        if flag:
            low.append(unit)
        print(f"{unit:<14} {u[0]:>7}/{u[1]:<7} {pl:>6.2f}% {u[2]:>7}/{u[3]:<7} {pb:>6.2f}%{flag}")
    pl, pb = pct(tot[0], tot[1]), pct(tot[2], tot[3])
    print(f"{'whole':<14} {tot[0]:>7}/{tot[1]:<7} {pl:>6.2f}% {tot[2]:>7}/{tot[3]:<7} {pb:>6.2f}%")
    for e in excl:
        what = f"{e[0]}:{e[1]}-{e[2]}" if e[0] != "ifndef-SYNTHESIS" else "ifndef-SYNTHESIS"
        print(f"exclusion {what}: {e[4]} lines and branches ({e[3]})")
    if out:
        with open(out, "w", encoding="utf-8") as o:
            for f in sorted(set(lines) | set(branches)):
                ul = [ln for ln, h in lines[f].items() if not h]
                ub = sorted(k for k, h in branches[f].items() if not h)
                if not ul and not ub:
                    continue
                o.write(f"{f}: lines {ranges(ul) or '-'}\n")
                if ub:
                    o.write(f"{f}: branches " + " ".join(f"{k[0]}:{k[2]}" for k in ub) + "\n")
    ok = not bad
    if pl < args.min or pb < args.min:
        print(f"coverage: FAIL: whole design {pl:.2f} % lines, {pb:.2f} % branches, "
              f"below {args.min:.0f} %")
        ok = False
    if low:
        print(f"coverage: units below {args.min:.0f} %: {' '.join(low)}")
    return ok


def user_coverage(points, km):
    bins = OrderedDict()
    for fields, count in points:
        if "covergroup" not in fields.get("page", "") or "h" not in fields:
            continue
        point, _, name = fields["h"].replace("__vlAnonCG_", "").rpartition(".")
        bins.setdefault(point, OrderedDict())
        bins[point][name] = bins[point].get(name, 0) + count
    if not bins:
        print("cov_report: no covergroup bins in the data (simulators built without "
              "--coverage-user?)")
        return False
    hit_all = total_all = 0
    unlisted = []
    stale = []
    listed = 0
    for point, b in bins.items():
        hit = [n for n, c in b.items() if c > 0]
        missed = [n for n, c in b.items() if c == 0]
        hit_all += len(hit)
        total_all += len(b)
        new = [n for n in missed if (point, n) not in km]
        listed += len(missed) - len(new)
        unlisted += [(point, n) for n in new]
        stale += [(point, n) for n in hit if (point, n) in km]
        print(f"{point}: {len(hit)}/{len(b)} bins hit" +
              (f"; missed: {' '.join(missed)}" if missed else ""))
    known = set(km)
    seen = {(p, n) for p, b in bins.items() for n in b}
    for k in sorted(known - seen):
        print(f"cov_report: known miss {k[0]} {k[1]} names no bin of the data")
    print(f"cover points: {hit_all}/{total_all} bins hit in {len(bins)} cover points and "
          f"crosses; {listed} missed bins listed as known misses")
    for p, n in stale:
        print(f"cover points: {p} {n} is listed as a known miss but was hit")
    for p, n in unlisted:
        print(f"cover points: FAIL: {p} {n} neither hit nor listed as a known miss")
    return not unlisted


def main():
    ap = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    ap.add_argument("dat", nargs="+")
    ap.add_argument("--exclusions")
    ap.add_argument("--known-miss")
    ap.add_argument("--uncovered")
    ap.add_argument("--min", type=float, default=90.0)
    args = ap.parse_args()
    points = [p for d in args.dat for p in parse(d)]
    ok = code_coverage(points, read_exclusions(args.exclusions), args, args.uncovered)
    ok = user_coverage(points, read_known_miss(args.known_miss)) and ok
    print("coverage: " + ("PASS" if ok else "FAIL"))
    sys.exit(0 if ok else 1)


if __name__ == "__main__":
    main()
