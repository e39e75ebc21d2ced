# Reedling-MBIST

Reedling-MBIST is a memory built-in self-test, diagnosis and repair controller for up to 64
embedded SRAMs, written in SystemVerilog. It runs march programs of up to 32 elements on groups
of memories in lockstep, with double reads for deceptive read-destructive faults, logs every
failing cell in a deduplicating fail log, analyses redundancy over two spare rows and two spare
columns per memory, and applies soft repairs from an eFuse image and from its own analysis.

Version 1.0 was released with every feature of the specification in the RTL and wired into
the top, and with the layout build passing `make pnr` part by part. Since then the
specification states one outcome for a stopped run and the exact abort cycle rule, a
serial memory's spare column is flagged defective only on exact evidence, and a failing
serial memory reads repairable only once a confirmation run of the power-on sequence passes.
The RTL and the tests follow, and the layout build passes `make pnr` again on the current
RTL. The repository also holds a logic BIST and scan-compression subsystem, described below. The open items are
listed in the Known issues page.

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
        │                               rl_ora (compare lanes, serial location,
        │                                     │  retest classes, lane queues,
        │                                     │  dedup fail FIFO)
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
- Serial fault location: the built-in programs alternate the shift direction on serial
  groups, and a failing serial read is located from a pass opposite to the last write, so a
  stuck cell is logged and repaired at its own bit. Reads that cannot be located are logged
  as suspect and kept from the analysis. A failing serial memory whose located failures are
  covered reads repairable unconfirmed until a confirmation run passes.
- Retest of failing reads with stable, intermittent and retest-only classes.
- A 64-entry fail log that merges identical failures, counts every dropped observation, drains
  to a record stream or through per-source holding registers, and can hold the groups when full.
- Built-in redundancy analysis (online must-repair, pivoting at group end), per-memory verdicts.
- Defective-spare flags kept until core reset and never allocated again, carried in the eFuse
  image (version 2) so that the next power-on avoids those spares too. On a serial memory a
  spare column is flagged only on a failure that the location rule makes exact, so a
  mislocated fault never condemns a good spare.
- A run stopped by an abort or the watchdog judges each memory by the reads that reached it:
  a memory that made every read gets the complete run's verdict, any other reads incomplete.
- eFuse image load with CRC-32 (versions 1 and 2), merge with new repairs, soft-repair chain
  shift and verify, and a power-on sequence started by `autostart` that reruns the groups of
  unconfirmed serial repairs and merges again, in up to two rounds.
- Build parameters remove rl_bira, the serial collar or the TAP.

## Build parameters

`rl_top` takes the parameters below. Their ranges and the fields of the memory table are
given under Build parameters in the interface specification.

| parameter | default | sets |
| --- | --- | --- |
| `NUM_MEM` | 64 | number of memories |
| `MEM_TABLE` | `DEFAULT_MEM_TABLE` of `rl_pkg` | per memory: depth, width, column-mux factor, collar mode, token weight and group |
| `NUM_SLOT` | 8 | groups that can run at once |
| `FIFO_DEPTH` | 64 | fail-log entries |
| `UCODE_DEPTH` | 32 | microcode elements |
| `HAS_BIRA`, `HAS_SERIAL`, `HAS_TAP` | 1 | whether rl_bira, the serial collar and the TAP are built |

Four builds are shipped, each with its own file list in `rtl/`. The three reduced builds set
a define that clears one of the feature parameters.

| build | file list | define |
| --- | --- | --- |
| default, every feature | `rl_default.f` | none |
| without rl_bira | `rl_no_bira.f` | `RL_NO_BIRA` |
| without the serial collar | `rl_no_serial.f` | `RL_NO_SERIAL` |
| without the TAP | `rl_no_tap.f` | `RL_NO_TAP` |

## Running the checks

The checks need Verilator 5, slang, Yosys with read_slang, SymbiYosys with yices, bitwuzla
and ABC, and ccache. CI runs `bash .ci/run` on a clean clone. It installs the system packages
that it uses and runs the check command

```
make lint elab test coverage formal mutants
```

as its block targets, which for the memory BIST are `make lint-mbist`, `elab-mbist`,
`test-mbist`, `coverage-mbist`, `formal-mbist` and `mutants-mbist`, and for the logic BIST
subsystem `lint-lbist`, `elab-lbist`, `test-lbist` and `mutants-lbist`. It prints the wall time
and CPU seconds of each target, the CPU seconds of the package installation and of each
block's checks, and the CPU seconds of the whole run, and it fails if any target fails. The
job slots, compiler cache, optimization levels, mutant builds and time limits of the runner
are described under Check runner in the Verification page.

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on every shipped build of both blocks, checkers included, with the waivers of `lint/verilator_waivers.vlt` and `lint/lbist_waivers.vlt` |
| `make elab` | Yosys reads every shipped build and fails on a latch (except the one inside the clock-gate wrapper), a combinational loop, an undriven or a multiply driven net |
| `make test` | builds each testbench configuration and unit testbench of both blocks and runs `dv/tests/test_list.txt` and `dv/lbist/run/test_list.txt`, ending with `test: N passed, N failed` |
| `make coverage` | line and branch coverage of `rtl/` and the cover points of `dv/cover/`, from the data of the last `make test` |
| `make formal` | SymbiYosys proofs at small sizes, one line per proof with its result, engine and depth |
| `make mutants` | runs the test of each row of `dv/mutants/mutants.tsv` (both blocks, deliberate test bugs) on a copy of the design with the row's one-line fault |
| `make synth` | full-size synthesis for ASAP7 with the unit hierarchy kept, and slow-corner timing with OpenSTA |
| `make synth-pnr` | the same for the layout build of `syn/rl_pnr_top.sv` |
| `make pnr` | OpenROAD flow on the layout build, part by part, the two netlist checks and the routed summary |
| `make synth-lbist` | synthesis of the logic BIST subsystem's default build for ASAP7 with the unit hierarchy kept, and slow-corner timing with OpenSTA |

You can run a single test with
`python3 dv/run/run_tests.py --build-dir build/sim --jobs 2 --config mixed --filter NAME`.

## Measured results

The figures of `make test`, `make coverage`, `make formal`, `make mutants`, `make lint` and
`make elab` come from the whole `.ci/run` of the current RTL and scripts on a clean clone with
an empty home folder, on eight cores (see Check times). Those of `make synth-pnr` and `make pnr`
and `make synth` come from their last runs, made by hand on the current RTL. Targets not yet
met are listed in the Known issues page with their best figures.

| item | target | result | measured by |
| --- | --- | --- | --- |
| test suite | every test passes | 203 of 207 pass. The 4 that fail are the four seeds of `repair_campaign_serial`, which measure the missed serial repair target and are listed as known failures | `make test` (`test-mbist`) |
| bad commands | error status within 64 cycles | APB worst case 4 cycles; TAP worst case 3 cycles from the command's arrival at the core side of the TCK handshake to its error status | `make test` (`cmd_malformed`, `tap_reject_time`) |
| test time | model count plus at most 2 cycles per element boundary per group | every measured group equals the model count exactly, 0 cycles at each boundary | `make test` (`test_time`) |
| diagnosis | at least 98% of at least 2,000 single and double fault injections match the model | 2,032 of 2,032 match (100%) over 15 fault types, serial memories included: 1,904 of 1,904 on the 56 parallel memories of `many` and 128 of 128 on its 8 serial memories | `make test` (`diagnosis_campaign`) |
| repair, through the top level | 0 false repairable, at least 97% of repairable maps repaired | 5,096 maps over four seeds. Parallel memories: 4,905 maps, 3,044 repairable by exhaustive search, 3,044 repaired (pass March C- again after the merged apply), 0 false repairable. Serial memories, in every fourth iteration: 191 maps, 126 repairable, 120 repaired (95.2%, below the target, see the next row), 0 false repairable | `make test` (`repair_campaign`, seeds 1 to 4) |
| repair of serial memories | 0 false repairable, at least 97% of repairable maps repaired | 97% not met: 413 maps of the serial memories alone, 267 repairable by exhaustive search over their stuck cells, 243 repaired (91.0%) after one or two merged applies, 0 false repairable (see the Known issues page) | `make test` (`repair_campaign_serial`, seeds 1 to 4) |
| repair, analysis alone | 0 false repairable, at least 97% of repairable maps repaired | seed 1: 5,002 maps, 2,485 repairable, 2,485 repaired, 0 false repairable; seed 2: 5,003 maps, 2,491 repairable, 2,491 repaired, 0 false repairable (defective-spare flags in about a quarter of the maps) | `make test` (unit test `bira`) |
| serial fault location | a stuck cell at every bit of 8- and 16-bit serial memories logged at its own bit | passed under March C- and DiagRSMarch, stuck-at-0 and stuck-at-1, with the repair by one spare column and the passing rerun | `make test` (`serial_stuck_sweep`, `serial_column_repair`) |
| line and branch coverage | 90% each | 96.3% of lines (2,810 of 2,918), 94.3% of branches (1,131 of 1,199) of the memory BIST's `rtl/`, no exclusions (builds other than the 64-memory ones) | `make coverage` |
| cover points | every point hit | 91 of 91 | `make coverage` |
| formal | every proof decides | 23 of 23 tasks passed: 13 unbounded proofs, 4 bounded proofs (depth 11, and depth 30 for each of the three scheduler lanes) and 6 cover tasks, 146 CPU s in all | `make formal` |
| mutants | every one of 30 killed, at most two waived | 28 of 30 killed, 2 waived as equivalent: row 11 proved with eqy (unbounded, `python3 scripts/mutant_equiv.py 11`, outside CI), row 6 by its written argument | `make mutants` (`mutants-mbist`) |
| register header | `sw/rl_regs.h` agrees with the RTL | 2,956 of 2,956 checks pass: every header macro against the package and the register behaviour of `rl_access` (default build, and 8 memories without rl_bira and the TAP) | `make test` (unit test `regs`) |
| lint | clean on every build | clean on default, no_bira, no_serial, no_tap | `make lint` |
| elaboration | no latch, loop or bad net | clean on every build | `make elab` |
| CI time | memory BIST checks at most 9,000 CPU s; 30 minutes on 8 cores and under 100 minutes on 2 cores for the whole run | on eight cores the targets of the whole run took 1,088 s (18.1 minutes) with 7,615 CPU s, of which the memory BIST's checks took 5,852 and the logic BIST subsystem's 1,758, with other simulations running beside it. The last run on two cores (`taskset -c 0,1`) passed in 3,055 s (50.9 minutes) with 6,018 CPU s, on an earlier state of the tests (see Check times); the current tests were not run on two cores | `.ci/run` (`make lint elab test coverage formal mutants`) |
| full-size synthesis | within the block budget of about 110,000 flops and 400,000 cells, no negative setup slack at 425 MHz, slow corner | cells not met: 1,047,470 cells and 112,482 flops (per unit under Synthesis and layout). Timing met: +276.0 ps worst setup slack and 0 ps total negative slack at the slow corner before placement, worst path from the entry count to a CRC register of the eFuse image builder, with the paths of the unbuffered reset nets left to the layout (see the Known issues page) | `make synth` |
| collar size | about 2,000 cells for a 144-bit parallel collar | 144-bit parallel collars 2,186 to 2,227 cells and 425 flops, 64-bit serial collars 2,094 to 2,101 cells and 214 flops, the 64 collars 104,795 cells and 14,712 flops (about 11,000 cells per collar before, when each collar saw the whole 64-memory interface), from the per-instance statistics of the 64-memory run | `make synth` |
| comparator lane flops | lanes of the default table within the block budget of about 110,000 flops | 144-bit lane 1,478 flop bits (4,926 before), 72-bit 902, 39-bit 638, 32-bit 582, 21-bit 494, serial lane 450. The 64 lanes of the default table hold 43,552 flops in 361,849 cells (125,513 flops before) | `make synth` |
| layout build size | under 40,000 cells for one layout run | 68,870 cells and 9,161 flops (`rl_ora` 17,221, `rl_bira` 17,165, `rl_access` 12,949, `rl_repair` 8,766, `rl_sched` 5,355, collars 4,873, `rl_seq` 2,531), +453.3 ps worst setup slack at the slow corner before placement, so it is laid out part by part (memory side, `rl_ora`, `rl_bira`, `rl_access`, `rl_repair`) | `make synth-pnr` |
| layout | every net routed, no router DRC violation, no negative setup or hold slack at WC and BC, 425 MHz and 100 MHz | met on the current RTL, part by part: in each of the five parts every net is routed, with 0 router DRC violations and positive setup and hold slack at both corners. Worst setup slack (WC) and hold slack (BC): memory side (14,615 cells and 3 macros) core clock +875.6 and +7.0 ps, TCK +5,916.7 and +20.7 ps; `rl_ora` (16,318 cells) +633.4 and +14.3 ps; `rl_bira` (15,775 cells) +585.5 and +14.8 ps; `rl_access` (13,248 cells) core clock +660.7 and +12.5 ps, TCK +2,795.5 and +38.9 ps, TCK handshake payload bounds (setup, WC and BC) request +2,124.7 and +2,247.9 ps, result +9,777.2 and +9,898.3 ps; `rl_repair` (8,803 cells) +212.7 and +18.8 ps. Paths between parts are not timed | `make pnr` |
| netlist reset | every control output known after reset from X | passed (Icarus) on the 68,870-cell netlist that `make pnr` cut into parts | `make pnr` (`syn/netlist_reset.sh`) |
| netlist March C- | the netlist test matches the model | passed on the same netlist: March C- 10 records for 10 observations, DiagRSMarch 96 for 96, no difference | `make pnr` (`syn/netlist_march.sh`) |

### Check times

A CI machine may have only 2 cores, where `.ci/run` takes about its CPU time divided by two.
The memory BIST's checks may use 9,000 CPU s of it, package installation included, and the
logic BIST subsystem's 2,500. `.ci/run` prints the CPU seconds of each target, of the package
installation and of each block's checks.

The last whole `.ci/run`, of the current RTL and tests on a clean clone with an empty home
folder, ran on eight cores while other simulations, up to three at a time, ran beside it. Two
earlier whole runs, of the state before `abort_apply_sweep`, the serial campaign maps, the
masked serial cell tests and the last three logic BIST control tests were added, were made side
by side: one pinned to two cores
(`taskset -c 0,1`) and one on the other six, while nothing else used the first two.

| target | current, eight cores: wall s | CPU s | earlier, six cores: wall s | CPU s | earlier, two cores: wall s | CPU s |
| --- | --- | --- | --- | --- | --- | --- |
| `make lint-mbist` | 34 | 91 | 40 | 88 | 91 | 100 |
| `make elab-mbist` | 148 | 151 | 286 | 165 | 257 | 178 |
| `make test-mbist` | 1,086 | 4,543 | 1,534 | 3,796 | 3,053 | 3,408 |
| `make coverage-mbist` | 2 | 1 | 3 | 2 | 2 | 2 |
| `make formal-mbist` | 67 | 152 | 159 | 181 | 170 | 170 |
| `make mutants-mbist` | 772 | 914 | 1,145 | 1,015 | 2,108 | 897 |
| `make lint-lbist` | 1 | 1 | 2 | 1 | 3 | 1 |
| `make elab-lbist` | 2 | 2 | 3 | 2 | 4 | 2 |
| `make test-lbist` | 885 | 938 | 1,226 | 716 | 2,690 | 786 |
| `make mutants-lbist` | 741 | 817 | 1,091 | 514 | 2,142 | 472 |
| memory BIST checks | | 5,852 | | 5,247 | | 4,755 |
| logic BIST subsystem checks | | 1,758 | | 1,233 | | 1,261 |
| whole run (package installation included) | 1,088 (targets only) | 7,615 | 1,537 | 6,483 | 3,055 | 6,018 |

The current run passed with 286 tests and the 4 known failures of `repair_campaign_serial`
(203 of 207 of the memory BIST, 83 of 83 of the logic BIST subsystem). The earlier two passed
with 273 of 273 tests, and the run on two cores took 50.9 minutes. At 7,615 CPU s a run on two
cores is expected to take about 64 minutes, which was not measured. The CPU seconds of one
target differ between runs because the targets of a run share its cores.

### Synthesis and layout

`make synth` of the default 64-memory build gives, per unit:

| unit | cells | flops | area um^2 |
| --- | --- | --- | --- |
| `rl_ora` | 485,768 | 51,163 | 59,355.1 |
| `rl_bira` | 175,742 | 23,125 | 22,789.9 |
| `rl_repair` | 124,416 | 8,893 | 14,115.7 |
| collars (64) | 104,795 | 14,712 | 13,160.7 |
| `rl_sched` | 82,379 | 8,201 | 10,606.1 |
| `rl_seq` | 43,036 | 2,784 | 4,624.1 |
| `rl_access` | 31,328 | 3,602 | 3,888.4 |
| total | 1,047,470 | 112,482 | 128,541.1 |

OpenSTA at the slow corner, before placement and with the reset paths left to the layout,
gives +276.0 ps worst setup slack and 0 ps total negative slack at 425 MHz. The worst
core-clock paths end at the CRC registers of the eFuse image builder (`u_repair/u_image`).
Yosys took 96 minutes at low priority beside a `make pnr` run.

A 144-bit comparator lane is about 13,300 cells and 1,478 flops, and the fail arbiter
(`rl_ora_arb`) 98,781 cells and 2,419 flops.

The layout build (`syn/rl_pnr_top.sv`) wraps `rl_top` with three ASAP7 fakeram macros behind
real collars, with one slot, a 4-entry fail log and 4 microcode elements. It synthesizes to
68,870 cells, past the 40,000-cell line for one layout run, so `make pnr` lays it out part by
part (the memory side, `rl_ora`, `rl_bira`, `rl_access` and `rl_repair`) from one config and
SDC. The flow, the constraints, the parts and the netlist checks are described under Synthesis
and layout in the Verification page.

## Logic BIST subsystem

Beside the memory BIST, and usable without it, the repository holds an at-speed logic BIST
and scan-compression subsystem for the logic cores of the same die (`rl_lbist_top`, RTL in
`rtl/lbist/`, testbench in `dv/lbist/`, specification in the Reedling-LBIST interface
specification, register header `sw/rl_lbist_regs.h`). It builds, lints and tests with no
memory BIST file, and the memory BIST with none of its files; the two share only the generic
synchronizers and clock wrappers of `rtl/common`.

```
 APB4 ────┐
 1687 TDR ┤ rl_lbist_access ── commands ── rl_lbist_ctrl ── scan enable, capture requests ──┐
          │  registers, TDR,     status     (LBIST sequence, tester capture,                │
          │  power-on program               time-outs, codec clock mux)                     │
 scan_in ─┼────────▶ rl_lbist_prpg (PRPG, decompressor, phase shifter) ──▶ chain_si         │
 scan_clk ┤          rl_lbist_compact (masks, compactor, MISR) ◀────────── chain_so         │
 scan_out ◀┘                                                                                │
 dom_clk[d] ──────▶ rl_lbist_occ x NUM_DOMAIN ──▶ cut_clk[d] ◀───────────────────────────────┘
```

- LBIST runs from APB, the IEEE 1687 TDR or the power-on program (`autostart`, with
  `lbist_done` and `lbist_pass`): a 64-bit PRPG and phase shifter load the chains, a 64-bit
  MISR compacts them, and the signature is compared with the expected one, with stop
  patterns to find the first failing pattern.
- Compression mode for the tester: a continuous-flow decompressor with channel injection,
  static and per-pattern chain masks, and an XOR compactor onto the scan-out channels.
  Bypass mode concatenates the chains.
- One OCC per core clock domain gives exactly one or two pulses of the domain's own clock per
  capture (two pulses is the at-speed transition test), with a four-phase handshake, a shift
  permit that keeps the shift and capture gates apart, and capture time-outs.
- Every malformed command is rejected on its access and in a sticky error register, and
  every accepted command ends in one completion status with an interrupt.

Build parameters: `NUM_CHAIN` (64), `NUM_SCAN_IN` and `NUM_SCAN_OUT` (4), `NUM_DOMAIN` (4),
`MAX_SHIFT` (4,096) and `HAS_TDR` (1). Two builds are shipped: `rtl/rl_lbist_default.f` and
`rtl/rl_lbist_no_tdr.f` (define `RL_LBIST_NO_TDR`). Its checks are the `-lbist` targets of the
check command (`lint-lbist`, `elab-lbist`, `test-lbist`, `mutants-lbist`); coverage, proofs
and its layout are not run yet (see Known issues).

| item | target | result | measured by |
| --- | --- | --- | --- |
| test suite | every test passes | 83 of 83 (82 top-level test lines on four configurations and the OCC unit testbench) | `make test` (`test-lbist`) |
| LBIST runs against the model | at least 500 runs, pass/fail and signature equal to the model's in every run | 525 of 525 on the default build and 525 of 525 on `large` (`lbist_campaign`), besides every run of the other LBIST tests | `make test` |
| compression | at least 98% of random cubes with 2% care bits encoded on the default build, every encoded cube loaded exactly | 200 of 200 cubes encoded (100%), every care bit of every cube loaded through the RTL (6,000 care bits, 0 wrong) | `make test` (`compression_encoded`) |
| at-speed capture | in two-pulse mode the launch and capture pulses are consecutive `dom_clk` cycles, no pulse outside a window | checked by the clock monitor of every `cut_clk` in every test (two-pulse spacing equal to one domain period, pulse widths, no pulse outside a window), with domain clocks of 2.4 ns (417 MHz) to 6.1 ns and one at 1/16 of `clk`, stopped and restarted | `make test` |
| bad commands | error status within 64 cycles | worst 7 cycles (TDR path, from the access's arrival in the core half), 2 cycles over APB | `make test` (`lbist_bad_commands`) |
| mutants | 30 rows, each killed or, at most two, waived | the 16 rows of `lbist_access`, `lbist_prpg` and `lbist_compact` run in CI: 14 killed, 2 waived as equivalent at the ports (rows 40 and 44). The 14 rows of the controller and the OCC were run by hand: 12 killed, rows 53 and 61 survive, so those units stay out of CI (see Known issues) | `make mutants` (`mutants-lbist`) |
| lint and elaboration | clean | clean on `lbist_default`, `lbist_no_tdr` and `lbist_wide` | `make lint`, `make elab` |
| size and timing on the way | under 40,000 cells, 425 MHz at the slow corner | 11,476 cells and 1,254 flops (`rl_lbist_ctrl` 4,281, `rl_lbist_access` 3,553, `rl_lbist_prpg` 798, the compactor and OCCs flattened into the top 2,844); no negative setup slack before placement, worst flop path +493.0 ps (`autostart` to the run watchdog), clock-gate latch inputs 0 ps (time borrowing), tester-mode paths on `scan_clock` +5,949.2 ps or more, TDR payload bounds +2,141.2 ps (request) and +9,785.3 ps (result), clocks declared at the ports only | `make synth-lbist` |

## Documents and folders

The documents are in `doc/`: the Reedling-MBIST interface specification (ports, registers,
commands, fail records and every rule that the tests check), the Reedling-LBIST interface
specification (the same for the logic BIST subsystem, with its polynomials, injector
positions, phase-shifter table, cycle counts and bounds), Verification (test plans,
configurations, what each check runs, the check runner, coverage, mutants, formal proofs,
synthesis and layout, and what is not run), Design review and Known issues, each of the last
three with a section for the logic BIST subsystem. Software sees the blocks through the
register headers in `sw/`.

| folder | content |
| --- | --- |
| `rtl/` | RTL by unit, file lists per build and the bound checkers (`rl_checkers.f`); the logic BIST units in `rtl/lbist/`, its file lists `rl_lbist_*.f`, and the generic synchronizers and clock wrappers in `rtl/common/` |
| `dv/` | testbench (`tb/`), reference model and behavioural SRAMs (`model/`), tests and test list (`tests/`), unit testbenches (`unit/`), cover points (`cover/`), mutant table of both blocks (`mutants/`), runner (`run/`); the logic BIST testbench, model, tests and runner in `dv/lbist/` |
| `formal/` | SymbiYosys harnesses |
| `lint/` | Verilator waivers |
| `scripts/` | lint, elaboration, formal, coverage and mutant scripts, and the generator of the logic BIST phase-shifter table |
| `syn/` | synthesis and layout scripts, constraints, layout wrapper and macro models |
| `doc/` | interface specification, verification, review table, known issues |
| `sw/` | C register headers: `rl_regs.h`, checked against the RTL by the `regs` unit test of `make test`, and `rl_lbist_regs.h` |
| `.ci/` | CI entry point |
