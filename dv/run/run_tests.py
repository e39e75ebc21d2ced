#!/usr/bin/env python3
"""Build the testbench configurations with Verilator and run the test list."""

import argparse
import concurrent.futures
import hashlib
import json
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]

# Configuration name: defines given to the build
CONFIGS = {
    "mixed": ["CFG_MIXED"],
    "corner": ["CFG_CORNER"],
    "many": ["CFG_MANY"],
    "default": ["CFG_DEFAULT"],
    "nobira": ["CFG_MIXED", "RL_NO_BIRA"],
    "noserial": ["CFG_MIXED", "RL_NO_SERIAL"],
    "notap": ["CFG_MIXED", "RL_NO_TAP"],
    "slots": ["CFG_SLOTS"],
}

# Number of C++ compile groups of a unit testbench. The top-level builds group their
# generated files after the files of the test processes have been taken apart (GROUP_BYTES).
SMALL_OUTPUT_GROUPS = 4

# Generated files of a top-level build below this size are compiled together, in groups of
# about this size. Each compile of a small file costs about as much to start and to load the
# precompiled header as its code, so one object per file took 1.5 to 2 times the compile time.
GROUP_BYTES = 400_000

# C++ optimization: -O1 for the evaluation code and -O0 for the code that runs once, to keep
# the compile of the large generated functions short
MAKE_OPTIONS = ["VM_PARALLEL_BUILDS=1", "OPT_FAST=-O1", "OPT_SLOW=-O0", "OPT_GLOBAL=-O1"]

# Optimization of the evaluation code per configuration, where it differs from MAKE_OPTIONS.
# These builds run only tests of a few CPU seconds, so compiling without optimization saves
# more than it costs, although their tests then run about five times longer.
FAST_OPTIMIZATION = {"default": "-O0", "noserial": "-O0", "unit_log4": "-O0", "unit_log64": "-O0",
                     "unit_regs": "-O0"}

# Generated functions of the test processes and of their wait conditions. Each runs once per
# test and spends most of it suspended, yet together they make most of the C++ of a build with
# many tests, so the files that hold nothing else are compiled as the code that runs once.
TEST_PROCESS_FUNCTION = re.compile(r"___eval_initial__TOP__Vtiming|____VbeforeTrig_")
GENERATED_FUNCTION = re.compile(r"^[A-Za-z][^\n(;]*?\b(Vtb_top\w*)\(", re.M)

# Builds started ahead of the others: many runs the four parts of the repair campaign and
# mixed runs most of the tests
LEADING_BUILDS = ["many", "mixed"]

# Tests that run for minutes, started first in their build, so that a machine with few cores
# does not end the run waiting on one of them
LONG_TESTS = [
    "repair_campaign", "repair_campaign_serial", "poweron_abort_decide",
    "lane_last_address_retest", "lane_double_read_split", "lane_group_flood", "serial_stuck_sweep",
    "test_time",
    "logacc_lanes_stall", "poweron_confirm_wrong", "poweron_abort_confirm", "serial_intermittent",
    "lane_conservation", "store_limit_boundary", "poweron_two_bits", "poweron_still_unconfirmed",
    "poweron_smoke", "bira", "diagnosis_campaign", "lane_retest_only_lanes", "error_register",
]

# Coverage collected by the coverage builds: lines, branches and the named cover points
COVERAGE_OPTIONS = ["--coverage-line", "--coverage-user"]

# The 64-memory builds are left without coverage. Instrumented, they come to about 370 MB of
# C++ each, which does not compile within the CI time, and their 64 lanes run the same RTL
# lines as the lanes of the smaller builds.
UNCOVERED_CONFIGS = {"many", "default"}

LOG_SOURCES = [
    "rtl/common/rl_pkg.sv", "rtl/ora/rl_ora_log.sv", "rtl/checkers/rl_ora_log_checker.sv",
    "dv/unit/ora_log/tb_rl_ora_log.sv",
]

# Unit testbenches: configuration name, top module, sources, parameters
UNITS = {
    "unit_bira": ("tb_rl_bira", [
        "rtl/common/rl_pkg.sv", "rtl/common/rl_event_if.sv", "rtl/common/rl_bira_if.sv",
        "rtl/bira/rl_bira_pkg.sv", "rtl/bira/rl_bira_update.sv", "rtl/bira/rl_bira_pivot.sv",
        "rtl/bira/rl_bira.sv", "rtl/checkers/rl_bira_checker.sv", "dv/unit/bira/tb_rl_bira.sv",
    ], []),
    "unit_log64": ("tb_rl_ora_log", LOG_SOURCES, ["-GFIFO_DEPTH=64"]),
    "unit_log4": ("tb_rl_ora_log", LOG_SOURCES, ["-GFIFO_DEPTH=4"]),
    "unit_regs": ("tb_rl_regs", [
        "rtl/common/rl_pkg.sv", "rtl/common/rl_fifo.sv", "rtl/common/rl_sync.sv",
        "rtl/common/rl_ucode_if.sv", "rtl/common/rl_run_if.sv", "rtl/common/rl_log_if.sv",
        "rtl/common/rl_repair_if.sv", "rtl/access/rl_apb_slave.sv", "rtl/access/rl_cmd_check.sv",
        "rtl/access/rl_cmd_exec.sv", "rtl/access/rl_lane_table.sv", "rtl/access/rl_regfile.sv",
        "rtl/access/rl_tap.sv", "rtl/access/rl_tap_cdc.sv", "rtl/access/rl_tap_ctrl.sv",
        "rtl/access/rl_tap_dr.sv", "rtl/access/rl_ucode_store.sv", "rtl/access/rl_access.sv",
        "rtl/checkers/rl_access_checker.sv", "rtl/checkers/rl_tap_checker.sv",
        "dv/tb/tb_apb_bfm.sv", "dv/tb/tb_tap_bfm.sv", "dv/unit/regs/tb_rl_regs.sv",
        "lint/verilator_waivers.vlt", "dv/unit/regs/tb_rl_regs.vlt",
    ], ["--timescale", "1ns/1ps"]),
}

# Unit sources written into the build folder before it is verilated: the file, and the
# command that writes it, which takes the file's path last. The register header check
# compiles the C header into SystemVerilog constants.
UNIT_GENERATED = {
    "unit_regs": ("rl_regs_header_pkg.sv", [
        sys.executable, "dv/unit/regs/rl_regs_gen.py", "sw/rl_regs.h"]),
}

TB_FILES = [
    "dv/tb/tb_cfg_pkg.sv",
    "dv/tb/tb_apb_bfm.sv",
    "dv/tb/tb_tap_bfm.sv",
    "dv/tb/tb_fuse_model.sv",
    "dv/tb/tb_stream_sink.sv",
]

COVER_LIST = ROOT / "dv" / "cover" / "cover.f"
TEST_FOLDER = ROOT / "dv" / "tests"

# A test's dispatch process: its label, then the name it takes, up to the first line "end"
DISPATCH_START = re.compile(r"^initial begin : run_(\w+)\s*$")
DISPATCH_NAME = re.compile(r'^\s*if \(test_name == "(\w+)"\) begin\s*$')

# A test stops at its limit of CPU seconds, so that a loaded machine with few cores does not
# fail a test that an idle one passes. One that hangs without using the CPU is killed after
# this many times the limit in wall time.
WALL_FACTOR = 4

# Files whose content decides whether a finished suite run is still current
STAMP_FOLDERS = ["rtl", "dv", "lint", "sw"]


def make_options(config=None, fast=None):
    """Return the make options of a build, with the compiler cache when it is installed. The
    evaluation code of a named configuration is optimized as FAST_OPTIMIZATION says, or as
    fast says when it is given."""
    options = list(MAKE_OPTIONS)
    fast = fast or FAST_OPTIMIZATION.get(config)
    if fast:
        options = [o for o in options if not o.startswith("OPT_FAST=")] + [f"OPT_FAST={fast}"]
    return options + (["OBJCACHE=ccache"] if shutil.which("ccache") else [])


def inherited_pool():
    """Return the named pipe of a GNU make jobserver given in MAKEFLAGS, or None."""
    match = re.search(r"--jobserver-auth=fifo:(\S+)", os.environ.get("MAKEFLAGS", ""))
    return Path(match.group(1)) if match and Path(match.group(1)).exists() else None


class JobServer:
    """Share one pool of job slots between the C++ compiles and the test runs.

    The pool is a GNU make jobserver on a named pipe, so every make of every configuration
    takes its compile jobs from the same slots as the tests do. When the caller already runs
    such a pool (make -j, or CI running several targets side by side), its slots are used
    instead and the job count is left to the caller."""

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
        self.turn = 0
        self.turn_changed = threading.Condition()

    def acquire(self):
        while True:
            try:
                token = os.read(self.handle, 1)
            except InterruptedError:
                continue
            if token:
                return token

    def acquire_in_turn(self, turn):
        """Take a slot only after every earlier turn has taken one."""
        with self.turn_changed:
            self.turn_changed.wait_for(lambda: self.turn == turn)
            token = self.acquire()
            self.turn += 1
            self.turn_changed.notify_all()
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


def run_measured(command, timeout=None, cpu_limit=None, **options):
    """Run a command and return its exit code, the CPU seconds of it and its children, and
    whether it was stopped at its CPU limit or killed at the time-out."""
    if cpu_limit is not None:
        command = ["sh", "-c", f'ulimit -S -t {cpu_limit} && exec "$@"', "sh"] + list(command)
    process = subprocess.Popen(command, **options)
    deadline = None if timeout is None else time.time() + timeout
    flags = 0 if timeout is None else os.WNOHANG
    timed_out = False
    while True:
        pid, status, usage = os.wait4(process.pid, flags)
        if pid:
            break
        if time.time() > deadline:
            process.kill()
            timed_out = True
            flags = 0
            continue
        time.sleep(0.05)
    process.returncode = os.waitstatus_to_exitcode(status)
    timed_out = timed_out or process.returncode == -signal.SIGXCPU
    return process.returncode, usage.ru_utime + usage.ru_stime, timed_out


def rtl_sources(override):
    """Return the file-list arguments of the default RTL build."""
    if override:
        return ["-f", str(override)]
    file_list = ROOT / "rtl" / "rl_default.f"
    checkers = ROOT / "rtl" / "rl_checkers.f"
    if file_list.exists():
        return ["-f", str(file_list)] + (["-f", str(checkers)] if checkers.exists() else [])
    package = ROOT / "rtl" / "common" / "rl_pkg.sv"
    others = sorted(p for p in (ROOT / "rtl").glob("*/*.sv") if p != package)
    packages = [p for p in others if p.name.endswith("_pkg.sv")]
    rest = [p for p in others if not p.name.endswith("_pkg.sv")]
    return [str(p) for p in [package] + packages + rest]


def model_sources(model_dir):
    files = sorted(Path(model_dir).glob("*.sv"))
    packages = [p for p in files if p.name.endswith("_pkg.sv")]
    return [str(p) for p in packages + [p for p in files if p not in packages]]


def cover_sources():
    if not COVER_LIST.exists():
        return []
    names = [l.split("#", 1)[0].strip() for l in COVER_LIST.read_text().splitlines()]
    return [str(ROOT / n) for n in names if n]


def read_tests(path):
    tests = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        fields = line.split()
        if len(fields) < 3 or (fields[1] not in CONFIGS and fields[1] not in UNITS):
            sys.exit(f"{path}:{number}: expected 'test configuration seed [plusargs]'")
        tests.append((fields[0], fields[1], int(fields[2]), fields[3:]))
    return tests


def read_known(path):
    known = {}
    if Path(path).exists():
        for line in Path(path).read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                known[name] = reason.strip()
    return known


def input_digest(args):
    """Hash every source, list and option that a suite run depends on."""
    digest = hashlib.sha256()
    for folder in STAMP_FOLDERS:
        for path in sorted((ROOT / folder).rglob("*")):
            if path.is_file() and "__pycache__" not in path.parts:
                digest.update(str(path.relative_to(ROOT)).encode())
                digest.update(path.read_bytes())
    for extra in (args.list, args.known):
        if Path(extra).exists():
            digest.update(Path(extra).read_bytes())
    version = subprocess.run(["verilator", "--version"], capture_output=True, text=True)
    digest.update(version.stdout.encode())
    digest.update(" ".join(MAKE_OPTIONS + COVERAGE_OPTIONS).encode())
    digest.update(json.dumps(FAST_OPTIMIZATION, sort_keys=True).encode())
    digest.update(args.fast_optimization.encode())
    return digest.hexdigest()


def select_tests(names, folder):
    """Copy the test sources into a folder, leaving out the dispatch process of every test
    that is not named. The test tasks that no process calls are then not compiled at all,
    which takes most of the C++ out of a build that runs few tests. The left-out lines are
    blanked, so line numbers stay as in the sources. Return the problems found."""
    folder.mkdir(parents=True, exist_ok=True)
    sources = sorted(TEST_FOLDER.glob("*.sv*"))

    # Remove copies of files that are gone, so that an include of one still fails
    for stale in set(folder.iterdir()) - {folder / path.name for path in sources}:
        stale.unlink()

    kept = {}
    for path in sources:
        lines = path.read_text().splitlines(keepends=True)
        index = 0
        while index < len(lines):
            start = DISPATCH_START.match(lines[index])
            if not start:
                index += 1
                continue
            end = index + 1
            while end < len(lines) and lines[end].rstrip() != "end":
                end += 1
            taken = [m.group(1) for m in map(DISPATCH_NAME.match, lines[index:end]) if m]
            if taken == [start.group(1)]:
                kept.setdefault(taken[0], 0)
                if taken[0] in names:
                    kept[taken[0]] += 1
                else:
                    for number in range(index, end + 1):
                        lines[number] = "\n"
            index = end + 1
        target = folder / path.name
        text = "".join(lines)
        if not target.exists() or target.read_text() != text:
            target.write_text(text)
    return [f"test {name} has no dispatch process" for name in sorted(names) if name not in kept] \
        + [f"test {name} has {count} dispatch processes" for name, count in sorted(kept.items())
           if count > 1]


def selection_folder(out):
    # Keep the copy under a dv/tests folder, where the testbench waivers apply
    return Path(out) / "dv" / "tests"


def prepare_sources(config, out, names):
    """Write the sources that a build reads from its own folder: the test sources with the
    dispatch of the named tests only for a top-level build, the generated sources for a unit
    build. The test runner and the mutant run both call this. Return the problems found."""
    out = Path(out)
    out.mkdir(parents=True, exist_ok=True)
    if config not in UNITS:
        return select_tests(names, selection_folder(out))
    if config not in UNIT_GENERATED:
        return []
    name, generator = UNIT_GENERATED[config]
    log = out / "generate.log"
    with open(log, "w") as handle:
        code, _, _ = run_measured(generator + [str(out / name)], cwd=ROOT, stdout=handle,
                                  stderr=subprocess.STDOUT)
    if code == 0 and (out / name).exists():
        return []
    lines = log.read_text(errors="replace").splitlines()
    return [f"{Path(generator[1]).name} failed ({(lines or ['no output'])[-1].strip()})"]


def covered(args, config):
    """Return whether a configuration is built and run with coverage."""
    return args.coverage and config not in UNCOVERED_CONFIGS


def build_folder(args, config):
    return Path(args.build_dir) / (f"{config}_cov" if covered(args, config) else config)


def unit_command(config, out, args):
    top, sources, parameters = UNITS[config]
    command = [
        "verilator", "--cc", "--exe", "--main", "--timing", "--assert", "--top-module", top,
        "-Mdir", str(out), "--prefix", "Vtb_top", "-o", "Vtb_top",
        "--output-groups", str(SMALL_OUTPUT_GROUPS),
    ]
    if covered(args, config):
        command += COVERAGE_OPTIONS
    if config in UNIT_GENERATED:
        command.append(str(out / UNIT_GENERATED[config][0]))
    return command + parameters + [str(ROOT / f) for f in sources]


def top_command(config, out, args):
    command = [
        "verilator", "--cc", "--exe", "--main", "--timing", "--assert",
        "--x-initial", "unique", "--x-assign", "unique",
        "--timescale", "1ns/1ps", "--top-module", "tb_top",
        "-Mdir", str(out), "-o", "Vtb_top",
    ]
    if args.include_first:
        command.append(f"+incdir+{args.include_first}")
    command += [f"+incdir+{selection_folder(out)}", f"+incdir+{ROOT / 'dv' / 'tb'}",
                f"+incdir+{TEST_FOLDER}"]
    command += [f"+define+{name}" for name in CONFIGS[config]]
    if covered(args, config):
        command += COVERAGE_OPTIONS
    for waivers in (ROOT / "lint" / "verilator_waivers.vlt", ROOT / "dv" / "tb" / "tb_config.vlt"):
        if waivers.exists():
            command.append(str(waivers))
    command += rtl_sources(args.rtl_list)
    command += [str(ROOT / f) for f in TB_FILES[:1]]
    command += model_sources(args.model_dir)
    command += [str(ROOT / f) for f in TB_FILES[1:]]
    command.append(str(ROOT / "dv" / "tb" / "tb_top.sv"))
    if covered(args, config):
        command += cover_sources()
    return command


def split_classes(out):
    """Return the generated evaluation files and the files of code that runs once, with the
    files that hold only test processes moved to the second list, and the number moved."""
    text = (out / "Vtb_top_classes.mk").read_text()
    lists = {}
    for name in ("VM_CLASSES_FAST", "VM_CLASSES_SLOW"):
        lists[name] = re.findall(r"^\s+(\S+) \\$", "".join(
            re.findall(rf"^{name} \+= \\\n((?:[ \t]+\S+ \\\n)*)", text, re.M)), re.M)
    moved = []
    for stem in lists["VM_CLASSES_FAST"]:
        source = out / f"{stem}.cpp"
        functions = GENERATED_FUNCTION.findall(source.read_text()) if source.exists() else []
        defined = [f for f in functions if "___024root___" in f]
        if defined and len(defined) == len(functions) \
                and all(TEST_PROCESS_FUNCTION.search(f) for f in defined):
            moved.append(stem)
    fast = [stem for stem in lists["VM_CLASSES_FAST"] if stem not in moved]
    return fast, lists["VM_CLASSES_SLOW"] + moved, len(moved)


def class_lists(out):
    """Return make options that move the generated files holding only test processes from the
    evaluation code to the code that runs once, and the number of files moved."""
    fast, slow, moved = split_classes(out)
    if not moved:
        return [], 0
    return [f"VM_CLASSES_FAST={' '.join(fast)}", f"VM_CLASSES_SLOW={' '.join(slow)}"], moved


def group_files(out, stems, kind):
    """Write group files that include the small generated files of a list, about GROUP_BYTES
    each, and return the list with the groups in place of those files."""
    sizes = {stem: (out / f"{stem}.cpp").stat().st_size for stem in stems}
    kept = [stem for stem in stems if sizes[stem] >= GROUP_BYTES]
    groups = []
    for stem in sorted((stem for stem in stems if stem not in kept), key=lambda s: -sizes[s]):
        if not groups or groups[-1][0] + sizes[stem] > GROUP_BYTES:
            groups.append([0, []])
        groups[-1][0] += sizes[stem]
        groups[-1][1].append(stem)
    names = []
    for number, (_, members) in enumerate(groups):
        name = f"Vtb_top__group_{kind}_{number}"
        text = "".join(f'#include "{stem}.cpp"\n' for stem in sorted(members))
        path = out / f"{name}.cpp"
        if not path.exists() or path.read_text() != text:
            path.write_text(text)
        names.append(name)
    return kept + names


def grouped_lists(out):
    """Return make options that compile the test processes as code that runs once and the small
    generated files in groups, and the number of files moved and of objects left."""
    fast, slow, moved = split_classes(out)
    fast = group_files(out, fast, "fast")
    slow = group_files(out, slow, "slow")
    return [f"VM_CLASSES_FAST={' '.join(fast)}", f"VM_CLASSES_SLOW={' '.join(slow)}"], moved, \
        len(fast) + len(slow)


def build(config, turn, args, jobs, names):
    """Verilate one configuration with the dispatch of the named tests only, then compile it
    with slots from the shared pool."""
    out = build_folder(args, config)
    out.mkdir(parents=True, exist_ok=True)
    log = out / "build.log"
    command = unit_command(config, out, args) if config in UNITS \
        else top_command(config, out, args)
    problems = prepare_sources(config, out, names)
    if problems:
        print(f"build {config}: FAILED, " + "; ".join(problems), flush=True)
        return False, 0.0, 0.0
    queued = time.time()
    verilate_cpu = compile_cpu = 0.0
    token = jobs.acquire_in_turn(turn)
    start = time.time()
    try:
        with open(log, "w") as handle:
            code, verilate_cpu, _ = run_measured(command, cwd=ROOT, stdout=handle,
                                                 stderr=subprocess.STDOUT)
            verilated = time.time()
            if code == 0:
                moved_options, moved, objects = ([], 0, 0) if config in UNITS \
                    else grouped_lists(out)
                handle.write(f"run_tests: {moved} files of test processes compiled as code "
                             f"that runs once, {objects} objects\n")
                handle.flush()
                code, compile_cpu, _ = run_measured(
                    ["make", "-C", str(out), "-f", "Vtb_top.mk", "Vtb_top"]
                    + make_options(config, args.fast_optimization) + moved_options,
                    stdout=handle, stderr=subprocess.STDOUT, env=jobs.make_environment())
    finally:
        jobs.release(token)
    ok = code == 0 and (out / "Vtb_top").exists()
    done = time.time()
    print(f"build {config}: {'ok' if ok else 'FAILED'} ({done - queued:.0f} s: wait "
          f"{start - queued:.0f} s, verilate {verilated - start:.0f} s using "
          f"{verilate_cpu:.0f} CPU s, compile {done - verilated:.0f} s using "
          f"{compile_cpu:.0f} CPU s)", flush=True)
    if not ok:
        lines = log.read_text(errors="replace").splitlines()
        errors = [l for l in lines if "%Error" in l or "error:" in l][:10]
        for line in errors or lines[-10:]:
            print(f"  {line}", flush=True)
    return ok, verilate_cpu, compile_cpu


def run_order(tests, config):
    """Return the tests of a configuration with the long ones first, the others as listed."""
    mine = [t for t in tests if t[1] == config]
    return sorted(mine, key=lambda t: LONG_TESTS.index(t[0]) if t[0] in LONG_TESTS
                  else len(LONG_TESTS))


def run_one(test, args, jobs):
    name, config, seed, plusargs = test
    binary = build_folder(args, config) / "Vtb_top"
    logs = Path(args.build_dir) / "logs"
    log = logs / f"{name}.{config}.{seed}.log"
    command = [str(binary), f"+TEST={name}", f"+SEED={seed}", f"+seed={seed}",
               f"+verilator+seed+{seed}", "+verilator+rand+reset+2"] + plusargs
    if covered(args, config):
        data = Path(args.build_dir) / "coverage" / f"{name}.{config}.{seed}.dat"
        data.unlink(missing_ok=True)
        command.append(f"+verilator+coverage+file+{data}")
    token = jobs.acquire()
    start = time.time()
    try:
        with open(log, "w") as handle:
            code, cpu, timed_out = run_measured(
                command, timeout=WALL_FACTOR * args.timeout, cpu_limit=args.timeout, cwd=logs,
                stdout=handle, stderr=subprocess.STDOUT)
    finally:
        jobs.release(token)
    elapsed = time.time() - start
    if timed_out:
        reason = f"time-out after {cpu:.0f} CPU s and {elapsed:.0f} s (limit {args.timeout} CPU s)"
        with open(log, "a") as handle:
            handle.write(f"\nrun_tests: {reason}\n")
        return name, config, seed, False, reason, elapsed, [], cpu
    text = log.read_text(errors="replace")
    passed, reason = judge(name, config, text, code)
    worst = [] if config in UNITS else [
        int(m) for m in re.findall(r"^bad-command worst case: (\d+) cycles", text, re.M)]
    return name, config, seed, passed, reason, elapsed, worst, cpu


def judge(name, config, text, code):
    """Return whether a test that ended by itself passed, from its log and exit code, and the
    reason when it did not."""
    if config in UNITS:
        summary = re.search(r"^(\d+) passed, (\d+) failed$", text, re.M)
        if summary and summary.group(2) == "0" and code == 0:
            return True, ""
        return False, summary.group(0) if summary else f"exit code {code}, no summary line"
    verdict = re.search(rf"^TEST {re.escape(name)} (PASS|FAIL.*)$", text, re.M)
    if verdict and verdict.group(1) == "PASS" and code == 0:
        return True, ""
    if verdict and verdict.group(1) != "PASS":
        return False, verdict.group(1)[len("FAIL: "):]
    errors = [line for line in text.splitlines() if "%Error" in line or "Assertion" in line]
    return False, errors[0] if errors else f"exit code {code}, no result line"


def merge_coverage(args, results):
    """Merge the coverage data of the tests that ran into one file."""
    folder = Path(args.build_dir) / "coverage"
    data = [folder / f"{name}.{config}.{seed}.dat" for name, config, seed, *_ in results
            if covered(args, config)]
    missing = [str(p.name) for p in data if not p.exists()]
    present = [str(p) for p in data if p.exists()]
    merged = Path(args.build_dir) / "coverage.dat"
    merged.unlink(missing_ok=True)
    if present:
        result = subprocess.run(["verilator_coverage", "--write", str(merged)] + present,
                                capture_output=True, text=True)
        if result.returncode != 0:
            print(f"coverage merge FAILED: {result.stderr.strip()}")
            return False
    print(f"coverage: merged {len(present)} data files into {merged}"
          + (f", {len(missing)} missing ({', '.join(missing[:5])})" if missing else ""))
    return not missing and merged.exists()


def print_cpu(build_cpu, results):
    """Print the CPU seconds of each build and of its test runs, then the totals."""
    print(f"CPU seconds {'build':>10} {'verilate':>9} {'compile':>9} {'tests':>9} {'total':>9}")
    sums = [0.0, 0.0, 0.0]
    for config in sorted(build_cpu, key=lambda c: -sum(build_cpu[c])):
        verilate_cpu, compile_cpu = build_cpu[config]
        test_cpu = sum(r[7] for r in results if r[1] == config)
        figures = (verilate_cpu, compile_cpu, test_cpu)
        sums = [a + b for a, b in zip(sums, figures)]
        print(f"CPU seconds {config:>10} " + " ".join(f"{f:9.0f}" for f in figures)
              + f" {sum(figures):9.0f}")
    print(f"CPU seconds {'all':>10} " + " ".join(f"{f:9.0f}" for f in sums)
          + f" {sum(sums):9.0f}", flush=True)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build-dir", default=os.environ.get("RL_BUILD_DIR", ROOT / "build" / "sim"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1,
                        help="job slots shared by the C++ compiles and the tests")
    parser.add_argument("--list", default=ROOT / "dv" / "tests" / "test_list.txt")
    parser.add_argument("--known", default=ROOT / "dv" / "tests" / "known_failures.txt")
    parser.add_argument("--model-dir", default=ROOT / "dv" / "model")
    parser.add_argument("--rtl-list", default="", help="file list to use instead of the RTL's")
    parser.add_argument("--include-first", default="", help="include folder searched first")
    parser.add_argument("--filter", default="", help="run only tests whose name matches")
    parser.add_argument("--config", default="", help="run only this configuration")
    parser.add_argument("--build-only", action="store_true",
                        help="build the configurations of the selected tests and run none")
    parser.add_argument("--timeout", type=int, default=900, help="CPU seconds per test")
    parser.add_argument("--fast-optimization", default="",
                        help="C++ optimization of the evaluation code of every build (-O0, -O1, "
                        "-O2), in place of the one chosen per configuration")
    parser.add_argument("--coverage", action="store_true",
                        help="build with line, branch and cover-point coverage and keep the data")
    args = parser.parse_args()
    # Tests run inside the log folder, so every build path must be absolute
    args.build_dir = Path(args.build_dir).resolve()
    wall_start = time.time()

    # Keep the compiler cache in the build folder unless the caller names one, so that an
    # empty home folder works and the objects of one run serve the next
    os.environ.setdefault("CCACHE_DIR", str(Path(args.build_dir) / "ccache"))
    os.environ.setdefault("CCACHE_NOHASHDIR", "1")

    whole_suite = not args.filter and not args.config and not args.rtl_list \
        and not args.include_first and not args.build_only
    tests = [t for t in read_tests(args.list)
             if re.search(args.filter, t[0]) and (not args.config or t[1] == args.config)]
    known = read_known(args.known)
    (Path(args.build_dir) / "logs").mkdir(parents=True, exist_ok=True)
    (Path(args.build_dir) / "coverage").mkdir(parents=True, exist_ok=True)
    stamp = Path(args.build_dir) / "suite.json"
    stamp.unlink(missing_ok=True)
    digest = input_digest(args) if args.coverage and whole_suite else ""

    # Build every configuration at once and start its tests as soon as it is built. The
    # builds that lead take their job slots first, the others follow by their number of tests.
    test_count = {c: sum(1 for t in tests if t[1] == c) for c in {t[1] for t in tests}}
    configs = sorted(test_count, key=lambda c: (
        LEADING_BUILDS.index(c) if c in LEADING_BUILDS else len(LEADING_BUILDS),
        -test_count[c], c))
    jobs = JobServer(args.build_dir, max(1, args.jobs))
    slots = f"{args.jobs} job slots" if jobs.owned else "the caller's job slots"
    print(f"building {', '.join(configs)} with {slots}"
          + (", coverage on" if args.coverage else ""), flush=True)
    results = []
    build_cpu = {}
    count = 0
    try:
        with concurrent.futures.ThreadPoolExecutor(max_workers=len(configs) or 1) as builders, \
                concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as runners:
            builds = {builders.submit(build, c, turn, args, jobs,
                                      {t[0] for t in tests if t[1] == c}): c
                      for turn, c in enumerate(configs)}
            pending = set(builds)
            submitted = 0
            while pending:
                done, pending = concurrent.futures.wait(
                    pending, return_when=concurrent.futures.FIRST_COMPLETED)
                for future in done:
                    if future in builds:
                        config = builds[future]
                        built, verilate_cpu, compile_cpu = future.result()
                        build_cpu[config] = (verilate_cpu, compile_cpu)
                        for test in run_order(tests, config):
                            if built and args.build_only:
                                continue
                            if built:
                                pending.add(runners.submit(run_one, test, args, jobs))
                                submitted += 1
                            else:
                                name, _, seed, _ = test
                                results.append((name, config, seed, False,
                                                f"build {config} failed", 0.0, [], 0.0))
                        continue
                    result = future.result()
                    name, config, seed, passed, reason, elapsed, _, cpu = result
                    count += 1
                    state = "PASS" if passed else "FAIL"
                    detail = "" if passed else f": {reason}"
                    print(f"[{count}/{submitted}] {state} {name} {config} seed {seed} "
                          f"({elapsed:.1f} s, {cpu:.1f} CPU s){detail}", flush=True)
                    results.append(result)
    finally:
        jobs.close()

    # Summary
    worst = [w for r in results for w in r[6]]
    if worst:
        print(f"bad-command worst case: {max(worst)} cycles (target 64)")
    unexpected = 0
    for name, config, seed, passed, reason, *_ in results:
        if not passed:
            # A configuration that does not build is never a known failure
            is_known = (name in known or f"{name}:{config}" in known) \
                and not reason.startswith("build ")
            tag = "known" if is_known else "NEW"
            unexpected += not is_known
            print(f"failed ({tag}): {name} {config} seed {seed}: {reason}")
        elif name in known or f"{name}:{config}" in known:
            print(f"listed as known failure but passed: {name} {config} seed {seed}")
    complete = True
    if args.coverage:
        complete = merge_coverage(args, results)
    passed = sum(1 for r in results if r[3])
    longest = sorted(results, key=lambda r: -r[5])[:3]
    print("longest tests: " + ", ".join(f"{r[0]} {r[1]} {r[5]:.0f} s" for r in longest))
    print(f"wall time {time.time() - wall_start:.0f} s")
    print_cpu(build_cpu, results)
    print(f"{passed} passed, {len(results) - passed} failed")

    # Record a whole-suite coverage run so that the coverage report can reuse it
    if digest:
        stamp.write_text(json.dumps({
            "inputs": digest, "complete": complete, "passed": passed,
            "failed": len(results) - passed, "unexpected": unexpected, "tests": len(results),
        }, indent=1) + "\n")
    return 1 if unexpected else 0


if __name__ == "__main__":
    sys.exit(main())
