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
- Defective-spare flags kept until core reset and never allocated again, carried in the eFuse
  image (version 2) so that the next power-on avoids those spares too.
- eFuse image load with CRC-32 (versions 1 and 2), merge with new repairs, soft-repair chain
  shift and verify, and a power-on sequence started by `autostart`.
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
`bash .ci/run`, which installs the system packages it uses and then runs the check command
one target at a time, printing the time of each, and fails if any target fails:

```
make lint elab test coverage formal mutants
make lint elab test formal
```

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on every shipped build, checkers included. Waivers are in `lint/verilator_waivers.vlt`, each with its reason |
| `make elab` | Yosys reads every shipped build and fails on a latch, a combinational loop, an undriven or a multiply driven net |
| `make test` | builds each testbench configuration and unit testbench with Verilator, with line, branch and cover-point coverage, and runs `dv/tests/test_list.txt`; ends with `N passed, N failed`. The C++ of every build is compiled in groups that share `JOBS` job slots with the running tests |
| `make coverage` | line and branch coverage of `rtl/` (checkers left out) over the whole suite, and every cover point of `dv/cover/` by name; fails below 90% of lines or of branches or on a missed cover point. It reuses the data of the last `make test` when no source has changed since, and runs the suite otherwise. Exclusions are in `dv/cover/exclusions.txt`, each with its reason, and the holes are listed in `build/sim/coverage_report.txt` |
| `make formal` | SymbiYosys proofs |
| `make test` | builds each testbench configuration and unit testbench with Verilator and runs `dv/tests/test_list.txt`; ends with `N passed, N failed` |
| `make formal` | SymbiYosys proofs at small sizes, up to four at a time; one line per proof with its result, engine and depth, and a failure on any proof that fails, errors, times out or stays undecided (see `doc/verification.rst`) |
| `make synth` | full-size synthesis for ASAP7 and slow-corner timing with OpenSTA |
| `make pnr` | OpenROAD flow on the reduced build of `syn/rl_pnr_top.sv` |
| `make formal` | SymbiYosys proofs (not in CI yet, see below) |
| `make synth` | full-size synthesis for ASAP7 with the unit hierarchy kept, cells and flops per unit, slow-corner timing with OpenSTA |
| `make synth-pnr` | the same for the layout build of `syn/rl_pnr_top.sv` |
| `make pnr` | OpenROAD flow on the layout build, the two netlist checks, and the routed summary |

## Measured results

| item | target | result | measured by |
| --- | --- | --- | --- |
| bad commands | error status within 64 cycles | APB: worst case 4 cycles from the setup phase to `pslverr`. TAP: worst case 3 cycles from arrival in the core to `ERROR` and `IRQ_STATUS[1]`, error flag captured by the TAP within 15 cycles of arrival at 100 MHz TCK (mixed configuration) | `make test` (`cmd_malformed`, `tap_reject_time`) |
| test time | model count plus at most 2 cycles per element boundary per group | every measured group equals the model count exactly, with 0 cycles at each boundary (for example 753,664 cycles for a group holding a 16,384-word memory) | `make test` (`test_time`) |
| diagnosis | at least 98% of at least 2,000 single and double fault injections match the model | 2,016 of 2,016 match (100%) over 15 fault types | `make test` (`diagnosis_campaign`) |
| repair, through the top level | 0 false repairable, at least 97% of repairable maps repaired | 5,016 maps, 3,117 repairable by exhaustive search, 3,117 repaired (pass March C- again after the merged apply), 0 false repairable | `make test` (`repair_campaign`) |
| repair, analysis alone | 0 false repairable, at least 97% of repairable maps repaired | 5,001 maps, 2,956 repairable by exhaustive search, 2,956 repaired, 0 false repairable | `make test` (unit test `bira`, seed 1) |
| lint | clean on every build | clean on default, no_bira, no_serial, no_tap | `make lint` |
| elaboration | no latch, loop or bad net | clean on every build | `make elab` |
| layout build size | under 40,000 cells | 79,666 cells flat with 1 slot, a 4-entry log and 4 elements (89,524 with 2 slots, 16 entries and 8 elements), so no layout was run; 85,845 with the hierarchy kept, rl_ora 43.7% | flow synthesis of `syn/config.mk`, `make synth-pnr` |
| layout, reduced build | routed, no DRC, no negative slack at WC and BC | not run on this RTL, see Synthesis and layout | `make pnr` |

Figures still to be measured are listed under Known issues.

## Synthesis and layout

The flow is the stock OpenROAD flow for ASAP7, driven by `syn/config.mk` and one SDC
(`syn/constraint.sdc`). The core clock has a 2,350 ps period (425 MHz, rounded down from
2,353 ps) and TCK 10,000 ps, every port has a minimum and a maximum delay against its own
clock, and the two clocks are asynchronous. Timing is checked at the slow (WC) and fast (BC)
corners. Synthesis uses the slang front end. Before placement only data pins are timed,
because the reset nets have no buffer tree yet.

### Layout build

`syn/rl_pnr_top.sv` wraps `rl_top` with three ASAP7 fakeram macros, each behind a real collar.

| memory | macro | collar | group |
| --- | --- | --- | --- |
| 0 | `fakeram7_256x32` | parallel | 0 |
| 1 | `fakeram7_64x21` | parallel | 0 |
| 2 | `fakeram7_128x64` | serial | 1 |

The macros have no redundancy pins, so the spare-row and spare-column outputs stay ports.
Their simulation models are in `syn/models`. The netlist testbench uses the models in
`dv/tb/netlist`, which keep the array in the testbench SRAM so that faults can be injected.
If you change the memory table of the wrapper, change the `netlist` configuration of
`dv/tb/tb_cfg_pkg.sv` and `syn/tb_netlist_reset.sv` with it.

The wrapper is built with one slot, a 4-entry fail log and 4 microcode elements, the smallest
sizes that still run every feature, because cells, not macros, decide whether a layout run
fits this machine (about 30,000 cells route in an hour, 60,000 need 18 GB). On the current
RTL this build still synthesizes to 79,666 cells, past the 40,000-cell line, so no layout was
run. The fail-log and microcode reductions saved about 10,000 cells. The rest is the
comparator (`rl_ora`), which is built 144 bits wide whatever the memory widths are.

`make synth-pnr` synthesizes the layout build with the unit hierarchy kept (85,845 cells,
12,433 flops, about 8% more cells than flat synthesis because no logic crosses a unit
boundary; 62 minutes on a loaded machine). Cells per unit:

| unit | cells | share | flops | area (um²) |
| --- | --- | --- | --- | --- |
| ora | 37,529 | 43.7% | 6,482 | 5,224.1 |
| bira | 16,339 | 19.0% | 2,029 | 2,206.1 |
| access | 11,275 | 13.1% | 1,631 | 1,512.3 |
| repair | 7,321 | 8.5% | 724 | 960.7 |
| collar (3) | 6,063 | 7.1% | 648 | 687.1 |
| sched | 4,902 | 5.7% | 592 | 649.8 |
| seq | 2,406 | 2.8% | 325 | 316.1 |
| top level | 10 | 0.0% | 2 | 745.4 (macros) |

An earlier hierarchical run at 2 slots, 16 log entries and 8 elements, with every module over
1,000 gates kept, showed where the comparator cells are: the fail arbiter `rl_ora_arb`
(16,918 cells), the three comparator lanes (9,339, 7,358 and 4,902 cells) and the fail log
(7,614 cells). The slow-corner worst setup slack of the `make synth-pnr` netlist is
+881.1 ps before placement, with no negative slack (the worst paths run through the CRC of
the eFuse image in `rl_repair`).

### Running the layout

`make pnr` synthesizes the wrapper, starts the two netlist checks in the background, runs
floorplan, placement, clock tree, routing and finishing, and then prints a summary with
`syn/pnr_summary.py`:

```
pnr: routed yes (N nets, 0 unrouted)
pnr: router DRC violations 0
pnr: WC worst setup slack S ps, worst hold slack H ps
pnr: BC worst setup slack S ps, worst hold slack H ps
pnr: N standard cells, 3 macros, area A um^2
```

The summary reads the report written by `syn/pnr_report.tcl` after the finish stage and the
detailed-routing log, and fails on a missing report, a figure it cannot parse, an unrouted net,
a DRC violation or a negative slack.

### Netlist checks

Both checks run on the synthesized netlist of the layout build with the ASAP7 cell models
(`*RVT*.v` and `empty.v` from the platform).

| check | script | what it does |
| --- | --- | --- |
| reset from X | `syn/netlist_reset.sh` | Icarus, every flop unknown at time 0, both resets held for 20 cycles, then every control output must be 0 or 1 for 200 cycles |
| March C- with faults | `syn/netlist_march.sh` | Verilator (`--x-initial unique`, `+verilator+rand+reset+2`), the `march_faults` test of the testbench on `tb_top` built with `RL_NETLIST`: a stuck-at and a transition fault per parallel memory, March C- and DiagRSMarch, every record, flag and verdict compared with the reference model |

### Hierarchical synthesis

`make synth` and `make synth-pnr` keep every unit as its own module
(`SYNTH_HIERARCHICAL = 1`), so ABC maps one unit at a time and the statistics give cells
and flops per unit. The yosys-slang front end ties the interface elements that a module does
not drive to x when the hierarchy is kept. `syn/canonicalize.tcl` runs
`syn/drop_x_drivers.py` on the elaborated design to remove those drivers, so every net keeps
exactly its real driver. The same step runs for the flat layout synthesis.

## Known issues

See `doc/known_issues.rst`.
