#!/usr/bin/env python3
"""Prove a surviving mutant equivalent to the design with eqy."""

import argparse
import importlib.util
import os
import resource
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]


def load_mutants():
    spec = importlib.util.spec_from_file_location("mutants", ROOT / "scripts" / "mutants.py")
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("row", help="id of the mutant table row, with formal/mutant_<id>.eqy")
    parser.add_argument("--build-dir", default=str(ROOT / "build" / "equiv"))
    parser.add_argument("--jobs", type=int, default=3)
    args = parser.parse_args()

    # Find the row, its configuration and its line
    mutants = load_mutants()
    rows = [row for row in mutants.read_table() if row["id"] == args.row]
    if not rows:
        print(f"equiv: FAILED, no row {args.row} in the mutant table")
        return 1
    row = rows[0]
    config = ROOT / "formal" / f"mutant_{args.row}.eqy"
    if not config.exists():
        print(f"equiv: FAILED, no eqy configuration for row {args.row}")
        return 1
    if not shutil.which("eqy"):
        print("equiv: FAILED, eqy not found")
        return 1
    number, state, detail = mutants.locate(row)
    if state:
        print(f"equiv: FAILED, row {args.row}: {detail}")
        return 1

    # Write the mutated copy next to links to the clean sources
    work = Path(args.build_dir).resolve() / f"m{args.row}"
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    mutants.mutate(row, number, work)
    (work / "src").rename(work / "mutant")
    for folder in ("rtl", "formal"):
        (work / folder).symlink_to(ROOT / folder)
    shutil.copy(config, work / config.name)
    print(f"equiv: row {args.row}, {row['file']}:{number}: {row['old']} -> {row['new']}",
          flush=True)

    # Run eqy and keep its log. Keep abc away from long temporary paths.
    env = dict(os.environ, TMPDIR="/tmp")
    start = time.time()
    log = work / "eqy.log"
    proved = 0
    with open(log, "w") as handle:
        process = subprocess.Popen(["eqy", "-f", "-j", str(args.jobs), config.name], cwd=work,
                                   env=env, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                   text=True)
        last = ""
        for line in process.stdout:
            handle.write(line)
            last = line.strip() or last
            if "run: Proved equivalence of partition" in line:
                proved += 1
                if proved % 100 == 0:
                    print(f"equiv: {proved} partitions proved ({time.time() - start:.0f} s)",
                          flush=True)
            elif any(word in line for word in ("ERROR", "Error", "Could not", "Failed", "FAIL",
                                                "DONE", "designs equivalent", "summary")):
                print(line.rstrip(), flush=True)
        code = process.wait()

    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    cpu = usage.ru_utime + usage.ru_stime
    passed = code == 0 and "DONE (PASS" in last
    verdict = "proved equivalent" if passed else "FAILED"
    print(f"equiv: row {args.row} {verdict}, {proved} partitions proved, "
          f"{time.time() - start:.0f} s, {cpu:.0f} CPU s, log in {log}")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
