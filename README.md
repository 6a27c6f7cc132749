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
- CRC-64 signature per core of every commit beat, a three-entry sync-point
  FIFO and compare, with confirm events blocked from a mismatch until the
  restore ends.
- Epochs of 16 to 65,536 instructions, closed on count, age, eight stores,
  actuator writes, interrupt entries, high-water marks and forced sync
  points. At most three epochs are unconfirmed.
- 64-entry store checkpoint FIFO with two-cycle youngest-first forwarding and
  byte-strobe merge, in-order drain of confirmed stores on AXI4, and
  device-class loads ordered behind older device-class stores.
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
| `make test`      | Unit and top-level tests on Verilator (random start state) and on the simulator (from X); `SEEDS=N` adds campaign seeds |
| `make coverage`  | Line and branch coverage of the RTL (90 % each) and the test plan's cover points |
| `make formal`    | SymbiYosys proofs at small sizes, each with its depth (`make formal-full` tries the unbounded proofs) |
| `make mutants`   | The 30 deliberate one-line RTL faults of dv/mutants/mutants.tsv against their tests |
| `make model`     | Murphi models of the epoch protocol and the load path (outside CI) |
| `make synth`     | Synthesis of the whole block at 575 MHz on ASAP7 (outside CI) |
| `make pnr`       | Layout of each unit at the slow and fast corners (outside CI) |
| `make equiv`     | Equivalence of each routed netlist with its RTL (outside CI) |
| `make gls`       | One top-level test on the synthesized netlist and a reset check from X (outside CI) |
| `make programs`  | Rebuild the pitch-loop programs, Spike logs and traces |

The test command of this project, which CI runs, is:

```
TEST_COMMAND_HERE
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
| Restore after the fault event | 128 cycles | 89 to 90 | `make test` (every rollback test) |
| Release of an actuator write behind 7 stores, D = 8 / D = 32 | 28 / 52 cycles | 20 / 44 | `make test` (dr6_release_d8, dr6_release_d32) |
| Safe state after budget overflow, uncorrectable ECC or a fault during recovery | 8 cycles | 1 | `make test` (rb_budget_*, rb_ecc_double, replay_diff_live_fault) |
| Stall cost, D = 8, interval 256: main / store / interrupt program | 3 % | STALL_D8_HERE | `make test` (dr5_stall_*_d8_i256) |
| Stall cost, D = 32, interval 16: main / store / interrupt program | 25 % | STALL_D32_HERE | `make test` (dr5_stall_*_d32_i16) |

SIGNOFF_HERE

VERIF_HERE

## Known issues

KNOWN_HERE
