#!/usr/bin/env python3
"""Summary of a finished layout run."""

import re
import sys
from pathlib import Path


def fail(message):
    print(f"pnr: FAILED, {message}")
    sys.exit(1)


def read(path):
    if not path.is_file():
        fail(f"{path} missing")
    return path.read_text(errors="replace")


def main():
    if len(sys.argv) != 4:
        fail("usage: pnr_summary.py REPORTS_DIR LOGS_DIR CORNERS")
    reports = Path(sys.argv[1])
    logs = Path(sys.argv[2])
    corners = sys.argv[3].split()
    checks = read(reports / "7_checks.rpt")
    route_log = read(logs / "5_2_route.log")
    failures = []

    # Routing
    match = re.search(r"^nets (\d+) unrouted (\d+)$", checks, re.M)
    if not match:
        fail("no net count in 7_checks.rpt")
    nets, unrouted = int(match.group(1)), int(match.group(2))
    print(f"pnr: routed {'yes' if unrouted == 0 else 'no'} ({nets} nets, {unrouted} unrouted)")
    if unrouted:
        failures.append("unrouted nets")

    # Router DRC after the last iteration
    counts = re.findall(r"Number of violations = (\d+)", route_log)
    if not counts:
        fail("no violation count in 5_2_route.log")
    violations = int(counts[-1])
    print(f"pnr: router DRC violations {violations}")
    if violations:
        failures.append("DRC violations")

    # Slack per corner
    for corner in corners:
        match = re.search(
            rf"^corner {re.escape(corner)} setup (-?[\d.]+) hold (-?[\d.]+)$", checks, re.M
        )
        if not match:
            fail(f"no slack of corner {corner} in 7_checks.rpt")
        setup, hold = float(match.group(1)), float(match.group(2))
        print(f"pnr: {corner} worst setup slack {setup:.1f} ps, worst hold slack {hold:.1f} ps")
        if setup < 0 or hold < 0:
            failures.append(f"negative slack at {corner}")

    # Size
    match = re.search(r"^cells (\d+) macros (\d+) area ([\d.]+)$", checks, re.M)
    if not match:
        fail("no cell count in 7_checks.rpt")
    print(
        f"pnr: {match.group(1)} standard cells, {match.group(2)} macros, "
        f"area {float(match.group(3)):.1f} um^2"
    )

    if failures:
        fail(", ".join(failures))
    print("pnr: layout checks PASS")


if __name__ == "__main__":
    main()
