# Biya-DCLS

Biya-DCLS is a staggered dual-core lockstep checker with epoch checkpointing
and rollback for the safety processor of a wind-turbine pitch controller. Two
RV32IMF-class cores run the same program, the checker 1 to 32 cycles behind
the primary on delayed copies of its inputs. Commit signatures are compared at
sync points, stores are held until their epoch is confirmed, and a mismatch
rolls both cores back to a SECDED-protected golden image while device reads
and interrupts are replayed from a log. Only repeated or unrecoverable faults
raise the safe-state (feathering) request.

## Block diagram

```
                 irq_i                                     APB4 target
                   |                                           |
                   v                                           v
 primary  +---------------+   halt   +-----------+   +--------------------+
 core ----| replay log    |<-------->| sync      |<->| recovery manager   |--> safe_state_o
 commit   | (256 x 128 b) |          | controller|   | and registers      |
 beats    +---------------+          +-----------+   +--------------------+
   |              ^   device reads        ^  close / confirm / fault
   |              |                       |
   +--> +-----------------+        +-------------+      +-------------------+
   |    | store checkpoint|        | signature   |<-----| checker commit    |
   +--> | FIFO (64) and   |<-------| unit CRC-64 |      | beats             |
   |    | AXI memory path |confirm +-------------+      +-------------------+
   |    +-----------------+               |
   |          |  AXI4 manager             v
   |          v                    +-------------+
   +------------------------------>| state       |==> restore ports of both cores
                                   | checkpoint  |    (84 words, SECDED)
 input bundle                      +-------------+
 (responses, readies, irq, halt)
   ----> primary input register ---> stagger line (D = 1..32) ---> checker input
```

## Features

- Lockstep port with eight rules for the cores, specified in the
  Biya-DCLS Interface Specification (section 3, Lockstep port).
- Stagger line of 32 entries with a run-time D of 1 to 32 for the whole input
  bundle, including halt, readies and interrupts.
- CRC-64 signature per core of every commit beat, folded with the data
  requests and fetch addresses the core accepted since its previous beat, so
  an upset in a request path alone is found too. A three-entry sync-point
  FIFO and compare, with confirm events blocked from a mismatch until the
  restore ends.
- Epochs of 16 to 65,536 instructions, closed on count, age, eight stores,
  actuator writes, interrupt entries, high-water marks and forced sync
  points. At most three epochs are unconfirmed.
- 64-entry store checkpoint FIFO with two-cycle youngest-first forwarding and
  byte-strobe merge, in-order drain of confirmed stores on AXI4, and
  device-class loads ordered behind older device-class stores. A fetch from
  the device or actuator region is answered as an access fault and never
  issued.
- Device reads in two classes: reads inside a run-time speculative-read
  window (side-effect-free registers) are issued at once, and every other
  device-class read is a checked read, issued only once its older
  instructions are confirmed and the checker has presented the same request.
- Golden image of 84 words in SECDED, one coalescing delta per unconfirmed
  epoch, and a restore sequencer that feeds both cores in parallel and
  writes corrected words back.
- 256-entry replay log of device reads, interrupt entries and WFI wake-ups
  in the ASAP7 single-port macro behind the RAM wrapper. Replay starts at the
  restored instruction, and the first difference from the log ends replay
  and is recovered without a fault.
- Recovery manager with a retry budget per window, fault record, counters,
  parameter shadows with an apply sequence that holds device reads, and ECC
  error injection, behind an APB4 target. The C register header is
  sw/bya_dcls_regs.h.

## Use

| Command          | What it does |
|------------------|--------------|
| `make lint`      | Verilator -Wall and slang on the RTL, with and without the bound checkers; any slang warning outside two waived rules fails |
| `make elab`      | Synthesis front end: no latch, loop, undriven or multiply driven net |
| `make test`      | Unit and top-level tests and the core models' smoke tests on Verilator (random start state) and on the simulator (from X); `SEEDS=N` adds campaign seeds |
| `make coverage`  | Line and branch coverage of the RTL (90 % each) and the test plan's cover points |
| `make formal`    | SymbiYosys proofs at small sizes, all unbounded, and their cover points |
| `make mutants`   | The 30 deliberate one-line RTL faults of dv/mutants/mutants.tsv against their tests |
| `make model`     | Murphi models of the epoch protocol and the load path (outside CI) |
| `make synth`     | Synthesis of the whole block at 575 MHz on ASAP7 (outside CI) |
| `make pnr`       | Layout of each unit at the slow and fast corners (outside CI) |
| `make equiv`     | Equivalence of each routed netlist with its RTL (outside CI) |
| `make gls`       | One top-level test on the synthesized netlist and a reset check from X (outside CI) |
| `make programs`  | Rebuild the pitch-loop programs, Spike logs and traces |

The test command of this project, which CI runs, is:

```
make lint elab test coverage formal mutants FORMAL_JOBS=6
```

The tools behind each step and their versions are listed in the tools/
folder (Tools of the flow, sections 1 and 2). The layout is made unit by
unit, for the reason given in Biya-DCLS Synthesis and Layout, section 1.

## Test programs

The pitch-loop programs in dv/tests/cases/pitch are written by the project
for three blade axes: sensor reads from the device region, an FP control
law, limit checks, actuator writes and a timer interrupt handler. Each tick
pops a sample sequence FIFO outside the speculative-read window (a checked
read) and reads the latched sample ring inside it. They are compiled with
Debian's gcc-riscv64-unknown-elf and picolibc (`-march=rv32imf
-mabi=ilp32f`) and run on the Spike of the PyPI package spike 0.0.5.dev20
(it reports itself as 0.0.5.dev20+pyspike), which needs Debian's
device-tree-compiler. Its `--log-commits` logs, the traces the core models
replay and the memory images are committed with the sources, so the tests
need neither the compiler nor Spike. `make programs` rebuilds them.

The read mix of each program, per 1,000 instructions, is given below.

| Program | Speculative reads | Checked reads | Actuator writes |
|---|---|---|---|
| pitch_main | 24.0 | 2.67 | 24.0 |
| pitch_store | 10.6 | 1.18 | 10.6 |
| pitch_irq | 7.3 | 0.81 | 7.3 |

## Measured results

Every figure below names the make target that measured it. The test names
are those of the lists in dv/tests. Timing is on Verilator.

| Target | Requirement | Measured | Make target (test) |
|---|---|---|---|
| Detection, one commit per cycle, D = 8, interval 256 | 276 cycles | 266 | `make test` (dr7_ipc1_d8_i256) |
| Detection, one commit per cycle, D = 32, interval 16 | 60 cycles | 50 | `make test` (dr7_ipc1_d32_i16) |
| Detection with stalls, D = 8, interval 256 | 276 cycles | 259 | `make test` (dr7_stall_d8_i256) |
| Detection with WFI, D = 8, interval 256 / D = 32, interval 16 | 276 / 60 | 259 / 45 | `make test` (dr7_wfi_*) |
| Detection in the random fault campaign | D + interval + 12 | within it on every seed | `make test` (campaign) |
| Detection of a request-path upset (load, size, store, fetch, speculative and checked reads, either core) | D + interval + 12 | within it on every test; closest 71 against 72 cycles (D = 5, interval 55) | `make test` (reqpath_*) |
| Restore after the fault event | 128 cycles | 89 to 90 | `make test` (every rollback test) |
| Release of an actuator write behind 7 stores, D = 8 / D = 32 | 28 / 52 cycles | 20 / 44 | `make test` (dr6_release_d8, dr6_release_d32) |
| Safe state after budget overflow, uncorrectable ECC or a fault during recovery | 8 cycles | 1 | `make test` (rb_budget_*, rb_ecc_double, replay_diff_live_fault) |
| Stall cost, D = 8, interval 256: main / store / interrupt program | 3 % | 2.81 % / 0.93 % / 0.30 % | `make test` (dr5_stall_*_d8_i256) |
| Stall cost, D = 32, interval 16: main / store / interrupt program | 25 % | 15.68 % / 7.48 % / 4.92 % | `make test` (dr5_stall_*_d32_i16) |

Sign-off figures (details in Biya-DCLS Synthesis and Layout, section 4):

| Check | Result | Make target |
|---|---|---|
| Whole-block synthesis at 1,739 ps, ASAP7 slow corner | 111,662 cells, 26,396 registers, 18,376.5 um2; worst slack +104 ps by the layout estimate, +101.3 ps by ideal clocks | `make synth` |
| Forwarding lookup, stage 1 / stage 2, ideal clocks | +295.3 ps / +1,247.0 ps | `make synth` |
| Replay log full flag, ideal clocks | +165.0 ps | `make synth` |
| Layout of the seven units at the WC and BC corners | every net routed, 0 router DRC violations, worst setup +173.67 ps (WC, replay log), worst hold +7.78 ps (BC, store FIFO) | `make pnr` (run unit by unit as `make pnr-unit-<unit>`) |
| Routed netlists against their RTL | all seven equivalent | `make equiv` |
| Synthesized netlist of the whole block | rb_devread_late passes, and every control output is known after reset from X | `make gls` |

Every unit was laid out again from the current RTL, with the signature unit
in its per-core submodules. The whole-block synthesis figures and the layouts
of the replay log and the signature unit moved from their earlier values, and
the other five units gave their earlier figures exactly. The changes are
given in Biya-DCLS Synthesis and Layout, section 4.

Verification figures (details in Biya-DCLS Verification Results):

| Check | Result | Make target |
|---|---|---|
| Test lists, Verilator and simulator | 318 top-level, 75 unit and 21 core-model smoke tests, all passing on both | `make test` |
| Line and branch coverage of rtl/ | 99.9 % lines (1404/1406), 99.9 % branches (970/971), 55 points waived with reasons, against 90 % | `make coverage` |
| Cover points of the test plan | 96 of 99 hit over 318 passing top-level runs; 3 waived as out of reach (known issues) | `make coverage` |
| Port digests, coverage build against test build | 318 of 318 top-level runs identical | `make coverage` |
| Stagger line exact delay, D = 1, 2, 3 | proved (unbounded) | `make formal` |
| Store FIFO write order, no unconfirmed store on AXI, none lost or duplicated | proved (unbounded, 2-induction) | `make formal` |
| Store FIFO forwarding equals in-order memory | proved (unbounded, 2-induction) | `make formal` |
| Replay log consumed exactly once, differences recovered | proved (unbounded, 3-induction; device reads, interrupt lines tied to zero) | `make formal` |
| Mutants (30 deliberate one-line test bugs) | 23 killed, 5 proved equivalent (M01, M06, M10, M11, M23), 2 waived (M19, M25) | `make mutants` |
| Epoch protocol model | 10,066,543 states, no violation; 19 switched-off rules each give their counterexample | `make model` |

## Known issues

This is release 1.0. Every feature of the specification is built, every
test of the lists passes (`make test`), the mutant table is closed, every
proof of `make formal` is unbounded, and no data corruption or hang is
known. The items below are limits of the verification or of the stated
behaviour, each with its reason.

| Item | Status and reason |
|---|---|
| Cover points out of reach | `replay_log_full`, `close_forced_devload_log` and `close_forced_store_wait` are waived in dv/coverage_waivers.txt, because the high-water marks of 48 store entries and 192 log entries close every non-empty epoch before a full FIFO or log can hold a request. |
| Close checker and the log's occupancy | No port shows the cycle in which an epoch is confirmed, so the close checker counts the replay log's entries as a range. A log high-water close is accepted while the largest possible count has reached 192 entries and required once the smallest has. |
| Order of random draws | The AXI memory model, the random interrupt source and the tests draw from one random sequence. Where two of them draw at the same clock edge the simulator sets their order, so an edit of the testbench can change the stimulus of the random tests. Both Verilator builds order them alike, which `make coverage` checks by the port digests of every top-level run. |
| Layout of paths between units | The layout is made unit by unit, so a path between units is timed against the port budgets in layout and in full only by `make synth`. |
| Unit synthesis margin before layout | Each unit is synthesized before its layout, and a unit that misses the clock by the synthesis layout estimate is stopped there. The state checkpoint passes this step by 2 ps and the replay log by 1 ps (`make pnr-unit-state_ckpt`, `make pnr-unit-replay_log`), although both meet the clock after layout by more than 170 ps, so a small change on their worst paths can stop their layout. |
| Faults before the flush | Faults reported up to the cycle after the flush join the rollback already under way instead of escalating, because the flush discards the epochs they report on. |
| One device read outstanding | The replay log keeps one pending device read in flops, which relies on at most one data request outstanding (rule 4 of the lockstep port). Checked by assertion. |
| Interrupt lines in replay | Recorded lines stop at the trap's commit, so a handler that reads `mip` can see a different value in replay. |
