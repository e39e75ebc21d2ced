# Reedling-MBIST

Reedling-MBIST is a memory built-in self-test, diagnosis and repair controller for up to 64
embedded SRAMs, written in SystemVerilog. It runs march programs of up to 32 elements on groups
of memories in lockstep, with double reads for deceptive read-destructive faults, logs every
failing cell in a deduplicating fail log, analyses redundancy over two spare rows and two spare
columns per memory, and applies soft repairs from an eFuse image and from its own analysis.

```
 APB4 ──┐                                              ┌── fail-record stream
 TAP ───┤ rl_access ── commands, configuration ─ rl_sched (groups, tokens,
        │  registers, TAP DR + handshake,          lane routing, address
        │  command queue, microcode,               counters, masking)
        │  status, log readout        │                 │ one op per lane
        │      │ microcode            │                 │
        │      └────── rl_seq x NUM_SLOT (march engines)
        │                                               │
        │                               rl_collar x NUM_MEM ── SRAM x NUM_MEM
        │                                     │ read data, 2 register stages
        │                               rl_ora (compare lanes, retest classes,
        │                                     │  lane queues, dedup fail FIFO)
 eFuse ─┴─ rl_repair ── repair chain ──▶ collars     │ fail events
              │  merge ◀── allocations ── rl_bira ◀──┘
```

## Features

- APB4 slave and IEEE 1149.1 TAP with a register-access data register, one register space.
- Command validation at write time, a 4-deep command queue, one completion record per accepted
  command, abort, run watchdog and a configuration lock while commands are pending.
- March programs from microcode (32 elements of up to 8 operations: r0, r1, w0, w1, dr0, dr1,
  pause) or from the built-in March C- and DiagRSMarch with double reads.
- Up, down and either orders, fast-column, fast-row and address-complement schemes, solid,
  checkerboard, row stripe, column stripe and bit-index backgrounds on physical parity.
- Up to 8 groups at once under a power-token budget, with shallower and narrower memories of a
  group masked so that every memory sees each of its addresses exactly once per element.
- Parallel and bidirectional serial collars, read data pipelined in two stages.
- Retest of failing reads with stable, intermittent and retest-only classes.
- A 64-entry fail log that merges identical failures, counts every dropped observation, drains
  to a record stream or through per-source holding registers, and can hold the groups when full.
- Built-in redundancy analysis (online must-repair, pivoting at group end), per-memory verdicts.
- eFuse image load with CRC-32, merge with new repairs, soft-repair chain shift and verify, and
  a power-on sequence started by `autostart`.
- Build parameters remove rl_bira, the serial collar or the TAP.

The interface is specified in `doc/interface.rst`, the review of the plan is in
`doc/design_review.rst`, and software sees the block through `sw/rl_regs.h`.

## Layout

| folder | content |
| --- | --- |
| `rtl/` | RTL by unit, file lists per build (`rl_default.f`, `rl_no_bira.f`, `rl_no_serial.f`, `rl_no_tap.f`) and the bound checkers (`rl_checkers.f`) |
| `dv/` | testbench (`tb/`), reference model and behavioural SRAMs (`model/`), tests and test list (`tests/`), unit testbenches (`unit/`), runner (`run/`) |
| `formal/` | SymbiYosys harnesses |
| `syn/` | synthesis and layout scripts, constraints, layout wrapper |
| `doc/` | specification and review table |
| `sw/` | register header |

## Running the checks

The checks need Verilator 5, slang, Yosys with read_slang and SymbiYosys. CI runs
`bash .ci/run`, which installs the system packages it uses and then runs the check command:

```
make lint elab test mutants
```

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on every shipped build, checkers included. Waivers are in `lint/verilator_waivers.vlt`, each with its reason |
| `make elab` | Yosys reads every shipped build and fails on a latch, a combinational loop, an undriven or a multiply driven net |
| `make test` | builds each testbench configuration and unit testbench with Verilator and runs `dv/tests/test_list.txt`; ends with `N passed, N failed` |
| `make formal` | SymbiYosys proofs (not in CI yet, see below) |
| `make mutants` | builds each deliberate test bug of `dv/mutants/mutants.tsv` from a copy of its file, runs the row's test on it and prints one line per row (killed, survived, gone, build-error); fails on a survivor without a waiver, a build error, a gone row or a test that fails without the mutant. Needs ccache to finish in CI time |
| `make synth` | full-size synthesis for ASAP7 and slow-corner timing with OpenSTA |
| `make pnr` | OpenROAD flow on the reduced build of `syn/rl_pnr_top.sv` |

## Measured results

| item | target | result | measured by |
| --- | --- | --- | --- |
| bad commands | error status within 64 cycles | worst case 4 cycles (APB commands) | `make test` (`cmd_malformed`) |
| test time | model count plus at most 2 cycles per element boundary per group | every measured group equals the model count exactly, with 0 cycles at each boundary (for example 753,664 cycles for a group holding a 16,384-word memory) | `make test` (`test_time`) |
| diagnosis | at least 98% of at least 2,000 single and double fault injections match the model | 2,016 of 2,016 match (100%) over 15 fault types | `make test` (`diagnosis_campaign`) |
| repair, through the top level | 0 false repairable, at least 97% of repairable maps repaired | 5,016 maps, 3,117 repairable by exhaustive search, 3,117 repaired (pass March C- again after the merged apply), 0 false repairable | `make test` (`repair_campaign`) |
| repair, analysis alone | 0 false repairable, at least 97% of repairable maps repaired | 5,001 maps, 2,956 repairable by exhaustive search, 2,956 repaired, 0 false repairable | `make test` (unit test `bira`, seed 1) |
| lint | clean on every build | clean on default, no_bira, no_serial, no_tap | `make lint` |
| elaboration | no latch, loop or bad net | clean on every build | `make elab` |
| layout, reduced build | routed, no DRC, no negative slack at WC and BC | placed and globally routed with +388.8 ps setup and +20.9 ps hold slack, detailed route not completed | `make pnr` |

Figures still to be measured are listed under Known issues.

## Known issues

See `doc/known_issues.rst`.
