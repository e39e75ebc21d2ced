#!/usr/bin/env python3
"""Turn the macros of the C register header into SystemVerilog constants."""

import argparse
import re
import shutil
import subprocess
import sys
from pathlib import Path

TESTBENCH = Path(__file__).resolve().with_name("tb_rl_regs.sv")
PACKAGE = "rl_regs_header_pkg"

# Macros that are not compared, with the reason
NOT_COMPARED = {
    "RL_REGS_H": "include guard, not a register fact",
}

# Every other macro and how its constants are drawn from it:
#   value        the macro itself
#   table N      the macro of index 0 to N-1, as an array
#   field W      an extractor of a W-bit word: the mask of the bits it reads (_FIELD) and its
#                result for an all-ones word (_ONES)
#   fields W N   an extractor with an index (v, k): _FIELD and _ONES for k = 0 to N-1
#   insert       a word builder: for each argument, the bits that all-ones in it sets
#                (_<ARGUMENT>_FIELD, or _FIELD for a single argument), and the word with
#                every argument 0 (_BASE)
#   inserts N    a builder with an index (k, x): the bits that all-ones x sets, k = 0 to N-1
PROBES = {
    # Offsets
    "RL_ID": "value",
    "RL_BUILD": "value",
    "RL_CTRL": "value",
    "RL_CMD": "value",
    "RL_ABORT": "value",
    "RL_STATUS": "value",
    "RL_CSTAT": "value",
    "RL_CSTAT_POP": "value",
    "RL_ERROR": "value",
    "RL_IRQ_STATUS": "value",
    "RL_IRQ_ENABLE": "value",
    "RL_BUDGET": "value",
    "RL_WATCHDOG": "value",
    "RL_HOLD_TIMEOUT": "value",
    "RL_PAUSE": "value",
    "RL_PROG_LEN": "value",
    "RL_LOG_COUNT": "value",
    "RL_DROP_COUNT": "value",
    "RL_LOG_POP": "value",
    "RL_LOG_LO": "value",
    "RL_LOG_HI": "value",
    "RL_LOG_VALID": "value",
    "RL_FAIL_LO": "value",
    "RL_FAIL_HI": "value",
    "RL_TESTED_LO": "value",
    "RL_TESTED_HI": "value",
    "RL_VERDICT": "table 8",
    "RL_REPAIR_SEL": "value",
    "RL_REPAIR_LO": "value",
    "RL_REPAIR_HI": "value",
    "RL_FUSE_STATUS": "value",
    "RL_IMAGE_INDEX": "value",
    "RL_IMAGE_DATA": "value",
    "RL_IMAGE_LEN": "value",
    "RL_SPARE_DEFECT": "value",
    "RL_LANE": "table 64",
    "RL_UCODE_OPS": "table 32",
    "RL_UCODE_CTL": "table 32",

    # Reset values and masks
    "RL_BUDGET_RESET": "value",
    "RL_WATCHDOG_RESET": "value",
    "RL_HOLD_TIMEOUT_RESET": "value",
    "RL_PAUSE_RESET": "value",
    "RL_PROG_LEN_RESET": "value",
    "RL_BUDGET_MASK": "value",
    "RL_HOLD_TIMEOUT_MASK": "value",
    "RL_PAUSE_MASK": "value",
    "RL_PROG_LEN_MASK": "value",
    "RL_REPAIR_SEL_MASK": "value",
    "RL_IMAGE_INDEX_MASK": "value",
    "RL_LOG_COUNT_MASK": "value",
    "RL_IMAGE_LEN_MASK": "value",

    # Register fields
    "RL_ID_MAGIC": "value",
    "RL_ID_VERSION_1": "value",
    "RL_ID_MAGIC_OF": "field 32",
    "RL_ID_VERSION": "field 32",
    "RL_ID_HAS_BIRA": "value",
    "RL_ID_HAS_SERIAL": "value",
    "RL_ID_HAS_TAP": "value",
    "RL_BUILD_NUM_MEM": "field 32",
    "RL_BUILD_NUM_SLOT": "field 32",
    "RL_BUILD_FIFO_DEPTH": "field 32",
    "RL_BUILD_UCODE_DEPTH": "field 32",
    "RL_CTRL_STREAM": "value",
    "RL_ABORT_GO": "value",
    "RL_STATUS_RUNNING": "value",
    "RL_STATUS_QUEUED": "field 32",
    "RL_STATUS_LOCKED": "value",
    "RL_STATUS_CSTAT": "value",
    "RL_STATUS_LOG": "value",
    "RL_STATUS_OVERFLOW": "value",
    "RL_STATUS_POWER_ON_DONE": "value",
    "RL_STATUS_POWER_ON_RUNNING": "value",
    "RL_CSTAT_SEQ": "field 32",
    "RL_CSTAT_OPCODE": "field 32",
    "RL_CSTAT_SOURCE": "field 32",
    "RL_CSTAT_VALID": "value",
    "RL_CSTAT_CODE": "field 32",
    "RL_SOURCE_APB": "value",
    "RL_SOURCE_TAP": "value",
    "RL_SOURCE_POWER_ON": "value",
    "RL_POWER_ON_ROUNDS": "value",
    "RL_POWER_ON_STEPS": "value",
    "RL_POWER_ON_STEPS_NO_BIRA": "value",
    "RL_ERROR_CODE": "field 32",
    "RL_ERROR_COUNT": "field 32",
    "RL_LOG_VALID_HELD": "value",
    "RL_IRQ_COMPLETION": "value",
    "RL_IRQ_REJECTION": "value",
    "RL_IRQ_OVERFLOW": "value",
    "RL_LANE_GROUP": "insert",
    "RL_LANE_ENABLE": "value",
    "RL_LANE_WEIGHT": "insert",
    "RL_LANE_GROUP_OF": "field 32",
    "RL_LANE_WEIGHT_OF": "field 32",
    "RL_VERDICT_OF": "fields 32 8",

    # Commands and status codes
    "RL_OP_RUN": "value",
    "RL_OP_FUSE_LOAD": "value",
    "RL_OP_REPAIR_APPLY": "value",
    "RL_OP_CLEAR_LOG": "value",
    "RL_OP_SOFT_RESET": "value",
    "RL_PROG_UCODE": "value",
    "RL_PROG_MARCH_C": "value",
    "RL_PROG_DIAG_RS": "value",
    "RL_CMD_RUN": "insert",
    "RL_CMD_FUSE_LOAD": "value",
    "RL_CMD_APPLY": "insert",
    "RL_CMD_CLEAR_LOG": "value",
    "RL_CMD_SOFT_RESET": "value",
    "RL_ST_OK": "value",
    "RL_ST_ABORTED": "value",
    "RL_ST_TIMEOUT": "value",
    "RL_ST_SKIPPED": "value",
    "RL_ST_FUSE_CRC": "value",
    "RL_ST_FUSE_HEADER": "value",
    "RL_ST_FUSE_RANGE": "value",
    "RL_ST_FUSE_NO_ACK": "value",
    "RL_ST_VERIFY_FAIL": "value",
    "RL_ST_NO_FUSE_IMAGE": "value",
    "RL_ST_BAD_OPCODE": "value",
    "RL_ST_RESERVED_SET": "value",
    "RL_ST_BAD_GROUP": "value",
    "RL_ST_BAD_PROGRAM": "value",
    "RL_ST_OVER_BUDGET": "value",
    "RL_ST_MIXED_GROUP": "value",
    "RL_ST_NO_FEATURE": "value",
    "RL_ST_QUEUE_FULL": "value",
    "RL_ST_LOCKED": "value",
    "RL_ST_BAD_ADDRESS": "value",

    # Microcode
    "RL_UOP_NONE": "value",
    "RL_UOP_R0": "value",
    "RL_UOP_R1": "value",
    "RL_UOP_W0": "value",
    "RL_UOP_W1": "value",
    "RL_UOP_DR0": "value",
    "RL_UOP_DR1": "value",
    "RL_UOP_PAUSE": "value",
    "RL_UOPS": "inserts 8",
    "RL_ORDER_UP": "value",
    "RL_ORDER_DOWN": "value",
    "RL_ORDER_EITHER": "value",
    "RL_SCHEME_FAST_COL": "value",
    "RL_SCHEME_FAST_ROW": "value",
    "RL_SCHEME_COMPLEMENT": "value",
    "RL_BG_SOLID": "value",
    "RL_BG_CHECKER": "value",
    "RL_BG_ROW_STRIPE": "value",
    "RL_BG_COL_STRIPE": "value",
    "RL_BG_BIT_INDEX": "value",
    "RL_UCTL": "insert",

    # Fail record
    "RL_REC_MEMORY": "field 64",
    "RL_REC_ADDRESS": "field 64",
    "RL_REC_BIT": "field 64",
    "RL_REC_ELEMENT": "field 64",
    "RL_REC_OPERATION": "field 64",
    "RL_REC_BG_SELECT": "field 64",
    "RL_REC_BG_CODE": "field 64",
    "RL_REC_SECOND": "field 64",
    "RL_REC_RIGHT": "field 64",
    "RL_REC_SERIAL": "field 64",
    "RL_REC_CLASS": "field 64",
    "RL_REC_SUSPECT": "field 64",
    "RL_REC_REPEAT": "field 64",
    "RL_CLASS_NONE": "value",
    "RL_CLASS_STABLE": "value",
    "RL_CLASS_INTERMITTENT": "value",
    "RL_CLASS_RETEST_ONLY": "value",

    # Repair word, spare flags and eFuse image
    "RL_REPAIR_ROW0": "field 64",
    "RL_REPAIR_ROW0_EN": "field 64",
    "RL_REPAIR_ROW1": "field 64",
    "RL_REPAIR_ROW1_EN": "field 64",
    "RL_REPAIR_COL0": "field 64",
    "RL_REPAIR_COL0_EN": "field 64",
    "RL_REPAIR_COL1": "field 64",
    "RL_REPAIR_COL1_EN": "field 64",
    "RL_DEFECT_ROW0": "value",
    "RL_DEFECT_ROW1": "value",
    "RL_DEFECT_COL0": "value",
    "RL_DEFECT_COL1": "value",
    "RL_FUSE_STATUS_VALID": "value",
    "RL_FUSE_MAGIC": "value",
    "RL_FUSE_VERSION_1": "value",
    "RL_FUSE_VERSION_2": "value",
    "RL_FUSE_HEADER": "insert",
    "RL_FUSE_WORD_A": "insert",
    "RL_FUSE_WORD_B": "insert",
    "RL_FUSE_WORD_C": "insert",

    # Verdicts
    "RL_VERDICT_NOT_TESTED": "value",
    "RL_VERDICT_PASS": "value",
    "RL_VERDICT_REPAIRABLE": "value",
    "RL_VERDICT_UNREPAIRABLE": "value",
    "RL_VERDICT_INCOMPLETE": "value",
    "RL_VERDICT_FAIL": "value",
    "RL_VERDICT_UNCONFIRMED": "value",

    # TAP
    "RL_TAP_IR_IDCODE": "value",
    "RL_TAP_IR_REGACC": "value",
    "RL_TAP_IR_BYPASS": "value",
    "RL_TAP_IDCODE": "value",
    "RL_REGACC_ADDR_LSB": "value",
    "RL_REGACC_WRITE_BIT": "value",
    "RL_REGACC_GO_BIT": "value",
    "RL_REGACC_COMPLETED_BIT": "value",
    "RL_REGACC_REJECTED_BIT": "value",
    "RL_REGACC_CORE_READY_BIT": "value",
    "RL_REGACC_PENDING_BIT": "value",
    "RL_REGACC_DISCARDED_BIT": "value",
}

# Words that the testbench writes into the design, built with the macros as software builds them
SAMPLES = {
    "H_SAMPLE_RUN": "RL_CMD_RUN(0x0085u, RL_PROG_DIAG_RS, 5u, 1u)",
    "H_SAMPLE_APPLY_MERGE": "RL_CMD_APPLY(1u)",
    "H_SAMPLE_LANE": "RL_LANE_GROUP(9u) | RL_LANE_ENABLE | RL_LANE_WEIGHT(6u)",
    "H_SAMPLE_UOPS":
        "RL_UOPS(0u, RL_UOP_R0) | RL_UOPS(1u, RL_UOP_W1) | RL_UOPS(2u, RL_UOP_DR1)"
        " | RL_UOPS(7u, RL_UOP_PAUSE)",
    "H_SAMPLE_UCTL": "RL_UCTL(RL_ORDER_DOWN, RL_SCHEME_COMPLEMENT, RL_BG_BIT_INDEX, 5u, 1u)",
    "H_SAMPLE_FUSE_HEADER": "RL_FUSE_HEADER(RL_FUSE_VERSION_2, 0x40u)",
}

DEFINE = re.compile(r"#\s*define\s+([A-Za-z_]\w*)(\(([^()]*)\))?(?:\s+(.*))?$")
COMMENT = re.compile(r"/\*.*?\*/|//[^\n]*", re.S)

C_PROLOGUE = """\
#include <stdint.h>
#include <stdio.h>
#include "HEADER"

static void emit(const char *name, uint64_t value)
{
  printf("  localparam longint unsigned %s = 64'h%llx;\\n", name, (unsigned long long)value);
}

int main(void)
{
  uint64_t mask;
  unsigned k;
  unsigned n;
"""


def fail(message):
    print(f"rl_regs_gen: error: {message}", flush=True)
    sys.exit(1)


def read_header(path):
    """Return the header's macros as name: (line, parameters or None). Any line that is not
    the include guard or a #define fails."""
    text = Path(path).read_text()

    # Blank out comments, keeping their line breaks
    text = COMMENT.sub(lambda m: "\n" * m.group(0).count("\n"), text)

    # Join continued lines
    lines = []
    start = None
    pending = ""
    for number, line in enumerate(text.split("\n"), 1):
        if start is None:
            start = number
        if line.rstrip().endswith("\\"):
            pending += line.rstrip()[:-1] + " "
            continue
        lines.append((start, (pending + line).strip()))
        pending = ""
        start = None

    macros = {}
    guard = None
    for number, line in lines:
        if not line:
            continue
        if guard is None and re.fullmatch(r"#\s*ifndef\s+RL_REGS_H", line):
            guard = number
            continue
        if re.fullmatch(r"#\s*endif", line) and guard is not None:
            continue
        match = DEFINE.fullmatch(line)
        if not match:
            fail(f"{path}:{number}: unparsed line: {line}")
        name = match.group(1)
        if name in macros:
            fail(f"{path}:{number}: {name} is defined twice")
        parameters = None
        if match.group(2) is not None:
            parameters = [p.strip() for p in match.group(3).split(",") if p.strip()]
        macros[name] = (number, parameters)
    return macros


def constant_name(macro):
    return "H_" + macro[len("RL_"):]


def probe_code(macro, parameters, kind):
    """Return the C statements that print the constants of one macro, and their names."""
    words = kind.split()
    name = constant_name(macro)
    arity = {"value": 0, "table": 1, "field": 1, "fields": 2, "inserts": 2}
    if words[0] in arity:
        if (parameters is None) != (arity[words[0]] == 0) \
                or (parameters is not None and len(parameters) != arity[words[0]]):
            fail(f"{macro} takes {parameters} arguments, its probe '{kind}' needs "
                 f"{arity[words[0]]}")
    elif parameters is None:
        fail(f"{macro} takes no arguments, its probe '{kind}' needs some")

    if words[0] == "value":
        return [f'  emit("{name}", (uint64_t)({macro}));'], [name]

    if words[0] == "table":
        count = int(words[1])
        code = [f'  printf("  localparam longint unsigned {name}[{count}] = \'{{");',
                f"  for (n = 0; n < {count}u; n++)",
                f'    printf("%s64\'h%llx", n ? ", " : "", (unsigned long long)({macro}(n)));',
                '  printf("};\\n");']
        return code, [name]

    if words[0] in ("field", "fields"):
        width = int(words[1])
        one = "(uint32_t)1u" if width == 32 else "(uint64_t)1u"
        ones = "~(uint32_t)0u" if width == 32 else "~(uint64_t)0u"
        if words[0] == "field":
            return [
                "  mask = 0;",
                f"  for (k = 0; k < {width}u; k++)",
                f"    if ({macro}({one} << k)) mask |= (uint64_t)1u << k;",
                f'  emit("{name}_FIELD", mask);',
                f'  emit("{name}_ONES", (uint64_t)({macro}({ones})));',
            ], [f"{name}_FIELD", f"{name}_ONES"]
        count = int(words[2])
        code = []
        names = []
        for index in range(count):
            code += [
                "  mask = 0;",
                f"  for (k = 0; k < {width}u; k++)",
                f"    if ({macro}({one} << k, {index}u)) mask |= (uint64_t)1u << k;",
                f'  emit("{name}_FIELD_{index}", mask);',
                f'  emit("{name}_ONES_{index}", (uint64_t)({macro}({ones}, {index}u)));',
            ]
            names += [f"{name}_FIELD_{index}", f"{name}_ONES_{index}"]
        return code, names

    if words[0] == "inserts":
        count = int(words[1])
        code = []
        names = []
        for index in range(count):
            code.append(f'  emit("{name}_FIELD_{index}", (uint64_t)({macro}({index}u, '
                        f'~(uint32_t)0u)));')
            names.append(f"{name}_FIELD_{index}")
        return code, names

    if words[0] == "insert":
        zeros = ", ".join("0u" for _ in parameters)
        code = [f'  emit("{name}_BASE", (uint64_t)({macro}({zeros})));']
        names = [f"{name}_BASE"]
        for index, parameter in enumerate(parameters):
            arguments = ", ".join("~(uint32_t)0u" if i == index else "0u"
                                  for i in range(len(parameters)))
            field = f"{name}_FIELD" if len(parameters) == 1 \
                else f"{name}_{parameter.upper()}_FIELD"
            code.append(f'  emit("{field}", (uint64_t)({macro}({arguments})) '
                        f'& ~(uint64_t)({macro}({zeros})));')
            names.append(field)
        return code, names

    fail(f"{macro}: unknown probe '{kind}'")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("header", help="C register header")
    parser.add_argument("output", help="SystemVerilog package to write")
    parser.add_argument("--testbench", default=TESTBENCH,
                        help="testbench that must use every constant")
    args = parser.parse_args()
    header = Path(args.header).resolve()
    output = Path(args.output).resolve()
    folder = output.parent
    folder.mkdir(parents=True, exist_ok=True)
    output.unlink(missing_ok=True)

    # Match the header's macros with the table
    if not header.is_file():
        fail(f"{args.header}: no such header")
    macros = read_header(header)
    print(f"rl_regs_gen: {len(macros)} macros in {args.header}", flush=True)
    unlisted = [m for m in macros if m not in PROBES and m not in NOT_COMPARED]
    stale = [m for m in list(PROBES) + list(NOT_COMPARED) if m not in macros]
    for name in unlisted:
        print(f"rl_regs_gen: error: {name} (line {macros[name][0]}) is neither compared nor "
              "listed as not compared", flush=True)
    for name in stale:
        print(f"rl_regs_gen: error: {name} is listed but not in the header", flush=True)
    if unlisted or stale:
        fail(f"{len(unlisted)} unlisted and {len(stale)} missing macros")
    for name, reason in NOT_COMPARED.items():
        print(f"rl_regs_gen: not compared: {name}: {reason}", flush=True)

    # Write the probe program
    code = [C_PROLOGUE.replace("HEADER", str(header))]
    names = []
    for macro, kind in PROBES.items():
        statements, produced = probe_code(macro, macros[macro][1], kind)
        code += statements
        names += produced
    for name, expression in SAMPLES.items():
        code.append(f'  emit("{name}", (uint64_t)({expression}));')
        names.append(name)
    code.append("  return 0;\n}\n")
    source = folder / "rl_regs_probe.c"
    source.write_text("\n".join(code))

    # Compile it as C99 without warnings, and run it
    compiler = shutil.which("gcc")
    if not compiler:
        fail("gcc not found")
    binary = folder / "rl_regs_probe"
    binary.unlink(missing_ok=True)
    print(f"rl_regs_gen: compiling {source.name} with {compiler}", flush=True)
    result = subprocess.run([compiler, "-std=c99", "-pedantic", "-Wall", "-Wextra", "-Werror",
                             "-O0", "-o", str(binary), str(source)],
                            capture_output=True, text=True)
    if result.returncode != 0:
        print(result.stdout + result.stderr, flush=True)
        fail(f"the probe of {header.name} does not compile")
    result = subprocess.run([str(binary)], capture_output=True, text=True)
    if result.returncode != 0:
        fail(f"the probe of {header.name} exited with {result.returncode}")
    printed = re.findall(r"localparam longint unsigned (\w+)", result.stdout)
    if printed != names:
        fail("the probe printed other constants than it was written for")

    # Every constant must be used by the testbench
    bench = COMMENT.sub("", Path(args.testbench).read_text())
    unused = [n for n in names if not re.search(rf"\b{n}\b", bench)]
    if unused:
        fail(f"constants not used by {Path(args.testbench).name}: {', '.join(unused)}")

    output.write_text(f"// Register header constants\n\npackage {PACKAGE};\n"
                      + result.stdout + f"endpackage : {PACKAGE}\n")
    print(f"rl_regs_gen: {len(PROBES)} macros compared, {len(NOT_COMPARED)} not compared, "
          f"{len(names)} constants written to {output.name}", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
