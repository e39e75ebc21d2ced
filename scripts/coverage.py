#!/usr/bin/env python3
"""Report line, branch and cover-point coverage of the RTL over the whole test suite."""

import argparse
import importlib.util
import json
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
RUNNER = ROOT / "dv" / "run" / "run_tests.py"
EXCLUSIONS = ROOT / "dv" / "cover" / "exclusions.txt"
KNOWN_MISSES = ROOT / "dv" / "cover" / "known_misses.txt"
LINE_TARGET = 90.0
BRANCH_TARGET = 90.0

# Line-type points that are arms of an if or a case, not plain blocks
BRANCH_ARMS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}


def load_runner():
    spec = importlib.util.spec_from_file_location("run_tests", RUNNER)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def parse_point(text):
    """Split a coverage key of \\001key\\002value fields into a dictionary."""
    fields = {}
    for part in text.split("\x01")[1:]:
        key, _, value = part.partition("\x02")
        fields[key] = value
    return fields


def read_points(path):
    points = []
    for number, line in enumerate(Path(path).read_text(errors="replace").splitlines(), 1):
        if not line or line.startswith("#"):
            continue
        if not line.startswith("C '"):
            sys.exit(f"coverage: {path}:{number}: unparsed line")
        key, _, count = line[3:].rpartition("' ")
        points.append((parse_point(key), int(count)))
    return points


def line_set(text):
    lines = set()
    for part in text.split(","):
        if "-" in part:
            low, high = part.split("-")
            lines.update(range(int(low), int(high) + 1))
        elif part:
            lines.add(int(part))
    return lines


def rtl_file(name):
    """Return the path of a design file relative to the root, or None."""
    path = Path(name)
    if not path.is_absolute():
        path = ROOT / path
    try:
        relative = path.resolve().relative_to(ROOT)
    except ValueError:
        return None
    parts = relative.parts
    if len(parts) < 2 or parts[0] != "rtl" or parts[1] == "checkers":
        return None
    return str(relative)


def read_known_misses(path):
    """Cover points listed as known misses, each with its reason."""
    known = {}
    if path.exists():
        for text in path.read_text().splitlines():
            text = text.split("#", 1)[0].strip()
            if text:
                name, _, reason = text.partition(" ")
                known[name] = reason.strip()
    return known


def read_exclusions(path):
    """Read 'file | text on the point's line | reason' entries."""
    entries = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        fields = [f.strip() for f in line.split("|")]
        if len(fields) != 3 or not all(fields):
            sys.exit(f"coverage: {path}:{number}: expected 'file | source text | reason'")
        entries.append({"number": number, "file": fields[0], "text": fields[1],
                        "reason": fields[2], "points": 0})
    return entries


def collect(points, exclusions, sources):
    """Fold every instance and configuration into one count per source point."""
    lines = defaultdict(int)
    branches = defaultdict(int)
    excluded_lines = set()
    covers = defaultdict(int)
    for fields, count in points:
        kind = fields.get("t", "")
        if kind in ("user", "covergroup"):
            if kind == "user":
                name = f"{fields.get('page', '').split('/')[-1]}.{fields.get('o', '')}"
            else:
                name = fields.get("h", "")
            covers[name] += count
            continue
        if kind not in ("line", "branch"):
            continue
        name = rtl_file(fields.get("f", ""))
        if name is None:
            continue
        number = int(fields.get("l", "0"))
        if name not in sources:
            sources[name] = (ROOT / name).read_text().splitlines()
        text = sources[name][number - 1] if 0 < number <= len(sources[name]) else ""
        covered_lines = line_set(fields.get("S", ""))
        match = [e for e in exclusions if e["file"] == name and e["text"] in text]
        if match:
            for entry in match:
                entry["points"] += 1
            excluded_lines.update((name, n) for n in covered_lines)
            continue
        for line in covered_lines:
            lines[(name, line)] = max(lines[(name, line)], count)
        if kind == "branch" or fields.get("o", "") in BRANCH_ARMS:
            key = (name, number, fields.get("n", ""), fields.get("o", ""))
            branches[key] += count
    for key in excluded_lines:
        lines.pop(key, None)
    return lines, branches, covers


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build-dir", default=str(ROOT / "build" / "sim"))
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--data", default="", help="report this coverage file, run nothing")
    args = parser.parse_args()
    build_dir = Path(args.build_dir).resolve()
    status = 0

    # Reuse the coverage of a finished test run of the same sources, or run the suite
    data = Path(args.data) if args.data else build_dir / "coverage.dat"
    if not args.data:
        runner = load_runner()
        options = argparse.Namespace(list=ROOT / "dv" / "tests" / "test_list.txt",
                                     known=ROOT / "dv" / "tests" / "known_failures.txt",
                                     fast_optimization="")
        digest = runner.input_digest(options)
        stamp = build_dir / "suite.json"
        record = json.loads(stamp.read_text()) if stamp.exists() else {}
        if record.get("inputs") == digest:
            print(f"coverage: reusing the test run in {build_dir} "
                  f"({record['passed']} passed, {record['failed']} failed)", flush=True)
        else:
            print("coverage: no test run of the current sources, running the suite", flush=True)
            subprocess.run([sys.executable, str(RUNNER), "--build-dir", str(build_dir),
                            "--jobs", str(args.jobs), "--coverage"], check=False)
            record = json.loads(stamp.read_text()) if stamp.exists() else {}
        if record.get("inputs") != digest:
            print("coverage: FAILED, the suite run left no record")
            return 1
        if not record.get("complete"):
            print("coverage: FAILED, some tests left no coverage data")
            status = 1
    if not data.exists():
        print(f"coverage: FAILED, {data} not found")
        return 1

    # Fold the points
    exclusions = read_exclusions(EXCLUSIONS)
    sources = {}
    lines, branches, covers = collect(read_points(data), exclusions, sources)

    # Lines and branches per file
    report = []
    files = sorted({name for name, _ in lines} | {key[0] for key in branches})
    report.append(f"{'file':44} {'lines':>17} {'branches':>17}")
    for name in files:
        file_lines = [c for (f, _), c in lines.items() if f == name]
        file_branches = [c for key, c in branches.items() if key[0] == name]
        line_hit = sum(1 for c in file_lines if c)
        branch_hit = sum(1 for c in file_branches if c)
        report.append(f"{name:44} {line_hit:5}/{len(file_lines):5} {percent(line_hit, len(file_lines)):5.1f}%"
                      f" {branch_hit:5}/{len(file_branches):5} "
                      f"{percent(branch_hit, len(file_branches)):5.1f}%")
    line_hit = sum(1 for c in lines.values() if c)
    branch_hit = sum(1 for c in branches.values() if c)
    line_percent = percent(line_hit, len(lines))
    branch_percent = percent(branch_hit, len(branches))
    report.append(f"{'total':44} {line_hit:5}/{len(lines):5} {line_percent:5.1f}%"
                  f" {branch_hit:5}/{len(branches):5} {branch_percent:5.1f}%")

    # Holes, for the report file
    holes = ["", "Lines never run:"]
    holes += [f"  {f}:{n}: {sources[f][n - 1].strip()}"
              for (f, n), c in sorted(lines.items()) if not c]
    holes += ["", "Branch arms never taken:"]
    holes += [f"  {f}:{n}: {o}: {sources[f][n - 1].strip()}"
              for (f, n, _, o), c in sorted(branches.items()) if not c]
    report_file = build_dir / "coverage_report.txt"
    report_file.parent.mkdir(parents=True, exist_ok=True)
    report_file.write_text("\n".join(report + holes) + "\n")
    print("\n".join(report))
    print(f"coverage: holes listed in {report_file}")

    # Exclusions
    for entry in exclusions:
        if entry["points"] == 0:
            print(f"coverage: FAILED, exclusion on line {entry['number']} of {EXCLUSIONS.name} "
                  f"matches no point ({entry['file']} | {entry['text']})")
            status = 1
    print(f"coverage: {len(exclusions)} exclusions, "
          f"{sum(e['points'] for e in exclusions)} points excluded")

    # Cover points by name. A miss listed in the known misses is reported but does not fail,
    # as a known test failure does not.
    known = read_known_misses(KNOWN_MISSES)
    missed = [name for name, count in covers.items() if count == 0]
    print(f"cover points: {len(covers) - len(missed)} of {len(covers)} hit")
    for name in sorted(covers):
        tag = "hit " if covers[name] else ("MISS (known)" if name in known else "MISS")
        print(f"  {tag} {covers[name]:10} {name}")
    if not covers:
        print("coverage: FAILED, no cover points in the data")
        status = 1
    for name in sorted(known):
        if name not in covers:
            print(f"coverage: FAILED, known miss {name} names no cover point")
            status = 1
        elif covers[name]:
            print(f"coverage: known miss {name} was hit, take it off the list")
    unknown = [name for name in missed if name not in known]
    if missed:
        print(f"coverage: {len(missed)} cover points never hit, {len(missed) - len(unknown)} "
              f"of them listed as known misses")
    if unknown:
        print(f"coverage: FAILED, {len(unknown)} cover points never hit and not listed")
        status = 1

    # Targets
    for what, value, target in (("line", line_percent, LINE_TARGET),
                                ("branch", branch_percent, BRANCH_TARGET)):
        verdict = "met" if value >= target else "FAILED"
        print(f"coverage: {what} {value:.1f}% (target {target:.0f}%) {verdict}")
        if value < target:
            status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
