# Biya-DCLS

Biya-DCLS is a staggered dual-core lockstep checker with epoch checkpointing
and rollback for the safety processor of a wind-turbine pitch controller. Two
RV32IMF-class cores run the same program, the checker 1 to 32 cycles behind
the primary on delayed copies of its inputs. Commit signatures are compared at
sync points, stores are held until their epoch is confirmed, and a mismatch
rolls both cores back to a SECDED-protected golden image while device reads
and interrupts are replayed from a log. Only repeated or unrecoverable faults
raise the safe-state (feathering) request.

The repository also holds two companion blocks, each of which builds, tests
and lays out alone: `bya_voter`, a triple-redundant sensor voter for the
blade angles and the rotor speed, with drift tracking (see
[Sensor voter](#sensor-voter)), and `bya_foc`, a fixed-point field-oriented
current-loop controller of the pitch motors (see
[Current-loop controller](#current-loop-controller)).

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
| `make test`      | Unit and top-level tests and the core models' smoke tests on Verilator (random start state) and on the simulator (from X), the voter's tests at 4 and 8 groups, and the controller's tests at 3 and 4 axes with its unit benches; `SEEDS=N` adds campaign seeds and random seeds of both companion blocks |
| `make coverage`  | Line and branch coverage of each block's RTL (90 % each), the test plans' cover points, and the port digests of the coverage build against the test build |
| `make formal`    | SymbiYosys proofs at small sizes, all unbounded, and their cover points |
| `make mutants`   | The deliberate one-line RTL faults of dv/mutants/mutants.tsv against their tests, 39 rows for the checker and 30 for each companion block, every row run, with the counts of each block |
| `make lint-foc`, `make test-foc` (likewise `-voter`) | One block's lint or tests alone |
| `make model`     | Murphi models of the epoch protocol and the load path (outside CI) |
| `make synth`     | Synthesis of the whole block at 575 MHz on ASAP7 (outside CI) |
| `make pnr`       | Layout of each unit at the slow and fast corners (outside CI) |
| `make equiv`     | Equivalence of each routed netlist with its RTL (outside CI) |
| `make gls`       | One top-level test on the synthesized netlist and a reset check from X (outside CI) |
| `make synth BLOCK=voter` (likewise `pnr`, `equiv`, `gls`) | The same sign-off steps for the sensor voter, laid out whole (outside CI) |
| `make test-voter-long` | The voter's one-frame test of the longest frame period, 2^24 cycles (outside CI) |
| `make synth BLOCK=foc` (likewise `pnr`, `equiv`, `gls`) | The same sign-off steps for the current-loop controller, laid out whole (outside CI) |
| `make programs`  | Rebuild the pitch-loop programs, Spike logs and traces |

The test command of this project, which CI runs, is:

```
make -k -j "$(nproc)" --output-sync=target formal test coverage mutants lint elab
```

The goals are split into parts (a Verilator build, a test list, a proof, a
mutant row) that make runs side by side on every core, and each part's
output is printed whole when it ends. The CI line (`bash .ci/run` on a clean
clone) with all three blocks last passed on 2026-12-21 in 1,253 s (about 21
minutes) on the 8-core machine, with 1,457 tests and proofs passed and none
failed, and every one of the 99 mutant rows killed or proved equivalent.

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
| Release of an actuator write behind 7 stores, AW and W ready, D = 8 / D = 32 | 28 / 52 cycles | 20 / 44 | `make test` (dr6_release_d8, dr6_release_d32) |
| Safe state after budget overflow, uncorrectable ECC or a fault during recovery | 8 cycles | 1 | `make test` (rb_budget_*, rb_ecc_double, replay_diff_live_fault) |
| Stall cost, D = 8, interval 256: main / store / interrupt program | 3 % | 2.81 % / 0.93 % / 0.30 % | `make test` (dr5_stall_*_d8_i256) |
| Stall cost, D = 32, interval 16: main / store / interrupt program | 25 % | 15.68 % / 7.48 % / 4.92 % | `make test` (dr5_stall_*_d32_i16) |

Sign-off figures (details in Biya-DCLS Synthesis and Layout, section 4):

| Check | Result | Make target |
|---|---|---|
| Whole-block synthesis at 1,739 ps, ASAP7 slow corner | 111,981 cells, 26,414 registers, 18,387.7 um2; worst slack +80 ps by the layout estimate, +99.8 ps by ideal clocks before repair, no negative slack | `make synth` |
| Forwarding lookup, stage 1 / stage 2, ideal clocks | +315.0 ps / +1,223.1 ps | `make synth` |
| Replay log full flag, ideal clocks | +186.6 ps | `make synth` |
| Layout of the seven units at the WC and BC corners, reset release timed | every net routed, 0 router DRC violations, worst setup +175.41 ps (WC, replay log), worst hold +7.24 ps (BC, state checkpoint), worst recovery +817.63 ps (WC, signature unit), worst removal +20.19 ps (BC, recovery manager) | `make pnr` (run unit by unit as `make pnr-unit-<unit>`) |
| Routed netlists against their RTL | all seven equivalent | `make equiv` |
| Synthesized netlist of the whole block | rb_devread_late passes, and every control output is known after reset from X | `make gls` |

Every unit was laid out from the current RTL under constraints that time
the reset release and take the minimum input delay from the launch side at
each corner (Biya-DCLS Synthesis and Layout, section 2).

Verification figures (details in Biya-DCLS Verification Results):

| Check | Result | Make target |
|---|---|---|
| Test lists, Verilator and simulator | 352 top-level, 76 unit and 21 core-model smoke tests, all passing on both | `make test` |
| Line and branch coverage of the checker's RTL | 99.9 % lines (1418/1420), 99.9 % branches (989/990), 55 points waived with reasons, against 90 % | `make coverage` |
| Cover points of the test plan | 96 of 99 hit over 352 passing top-level runs; 3 waived as out of reach (known issues) | `make coverage` |
| Port digests, coverage build against test build | 352 of 352 top-level runs identical | `make coverage` |
| Stagger line exact delay, D = 1, 2, 3 | proved (unbounded) | `make formal` |
| Store FIFO write order, no unconfirmed store on AXI, none lost or duplicated | proved (unbounded, 2-induction) | `make formal` |
| Store FIFO forwarding equals in-order memory | proved (unbounded, 2-induction) | `make formal` |
| Replay log consumed exactly once, differences recovered | proved (unbounded, 3-induction; device reads, interrupt lines tied to zero) | `make formal` |
| Register file against any APB4 requester: shadow writes, CTRL actions, PSLVERR, PREADY, CYCLES_HI latch, read data | proved (unbounded, 6-induction) | `make formal` |
| Mutants (39 deliberate one-line test bugs) | 32 killed, 7 proved equivalent (M01, M06, M10, M11, M19, M23, M96), none waived or open | `make mutants` |
| Epoch protocol model | 10,066,543 states, no violation; 19 switched-off rules each give their counterexample | `make model` |

## Known issues

This is release 1.0. Every feature of the specification is built, every
test of the lists passes (`make test`), every row of the mutant table is
killed or proved equivalent, every proof of `make formal` is unbounded, and no
data corruption or hang is known. The items below are limits of the verification or of the stated
behaviour, each with its reason.

| Item | Status and reason |
|---|---|
| Cover points out of reach | `replay_log_full`, `close_forced_devload_log` and `close_forced_store_wait` are waived in dv/coverage_waivers.txt, because the high-water marks of 48 store entries and 192 log entries close every non-empty epoch before a full FIFO or log can hold a request. |
| Close checker and the log's occupancy | No port shows the cycle in which an epoch is confirmed, so the close checker counts the replay log's entries as a range. A log high-water close is accepted while the largest possible count has reached 192 entries and required once the smallest has. |
| Order of random draws | The AXI memory model, the random interrupt source and the tests draw from one random sequence. Where two of them draw at the same clock edge the simulator sets their order, so an edit of the testbench can change the stimulus of the random tests. Both Verilator builds order them alike, which `make coverage` checks by the port digests of every top-level run. |
| Layout of paths between units | The layout is made unit by unit, so a path between units is timed against the port budgets in layout and in full only by `make synth`. |
| Unit synthesis margin before layout | Each unit is synthesized before its layout, and a unit that misses the clock by the synthesis layout estimate is stopped there. The state checkpoint passes this step by 2 ps and the replay log by 1 ps (`make pnr-unit-state_ckpt`, `make pnr-unit-replay_log`), although both meet the clock after layout by more than 170 ps, so a small change on their worst paths can stop their layout. |
| Sync controller bench and a fault in the cycle of a confirm | The sync controller's unit bench models the signature unit, and its model still confirms in the cycle of the controller's own fault report, which the block blocks. The rule is therefore checked by the signature and recovery checkers and the top-level tests, not by that bench. |
| Epoch boundaries in the confirm-against-fault sweeps | `events_watchdog_confirm`, `events_devreq_confirm` and `events_recovery_confirm` find the epochs around the fault event from the design's close events, through the close checker, which holds every close to the specification's triggers. The expected fault record, restore point and CONFIRMED_EPOCHS then follow from those boundaries and not from an independent prediction of them. |
| Ready in reset | Only the voter's register checker asserts `apb_pready_o` low in reset. The checker's ready comes from a flop reset to 0 and the controller's equals `rst_ni`; both are read by the reset tests but not asserted in reset. |
| One device read outstanding | The replay log keeps one pending device read in flops, which relies on at most one data request outstanding (rule 4 of the lockstep port). Checked by assertion. |
| CI line on two cores | The line has been run on the 8-core machine only. On a 2-core machine make runs two parts at a time, and the CPU time of the parts suggests well over an hour; it has not been measured against the 120-minute limit. |
| Limits in the unit benches | The unit benches of the sync controller and the store FIFO take the store FIFO depth and high-water mark, the checked-read margin, the limit of three unconfirmed epochs, the stagger depth, the epoch store limit, the checker's close margin, the fault cause codes and the region rule from the design's package. A change of one of these constants therefore moves their expected values with it. The top-level tests hold the specification's figures of their own. |
| Replay differences read at the end | `rb_replay_irq_untaken`, `replay_diff_first`, `replay_diff_middle` and `replay_diff_last` read REPLAY_DIFFS and STATUS only after the program's closing WFI, whose commit during a replay that went on too long is itself a difference, so a replay that ends late passes them. The two `replay_diff_last_entry_*` tests read both while the restored run is still short of that WFI. No such test skips a logged WFI wake, because the reference model's check of the checker's stagger would need relaxing around the fault. |
| Interrupt lines in replay | Recorded lines stop at the trap's commit, so a handler that reads `mip` can see a different value in replay. |

## Sensor voter

`bya_voter` takes three sensor channels for each measured quantity, the
angle of each blade and the rotor speed, and votes one value per quantity at
every control frame. It decides which channels are usable, votes the median
of three or the mean of two that agree, tracks each channel's slow drift
from the voted value, and latches a channel out after a persistent
disagreement or an excessive drift. All results change together in one
cycle, and the result registers have no read side effects, so the lockstep
cores can read them inside their speculative-read window. The block has no
connection to `bya_dcls`. It is specified in the Biya Sensor Voter Interface
Specification, and its verification in Biya Sensor Voter Verification
Results.

```
 sensor_sample_i (3 x GROUPS channels)        frame_sync_i
        |                                          |
        v                                          v
 +-------------+  snapshot  +------------------+  one group   +--------------+   +-------------+
 | capture     |----------->| frame sequencer  |  per cycle   | vote         |<->| drift       |
 | sample, age |            | timer, sync,     |------------->| pipeline     |   | tracker     |
 | prescaler   |            | shadows, clears  |              | usable, vote,|   | 41-bit      |
 +-------------+            +------------------+              | persistence  |   | estimates   |
        |                           ^                         +--------------+   +-------------+
        |                           | configuration                  | commit per group
        |                  +---------------------------------------------------+
        +----------------->| registers and APB4 target                         |--> result_o,
          latest samples   | results, status, fault record, counters, IRQ      |    frame_done_o,
                           +---------------------------------------------------+    fail_o, irq_o
```

Features:

- GROUPS of three channels each, 1 to 8 by parameter and 4 by default, with
  24-bit samples taken on every channel in every cycle, the latest one
  winning.
- Frame ticks from an internal period timer of 32 to 2^24 cycles or from an
  external frame sync, chosen at once by register. A tick during a frame is
  dropped and counted as an overrun.
- At each accepted tick the configuration shadows load, pending channel
  clears apply and every channel is copied in one cycle. Each group then
  takes its own slot in a pipeline that handles one group per cycle.
- A channel is usable when its group and the channel are enabled, it is not
  latched out, its sample is free of an error flag, younger than TIMEOUT and
  inside the group's range. Three usable channels give the median, two give
  their floor mean when they agree within DEV_LIMIT, and one gives a
  degraded result if SINGLE_OK is set. Otherwise the group fails and holds
  its last valid value.
- Exact deviations, disagreement flags, persistence counts with latch-out at
  PERSIST (1 to 15), and a drift estimate of 41 bits per channel with
  DRIFT_SHIFT 0 to 15 and full-precision warning and limit compares.
- APB4 target with sticky causes, a fault record of the first latch-out,
  frame and overrun counters and five interrupt sources. The C register
  header is sw/bya_voter_regs.h.

### Measured results

The voter's targets are results within 20 cycles of the tick at four
groups, frames every 32 cycles, samples on all channels in every cycle, and
575 MHz on ASAP7 (Biya Sensor Voter Interface Specification, section 5.3). Every figure below names the make target
that measured it.

| Target | Requirement | Measured | Make target (test) |
|---|---|---|---|
| Tick to results, four groups | 20 cycles | 12 | `make test` (measure_latency) |
| Tick to results, eight groups | GROUPS + 8 by the specification | 16 | `make test` (measure_latency) |
| Frame period, internal timer | 32 cycles | 32 at FRAME_PERIOD = 31 | `make test` (measure_period) |
| Closest accepted external ticks, four / eight groups | none stated | 13 / 17 cycles | `make test` (measure_period) |
| Samples on every channel in every cycle | every cycle | every cycle, in every random test | `make test` (random_*) |
| Synthesis at 1,739 ps, ASAP7 slow corner | no negative slack | 22,258 cells, 5,537 registers, 3,525.7 um2; +35 ps by the layout estimate, +13.1 ps by ideal clocks before repair | `make synth BLOCK=voter` |
| Layout of the whole voter at the WC and BC corners, reset release timed | every net routed, no DRC violation, no negative slack | 31,769 cells, 4,266.2 um2, 0 unrouted nets, 0 router DRC violations; setup +139.37 ps, hold +56.78 ps, recovery +1,018.64 ps and removal +88.19 ps (WC), setup +610.40 ps, hold +8.07 ps, recovery +1,199.78 ps and removal +26.98 ps (BC) | `make pnr BLOCK=voter` |
| Value unit against release 1.0 | equal | equivalent | `make equiv-rtl BLOCK=voter EQUIV_UNIT=voter_vote_value EQUIV_BASE=64103a0 EQUIV_RESET=rst_ni` |
| Routed netlist against its RTL | equal | equivalent | `make equiv BLOCK=voter` |
| Synthesized netlist | one test and a reset check | random_vote passes, every control output known after reset from X | `make gls BLOCK=voter` |

Verification figures:

| Check | Result | Make target |
|---|---|---|
| Voter test lists at 4 and 8 groups, Verilator and simulator | 61 tests at each size, all passing on both, and the C register header checked against the testbench's own register map | `make test` (`make test-voter-header` for the header) |
| Longest frame period, one frame of 2^24 cycles | passes at 4 and 8 groups on Verilator and on the simulator, 14 min 22 s at JOBS=3 | `make test-voter-long` |
| Line and branch coverage of the voter's RTL | 100 % lines (768/768), 100 % branches (228/228), 1 point waived with its reason, against 90 %; port digests of all 61 runs equal to the test build's | `make coverage` |
| Cover points of the voter's test plan | 39 of 39 hit over 61 passing runs, none waived | `make coverage` |
| Frame done exactly GROUPS + 8 cycles after each accepted tick, every other tick an overrun | proved (unbounded, 12- and 14-induction at one and two groups) | `make formal` |
| Results change only at frame done, all groups together | proved (unbounded, PDR, two groups) | `make formal` |
| Vote equals a sorted reference, deviations exact | proved (unbounded, 6-induction, 6-bit and 24-bit samples) | `make formal` |
| Latched-out channel stays out until its clear, a clear applied exactly once | proved (unbounded, 12-induction, one group) | `make formal` |
| Mutants (30 deliberate one-line test bugs) | 28 killed, 2 proved equivalent (M50, M52) | `make mutants` |

### Known issues

This is release 1.0 of the voter. Every feature of its specification is
built, every test of its lists passes, its 30 mutant rows are closed, and
no data corruption or hang is known. The items below are limits of the
verification, each with its reason.

| Item | Status and reason |
|---|---|
| Longest frame period outside `make test` | `vr6_frame_period_max` simulates one frame of 2^24 cycles, which takes minutes, so it runs in `make test-voter-long` and not in CI. |
| Reach of the proofs | The frame, latch and clear proofs run at one and two groups, with reset only in the first cycle. At four and eight groups and for resets in mid-frame these properties are checked by the property checker in simulation. The vote proofs take the usable flags as free inputs. |
| Sizes simulated | The tests run at four and eight groups. One group is checked by lint only. |
| Counter ranges | An age counting up to 65,535 from a sample, and the wrap of FRAME_COUNT and OVERRUN_COUNT, are not reached by a test. A persistence count of 15 cannot be seen, because the channel latches out when it gets there. |
| Register decode in the access phase | The voter's register file decodes the address and checks the written value in the access phase, so every write strobe and the clears of the fault record, the sticky flags and the interrupt status carry that decode from `apb_penable_i`, onto up to 580 group-configuration bits. The block meets the clock with it (`make synth BLOCK=voter`, no negative slack) and in layout. The lockstep checker's register file decodes in the setup phase instead; the voter's has not been changed. |

## Current-loop controller

`bya_foc` closes the phase-current loops of the pitch motors: AXES
permanent-magnet synchronous motors, three by default, each on a three-phase
two-level inverter. In every PWM period it triggers the phase-current ADC,
captures each rotor's electrical angle, transforms the measured currents
into the rotor frame, runs a PI controller for each of id and iq, limits the
voltage vector, transforms it back and drives the inverter with
center-aligned space-vector PWM with dead time. It trips an axis on
overcurrent, on a gate-driver fault, on the system trip input, on a software
request and after repeated bad steps. The block has no connection to the
other two. It is specified in the Biya Current-Loop Controller Interface
Specification, and its verification in Biya Current-Loop Controller
Verification Results.

```
 adc_sample_i            angle_i (per axis)                     adc_trigger_o
      |                        |                                      ^
      v                        v                                      |
 +-------------+  records +-----------------+  one step   +-----------------------+
 | capture     |--------->| step sequencer  |  per cycle  | transform: Clarke,    |
 | classify,   |          | trigger, angle, |------------>| Park (CORDIC)         |
 | calibrate,  |          | windows, issue, |             +-----------------------+
 | overcurrent |          | commit decision |                        |
 +-------------+          +-----------------+             +-----------------------+
      |                       ^       |                    | PI d and q,           |
      |                       |       | commit             | integrators           |
      |                       |       v                    +-----------------------+
      |                 +-------------------+                        |
      |                 | PWM: time base,   |             +-----------------------+
      |                 | compares, dead    |             | voltage limit and     |
      |                 | time, gates       |--> gate_o   | inverse Park (CORDIC) |
      |                 +-------------------+             +-----------------------+
      |                       ^                                      |
      |                       |                           +-----------------------+
      +---------------------->| registers and protection |<--| modulator: min-max,  |
        overcurrent           | APB4, shadows, trips,     |   | duty clamp, compares  |
                              | fault record, counters    |   +-----------------------+
 gate_fault_ni --> sync ----->|                           |--> tripped_o, step_done_o, irq_o
 system_trip_i -------------->+---------------------------+
```

Features:

- AXES axes, 1 to 4 by parameter and 3 by default, each with three current
  channels, its own encoder angle, six gates and a gate-driver fault input.
- A tagged ADC stream of at most one sample per cycle in any channel order,
  classified in the cycle it arrives (window of a running axis, or stray),
  calibrated per channel through one pipelined multiplier and compared with
  the axis's overcurrent limit.
- One up-down PWM time base of 256 to 65,535 counts for every axis, the ADC
  trigger at any count of the up half, compares loaded at the valley, and a
  dead time of 0 to 1,023 cycles on each gate's own turn-on.
- A step per axis and PWM period: Clarke and Park transforms, d and q PI
  controllers with integrator clamp, feed-forward and conditional
  integration, a vector limit, an angle advance and inverse Park transform,
  and min-max zero-sequence modulation with duty clamps. Every step is exact
  to the bit, and one pipelined CORDIC module serves the three rotations.
- Per-axis configuration shadows loaded at the trigger, with an update lock.
- Trips on overcurrent, gate-driver fault, the system trip input, a software
  request and BAD_LIMIT consecutive bad steps, each turning the gates off
  within its bound, with a fault record, step and bad-step counters and five
  interrupt sources behind an APB4 target. The C register header is
  sw/bya_foc_regs.h.

### Measured results

The controller's targets are the compares in the shadow within 100 cycles of
a ready set, the gate-off bounds of each trip cause, every axis's step within
one PWM period at PERIOD = 256, samples in every cycle, and 575 MHz on ASAP7
(Biya Current-Loop Controller Interface Specification, section 9). Every
figure below names the make target that measured it.

| Target | Requirement | Measured | Make target (test) |
|---|---|---|---|
| Ready set to compare shadow, one axis | 100 cycles | 79 | `make test` (measure_latency_one_axis) |
| Every axis with a set ready, three / four axes | 102 / 103 cycles | 81 / 82 | `make test` (measure_latency_all_axes) |
| Gates off after the system trip / a software trip | 3 cycles | 2 / 2 | `make test` (trip_system, trip_software) |
| Gates off after a gate-driver fault | 4 cycles | 4 | `make test` (trip_driver_fault) |
| Gates off after an overcurrent sample at the port | 8 cycles | 7 | `make test` (trip_overcurrent) |
| Steps of every axis at PERIOD = 256, SAMPLE_WINDOW = 256, three and four axes | one PWM period (512 cycles) | 340 cycles from the trigger to the last commit | `make test` (measure_step_time) |
| Settling of an iq and an id reference step, closed loop with the testbench motor | none stated | 8,704 and 4,608 cycles (three axes) | `make test` (iq_step, id_step) |
| Samples accepted | every cycle | every cycle, in every random test | `make test` (random_*) |
| Synthesis at 1,739 ps, ASAP7 slow corner | no negative slack | 45,046 cells, 10,303 registers, 7,239.3 um2; +4 ps by the layout estimate, -88.9 ps by ideal clocks before repair | `make synth BLOCK=foc` |
| Layout of the whole controller at the WC and BC corners, reset release timed | every net routed, no DRC violation, no negative slack | 61,890 cells, 8,541.5 um2, 0 unrouted nets, 0 router DRC violations; setup +93.16 ps, hold +51.84 ps, recovery +871.95 ps and removal +92.25 ps (WC), setup +588.96 ps, hold +6.70 ps, recovery +1,134.14 ps and removal +34.53 ps (BC) | `make pnr BLOCK=foc` |
| Routed netlist against its RTL | equal | equivalent | `make equiv BLOCK=foc` |
| Synthesized netlist | one test and a reset check | iq_step passes, every control output known after reset from X | `make gls BLOCK=foc` |

Verification figures (details in Biya Current-Loop Controller Verification
Results):

| Check | Result | Make target |
|---|---|---|
| Controller test list at three and four axes, Verilator and simulator | 69 tests at each size, all passing on both | `make test` |
| Reference model self-test, CORDIC and PWM unit benches | passing on both simulators | `make test` |
| Mutants (30 deliberate one-line test bugs) | 26 killed, 4 proved equivalent (M65, M69, M71, M85) | `make mutants` |

### Known issues

The controller is in work and not yet released. Every feature of its
specification is built and every test of its lists passes. The items below
are open, each with its reason.

| Item | Status and reason |
|---|---|
| Synthesis by ideal clocks | `make synth BLOCK=foc` meets the clock by the layout estimate (+4 ps) and after layout (+93.16 ps WC setup), but misses it by 88.9 ps by ideal clocks before repair. The worst paths are the PI's gain products (17 x 16 bits), the CORDIC iterations, whose direction bit fans out to every add and subtract of the stage, and the CORDIC's gain correction and the modulator's scaling multiply. They are to be split in the RTL. |
| Coverage and proofs | The controller's line and branch coverage, cover points, port digests and SymbiYosys proofs have not been run. |
| Axes ready together | At most one sample arrives per cycle, so no two axes become ready in one cycle. The lowest-first choice of the issue and the stale flag of a step whose axis ran again cannot be reached from the ports, so no test exercises them. The miter that proves M69 equivalent shows the second: an axis stopped during a flight runs again only after the next trigger, which comes after the commit cycle. |
| Sizes simulated | The tests run at three and four axes. One and two axes are checked by lint only. |
| Settling limit | The step tests accept up to 30 PWM periods to settle. The specification states no settling target. |
| Register decode in the access phase | The controller's register file decodes the address and checks the written value in the access phase, so every write strobe, the fault clear and the start pulse carry that decode from `apb_penable_i`, through the start pulse onto the 1,152 shadow bits of the axes. These paths are not among the misses of the row on synthesis by ideal clocks. To be moved into the setup phase, as in the lockstep checker's register file. |
