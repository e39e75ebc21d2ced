#!/usr/bin/env python3
"""Build the logic BIST testbench configurations with Verilator and run the test list."""

import argparse
import concurrent.futures
import os
import re
import resource
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
RUN_DIR = Path(__file__).resolve().parent

# Configuration name: file list and top parameters
CONFIGS = {
    "default": ("rtl/rl_lbist_default.f",
                {"NUM_CHAIN": 64, "NUM_SCAN_IN": 4, "NUM_SCAN_OUT": 4, "NUM_DOMAIN": 4}),
    "notdr": ("rtl/rl_lbist_no_tdr.f",
              {"NUM_CHAIN": 64, "NUM_SCAN_IN": 4, "NUM_SCAN_OUT": 4, "NUM_DOMAIN": 4}),
    "wide": ("rtl/rl_lbist_default.f",
             {"NUM_CHAIN": 8, "NUM_SCAN_IN": 16, "NUM_SCAN_OUT": 16, "NUM_DOMAIN": 3}),
    "large": ("rtl/rl_lbist_default.f",
              {"NUM_CHAIN": 130, "NUM_SCAN_IN": 3, "NUM_SCAN_OUT": 5, "NUM_DOMAIN": 5}),
}

CHECKERS = "rtl/rl_lbist_checkers.f"

# Testbench sources in compile order; the model package and the core come from the model
TB_SOURCES = [
    "dv/lbist/tb/tb_lbist_tb_pkg.sv",
    "dv/lbist/model/tb_lbist_model_pkg.sv",
    "dv/lbist/tb/tb_lbist_core.sv",
    "dv/lbist/tb/tb_lbist_clock_gen.sv",
    "dv/lbist/tb/tb_lbist_apb.sv",
    "dv/lbist/tb/tb_lbist_tdr.sv",
    "dv/lbist/tb/tb_lbist_tester.sv",
    "dv/lbist/tb/tb_lbist_clock_monitor.sv",
    "dv/lbist/tb/tb_lbist_top.sv",
]
TB_CONFIG = "dv/lbist/tb/tb_lbist.vlt"
RTL_WAIVERS = "lint/lbist_waivers.vlt"
DATA_TESTS = "dv/lbist/tests/tb_lbist_data_tests.svh"

# C++ optimization of the generated model
MAKE_FLAGS = "OPT_FAST=-O1 OPT_SLOW=-O1 OPT_GLOBAL=-O1"

ERROR_LINE = re.compile(r"^\[\d+\] ERROR: ", re.M)
RESULT_LINE = re.compile(r"TEST (PASSED|FAILED) ([^\s:]+)(?:: (.*))?")


def read_table(path):
    """Lines of a list file without comments and blank lines, split on white space."""
    rows = []
    for line in Path(path).read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            rows.append(line.split())
    return rows


def build(config, build_dir, jobs):
    """Verilate and compile one configuration; returns the binary or None."""
    file_list, parameters = CONFIGS[config]
    out = build_dir / config
    out.mkdir(parents=True, exist_ok=True)
    sources = list(TB_SOURCES)
    missing = [s for s in TB_SOURCES + [RTL_WAIVERS] if not (ROOT / s).exists()]
    if missing:
        print(f"build {config}: missing {' '.join(missing)}", flush=True)
        return None
    command = [
        "verilator", "--binary", "--timing", "--assert", "-j", str(jobs),
        "--x-assign", "unique", "--x-initial", "unique",
        "--timescale", "1ps/1ps", "--top-module", "tb_lbist_top", "--Mdir", str(out / "obj"), "-o", "tb_lbist",
        "-MAKEFLAGS", MAKE_FLAGS, "+incdir+dv/lbist/tests",
        "-f", file_list, "-f", CHECKERS, RTL_WAIVERS, TB_CONFIG,
    ]
    if (ROOT / DATA_TESTS).exists():
        command.append("+define+TB_LBIST_DATA_TESTS")
    for name, value in parameters.items():
        command.append(f"-G{name}={value}")
    command += sources
    environment = dict(os.environ)
    if shutil.which("ccache"):
        environment["OBJCACHE"] = "ccache"
    start = time.time()
    log = out / "build.log"
    with open(log, "w") as handle:
        code = subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT,
                              env=environment).returncode
    binary = out / "obj" / "tb_lbist"
    if code != 0 or not binary.exists():
        print(f"build {config}: FAILED (see {log})", flush=True)
        tail = log.read_text().splitlines()[-20:]
        print("\n".join("  " + line for line in tail), flush=True)
        return None
    print(f"build {config}: done in {time.time() - start:.0f} s", flush=True)
    return binary


def limit_cpu(seconds):
    def apply():
        resource.setrlimit(resource.RLIMIT_CPU, (seconds, seconds + 5))
    return apply


def run_test(binary, name, config, seed, plusargs, log_dir, cpu_limit):
    """Run one test; returns (passed, reason, CPU seconds)."""
    log = log_dir / f"{name}.{config}.{seed}.log"
    command = [str(binary), f"+test={name}", f"+seed={seed}", f"+verilator+seed+{seed}",
               "+verilator+rand+reset+2"] + plusargs
    with open(log, "w") as handle:
        process = subprocess.Popen(command, cwd=log_dir, stdout=handle,
                                   stderr=subprocess.STDOUT, preexec_fn=limit_cpu(cpu_limit))
        _, status, usage = os.wait4(process.pid, 0)
    returncode = os.waitstatus_to_exitcode(status)
    cpu = usage.ru_utime + usage.ru_stime
    text = log.read_text(errors="replace")
    verdicts = [m for m in RESULT_LINE.finditer(text) if m.group(2) == name]
    if returncode < 0 or returncode in (128 + 24, 152):
        return False, f"stopped at the CPU limit of {cpu_limit} s (code {returncode})", cpu
    if not verdicts:
        return False, f"no result line (exit code {returncode}, see {log})", cpu
    verdict = verdicts[-1]
    errors = ERROR_LINE.search(text)
    if verdict.group(1) == "PASSED" and returncode == 0 and not errors:
        return True, "", cpu
    if verdict.group(1) == "PASSED":
        first = text[errors.start():].splitlines()[0] if errors else f"exit code {returncode}"
        return False, f"passed with an error line: {first.strip()}", cpu
    reason = verdict.group(3) or f"exit code {returncode}"
    return False, reason, cpu


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build-dir", required=True, type=Path)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--cpu-limit", type=int, default=300, help="CPU seconds per test")
    parser.add_argument("--list", type=Path, default=RUN_DIR / "test_list.txt")
    parser.add_argument("--known", type=Path, default=RUN_DIR / "known_failures.txt")
    parser.add_argument("--test", action="append", default=[],
                        help="run only tests whose name matches (repeatable)")
    parser.add_argument("--config", action="append", default=[],
                        help="run only these configurations (repeatable)")
    args = parser.parse_args()

    build_dir = args.build_dir.resolve()
    entries = []
    for row in read_table(args.list):
        if len(row) < 3 or row[1] not in CONFIGS or not row[2].isdigit():
            print(f"unparsed test list line: {' '.join(row)}", flush=True)
            return 2
        name, config, seed = row[0], row[1], int(row[2])
        if args.test and not any(re.fullmatch(p, name) for p in args.test):
            continue
        if args.config and config not in args.config:
            continue
        entries.append((name, config, seed, row[3:]))
    known = {}
    for row in read_table(args.known):
        known[row[0]] = " ".join(row[1:])

    configs = sorted({e[1] for e in entries}, key=list(CONFIGS).index)
    print(f"{len(entries)} tests on {', '.join(configs)}", flush=True)
    binaries = {}
    for config in configs:
        binaries[config] = build(config, build_dir, args.jobs)

    log_dir = build_dir / "logs"
    log_dir.mkdir(parents=True, exist_ok=True)
    passed = failed = known_failed = 0
    unexpected = []
    start = time.time()
    total_cpu = 0.0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {}
        for name, config, seed, plusargs in entries:
            if binaries[config] is None:
                futures[(name, config, seed)] = None
                continue
            futures[(name, config, seed)] = pool.submit(
                run_test, binaries[config], name, config, seed, plusargs, log_dir,
                args.cpu_limit)
        for (name, config, seed), future in futures.items():
            if future is None:
                ok, reason, cpu = False, f"build {config} failed", 0.0
            else:
                ok, reason, cpu = future.result()
            total_cpu += cpu
            label = f"{name} {config} {seed}"
            key_names = (f"{name}:{config}", name)
            listed = next((known[k] for k in key_names if k in known), None)
            if ok:
                passed += 1
                print(f"PASS  {label} ({cpu:.1f} CPU s)", flush=True)
            elif listed is not None and future is not None:
                failed += 1
                known_failed += 1
                print(f"KNOWN {label}: {reason} [known: {listed}]", flush=True)
            else:
                failed += 1
                unexpected.append(label)
                print(f"FAIL  {label}: {reason}", flush=True)
    print(f"tests took {time.time() - start:.0f} s and {total_cpu:.0f} CPU s", flush=True)
    print(f"{passed} passed, {failed} failed ({known_failed} known)", flush=True)
    return 1 if unexpected else 0


if __name__ == "__main__":
    sys.exit(main())
