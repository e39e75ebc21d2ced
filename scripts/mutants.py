#!/usr/bin/env python3
"""Draw one-line RTL mutants into the mutant table, or run the table against its tests."""

import argparse
import concurrent.futures
import hashlib
import importlib.util
import os
import re
import shutil
import signal
import subprocess
import sys
import tempfile
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
TOTAL = 30

# Units of each block, which draws its own TOTAL rows. A memory BIST unit is its folder under
# rtl/, a logic BIST unit the files listed for it.
BLOCKS = {
    "mbist": ["access", "seq", "sched", "collar", "ora", "bira", "repair"],
    "lbist": ["lbist_access", "lbist_ctrl", "lbist_prpg", "lbist_compact", "lbist_occ"],
}
UNITS = [unit for units in BLOCKS.values() for unit in units]
UNIT_FILES = {
    "lbist_access": ["rl_lbist_apb.sv", "rl_lbist_regs.sv", "rl_lbist_tdr.sv",
                     "rl_lbist_access.sv"],
    "lbist_ctrl": ["rl_lbist_ctrl.sv", "rl_lbist_capture.sv", "rl_lbist_watchdog.sv",
                   "rl_lbist_codec_clock.sv"],
    "lbist_prpg": ["rl_lbist_prpg.sv"],
    "lbist_compact": ["rl_lbist_compact.sv"],
    "lbist_occ": ["rl_lbist_occ.sv"],
}
MAX_WAIVED = 2
KEYS = ["id", "unit", "kind", "file", "line", "old", "new", "test", "waiver"]

# Mutant builds: one object per generated file, so that the compiler cache reuses every
# object that the mutant leaves unchanged. The DFG optimizer is off because it numbers its
# temporaries across the whole design, so that a one-line change would renumber them in every
# generated file and in the precompiled header, and no object would come from the cache.
VERILATOR_FLAGS = ["--output-groups", "0", "-fno-dfg"]

# A mutant whose generated headers differ from the clean build's misses the compiler cache
# in every object, because every object includes all of them. Such a mutant compiles its
# evaluation code at -O0 instead of -O1, which takes about 40% less CPU time. Its test runs
# slower, but stays far inside its CPU limit.
UNCACHED_MAKE_OPTIONS = ["OPT_FAST=-O0"]

# Mutant watchdog: a multiple of the clean run's cycle count, with a floor
WATCHDOG_FACTOR = 4
WATCHDOG_FLOOR = 100000

# Failed check of a top-level test or of a unit testbench. Either one makes the test fail at
# its end (or at its watchdog), so a mutant's run is stopped at the first one.
FAILED_CHECK = re.compile(rb"^(\[\d+\] ERROR: |ERROR cycle \d+: )[^\n]*$", re.M)

# How often a running mutant's log is read, in seconds
POLL_SECONDS = 0.1

# Fixed operator list: (kind, pattern, replacement)
OPERATORS = [
    ("control", " == ", " != "),
    ("control", " != ", " == "),
    ("control", " && ", " || "),
    ("control", " || ", " && "),
    ("control", " < ", " <= "),
    ("control", " > ", " >= "),
    ("control", " >= ", " > "),
    ("control", "(!", "("),
    ("data", " + ", " - "),
    ("data", " - ", " + "),
    ("data", " ^ ", " | "),
    ("data", " | ", " & "),
    ("data", " & ", " | "),
    ("data", " << ", " >> "),
    ("data", "~", ""),
    ("data", "1'b1", "1'b0"),
    ("data", "1'b0", "1'b1"),
    ("data", "'0;", "'1;"),
]

SKIP = re.compile(
    r"^\s*(//|logic|localparam|parameter|input|output|import|typedef|module|endmodule|"
    r"for \(|assert|cover|assume|\$|`|end|begin|case|default|else\s*$|genvar)"
)
HEADER = (
    "# Deliberate test bugs: one-line RTL mutants, applied only to a copy of the design.\n"
    "# A row whose mutant survives on purpose gives the reason in its waiver field; at most\n"
    "# two rows do.\n"
    "# " + "\t".join(KEYS) + "\n"
)
def unit_files(unit):
    """List the RTL files of a unit."""
    if unit in UNIT_FILES:
        return [ROOT / "rtl" / "lbist" / name for name in UNIT_FILES[unit]]
    return sorted((ROOT / "rtl" / unit).glob("*.sv"))


def block_of(unit):
    return next(block for block, units in BLOCKS.items() if unit in units)


def logic_lines(unit):
    """Count the non-blank, non-comment lines of a unit."""
    count = 0
    for path in unit_files(unit):
        for text in path.read_text().splitlines():
            stripped = text.strip()
            if stripped and not stripped.startswith("//"):
                count += 1
    return count


def shares(block):
    """Split a block's mutant total over its units by size, largest remainder first."""
    units = BLOCKS[block]
    sizes = {unit: logic_lines(unit) for unit in units}
    total = sum(sizes.values())
    exact = {unit: TOTAL * size / total for unit, size in sizes.items()}
    result = {unit: int(value) for unit, value in exact.items()}
    order = sorted(units, key=lambda unit: exact[unit] - result[unit], reverse=True)
    for unit in order[: TOTAL - sum(result.values())]:
        result[unit] += 1
    return result


def candidates(unit, kind):
    """List (file, line, old, new) for lines of a unit that one operator of the kind fits."""
    found = []
    for path in unit_files(unit):
        for number, text in enumerate(path.read_text().splitlines(), 1):
            code = text.split("//", 1)[0]
            if not code.strip() or SKIP.match(code):
                continue
            if kind == "control" and not re.search(r"\bif \(|\?|==|!=|&&|\|\|", code):
                continue
            if kind == "data" and re.search(r"\bif \(", code):
                continue
            for op_kind, pattern, replacement in OPERATORS:
                if op_kind == kind and pattern in code:
                    if pattern == " < " and "<=" in code.split(pattern, 1)[0][-2:]:
                        continue
                    new = text.replace(pattern, replacement, 1)
                    found.append((path.relative_to(ROOT).as_posix(), number, text.strip(),
                                  new.strip()))
                    break
    return found


def random_source(seed):
    """Write a deterministic byte stream for shuf."""
    handle = tempfile.NamedTemporaryFile(delete=False)
    block = seed.encode()
    for _ in range(4096):
        block = hashlib.sha256(block).digest()
        handle.write(block)
    handle.close()
    return handle.name


def draw(args):
    existing = read_table()
    taken = {(row["file"], row["line"]) for row in existing}
    next_id = max([int(row["id"]) for row in existing] + [0]) + 1
    block_units = BLOCKS[args.block]
    plan = shares(args.block)
    units = args.units or block_units
    rows = []
    source = random_source(args.seed)
    odd = [unit for unit in block_units if plan[unit] % 2]
    extra_control = set(odd[: (len(odd) + 1) // 2])
    for unit in block_units:
        count = plan[unit]
        if unit not in units:
            continue
        control = count // 2 + (1 if unit in extra_control else 0)
        kinds = ["control"] * control + ["data"] * (count - control)
        for kind in ("control", "data"):
            wanted = kinds.count(kind)
            pool = [c for c in candidates(unit, kind) if (c[0], str(c[1])) not in taken]
            listing = "\n".join(f"{c[0]}\t{c[1]}" for c in pool) + "\n"
            picked = subprocess.run(
                ["shuf", "-n", str(wanted), f"--random-source={source}"],
                input=listing, capture_output=True, text=True, check=True,
            ).stdout.split("\n")
            for line in picked:
                if not line:
                    continue
                file, number = line.split("\t")
                match = next(c for c in pool if c[0] == file and str(c[1]) == number)
                rows.append({
                    "id": str(next_id), "unit": unit, "kind": kind, "file": file,
                    "line": number, "old": match[2], "new": match[3], "test": "unassigned",
                    "waiver": "",
                })
                next_id += 1
        drawn = sum(1 for row in rows if row["unit"] == unit)
        print(f"draw: {unit}: {drawn} of {count} mutants")
    os.unlink(source)
    write_table(existing + rows)
    print(f"draw: {len(rows)} rows added to {TABLE.relative_to(ROOT)}")


def read_table():
    if not TABLE.exists():
        return []
    rows = []
    for number, text in enumerate(TABLE.read_text().splitlines(), 1):
        if text.startswith("#") or not text.strip():
            continue
        fields = text.split("\t")
        if len(fields) not in (len(KEYS) - 1, len(KEYS)):
            sys.exit(f"{TABLE.relative_to(ROOT)}:{number}: expected {len(KEYS) - 1} or "
                     f"{len(KEYS)} tab-separated fields, found {len(fields)}")
        row = dict(zip(KEYS, fields))
        row.setdefault("waiver", "")
        rows.append(row)
    return rows


def write_table(rows):
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    with TABLE.open("w") as handle:
        handle.write(HEADER)
        for row in rows:
            fields = [row.get(key, "") for key in KEYS]
            if not fields[-1]:
                fields.pop()
            handle.write("\t".join(fields) + "\n")


def locate(row):
    """Find the row's old text at its line, else at the unique nearest line holding it."""
    path = ROOT / row["file"]
    if not path.exists():
        return None, "gone", f"{row['file']} no longer exists"
    lines = path.read_text().splitlines()
    wanted = int(row["line"])
    if 1 <= wanted <= len(lines) and lines[wanted - 1].strip() == row["old"]:
        return wanted, "", ""
    hits = [number for number, text in enumerate(lines, 1) if text.strip() == row["old"]]
    if not hits:
        return None, "gone", f"old text no longer in {row['file']}"
    distance = min(abs(number - wanted) for number in hits)
    nearest = [number for number in hits if abs(number - wanted) == distance]
    if len(nearest) > 1:
        return None, "error", (f"old text left line {wanted} and is equally near lines "
                               f"{nearest[0]} and {nearest[1]}")
    return nearest[0], "", f"old text moved from line {wanted} to line {nearest[0]}"


def load_module(name, path):
    spec = importlib.util.spec_from_file_location(name, path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def load_runner():
    """Import the test runner, so that mutants are built and judged as in the suite."""
    return load_module("run_tests", ROOT / "dv" / "run" / "run_tests.py")


def runner_args(build_dir, timeout):
    return argparse.Namespace(build_dir=Path(build_dir).resolve(), include_first="",
                              coverage=False, rtl_list="", model_dir=ROOT / "dv" / "model",
                              timeout=timeout)


def expand_lists(tokens, base=ROOT):
    """Replace each -f or -F file list of a Verilator command by the tokens it holds."""
    result = []
    index = 0
    while index < len(tokens):
        token = tokens[index]
        if token in ("-f", "-F") and index + 1 < len(tokens):
            listing = Path(tokens[index + 1])
            if not listing.is_absolute():
                listing = ROOT / listing
            inner = []
            for text in listing.read_text().splitlines():
                inner += text.split("//", 1)[0].split()
            # A -f list names paths from the working folder, a -F list from its own folder
            result += expand_lists(inner, listing.parent if token == "-F" else ROOT)
            index += 2
            continue
        if not token.startswith(("-", "+")) and (base / token).is_file():
            token = str(base / token)
        result.append(token)
        index += 1
    return result


def listed_plusargs(runner, name, config, seed):
    """Plusargs that the test list gives this test, configuration and seed."""
    for test in runner.read_tests(ROOT / "dv" / "tests" / "test_list.txt"):
        if test[:3] == (name, config, int(seed)):
            return list(test[3])
    return []


def build_command(runner, config, args):
    """Take the Verilator command that the test runner uses for one configuration."""
    out = runner.build_folder(args, config)
    out.mkdir(parents=True, exist_ok=True)
    if config in runner.UNITS:
        command = runner.unit_command(config, out, args)
    else:
        command = runner.top_command(config, out, args)
    return expand_lists(command) + VERILATOR_FLAGS


class MemoryBistSuite:
    """Builds, runs and judges memory BIST tests as dv/run/run_tests.py does."""

    watchdog_plusarg = "+MAX_CYCLES"

    def __init__(self):
        self.runner = load_runner()
        self.units = set(self.runner.UNITS)
        self.wall_factor = self.runner.WALL_FACTOR

    def args(self, build_dir, timeout):
        return runner_args(build_dir, timeout)

    def build_folder(self, args, config):
        return self.runner.build_folder(args, config)

    def command(self, config, args):
        return build_command(self.runner, config, args)

    def prepare(self, config, args, names):
        """Write the sources that a build reads from its own folder; return the problems
        found."""
        return self.runner.prepare_sources(config, self.build_folder(args, config), names)

    def compile_command(self, out):
        options = self.runner.make_options()
        if (Path(out) / "Vtb_top_classes.mk").exists():
            options += self.runner.class_lists(Path(out))[0]
        return ["make", "-C", str(out), "-f", "Vtb_top.mk", "Vtb_top"] + options

    def binary(self, out):
        return Path(out) / "Vtb_top"

    def generated(self, out):
        return Path(out)

    def test_command(self, out, name, seed, plusargs):
        return [str(self.binary(out)), f"+TEST={name}", f"+SEED={seed}", f"+seed={seed}",
                f"+verilator+seed+{seed}", "+verilator+rand+reset+2"] + plusargs

    def plusargs(self, name, config, seed):
        return listed_plusargs(self.runner, name, config, seed)

    def cycles(self, log):
        return clean_cycles(log)

    def judge(self, name, config, text, code):
        return self.runner.judge(name, config, text, code)

    def clean_run(self, key, args, pool):
        """Run a test on the clean build; return whether it passed, why not, its wall time
        and its CPU seconds."""
        name, config, seed = key
        _, _, _, passed, reason, elapsed, _, cpu = self.runner.run_one(
            (name, config, seed, self.plusargs(name, config, seed)), args, pool)
        return passed, reason, elapsed, cpu


class LogicBistSuite:
    """Builds, runs and judges logic BIST tests as dv/lbist/run/run_lbist.py does."""

    watchdog_plusarg = "+max_cycles"
    wall_factor = 4

    def __init__(self):
        self.runner = load_module("run_lbist", ROOT / "dv" / "lbist" / "run" / "run_lbist.py")
        self.units = {config for config in self.runner.CONFIGS if config.startswith("unit_")}

    def args(self, build_dir, timeout):
        return argparse.Namespace(build_dir=Path(build_dir).resolve(), timeout=timeout)

    def build_folder(self, args, config):
        return Path(args.build_dir) / config

    def generated(self, out):
        return self.binary(out).parent

    def command(self, config, args):
        out = self.build_folder(args, config)
        out.mkdir(parents=True, exist_ok=True)
        return expand_lists(self.runner.verilate_command(config, out)) + VERILATOR_FLAGS

    def prepare(self, config, args, names):
        return []

    def compile_command(self, out):
        options = ["OBJCACHE=ccache"] if shutil.which("ccache") else []
        return self.runner.compile_command(out) + options

    def binary(self, out):
        return self.runner.binary_path(out)

    def test_command(self, out, name, seed, plusargs):
        return self.runner.test_command(self.binary(out), name, seed, plusargs)

    def plusargs(self, name, config, seed):
        for row in self.runner.read_table(self.runner.RUN_DIR / "test_list.txt"):
            if row[:3] == [name, config, str(seed)]:
                return row[3:]
        return []

    def cycles(self, log):
        text = Path(log).read_text(errors="replace")
        match = re.search(r"^\[(\d+)\] TEST PASSED \S+$", text, re.M)
        return int(match.group(1)) if match else None

    def judge(self, name, config, text, code):
        return self.runner.judge(name, text, code)

    def clean_run(self, key, args, pool):
        name, config, seed = key
        return run_to_first_failure(self, (name, config, seed, self.plusargs(name, config, seed)),
                                    args, pool)


SUITES = {"mbist": MemoryBistSuite, "lbist": LogicBistSuite}


def headers_differ(out, reference):
    """Tell whether any generated header of a build differs from the reference build's."""
    for header in Path(out).glob("*.h"):
        other = Path(reference) / header.name
        if not other.exists() or header.read_bytes() != other.read_bytes():
            return True
    return False


def run_build(command, out, pool, suite, reference=None):
    """Verilate with one slot of the pool, then compile with as many slots as it gives.
    With a reference build, compile at low optimization when the headers differ from it.
    Return whether it built, its wall time, the first error, its CPU seconds and whether
    it was compiled at low optimization."""
    start = time.time()
    log = Path(out) / "build.log"
    compile_cpu = 0.0
    uncached = False
    token = pool.acquire()
    try:
        with open(log, "w") as handle:
            code, verilate_cpu = run_measured(command, cwd=ROOT, stdout=handle,
                                              stderr=subprocess.STDOUT)
            if code == 0:
                make = suite.compile_command(out)
                if reference is not None and headers_differ(suite.generated(out),
                                                            suite.generated(reference)):
                    uncached = True
                    make += UNCACHED_MAKE_OPTIONS
                handle.flush()
                code, compile_cpu = run_measured(make, stdout=handle, stderr=subprocess.STDOUT,
                                                 env=pool.make_environment())
    finally:
        pool.release(token)
    ok = code == 0 and suite.binary(out).exists()
    detail = ""
    if not ok:
        lines = log.read_text(errors="replace").splitlines()
        errors = [text for text in lines if "%Error" in text or "error:" in text]
        detail = (errors or lines[-1:] or ["no output"])[0].strip()
    return ok, time.time() - start, detail, (verilate_cpu, compile_cpu), uncached


def run_measured(command, **options):
    """Run a command to its end; return its exit code and the CPU seconds of it and its
    children."""
    process = subprocess.Popen(command, **options)
    _, status, usage = os.wait4(process.pid, 0)
    return os.waitstatus_to_exitcode(status), usage.ru_utime + usage.ru_stime


def parse_test(row):
    name, config, seed = row["test"].split(":")
    return name, config, int(seed)


def clean_cycles(log):
    """Read the cycle count that a test prints at its end (unit testbenches may not)."""
    text = Path(log).read_text(errors="replace")
    match = re.search(r"^TEST \S+ cycles (\d+)$", text, re.M)
    return int(match.group(1)) if match else None


def mutate(row, number, work):
    """Write the mutated copy of the row's file into the mutant's own folder."""
    lines = (ROOT / row["file"]).read_text().splitlines(keepends=True)
    text = lines[number - 1]
    indent = text[: len(text) - len(text.lstrip())]
    ending = "\n" if text.endswith("\n") else ""
    lines[number - 1] = indent + row["new"] + ending
    copy = work / "src" / row["file"]
    copy.parent.mkdir(parents=True, exist_ok=True)
    copy.write_text("".join(lines))
    return copy


class CpuTally:
    """Add up CPU seconds by kind of work from several threads."""

    KINDS = ["clean verilate", "clean compile", "clean runs", "mutant verilate",
             "mutant compile", "mutant runs"]

    def __init__(self):
        self.seconds = dict.fromkeys(self.KINDS, 0.0)
        self.lock = threading.Lock()

    def add(self, kind, seconds):
        with self.lock:
            self.seconds[kind] += seconds

    def report(self):
        for kind in self.KINDS:
            print(f"mutants: CPU seconds {kind:16} {self.seconds[kind]:8.0f}")
        print(f"mutants: CPU seconds {'all':16} {sum(self.seconds.values()):8.0f}", flush=True)


def run_to_first_failure(suite, test, args, pool):
    """Run a mutant's test as the test runner does, but stop it at its first failed check.
    Return whether it passed, the reason it failed, its wall time and its CPU seconds."""
    name, config, seed, plusargs = test
    logs = Path(args.build_dir) / "logs"
    log = logs / f"{name}.{config}.{seed}.log"
    logs.mkdir(parents=True, exist_ok=True)
    command = suite.test_command(suite.build_folder(args, config), name, seed, plusargs)

    # Line-buffer the simulator's output, so that a failed check reaches the log at once
    command = ["sh", "-c", f'ulimit -S -t {args.timeout} && exec stdbuf -oL "$@"', "sh"] \
        + command

    token = pool.acquire()
    start = time.time()
    deadline = start + suite.wall_factor * args.timeout
    failed_check = None
    timed_out = False
    try:
        with open(log, "wb") as handle, open(log, "rb") as reader:
            process = subprocess.Popen(command, cwd=logs, stdout=handle,
                                       stderr=subprocess.STDOUT)
            partial = b""
            while True:
                pid, status, usage = os.wait4(process.pid, os.WNOHANG)
                if pid:
                    break

                # Look at the lines written since the last look, whole lines only
                text = partial + reader.read()
                complete, _, partial = text.rpartition(b"\n")
                found = FAILED_CHECK.search(complete)
                if found and failed_check is None:
                    failed_check = found.group(0).decode(errors="replace").strip()
                    process.kill()
                elif time.time() > deadline and not timed_out:
                    timed_out = True
                    process.kill()
                time.sleep(POLL_SECONDS)
    finally:
        pool.release(token)
    elapsed = time.time() - start
    cpu = usage.ru_utime + usage.ru_stime
    code = os.waitstatus_to_exitcode(status)
    timed_out = timed_out or (code == -signal.SIGXCPU and failed_check is None)
    if timed_out:
        reason = f"time-out after {cpu:.0f} CPU s and {elapsed:.0f} s (limit {args.timeout} CPU s)"
        with open(log, "a") as handle:
            handle.write(f"\nmutants: {reason}\n")
        return False, reason, elapsed, cpu
    if failed_check is not None:
        with open(log, "a") as handle:
            handle.write(f"\nmutants: stopped at the first failed check\n")
        return False, f"stopped at the first failed check: {failed_check}", elapsed, cpu

    # Judge a run that ended by itself as the test runner does
    passed, reason = suite.judge(name, config, log.read_text(errors="replace"), code)
    return passed, reason, elapsed, cpu


def run_mutant(row, number, suite, base_command, clean, build_dir, pool, tally):
    """Build one mutant for its test's configuration, run the test and name the outcome."""
    name, config, seed = parse_test(row)
    work = Path(build_dir) / f"m{row['id']}"
    if work.exists():
        shutil.rmtree(work)
    out = work / config
    out.mkdir(parents=True)
    copy = mutate(row, number, work)

    # Point the build at the mutated copy and at the mutant's own output folder. Every
    # other source keeps its path, so the C++ generated for unchanged code stays the same
    # and comes from the compiler cache.
    original = str(ROOT / row["file"])
    clean_out = str(suite.build_folder(suite.args(Path(build_dir) / "clean", 0), config))
    command = []
    swapped = 0
    for token in base_command:
        if token == original:
            token = str(copy)
            swapped += 1
        elif token == clean_out or token.startswith(clean_out + "/"):
            token = str(out) + token[len(clean_out):]
        command.append(token)
    if swapped != 1:
        return "error", f"{row['file']} is not a source of the {config} build", 0.0, 0.0

    ok, build_time, detail, (verilate_cpu, compile_cpu), uncached = run_build(
        command, out, pool, suite, reference=clean_out)
    tally.add("mutant verilate", verilate_cpu)
    tally.add("mutant compile", compile_cpu)
    if uncached:
        print(f"mutant {row['id']}: generated headers differ from the clean build's, so it "
              f"compiles at -O0 ({compile_cpu:.0f} CPU s)", flush=True)
    cpu = verilate_cpu + compile_cpu
    if not ok:
        return "build-error", detail, build_time, cpu

    plusargs = list(suite.plusargs(name, config, seed))
    cycles, clean_cpu = clean
    if cycles is not None:
        limit = max(WATCHDOG_FACTOR * cycles, cycles + WATCHDOG_FLOOR)
        plusargs.append(f"{suite.watchdog_plusarg}={limit}")
    args = suite.args(work, max(600, int(20 * clean_cpu)))
    (work / "logs").mkdir(exist_ok=True)
    passed, reason, run_time, run_cpu = run_to_first_failure(
        suite, (name, config, seed, plusargs), args, pool)
    tally.add("mutant runs", run_cpu)
    total = build_time + run_time
    cpu += run_cpu
    if passed:
        return "survived", "", total, cpu
    if reason.startswith("time-out"):
        return "timeout", f"{reason}, which is no kill", total, cpu
    return "killed", reason, total, cpu


def run(args):
    start = time.time()
    table = read_table()
    block_rows = [row for row in table if block_of(row["unit"]) == args.block]
    rows = [row for row in block_rows if (not args.ids or row["id"] in args.ids)
            and (not args.units or row["unit"] in args.units)]
    waived = [row["id"] for row in block_rows if row["waiver"]]
    print(f"mutants: {len(rows)} rows of the {len(block_rows)} of block {args.block}, waived "
          f"rows: {', '.join(waived) or 'none'}", flush=True)
    if len(waived) > MAX_WAIVED:
        print(f"mutants: FAILED, {len(waived)} rows are waived and at most {MAX_WAIVED} may be")
        return 1
    if not shutil.which("ccache"):
        print("mutants: ccache not found, so every mutant compiles in full", flush=True)
    runner = load_runner()
    suite = SUITES[args.block]()
    build_dir = Path(args.build_dir).resolve()
    build_dir.mkdir(parents=True, exist_ok=True)
    os.environ.setdefault("CCACHE_DIR", str(build_dir / "ccache"))
    os.environ["CCACHE_BASEDIR"] = str(build_dir)
    os.environ["CCACHE_NOHASHDIR"] = "1"

    # Find each row's line
    outcomes = {}
    places = {}
    for row in rows:
        if row["test"] == "unassigned":
            outcomes[row["id"]] = ("error", "no test assigned")
            continue
        number, state, detail = locate(row)
        if state:
            outcomes[row["id"]] = (state, detail)
            continue
        places[row["id"]] = number
        if detail:
            print(f"mutant {row['id']}: {detail}", flush=True)
    active = [row for row in rows if row["id"] in places]
    configs = sorted({parse_test(row)[1] for row in active})
    tests = sorted({parse_test(row) for row in active})

    # Build each configuration without a mutant, which also fills the compiler cache, and
    # check that every named test passes there. A test's mutants are queued as soon as its
    # clean run passes.
    clean_args = suite.args(build_dir / "clean", 900)
    (clean_args.build_dir / "logs").mkdir(parents=True, exist_ok=True)
    commands = {config: suite.command(config, clean_args) for config in configs}
    pool = runner.JobServer(build_dir, max(1, args.jobs))
    slots = f"{args.jobs} job slots" if pool.owned else "the caller's job slots"
    print(f"mutants: clean builds of {', '.join(configs)}, then every mutant, with {slots}",
          flush=True)

    tally = CpuTally()

    def clean_build(config):
        # Build the dispatch of every test that a row names on this configuration, so that
        # each mutant of the configuration shares the clean build's C++ for unchanged code.
        # A mutant build reads the generated sources of its clean build.
        names = {name for name, test_config, _ in tests if test_config == config}
        problems = suite.prepare(config, clean_args, names)
        if problems:
            print(f"clean build {config}: FAILED: {'; '.join(problems)}", flush=True)
            return False
        ok, seconds, detail, (verilate_cpu, compile_cpu), _ = run_build(
            commands[config], suite.build_folder(clean_args, config), pool, suite)
        tally.add("clean verilate", verilate_cpu)
        tally.add("clean compile", compile_cpu)
        print(f"clean build {config}: {'ok' if ok else 'FAILED: ' + detail} ({seconds:.0f} s, "
              f"verilate {verilate_cpu:.0f} CPU s, compile {compile_cpu:.0f} CPU s)", flush=True)
        return ok

    def clean_run(key):
        name, config, seed = key
        passed, reason, elapsed, cpu = suite.clean_run(key, clean_args, pool)
        tally.add("clean runs", cpu)
        log = clean_args.build_dir / "logs" / f"{name}.{config}.{seed}.log"
        cycles = suite.cycles(log)
        if passed and cycles is None and config not in suite.units:
            passed, reason = False, "no cycle count printed"
        note = f", {cycles} cycles" if cycles is not None else ""
        print(f"clean run {name}:{config}:{seed}: {'pass' if passed else 'FAILED: ' + reason} "
              f"({elapsed:.1f} s, {cpu:.1f} CPU s{note})", flush=True)
        return passed, (cycles, cpu)

    # Threads mostly wait for slots of the pool, which is what limits the load
    try:
        with concurrent.futures.ThreadPoolExecutor(max_workers=len(active) + len(tests)
                                                   + len(configs) or 1) as threads:
            builds = {threads.submit(clean_build, config): config for config in configs}
            clean = {}
            mutants = {}
            pending = set(builds)
            while pending:
                done, pending = concurrent.futures.wait(
                    pending, return_when=concurrent.futures.FIRST_COMPLETED)
                for future in done:
                    if future in builds:
                        config = builds[future]
                        ok = future.result()
                        for key in (key for key in tests if key[1] == config):
                            if ok:
                                job = threads.submit(clean_run, key)
                                clean[job] = key
                                pending.add(job)
                            else:
                                for row in (r for r in active if parse_test(r) == key):
                                    outcomes[row["id"]] = ("error",
                                                           f"the clean {config} build fails")
                        continue
                    if future in clean:
                        key = clean[future]
                        passed, measured = future.result()
                        for row in (r for r in active if parse_test(r) == key):
                            if not passed:
                                outcomes[row["id"]] = ("error",
                                                       "the test fails without the mutant")
                                continue
                            job = threads.submit(run_mutant, row, places[row["id"]], suite,
                                                 commands[key[1]], measured, build_dir, pool,
                                                 tally)
                            mutants[job] = row
                            pending.add(job)
                        continue
                    row = mutants[future]
                    state, detail, seconds, cpu = future.result()
                    outcomes[row["id"]] = (state, detail)
                    print(f"mutant {row['id']} done: {state} ({seconds:.0f} s, {cpu:.0f} CPU s)",
                          flush=True)
                    if state == "killed" and not args.keep:
                        shutil.rmtree(build_dir / f"m{row['id']}", ignore_errors=True)
    finally:
        pool.close()

    # Print one line per row, then the verdict
    print("mutants: results", flush=True)
    failures = 0
    counts = {}
    for row in rows:
        state, detail = outcomes[row["id"]]
        counts[state] = counts.get(state, 0) + 1
        tag = ""
        if state == "survived" and row["waiver"]:
            tag = f" (waived: {row['waiver']})"
        elif state != "killed":
            failures += 1
        place = f"{row['file']}:{places.get(row['id'], row['line'])}"
        text = f": {detail}" if detail else ""
        print(f"mutant {row['id']:>2} {place} {row['test']}: {state}{tag}{text}")
    tally.report()
    summary = ", ".join(f"{count} {state}" for state, count in sorted(counts.items()))
    verdict = "FAILED" if failures else "ok"
    print(f"mutants: {verdict}, {summary}, {failures} not accepted, "
          f"{time.time() - start:.0f} s", flush=True)
    return 1 if failures else 0


def renumber(args):
    """Write the line that each row's old text now sits on back into the table."""
    rows = read_table()
    moved = 0
    for row in rows:
        number, state, detail = locate(row)
        if state:
            print(f"mutant {row['id']}: {state}: {detail}")
        elif detail:
            print(f"mutant {row['id']}: {detail}")
            row["line"] = str(number)
            moved += 1
    write_table(rows)
    print(f"renumber: {moved} rows moved")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw", help="add rows drawn with shuf")
    draw_parser.add_argument("--seed", required=True)
    draw_parser.add_argument("--block", choices=list(BLOCKS), default="mbist")
    draw_parser.add_argument("--units", nargs="*")
    run_parser = sub.add_parser("run", help="run every row against its test")
    run_parser.add_argument("--block", choices=list(BLOCKS), default="mbist")
    run_parser.add_argument("--build-dir", default=str(ROOT / "build" / "mutants"))
    run_parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    run_parser.add_argument("--units", nargs="*")
    run_parser.add_argument("--ids", nargs="*", help="run only these rows")
    run_parser.add_argument("--keep", action="store_true", help="keep the killed mutants' builds")
    sub.add_parser("renumber", help="store the new line of each row whose line moved")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    if args.command == "renumber":
        return renumber(args)
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
