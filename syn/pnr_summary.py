#!/usr/bin/env python3
"""Summary of the layout parts."""

import re
import sys
from pathlib import Path


# Max-delay groups of the TAP handshake payload in the SDC, by the part that holds the TAP
PAYLOAD_GROUPS = {"access": ("tap_request", "tap_result")}


class Missing(Exception):
    pass


def read(path):
    if not path.is_file():
        raise Missing(f"{path} missing")
    return path.read_text(errors="replace")


def figure(pattern, text, what):
    match = re.search(pattern, text, re.M)
    if not match:
        raise Missing(f"no {what}")
    return match


def part_figures(name, work, corners):
    base = Path("asap7") / f"rl_pnr_{name}" / "base"
    checks = read(work / "reports" / base / "7_checks.rpt")
    route_log = read(work / "logs" / base / "5_2_route.log")
    result = {"failures": []}

    # Routing
    match = figure(r"^nets (\d+) unrouted (\d+)$", checks, "net count in 7_checks.rpt")
    result["nets"], result["unrouted"] = int(match.group(1)), int(match.group(2))
    if result["unrouted"]:
        result["failures"].append("unrouted nets")

    # Router DRC after the last iteration
    counts = re.findall(r"Number of violations = (\d+)", route_log)
    if not counts:
        raise Missing("no violation count in 5_2_route.log")
    result["drc"] = int(counts[-1])
    if result["drc"]:
        result["failures"].append("DRC violations")

    # Slack per corner
    result["slack"] = {}
    for corner in corners:
        match = figure(
            rf"^corner {re.escape(corner)} setup (-?[\d.]+) hold (-?[\d.]+)$",
            checks,
            f"slack of corner {corner} in 7_checks.rpt",
        )
        setup, hold = float(match.group(1)), float(match.group(2))
        result["slack"][corner] = (setup, hold)
        if setup < 0 or hold < 0:
            result["failures"].append(f"negative slack at {corner}")

    # Slack per clock and corner, none where a clock has no path in the part
    result["clocks"] = {}
    for match in re.finditer(r"^clock (\S+) corner (\S+) setup (\S+) hold (\S+)$", checks, re.M):
        clock, corner, setup, hold = match.groups()
        result["clocks"].setdefault(clock, {})[corner] = (setup, hold)
    for corner in corners:
        if corner not in result["clocks"].get("core_clock", {}):
            raise Missing(f"no core_clock slack of corner {corner} in 7_checks.rpt")

    # Handshake payload bounds
    result["groups"] = {}
    for match in re.finditer(r"^group (\S+) corner (\S+) setup (\S+)", checks, re.M):
        group, corner, setup = match.groups()
        result["groups"].setdefault(group, {})[corner] = setup
    for group in PAYLOAD_GROUPS.get(name, ()):
        for corner in corners:
            if result["groups"].get(group, {}).get(corner, "none") == "none":
                raise Missing(f"no {group} path of corner {corner} in 7_checks.rpt")
    for group, figures in result["groups"].items():
        for corner, setup in figures.items():
            if setup != "none" and float(setup) < 0:
                result["failures"].append(f"negative {group} slack at {corner}")

    # Size
    match = figure(r"^cells (\d+) macros (\d+) area ([\d.]+)$", checks, "cell count in 7_checks.rpt")
    result["cells"], result["macros"] = int(match.group(1)), int(match.group(2))
    result["area"] = float(match.group(3))
    minutes = work / "minutes"
    result["minutes"] = minutes.read_text().strip() if minutes.is_file() else "?"
    return result


def main():
    if len(sys.argv) < 3:
        print("pnr: FAILED, usage: pnr_summary.py CORNERS PART=WORK_DIR ...")
        sys.exit(1)
    corners = sys.argv[1].split()
    failed = []
    cells = 0
    area = 0.0

    for argument in sys.argv[2:]:
        name, _, work = argument.partition("=")
        try:
            result = part_figures(name, Path(work), corners)
        except Missing as error:
            print(f"pnr: {name} FAILED, {error}")
            failed.append(name)
            continue
        slacks = ", ".join(
            f"{corner} setup {setup:.1f} hold {hold:.1f} ps"
            for corner, (setup, hold) in result["slack"].items()
        )
        for clock, figures in result["clocks"].items():
            slacks += "; " + clock + " " + ", ".join(
                f"{corner} setup {setup} hold {hold}" for corner, (setup, hold) in figures.items()
            )
        for group, figures in result["groups"].items():
            slacks += "; " + group + " " + ", ".join(
                f"{corner} setup {setup}" for corner, setup in figures.items()
            )
        verdict = "PASS" if not result["failures"] else "FAILED, " + ", ".join(result["failures"])
        print(
            f"pnr: {name} routed {'yes' if result['unrouted'] == 0 else 'no'} "
            f"({result['unrouted']} of {result['nets']} nets unrouted), DRC {result['drc']}, "
            f"{slacks}, {result['cells']} cells, {result['macros']} macros, "
            f"area {result['area']:.1f} um^2, {result['minutes']} minutes, {verdict}"
        )
        cells += result["cells"]
        area += result["area"]
        if result["failures"]:
            failed.append(name)

    print(f"pnr: total {cells} cells, area {area:.1f} um^2 over the parts that finished")
    if failed:
        print(f"pnr: layout checks FAILED for {' '.join(failed)}")
        sys.exit(1)
    print("pnr: layout checks PASS")


if __name__ == "__main__":
    main()
