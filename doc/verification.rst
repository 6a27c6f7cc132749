==============================
Biya-DCLS Verification Results
==============================

1 Testbench
===========

The block is verified by self-checking simulation, full
SymbiYosys proofs, and deliberate one-line faults (mutants). Simulation runs
the unit benches of the sync controller and the store FIFO and the top-level
bench. The top-level bench holds the transaction-level reference model, the
AXI and APB models, two pairs of core models and the following independent
checks, all on in every test:

* the reference model, written from the Biya-DCLS Interface Specification,
  which checks every load, store, device read, release and rollback;
* the signature monitor, which builds both cores' signature words from the
  ports (each commit beat with the request folds of its span), folds them
  with its own bit-serial CRC-64 (section 4.2 of the specification) and
  checks both signatures that the design compares at every checker close;
* the bound checker modules of every unit, with the property checkers of
  the stagger line, store FIFO and replay log that mirror the proofs of
  section 3;
* the epoch close checker, which tracks every close trigger of table 4.1
  of the specification from the ports and checks every epoch boundary;
* the device model's side-effect checks, which flag a second read of a
  side-effecting register and a read of one by an instruction that never
  commits in a confirmed epoch;
* the cycle watchdog of the testbench.

The signature monitor checks its CRC against the published check value of
CRC-64 (0x6C40DF5F0B497347 over the ASCII string "123456789" from a zero
start) before the first cycle.

The top-level bench holds its own limits, widths, image word map, register
map, reset values and fault cause codes in ``bya_tb_pkg``, typed from the
Biya-DCLS Interface Specification (sections 3, 4, 5, 7 and 8). Of the
design's package it imports only the port types of ``bya_dcls``, so a
changed limit or reset value in the RTL fails the tests instead of moving
the expected values with it. The close checker, the signature monitor and
the cover module read single fields of the design's internal records (the
parameters in force, the close event, the fault record and the memory path
status). The unit benches test each unit at its own ports with the design's
package, limits included.

The following table gives the top-level tests of rules that reach across
units, with what each one checks.

.. table:: Tests of cross-unit rules (``make test``)

   =============================== ==============================================================
   Test                            Check
   =============================== ==============================================================
   ``events_reset_hold``           Both cores held in their own reset for 12,800 cycles at
                                   WATCHDOG 4096 raise no fault, rollback or safe state, and a
                                   program then runs to its end (``_short``: WATCHDOG 64)
   ``events_watchdog_confirm``     WATCHDOG stepped one cycle at a time across the cycle of a
                                   confirm: the fault record, the restore point and
                                   CONFIRMED_EPOCHS name the same epoch at every step
   ``events_devreq_confirm``       The same for a DEVREQ event, over AXI read latencies 1 to 16
   ``events_recovery_confirm``     A WATCHDOG event in the cycle of the first confirm after a
                                   restore gives the outcome of a fault during recovery
   ``regs_whole_word``             A write with a bit above its fields is refused with PSLVERR
                                   and changes nothing, for CTRL and every narrower register
   ``replay_diff_last_entry_*``    The last entry logged (a device read, an interrupt) is skipped
                                   by the restored run: replay ends there, read while the run is
                                   still short of its closing WFI (STATUS[7], REPLAY_DIFFS 1)
   ``regs_cycles_wrap``            CYCLES set by the testbench just below the carry into its
                                   upper half: the CYCLES_HI latch across the carry, refused
                                   writes to CYCLES_LO and CLR_COUNTERS
   ``reqpath_direction_*``         A store presented as a load by the primary or the checker is
                                   found at the sync point and rolled back, and its store never
                                   reaches AXI
   =============================== ==============================================================

The APB tests drive transfers back to back, with the next setup phase in the
cycle after an access phase, and check every transfer against a register
model of their own for PSLVERR, read data and zero wait states. The
following table gives them.

.. table:: Tests of the APB target (``make test``)

   =============================== ==============================================================
   Test                            Check
   =============================== ==============================================================
   ``apb_b2b_registers``           Every writable register written and read back, back to back
   ``apb_b2b_refused``             Refused writes (out of range, partial strobes, unmapped,
                                   read-only, CTRL above bit 3) directly before and after good
                                   ones change nothing
   ``apb_random``                  About 600 random transfers, seeds 1 and 2
   ``apb_ctrl_values_0_7``,        Each of the 16 CTRL values on a run that holds a fault record,
   ``apb_ctrl_values_8_15``        a write error, a replay difference and non-zero counters,
                                   between two refused CTRL words, then every record, STATUS and
                                   counter read back to back
   ``apb_cycles_latch``            CYCLES_LO then CYCLES_HI with 0 to 30 idle cycles between, and
                                   CYCLES_HI alone
   ``apb_meet_*``                  A clear's access phase placed from three cycles before to three
                                   cycles after the first read that shows a fault, write error,
                                   replay difference or confirm (section 7.1 of the
                                   specification)
   ``apb_reset_first_cycle``       A burst whose setup phase is the first cycle after reset
   ``apb_reset_in_transfer``       Reset in the setup or access phase of 12 transfers leaves every
                                   register at its reset value
   =============================== ==============================================================

The upper half of CYCLES needs 2^32 cycles to change, so every test but
``regs_cycles_wrap`` sees it at zero. That test writes the counter just below
the carry from the testbench, through its hierarchical name at a falling
clock edge, and then checks the latch against the testbench's own cycle
count, so it finds a latch on the wrong transfer. ``apb_cycles_latch`` finds
a latch of the wrong word or a read that disturbs the count.

2 Coverage
==========

2.1 Line and branch coverage
----------------------------

``make coverage`` builds the benches with Verilator line coverage, runs the
unit lists and every top-level list, merges the data of the passing runs and
counts the lines and branches of ``rtl/*.sv``. The bound checkers in
``rtl/chk/`` are not counted. Verilator 5.052 records every ``if``, ``else``,
``case`` item and ``?:`` arm as a branch point. The target fails below 90 %
of lines or of branches. Every excluded line is listed in
``dv/coverage_waivers.txt`` with its reason, and a waiver that no longer
matches a coverage point fails the target.

The figures of the last run are given in the following table. That run
merged all 352 top-level tests, which passed, and the 76 unit tests of the
sync controller and the store FIFO. The package files hold no counted line
of their own.

.. table:: Line and branch coverage (make coverage)

   =============================== ============ ============ ========
   RTL file                        Lines        Branches     Waived
   =============================== ============ ============ ========
   bya_crc64.sv                    3/3          3/3          42
   bya_dcls.sv                     4/4          0/0          0
   bya_recovery_regs.sv            243/243      56/56        0
   bya_recovery_seq.sv             72/72        31/31        5
   bya_replay_log.sv               87/89        44/44        0
   bya_replay_log_record.sv        82/82        30/30        0
   bya_replay_log_replay.sv        104/104      41/41        0
   bya_signature.sv                87/87        35/35        0
   bya_signature_core.sv           44/44        23/23        0
   bya_stagger.sv                  54/54        20/20        2
   bya_state_ckpt.sv               79/79        51/51        6
   bya_state_ckpt_restore.sv       65/65        30/31        0
   bya_store_fifo.sv               122/122      165/165      0
   bya_store_fifo_drain.sv         25/25        31/31        0
   bya_store_fifo_entries.sv       80/80        100/100      0
   bya_store_fifo_fwd.sv           17/17        19/19        0
   bya_store_fifo_read.sv          58/58        81/81        0
   bya_sync_ctrl.sv                186/186      225/225      0
   macro/fakeram_256x128.sv        6/6          4/4          0
   Total                           1418/1420    989/990      55
   Total, per cent                 99.9 %       99.9 %
   =============================== ============ ============ ========

The waived points are the elaboration-time functions of the two CRC-64
instances and the reset image, the clamp of a D of zero, which the DELAY
register refuses, and the recovery sequencer's fault for a restore that
overruns its bound. The branch left open is the restore sequencer's wait
for a merge that is still pending when a restore starts, which no test has
yet produced. The two lines left open in ``bya_replay_log.sv`` choose the
end compare for a cycle in which a replayed answer and the drop of an old
entry meet, which no test has produced either.

2.2 Cover points
----------------

The cover points of the test plan are counted by ``dv/tb/bya_cover.sv``,
which is bound into the top level. Each run prints every point with its
count, and ``make coverage`` adds them up over the passing top-level runs.
The target names every point with no hit and then fails. The points are
listed in the following table.

.. table:: Cover points

   ================================= =============================================================
   Point                             Condition
   ================================= =============================================================
   corner_mismatch_later_epoch       Mismatch fault while two or more epochs are unconfirmed
   corner_rollback_forwarded_store   A load took bytes from the store FIFO since every epoch was
                                     last confirmed, and the next flush drops stores
   corner_ecc_mid_restore            Corrected or uncorrectable image word while a restore runs
   corner_irq_in_stagger             Rollback starts after an interrupt entry of the primary that
                                     the checker has not yet committed
   corner_fifo_full_i16_d32          Store FIFO full with INTERVAL 16 and D 32 active
   close_*                           Each close trigger of table 4.1 of the specification in a
                                     cycle with a close, forced closes by their reason
   fault_*                           Each fault cause that can occur (all but REPLAY)
   reg_read_*, reg_write_*           Every readable register read and every writable register
                                     written without PSLVERR, active copies included
   cfg_dN_iM                         A confirm with D of 1, 8 or 32 and INTERVAL of 16, 256 or 65,536
   store_fifo_full                   64 entries in the store FIFO
   replay_log_full                   256 entries in the replay log
   replay_log_high_water             The log's high-water mark of 192 entries
   rollback_later_0, _1, _2          Rollback halts both cores with 0, 1 or 2 epochs behind the
                                     failed one
   read_speculative, read_checked    Device-class read issued on AR inside or outside the window
   replay_difference                 A replay ends at a difference
   ================================= =============================================================

In the last run 96 of the 99 points were hit. Every point of the
speculative-read window, the checked reads and the replay differences is
hit, with their registers (SPEC_BASE, SPEC_MASK, their active copies and
REPLAY_DIFFS). Three points cannot be reached by any legal stimulus. They
stay in the cover module and are waived by name in
``dv/coverage_waivers.txt``, and a waived point that is hit fails the
target, so that its waiver is removed. The three are:

* ``replay_log_full``: the high-water close at 192 entries closes every
  later epoch after its first instruction, and at most three epochs may be
  unconfirmed before the primary is halted, so the log stays well below 256
  entries;
* ``close_forced_devload_log``: a device-class load waits for log space
  only in a full log;
* ``close_forced_store_wait``: the store FIFO's high-water mark of 48
  entries closes every epoch that holds a store before the FIFO fills, so
  the FIFO is full only of confirmed stores. The closure test
  ``store_wait_close`` holds the FIFO full behind ALU instructions and
  finds the high-water close first.

The log's high-water points (``replay_log_high_water`` and
``close_high_water_log``) are reachable. Checked reads close their epochs,
so only reads in the speculative window fill the log. The closure tests
``log_spec_fill_d8`` and ``log_spec_fill_d32`` issue 600 back-to-back reads
in the window and reach both points. The close checker counts the log's
entries from the port events and frees them within the confirm window after
each checker close, because no port shows the cycle of a confirmation. It
accepts a log high-water close while the largest count it allows has reached
192 entries, and fails an epoch that runs more than 3 cycles past the point
where the smallest count reaches 192. In ``log_spec_fill_d8`` and
``log_spec_fill_d32`` every high-water close came in the cycle the smallest
count reached 192 (``make test``). The last run
of ``make coverage`` hit 96 of the 99 points over 352 passing top-level
runs, with the three above waived.

2.3 Failing tests
-----------------

No top-level, unit or core-model smoke test failed in the last full run of
the lists on Verilator and on the simulator (``make test``), and the
known-failures list is empty. No test failed in the last run of
``make coverage`` either. An earlier run of the coverage build failed
``apply_interval_traffic`` seed 2, which judged a read requested in the
cycle of an apply's release as a held read, and the testbench has since
been corrected.

The coverage build used to run some seeds a few cycles apart from the test
build, and ``probe_checker_fault_in_replay`` then missed the window in
which it places its second fault. The AXI memory model took its R and B
valid chances as the last operand of ``&&``. Verilator drew them every
cycle in the test build and only behind a due response in the coverage
build, so the random sequence that sets every later latency and ready
parted after the first due response. The draws are now statements of
their own, which keeps the test build's sequence in both builds.

2.4 Port digests
----------------

Coverage counters must not change what a run does. Every top-level run
therefore ends with one ``DIGEST`` line, which gives the test, the seed and,
for each stream of the following table, the count of records and a 64-bit
running hash of them. Every record is hashed together with its cycle number,
and the records are sampled at the falling clock edge.

.. table:: Streams of the DIGEST line

   ======== ===============================================================
   Stream   Record
   ======== ===============================================================
   writes   AW address, and W data with strobes, at each handshake
   reads    AR address and protection at each handshake
   pri      Every primary commit beat
   chk      Every checker commit beat
   apb      Every completed APB access, with its read data and PSLVERR
   ======== ===============================================================

``make coverage`` compares the line of every top-level run with the line of
the same test and seed in the Verilator logs of ``make test``, and fails on
a difference, a missing log or a missing or unparsed line. ``make test``
must therefore run first in the same build folder. ``make coverage-digests``
repeats the comparison on the logs of the last runs. The plusarg
``+DIGEST_TRACE`` prints every hashed record, so that two logs can be
compared record by record.

In the last run of ``make coverage`` the lines of all 352 top-level runs
matched those of the test build.

The memory model, the random interrupt source and the tests' own draws
still take from one random sequence. Where two of them draw at the same
clock edge, the order of the draws is the simulator's. Both Verilator
builds order them alike, and a build that orders them differently fails the
comparison.

3 Formal proofs
===============

3.1 Proofs in CI
----------------

``make formal`` runs the SymbiYosys tasks below, ``FORMAL_JOBS`` at a time
(2 by default). Each verdict line states whether the task is a full proof,
a bounded proof with its depth or a cover with its depth. Only a run that
ends in PASS counts. An error, a failed assertion, an unknown result and a
time-out (1,200 s a task by default) each fail the target. The results of
the last run, with two tasks at a time (``FORMAL_JOBS=2``) on a machine
shared with other builds, are listed in the following table. The whole run,
with the voter's tasks, took 6 minutes 20 seconds.

.. table:: Formal tasks (make formal)

   ============== =========== ============================== ============= ==============
   Harness        Task        Property group                 Kind          Result
   ============== =========== ============================== ============= ==============
   stagger line   d1          Primary register, checker      Full proof    Proved, 3 s
                              bundle delayed by D, halt
   stagger line   d2          Same, D = 2                    Full proof    Proved, 8 s
   stagger line   d3          Same, D = 3                    Full proof    Proved, 13 s
   store FIFO     order       Store order on AXI, only       Full proof    Proved, 20 s
                              confirmed stores, each once,
                              drain bound
   store FIFO     fwd         Forwarded load data equals     Full proof    Proved, 29 s
                              in-order memory
   store FIFO     reach       Five reachability covers       Cover, 24     Reached, 16 s
   replay log     replay      Replay once and in order,      Full proof    Proved, 198 s
                              differences recovered
   replay log     reach       Three reachability covers      Cover, 30     Reached, 28 s
   register file  regs        Shadow writes, CTRL actions,   Full proof    Proved, 75 s
                              PSLVERR, PREADY, CYCLES_HI
                              latch and read data against
                              an APB4 requester
   register file  reach       Eight reachability covers      Cover, 12     Reached, 78 s
   ============== =========== ============================== ============= ==============

The stagger line proofs are made at a line of four entries by PDR. The store
FIFO and replay log harnesses use four-entry FIFOs. The two store FIFO
proofs are 2-induction (smtbmc with bitwuzla) with strengthening invariants
that tie the shadow model to the unit's pointers, entries and epoch counts,
byte ages and superseded bits, write channels, request state, read queue and
forwarding pipeline. The harness places the store FIFO's property checker,
which keeps the shadow of committed stores, so the store-side properties
that both need are written once and proved as the simulations run them.
These are the write order and confirmation, single beats and WLAST, drain
progress, and the invariants that hold in the unit's real use (entries
against the shadow, epoch counts, byte ages, the reserved slot and the write
channels). Each is one expression, the form that the proof tools accept, and
both tasks prove them. The checker's two load properties are switched off in
the proof (``LOAD_CHECKS``), because the harness checks loads against
in-order memory at a watched byte instead. The invariants on the request
state, read queue and forwarding pipeline stay in the harness.

Planted faults on copies (draining up to the tail instead of the confirmed
boundary, and dropping the set of a superseded bit) fail the bounded check
at depth 12, and the first one leaves the induction undecided, which fails
the target. With the checker placed in the harness, the second fault was
planted again on a copy, whose order task was changed to a 12-step bounded
run. It failed at step 10 on the checker's byte-age assertion.

3.2 Replay log proof
--------------------

The replay log's once-only replay is proved by 3-induction with bitwuzla.
Strengthening invariants in the harness tie the log's pointers, level
flags, lookahead slots, pending read and discarded reads to the harness's
program and core models. The invariants that hold in the unit's own use
(pointer order, level flags, replay within the log, the armed flag, and a
pending read that is logged and not yet consumed) also run as assertions of
the replay log's property checker in every simulation. The harness ties the
interrupt lines to zero and has no traps, so the proof covers the replay of
device reads, and interrupt and WFI entries are verified in simulation
only. A planted fault on a copy, which lets the log answer before the first
read's data has arrived, fails a 16-step bounded run at step 9 and leaves
the induction undecided.

3.3 Register file proof
-----------------------

The register file of the recovery manager is proved against any requester
that keeps the APB4 protocol: a setup phase, then one access phase with the
direction, address, write data and strobes held, then an idle cycle or the
next setup phase, with the strobes low on reads. Every other input of the
unit is free. A model in the harness, written from the Biya-DCLS Interface
Specification (sections 6 and 7.1), checks each shadow register from DELAY
to SPEC_MASK and ECC_INJECT, the active copies at an apply load, APPLY, the
three clears and that nothing else clears, the refused CTRL values,
PSLVERR, PREADY, the CYCLES_HI latch and the read data of every mapped
register. The proof is 6-induction with bitwuzla, and the cover task shows
back-to-back transfers, the clears, the CYCLES_LO then CYCLES_HI pair and
apply loads reachable under the protocol constraints. The harness names the
unit's shadow, counter, record and apply registers for its invariants.

The proof leaves these cases open: apply pending after an APPLY write in the
cycle of an apply load, ARMED after an ECC_INJECT write in the cycle that a
restore reads the word, STATUS bits 0 to 2, 6, 8 and 9 (wired from the
unit's inputs), the contents of a fault or write-error record when it
latches, and a reset after the first cycle. Eight faults planted on copies
were run against it: five failed with a counterexample and two left the
induction undecided, which fails the target. The eighth, read data driven
in the setup phase, passed, because APB4 gives read data no meaning outside
the access phase.

3.4 Simulation twins
--------------------

Every proven property of the stagger line, the store FIFO and the replay
log is also written as concurrent SVA in a property checker in ``rtl/chk/``, which is bound in the top-level bench and runs in
every test on Verilator and on the simulator. The store FIFO harness places
that checker itself, so its store-side rows below name one assertion that is
both proved and simulated. The pairs are given in the following table.

.. table:: Proven properties and their assertions

   ============ ================================================ =================================
   Harness      Proven property                                  Assertion in rtl/chk/
   ============ ================================================ =================================
   stagger      Primary bundle zero in the first cycle           a_pri_reset_value
   stagger      Primary bundle is the registered next bundle     a_pri_register
   stagger      Checker bundle, less halt, is the primary's of   a_chk_delayed
                D cycles before
   stagger      Checker halt is the primary's of D cycles        a_chk_halt_delayed
                before, outside a forced halt
   stagger      Forced halt holds the checker                    a_chk_halt_forced
   store FIFO   AW of confirmed stores only, in commit order     a_aw_confirmed_in_order
   store FIFO   W of confirmed stores only, in order, with data  a_w_confirmed_in_order
   store FIFO   AW single beat, INCR, unprivileged               a_aw_single_beat
   store FIFO   W always last                                    a_w_last
   store FIFO   Confirmed stores drain within the bound          a_drain_progress
   store FIFO   Stores held never exceed the depth               a_store_entries_bounded
   store FIFO   No response without a request                    a_response_has_request
   store FIFO   Forwarded bytes equal in-order memory            a_forwarded_bytes
   store FIFO   AR single beat, INCR, unprivileged               none
   store FIFO   No access fault on a normal load                 none
   replay log   Log answer only to a waiting request             a_answer_has_request
   replay log   Replayed data is the data first read             a_answer_is_first_read
   replay log   No replay fault                                  none
   replay log   Replay or read answered within the bound         none
   ============ ================================================ =================================

Four proven properties have no assertion twin yet. The store FIFO twin of
the entry bound checks the held entries alone, without the stores already
answered to the core.

4 Mutants
=========

The mutant table holds 39 deliberate one-line test bugs across the seven
units of the lockstep checker, 31 drawn at random and eight placed by hand
in the register file's setup-phase selects, and 30 of each companion block,
which their own verification results describe. ``make mutants`` applies each row to
a copy of the repository and runs the row's test on the simulator, or the
whole top-level or unit list for a row without one. It first runs the
baseline of every bench that the rows need, the benches side by side, and
then runs the rows ``MUTANT_PARALLEL`` at a time (``JOBS`` by default). A
row is found by its old text, so an edited file does not lose it. A kill
counts only for a failed self-check, assertion or cycle watchdog of a test
that passes on the unchanged copy. A build error or a wall-clock time-out is
never a kill.

A survivor is closed by a new test, by a proof of equivalence, or by a
waiver with its reason in ``dv/mutants/waivers.txt``, at most two in each
block's table. Waived rows, and rows listed as open in
``dv/mutants/open.txt``, run on every ``make mutants`` like the others, and
the verdict prints the counts of each block. There are two proofs, and both
run again on every ``make mutants``:

* ``dv/mutants/equiv.sh`` reads the unit twice, makes asynchronous resets
  synchronous and runs Yosys's ``equiv_make``, ``equiv_simple`` and
  ``equiv_induct`` on the whole unit;
* ``dv/mutants/equiv_miter.sh`` places the unit and its mutant side by side
  in a harness of ``dv/mutants/``, asserts that every output is equal after
  reset and proves it by k-induction (SymbiYosys, smtbmc with yices, depth
  4). Each row switches on its own invariants in the harness, which relate
  the two copies' state, and every invariant is an assertion proved with the
  output compare, so a wrong invariant fails the row. The harness may drive
  inputs from a neighbouring unit and may hold assumptions, each with its
  reason.

Both proofs stop at a fixed limit of 300 s, which fails the row. A
counterexample from reset is recorded as ``not-equivalent``, and a time-out,
an induction that does not close or a broken invariant as ``undecided``.
Both fail ``make mutants``.

M14 makes every primary commit beat a store commit. Under the lockstep
port's rules a reserved slot is followed by its own store's beat, so the
mutant differs only when a core presents a request with the wrong
direction. The store FIFO bench's ``direction_upset`` test presents a write
request that commits as a load, confirms the epoch and finds the extra
write on AXI, which kills the row.

The harness of the sync controller drives the rollback control from the
recovery sequencer with free inputs, ties the primary's halt to the
controller's registered halt as the stagger line does, and assumes that a
halted core presents no commit beat and that INTERVAL stays within the
range the register accepts. The harness of the signature unit closes the
loop through a recovery sequencer for each copy and assumes that no epoch
closes from the flush until the release. Its two copies share their CRC-64
networks, because the solver could not show two separate networks equal,
and the harness asserts that each pair of CRC inputs is equal in every
cycle, so a mutant that changes them ends undecided. The harness of the replay
stage leaves every input free. eqy was tried on M01 in the first round, and
its per-bit partitions of the stagger line had not finished after five
minutes. The equivalence checker compares a synthesized netlist with RTL
and is not used for the rows.

On the merged RTL, ``make mutants-locate`` found 20 rows moved and four
lines gone. The lint clean-up rewrote the lines of M04 and M29 without
changing their meaning, so both rows carry the rewritten text with the same
fault. The split of the replay log moved M23 and M24 into
``bya_replay_log_replay.sv`` and ``bya_replay_log_record.sv``. M16's text
stands twice in the store FIFO, and its row names the copy in the clear
branch, for which it was drawn. M05's line was rewritten when each core's
signature moved into a submodule, and its row carries the primary's restart
condition with the same fault (see below).

M22's line stood in the replay log's fault logic, which the replay
differences replaced. The row left the table while it still survived, and
``draw.sh --add 1 --units replay_log`` drew M31, a control line of the
replay stage, in its place. The logic of M22's line was still in the
design, as the replay stage's check for a head entry that the restored run
has reached or passed without consuming it. M22 therefore came back as an
extra row on that line with its own fault, the head's valid flag read from
the second lookahead slot, and M31 stays. No other row left the table or
had its fault rewritten. The changes are listed in Mutants of the RTL,
section 5.

The state of the checker's rows after the last ``make mutants``, in the CI
line of section 5, is summarized in the following table.

.. table:: Mutant results (make mutants)

   ===================== ===== =========================================================
   Result                Rows  Rows and closure
   ===================== ===== =========================================================
   Killed                32    M02 to M05, M07 to M09, M12 to M18, M20 to M22, M24,
                                M25, M26 to M31, M92 to M95, M97 to M99
   Proved equivalent     7     M01 (structural passes, stagger line), M06 (miter over
                                the signature unit with the recovery sequencer), M10
                                and M11 (miter over the sync controller driven by the
                                recovery sequencer), M19 (miter over the restore unit
                                with a recovery sequencer for each copy), M23 (miter
                                over the replay stage), M96 (miter over the register
                                file under the APB4 requester rules)
   ===================== ===== =========================================================

M92 to M99 are placed in the register file's setup-phase selects (Mutants of
the RTL, section 5). M96 loads the select flops in every cycle, not only in
the setup phase, so it differs only for a requester that starts an access
phase without its setup phase or changes the transfer between the two,
which section 6 of the specification rules out. Its miter assumes those
rules. M95 latches CYCLES_HI on a write to CYCLES_LO instead of a read. The
upper half of CYCLES changes only after 2^32 cycles, so
``regs_cycles_wrap`` writes the counter just below the carry from the
testbench and kills it (section 1).

M31 is killed by ``replay_diff_middle``. M24, which the first round could
not count, is killed by ``rb_irq_external`` through the reference model.
M22 is killed by ``replay_diff_last_entry_devread``, in which the skipped
entry is the last one logged, so no second entry stands behind it. M23's
waiver was replaced by its proof. M19 was waived on the argument that no
restore start reaches the restore unit while it is busy. Its miter now
proves that with the real recovery sequencer in front of each copy and no
assumption. M25 was waived, because its difference lies in the first
cycle after reset, where the cores' reset state (interrupts disabled) hides
it from the ports. Once waived rows ran in ``make mutants`` against the
whole top-level list, ``reg_reset`` killed it through the replay log's bound
checker, whose ``a_level_flags`` ties the interrupt mask to the log's level
in every cycle after reset. Its row now runs that test, and no row of the
checker is waived.

The miter proofs take 8 to 20 s each. M06 is equivalent because a
mismatch seen while hold-confirm is low occurs only in the cycle of that
mismatch's own fault report, and the sequencer holds confirms from the next
cycle. M10 is equivalent because flush rises only with halt-both, and the
copies' timers differ only while every fault report is masked. M11 is
equivalent because its count trigger never fires, and the original's fires
only when the age trigger is already due, since a core commits at most one
beat a cycle. Planted faults that are not equivalent were found by the same
harnesses in a few seconds, and rows run without their invariants end
undecided, so the proofs are not vacuous.

Each core's capture registers, pending request folds and CRC were moved into
a submodule of the signature unit, ``bya_signature_core``, which the unit
places for the primary and for the checker. The rewritten unit must equal
the released one cycle for cycle.
``make equiv-rtl EQUIV_UNIT=signature EQUIV_BASE=c8f9f87`` synthesizes it
with its stages, writes the reference from the RTL of the released commit
and runs the equivalence checker. It proved the two equal
(exit 0) in 52 s, with the registers matched by the checker rather than
paired by name and the reference free to start in whatever state matches.
The same job, with M05's fault planted in a copy of the released RTL, ended
not equivalent (exit 1).

The rewrite moved M05's line, and the row now carries the primary's restart
condition in ``rtl/bya_signature.sv`` with the same fault.
``dv/mutants/run.sh M05``, the step that ``make mutants`` runs for a row,
built the mutant with Verilator, and smoke_alu (seed 1) killed it through
the signature monitor. Its baseline was the top-level Verilator run of
``make test`` on the same RTL, in which every test passed, instead of a run
of its own. M07 (the CRC step) and M08 (the signature compare), whose lines
kept their text, were run the same way and killed by the same test. The
miter harnesses now give both copies one port list. Their four rows were
proved equivalent again by ``dv/mutants/equiv_miter.sh``, which
``make mutants`` runs, in 53 s (M06), 38 s (M10), 45 s (M11) and 67 s (M23)
on a loaded machine. Killed rows of the same three harnesses (M08, M09 and
M31) ended undecided in 10 to 28 s, so the new harnesses do not prove a
fault equivalent.

5 Continuous integration
========================

CI runs ``make -k -j "$(nproc)" --output-sync=target formal test coverage
mutants lint elab`` on a clean clone, for all three blocks. Make runs the
parts of the goals side by side (each Verilator build, test list, proof and
mutant row is a job of its own) and prints each part's output whole when it
ends. The line was last run on this 8-core machine on 2026-12-21 with the
three blocks and passed in 1,253 s (about 21 minutes) with 1,457 tests and
proofs passed and none failed: 352 top-level, 37 and 39 unit and 21
core-model smoke tests of the checker, 61 voter tests at each of two sizes,
69 controller tests at each of two sizes and 10 runs of the controller's
unit benches and model self-test, on each simulator, and the 19 tasks of
``make formal``. The coverage runs of the checker and the voter passed
beside them. Its ``make mutants`` ran all 99 rows of the three blocks and
reported 86 killed and 13 proved equivalent, none survived, open or waived
(checker 32 and 7, voter 28 and 2, controller 26 and 4).
