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
import threading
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
    "unit_occ": (None, {}),
}

CHECKERS = "rtl/rl_lbist_checkers.f"
RTL_WAIVERS = "lint/lbist_waivers.vlt"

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
DATA_TESTS = "dv/lbist/tests/tb_lbist_data_tests.svh"

# The OCC unit testbench and the RTL it needs
OCC_UNIT_SOURCES = [
    "rtl/lbist/rl_lbist_pkg.sv",
    "rtl/lbist/rl_lbist_occ_if.sv",
    "rtl/common/rl_sync.sv",
    "rtl/common/rl_reset_sync.sv",
    "rtl/common/rl_sync_areset.sv",
    "rtl/common/rl_clock_gate.sv",
    "rtl/common/rl_clock_or.sv",
    "rtl/lbist/rl_lbist_occ.sv",
    "rtl/lbist/checkers/rl_lbist_occ_checker.sv",
    "dv/lbist/unit/occ/tb_rl_lbist_occ.sv",
]

# C++ optimization of the generated model
MAKE_FLAGS = "OPT_FAST=-O1 OPT_SLOW=-O1 OPT_GLOBAL=-O1"

ERROR_LINE = re.compile(r"^\[\d+\] ERROR: ", re.M)
RESULT_LINE = re.compile(r"TEST (PASSED|FAILED) ([^\s:]+)(?:: (.*))?")
UNIT_RESULT = re.compile(r"^(\d+) passed, (\d+) failed$", re.M)


def read_table(path):
    """Lines of a list file without comments and blank lines, split on white space."""
    rows = []
    for line in Path(path).read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            rows.append(line.split())
    return rows


def inherited_pool():
    """Return the named pipe of a GNU make jobserver given in MAKEFLAGS, or None."""
    match = re.search(r"--jobserver-auth=fifo:(\S+)", os.environ.get("MAKEFLAGS", ""))
    return Path(match.group(1)) if match and Path(match.group(1)).exists() else None


class JobServer:
    """One pool of job slots for the C++ compiles and the test runs.

    The pool is a GNU make jobserver on a named pipe. When the caller already runs one (make
    -j, or CI running several targets side by side), its slots are used instead."""

    def __init__(self, folder, jobs):
        self.owned = inherited_pool() is None
        if self.owned:
            self.path = Path(folder) / "jobserver.fifo"
            if self.path.exists():
                self.path.unlink()
            os.mkfifo(self.path)
        else:
            self.path = inherited_pool()
        self.handle = os.open(self.path, os.O_RDWR)
        if self.owned:
            os.write(self.handle, b"+" * jobs)

    def acquire(self):
        while True:
            try:
                token = os.read(self.handle, 1)
            except InterruptedError:
                continue
            if token:
                return token

    def release(self, token):
        os.write(self.handle, token)

    def make_environment(self):
        # A make started here holds one implicit slot, bought with a token by its caller
        return dict(os.environ, MAKEFLAGS=f"-j --jobserver-auth=fifo:{self.path}")

    def close(self):
        os.close(self.handle)
        if self.owned:
            self.path.unlink(missing_ok=True)


def config_sources(config):
    """Sources of a configuration, in order; missing ones are returned second."""
    if config == "unit_occ":
        sources = [TB_CONFIG] + OCC_UNIT_SOURCES
    else:
        sources = [RTL_WAIVERS, TB_CONFIG] + TB_SOURCES
    return sources, [s for s in sources if not (ROOT / s).exists()]


def verilate_command(config, out):
    """Verilator command of one configuration, verilate step only, output in out/obj."""
    file_list, parameters = CONFIGS[config]
    out = Path(out)
    command = [
        "verilator", "--cc", "--exe", "--main", "--timing", "--assert",
        "--x-assign", "unique", "--x-initial", "unique", "--timescale", "1ps/1ps",
        "--prefix", "Vtb", "-o", "tb_lbist", "--Mdir", str(out / "obj"),
    ]
    if config == "unit_occ":
        return command + ["--top-module", "tb_rl_lbist_occ", TB_CONFIG] + OCC_UNIT_SOURCES
    command += ["--top-module", "tb_lbist_top", "+incdir+dv/lbist/tests",
                "-f", file_list, "-f", CHECKERS, RTL_WAIVERS, TB_CONFIG]
    if (ROOT / DATA_TESTS).exists():
        command.append("+define+TB_LBIST_DATA_TESTS")
    for name, value in parameters.items():
        command.append(f"-G{name}={value}")
    return command + TB_SOURCES


def compile_command(out):
    """Make command that compiles a verilated configuration."""
    return ["make", "-C", str(Path(out) / "obj"), "-f", "Vtb.mk"] + MAKE_FLAGS.split()


def binary_path(out):
    return Path(out) / "obj" / "tb_lbist"


def test_command(binary, name, seed, plusargs):
    return [str(binary), f"+test={name}", f"+seed={seed}", f"+verilator+seed+{seed}",
            "+verilator+rand+reset+2"] + list(plusargs)


def judge(name, text, returncode):
    """Verdict of a finished test from its log and exit code: (passed, reason)."""
    if returncode < 0 or returncode == 128 + 24:
        return False, f"stopped at the CPU limit (code {returncode})"
    if name == "occ_unit":
        counts = UNIT_RESULT.findall(text)
        if returncode == 0 and counts and int(counts[-1][1]) == 0:
            return True, ""
        failures = counts[-1][1] if counts else "no result line,"
        return False, f"{failures} unit checks failed (exit code {returncode})"
    verdicts = [m for m in RESULT_LINE.finditer(text) if m.group(2) == name]
    if not verdicts:
        return False, f"no result line (exit code {returncode})"
    verdict = verdicts[-1]
    errors = ERROR_LINE.search(text)
    if verdict.group(1) == "PASSED" and returncode == 0 and not errors:
        return True, ""
    if verdict.group(1) == "PASSED":
        first = text[errors.start():].splitlines()[0] if errors else f"exit code {returncode}"
        return False, f"passed with an error line: {first.strip()}"
    return False, verdict.group(3) or f"exit code {returncode}"


def build(config, build_dir, pool):
    """Verilate and compile one configuration; returns the binary or None."""
    out = build_dir / config
    out.mkdir(parents=True, exist_ok=True)
    sources, missing = config_sources(config)
    if missing:
        print(f"build {config}: missing {' '.join(missing)}", flush=True)
        return None
    environment = pool.make_environment()
    if shutil.which("ccache"):
        environment["OBJCACHE"] = "ccache"
    start = time.time()
    log = out / "build.log"
    token = pool.acquire()
    try:
        with open(log, "w") as handle:
            code = subprocess.run(verilate_command(config, out), cwd=ROOT, stdout=handle,
                                  stderr=subprocess.STDOUT).returncode
            if code == 0:
                code = subprocess.run(compile_command(out), cwd=ROOT, stdout=handle,
                                      stderr=subprocess.STDOUT, env=environment).returncode
    finally:
        pool.release(token)
    binary = binary_path(out)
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


def run_test(binary, name, config, seed, plusargs, log_dir, cpu_limit, pool):
    """Run one test on a job slot; returns (passed, reason, CPU seconds)."""
    log = log_dir / f"{name}.{config}.{seed}.log"
    token = pool.acquire()
    try:
        with open(log, "w") as handle:
            process = subprocess.Popen(test_command(binary, name, seed, plusargs), cwd=log_dir,
                                       stdout=handle, stderr=subprocess.STDOUT,
                                       preexec_fn=limit_cpu(cpu_limit))
            _, status, usage = os.wait4(process.pid, 0)
    finally:
        pool.release(token)
    returncode = os.waitstatus_to_exitcode(status)
    passed, reason = judge(name, log.read_text(errors="replace"), returncode)
    return passed, reason, usage.ru_utime + usage.ru_stime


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
    build_dir.mkdir(parents=True, exist_ok=True)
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
    pool = JobServer(build_dir, args.jobs)
    log_dir = build_dir / "logs"
    log_dir.mkdir(parents=True, exist_ok=True)
    passed = failed = known_failed = 0
    unexpected = []
    start = time.time()
    total_cpu = 0.0
    lock = threading.Lock()
    try:
        with concurrent.futures.ThreadPoolExecutor(max_workers=len(configs) + 1) as builders:
            built = {c: builders.submit(build, c, build_dir, pool) for c in configs}
        binaries = {c: f.result() for c, f in built.items()}
        with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as runners:
            futures = {}
            for name, config, seed, plusargs in entries:
                if binaries[config] is None:
                    futures[(name, config, seed)] = None
                    continue
                futures[(name, config, seed)] = runners.submit(
                    run_test, binaries[config], name, config, seed, plusargs, log_dir,
                    args.cpu_limit, pool)
            for (name, config, seed), future in futures.items():
                if future is None:
                    ok, reason, cpu = False, f"build {config} failed", 0.0
                else:
                    ok, reason, cpu = future.result()
                with lock:
                    total_cpu += cpu
                label = f"{name} {config} {seed}"
                listed = next((known[k] for k in (f"{name}:{config}", name) if k in known), None)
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
    finally:
        pool.close()
    print(f"tests took {time.time() - start:.0f} s and {total_cpu:.0f} CPU s", flush=True)
    print(f"{known_failed} of the failures are listed as known", flush=True)
    print(f"{passed} passed, {failed} failed", flush=True)
    return 1 if unexpected else 0


if __name__ == "__main__":
    sys.exit(main())
