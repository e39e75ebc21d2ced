#!/usr/bin/env python3
"""Cells, flops and area per unit from the Yosys statistics of a hierarchical netlist."""

import re
import sys
from collections import defaultdict

# First instance name under rl_top: unit
UNITS = [
    (r"u_access", "access"),
    (r"g_seq\[\d+\]", "seq"),
    (r"u_sched", "sched"),
    (r"g_collar\[\d+\]", "collar"),
    (r"u_ora", "ora"),
    (r"g_bira", "bira"),
    (r"u_verdict", "bira"),
    (r"u_repair", "repair"),
    # Logic BIST units
    (r"u_ctrl", "ctrl"),
    (r"u_prpg", "prpg"),
    (r"u_compact", "compact"),
    (r"g_occ\[\d+\]", "occ"),
]
TOP_LIST = 12


def fail(message):
    print(f"unit report: FAILED, {message}")
    sys.exit(1)


def unit_of(module, top):
    # Kept modules are named after their instance path, for example rl_ora$rl_top.u_ora
    _, _, path = module.partition("$")
    names = path.split(".")[1:]
    if names[:1] == ["u_top"] and top != "rl_top":
        names = names[1:]
    first = ".".join(names[:1])
    for pattern, unit in UNITS:
        if re.fullmatch(pattern, first):
            return unit
    return "top"


def parse(text):
    modules = {}
    sections = re.split(r"^=== (.+) ===$", text, flags=re.M)
    for name, body in zip(sections[1::2], sections[2::2]):
        if name == "design hierarchy":
            break
        total = re.search(r"^\s+(\d+)\s+\S+\s+cells$", body, re.M)
        area = re.search(r"Chip area for module .*: ([\d.]+)$", body, re.M)
        if not total or not area:
            fail(f"no cell count or area for {name}")
        flops = sum(
            int(count)
            for count, cell in re.findall(r"^\s+(\d+)\s+\S+\s+(\S+)$", body, re.M)
            if cell.startswith(("DFF", "ASYNC_DFF", "SDF"))
        )
        modules[name] = (int(total.group(1)), flops, float(area.group(1)))
    if not modules:
        fail("no module sections")
    return modules


def main():
    if len(sys.argv) != 3:
        fail("usage: unit_report.py SYNTH_STAT TOP")
    try:
        text = open(sys.argv[1]).read()
    except OSError as error:
        fail(str(error))
    top = sys.argv[2]
    modules = parse(text)

    # Sum the kept modules into units
    units = defaultdict(lambda: [0, 0, 0.0])
    for name, (cells, flops, area) in modules.items():
        unit = units[unit_of(name, top)]
        unit[0] += cells
        unit[1] += flops
        unit[2] += area
    total_cells = sum(unit[0] for unit in units.values())
    total_flops = sum(unit[1] for unit in units.values())
    total_area = sum(unit[2] for unit in units.values())

    print(f"{'unit':<8} {'cells':>9} {'share':>6} {'flops':>8} {'area um^2':>10}")
    for name, (cells, flops, area) in sorted(units.items(), key=lambda item: -item[1][0]):
        print(f"{name:<8} {cells:>9} {100 * cells / total_cells:>5.1f}% {flops:>8} {area:>10.1f}")
    print(f"{'total':<8} {total_cells:>9} {100:>5.1f}% {total_flops:>8} {total_area:>10.1f}")

    print(f"\nlargest kept modules")
    ranked = sorted(modules.items(), key=lambda item: -item[1][0])[:TOP_LIST]
    for name, (cells, flops, area) in ranked:
        print(f"  {cells:>8} cells {flops:>6} flops  {name}")


if __name__ == "__main__":
    main()
