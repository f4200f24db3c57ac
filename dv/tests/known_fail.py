#!/usr/bin/env python3
"""Classifies a test run against the lists of known failures.

A list line is "<key> | <expected failure> | <reason>": the key is "<cfg> <test>" in
dv/tests/known_fail.txt and "<name>" in dv/unit/known_fail.txt, the expected failure an extended
regular expression (Python syntax) naming the message or rule the run is known to fail on.
A line that does not parse, or whose expression does not compile, fails every call.

Failure lines of a log: lines with ELB_TB_ERROR, %Error, %Fatal or "Assertion failed" (and, for
unit testbenches, a word FAIL or ERROR), less the lines that only follow from another failure
(Verilator's "$stop", the closing "$fatal" of a failed test, the count of the memory model's
violations, the scoreboard's "further errors" line); the runner adds one for a time-out, for a
non-zero exit without a failure line and for a missing summary line.

  known_fail.py check LIST KEY LOG RC SUMMARY_RE   prints PASS, XPASS, XFAIL or FAIL and a reason;
                                                   exits 1 on FAIL, 0 otherwise
  known_fail.py lint LIST                          exits 1 on a line that does not parse

A listed run is XFAIL only when it fails, has at least one failure line, and every failure line
matches its expected failure; any other failure of a listed run is FAIL. Python 3, standard
library.
"""

import re
import sys
from pathlib import Path

CAUSE_RE = re.compile(r"ELB_TB_ERROR|%Error|%Fatal|Assertion failed")
UNIT_CAUSE_RE = re.compile(r"ELB_TB_ERROR|%Error|%Fatal|Assertion failed|\bFAIL\b|\bERROR\b")
# Lines that follow from a failure reported on another line.
CONSEQUENCE_RE = re.compile(
    r"Verilog \$stop"
    r"|%Fatal: .*: (\S+: )?failed$"
    r"|%Fatal: .*: \S+ failed$"
    r"|%Fatal: .*: watchdog$"
    r"|ELB_TB_ERROR: env: memory model reported \d+ timing or protocol violations"
    r"|ELB_TB_ERROR: sb: further errors not printed")


def parse(path):
    """Returns {key: (expected regex, reason)}; raises ValueError on a bad line."""
    out = {}
    unit = Path(path).parent.name == "unit"
    for n, raw in enumerate(Path(path).read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        parts = line.split(" | ", 2)
        if len(parts) != 3 or not parts[1].strip() or not parts[2].strip():
            raise ValueError(f"{path}:{n}: not '<key> | <expected failure> | <reason>': {line}")
        key = " ".join(parts[0].split())
        if len(key.split()) != (1 if unit else 2):
            raise ValueError(f"{path}:{n}: bad key '{key}'")
        try:
            rx = re.compile(parts[1].strip())
        except re.error as e:
            raise ValueError(f"{path}:{n}: expected failure does not compile: {e}") from e
        if key in out:
            raise ValueError(f"{path}:{n}: '{key}' listed twice")
        out[key] = (rx, parts[2].strip())
    return out


def failure_lines(text, rc, summary_re, unit):
    cause = UNIT_CAUSE_RE if unit else CAUSE_RE
    hits = [ln for ln in text.splitlines() if cause.search(ln)]
    lines = [ln.strip() for ln in hits if not CONSEQUENCE_RE.search(ln)]
    if rc == 124:
        lines.append("runner: time-out")
    elif rc != 0 and not hits:
        lines.append(f"runner: exit {rc} without a failure message")
    if not lines and not hits and not re.search(summary_re, text, re.M):
        lines.append("runner: no passing summary line")
    if not lines and hits:
        # Only consequence lines: the cause was not printed.
        lines.append("runner: failed without a failure message of its own")
    return lines


def check(list_path, key, log, rc, summary_re):
    entries = parse(list_path)
    unit = Path(list_path).parent.name == "unit"
    text = Path(log).read_text(errors="replace") if Path(log).exists() else ""
    if not text and rc == 0:
        rc = 127
    fails = failure_lines(text, rc, summary_re, unit)
    entry = entries.get(" ".join(key.split()))
    if not fails:
        if entry:
            return "XPASS", f"listed as known failure: {entry[1]}"
        return "PASS", ""
    if entry is None:
        return "FAIL", fails[0]
    rx, reason = entry
    other = [f for f in fails if not rx.search(f)]
    if other:
        return "FAIL", f"listed, but fails otherwise than expected ({rx.pattern}): {other[0]}"
    return "XFAIL", reason


def main(argv):
    try:
        if len(argv) == 3 and argv[1] == "lint":
            parse(argv[2])
            return 0
        if len(argv) == 7 and argv[1] == "check":
            verdict, why = check(argv[2], argv[3], argv[4], int(argv[5]), argv[6])
            print(f"{verdict} {why}".rstrip())
            return 1 if verdict == "FAIL" else 0
    except (ValueError, OSError) as e:
        print(f"FAIL known-failure list: {e}")
        return 1
    print(__doc__)
    return 2


if __name__ == "__main__":
    sys.exit(main(sys.argv))
