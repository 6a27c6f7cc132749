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
  byte-strobe merge, in-order drain of confirmed stores on AXI4, device-class
  loads ordered behind older device stores and checked against the checker's
  own request before they are issued.
- Golden image of 84 words in SECDED, one coalescing delta per unconfirmed
  epoch, and a restore sequencer that feeds both cores in parallel.
- 256-entry replay log of device reads and interrupt entries in a
  single-port RAM.
- Recovery manager with a retry budget per window, fault record, counters,
  parameter shadows with an apply sequence, and ECC error injection, behind
  an APB4 target. The C register header is sw/bya_dcls_regs.h.

## Use

| Command          | What it does |
|------------------|--------------|
| `make lint`      | Verilator -Wall and slang on the RTL, with and without the bound checkers |
| `make elab`      | Synthesis front end: no latch, loop, undriven or multiply driven net |
| `make test`      | Unit and top-level tests on Verilator and on the simulator |
| `make model`     | Murphi models of the epoch protocol and the load path (outside CI) |
| `make formal`    | SymbiYosys proofs at small sizes (outside CI) |
| `make synth`     | Synthesis of the whole block at 575 MHz on ASAP7 (outside CI) |
| `make programs`  | Rebuild the pitch-loop programs, Spike logs and traces |

The test command of this project, which CI runs, is:

```
make lint elab test mutants MUTANT_UNITS="store_fifo recovery"
```

The mutant shares of the store checkpoint FIFO and of the recovery manager
are in CI because every one of their mutants is killed. The other units'
shares have survivors (known issues) and run only by hand.

The tools behind each step and their versions are listed in the tools/
folder (Tools of the flow, sections 1 and 2).

## Test programs

The pitch-loop programs in dv/tests/cases/pitch are written by the project
for three blade axes: sensor reads from the device region, an FP control
law, limit checks, actuator writes and a timer interrupt handler. They are
compiled with Debian's gcc-riscv64-unknown-elf and picolibc
(`-march=rv32imf -mabi=ilp32f`) and run on the Spike of the PyPI package
spike 0.0.5.dev20 (it reports itself as 0.0.5.dev20+pyspike), which needs
Debian's device-tree-compiler. Its `--log-commits` logs, the traces the core
models replay and the memory images are committed with the sources, so the
tests need neither the compiler nor Spike. `make programs` rebuilds them.

## Measured results

Every figure below names the make target that measured it. The test names
are those of dv/tests/top_tests.list. Timing is on Verilator; the simulator
agrees within 0.1 % on stall cost.

| Target | Requirement | Measured | Make target (test) |
|---|---|---|---|
| Detection, one commit per cycle, D = 8, interval 256 | 276 cycles | 266 | `make test` (dr7_ipc1_d8_i256) |
| Detection, one commit per cycle, D = 32, interval 16 | 60 cycles | 50 | `make test` (dr7_ipc1_d32_i16) |
| Detection with stalls, D = 8, interval 256 | 276 cycles | 259 | `make test` (dr7_stall_d8_i256) |
| Detection with WFI, D = 8, interval 256 / D = 32, interval 16 | 276 / 60 | 259 / 45 | `make test` (dr7_wfi_*) |
| Restore after the fault event | 128 cycles | 89 to 90 | `make test` (rb_*, restore_latency) |
| Release of an actuator write behind 7 stores, D = 8 / D = 32 | 28 / 52 cycles | 20 / 44 | `make test` (dr6_release_d8, dr6_release_d32) |
| Safe state after budget overflow or uncorrectable ECC | 8 cycles | 1 | `make test` (rb_budget_*, rb_ecc_double) |
| Stall cost, D = 8, interval 256: main / store / interrupt program | 3 % | 6.61 % / 2.95 % / 1.98 % | `make test` (dr5_stall_*_d8_i256) |
| Stall cost, D = 32, interval 16: main / store / interrupt program | 25 % | 27.19 % / 14.18 % / 10.81 % | `make test` (dr5_stall_*_d32_i16) |
| Synthesis at 575 MHz, ASAP7 slow corner (RVT) | 1,739 ps | +136 ps by the layout estimate, 107,884 cells, 25,819 registers, 16,321 um2 | `make synth` |
| Forwarding lookup, stage 1 / stage 2 slack, ideal clocks | 1,739 ps | 833 ps / 1,204 ps | `make synth` |

Formal and model results (outside CI):

| Check | Result | Make target |
|---|---|---|
| Stagger line exact delay, DEPTH 4, D = 1, 2, 3 | proved (unbounded) | `make formal` |
| Store FIFO write order, no unconfirmed store on AXI | no counterexample to depth 20 (bounded) | `make formal` |
| Store FIFO forwarding equals in-order memory | no counterexample to depth 18 (bounded) | `make formal` |
| Replay log consumed exactly once across rollback | no counterexample to depth 14 (bounded) | `make formal` |
| Epoch protocol model | 7,681,657 states, no violation | `make model` |
| Load-path model | 373,677 states, no violation | `make model` |

## Known issues

| Item | Status and reason |
|---|---|
| Stall cost of the main pitch-loop program | 6.61 % against 3 % at D = 8, interval 256, and 27.19 % against 25 % at D = 32, interval 16 (tests dr5_stall_main_*, listed in dv/tests/known_failures.list). Nearly all of it is device-class loads waiting for the checker's matching request, which the design requires so that a transient fault ahead of a device read stays recoverable. The program reads a sensor every 40 instructions, so that wait alone is 6.1 % at D = 8. Two attempts were made (stores answered and loads issued at the minimum latency); these are the best figures. The store-heavy and interrupt-heavy programs meet both targets. |
| Full proofs of the store FIFO and the replay log | Undecided after 3,000 to 3,600 s with abc pdr, so counted as failed (`make formal-full`). Only the bounded depths above are claimed. |
| Replay log RAM in synthesis | The wrapper is a flop model and is kept as a black box in `make synth`; it does not yet map to the ASAP7 256 x 128 macro. |
| Release flow | `make pnr`, equivalence of the netlist and the gate-level test have not been run. |
| Coverage | `make coverage` exists and was run on the sync controller's unit bench only (100 % lines and branches of that unit). The 90 % goal over the whole RTL has not been measured. |
| Mutants | Of the 30 deliberate test bugs in dv/mutants/mutants.tsv, 18 are killed and 12 survive (`make mutants`, on the simulator): M01 (stagger), M06 and M07 (signature), M10 and M11 (sync controller), M18, M19 and M21 (state checkpoint), M22 to M25 (replay log). Each survivor needs a new test or an equivalence proof, so the shares of those five units are not yet part of CI. M07 changes the CRC polynomial's feedback tap in both cores alike, which no test compares against an independent CRC, and M21 disables the write-back of a corrected image word, which the read-side ECC injection cannot show. |
| Apply with a device read in flight | A device read answered but not yet committed when an apply halts the primary passes the apply's wait. A region change can then make its replay after a later rollback a second device read. Found by the epoch-protocol model only. |
| Device load corrupted during replay | Replayed device loads are answered from the log without the checker comparison, so a second fault in such a load is a replay divergence and ends in safe state. |
| Dropped replayed interrupt | If the dropped interrupt's instruction index is a device load in the correct run, the load's replay request does not match and ends in safe state. |
| Faults before the flush | Faults reported up to the cycle after the flush join the rollback already under way instead of escalating, because the flush discards the epochs they report on. |
| One device read outstanding | The replay log keeps one pending device read in flops, which relies on at most one device read outstanding (the lockstep port allows one data request). Checked by assertion. |
| Interrupt lines in replay | Recorded lines stop at the trap's commit, so a handler that reads `mip` can see a different value in replay. |
| Epoch prediction in the reference model | Closes are predicted exactly only in smoke_alu. Other tests check a lower bound and that every epoch is confirmed at the end. |
| Sync-point FIFO of three entries | Synthesis warns that its read index can pass the end; the wrap makes index 3 unreachable. |
