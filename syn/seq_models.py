#!/usr/bin/env python3
"""Behavioural Verilator models of the ASAP7 sequential cells."""

import re
import sys

# Verilator turns the sequential UDPs of the library models into blocking assignments in
# one clocked process, and in a large netlist it can order a flop ahead of the flop that
# reads its Q, so data skips a stage. These models use nonblocking assignments instead.
# Each cell family keeps the function of its UDP table (asynchronous set wins over reset).
# One case differs. When SETN is released while RESETN is still low, the library flop goes
# high at once, and this model stays low until the next clock edge. The layout
# netlist ties one of the two pins high on every such flop, so the case cannot occur there.
TEMPLATES = [
    (
        r"DFFHQNx\d+",
        "(output logic QN, input logic D, input logic CLK);\n"
        "  always @(posedge CLK) QN <= !D;",
    ),
    (
        r"DFFHQx\d+",
        "(output logic Q, input logic D, input logic CLK);\n"
        "  always @(posedge CLK) Q <= D;",
    ),
    (
        r"DFFLQNx\d+",
        "(output logic QN, input logic D, input logic CLK);\n"
        "  always @(negedge CLK) QN <= !D;",
    ),
    (
        r"DFFLQx\d+",
        "(output logic Q, input logic D, input logic CLK);\n"
        "  always @(negedge CLK) Q <= D;",
    ),
    (
        r"SDFHx\d+",
        "(output logic QN, input logic D, input logic SE, input logic SI, input logic CLK);\n"
        "  always @(posedge CLK) QN <= !(SE ? SI : D);",
    ),
    (
        r"SDFLx\d+",
        "(output logic QN, input logic D, input logic SE, input logic SI, input logic CLK);\n"
        "  always @(negedge CLK) QN <= !(SE ? SI : D);",
    ),
    (
        r"DFFASRHQNx\d+",
        "(output logic QN, input logic D, input logic RESETN, input logic SETN,\n"
        "    input logic CLK);\n"
        "  always @(posedge CLK or negedge RESETN or negedge SETN)\n"
        "    if (!SETN) QN <= 1'b0;\n"
        "    else if (!RESETN) QN <= 1'b1;\n"
        "    else QN <= !D;",
    ),
    (
        r"DHLx\d+",
        "(output logic Q, input logic D, input logic CLK);\n"
        "  always_latch if (CLK) Q <= D;",
    ),
    (
        r"DLLx\d+",
        "(output logic Q, input logic D, input logic CLK);\n"
        "  always_latch if (!CLK) Q <= D;",
    ),
    (
        r"ICGx\w+",
        "(output logic GCLK, input logic ENA, input logic SE, input logic CLK);\n"
        "  logic enable;\n"
        "  always_latch if (!CLK) enable <= ENA || SE;\n"
        "  assign GCLK = CLK && enable;",
    ),
]


def main():
    if len(sys.argv) != 3:
        print("usage: seq_models.py LIBRARY_SEQ.v OUT.sv", file=sys.stderr)
        return 2
    with open(sys.argv[1]) as handle:
        names = re.findall(r"^module\s+(\w+)_ASAP7_75t_R\b", handle.read(), re.M)
    if not names:
        print(f"seq models: FAILED, no cells in {sys.argv[1]}")
        return 1

    # Match every library cell to a family, an unknown cell stops the build
    models = []
    for name in names:
        body = next(
            (text for pattern, text in TEMPLATES if re.fullmatch(pattern, name)), None
        )
        if body is None:
            print(f"seq models: FAILED, no model for {name}")
            return 1
        models.append(f"module {name}_ASAP7_75t_R {body}\nendmodule\n")

    with open(sys.argv[2], "w") as handle:
        handle.write("// ASAP7 sequential cells for Verilator\n\n" + "\n".join(models))
    print(f"seq models: {len(models)} cells written to {sys.argv[2]}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
