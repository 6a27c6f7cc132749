=========================================
Biya-DCLS Protocol Models and Proofs
=========================================

1 Models
========

Two Murphi models check the protocol of the block before and beside its RTL.
The epoch model treats the sync controller, store FIFO, state checkpoint,
replay log and recovery manager as agents that exchange events. The load-path
model follows the store FIFO's forwarding lookup and drain cycle by cycle.
Both are checked exhaustively by rumur. ``make model`` builds and runs them,
outside CI, in ``build/model`` (or the folder given by ``MODEL_BUILD``).

Each model holds a few design rules as switches, all on in the shipped
model. ``make model`` also runs a copy of the model with each switch turned
off and requires the matching counterexample to come back, so that every
rule is known to be needed and every check is known to fire.

The following table gives the size of each model as measured by
``make model`` with two checker threads, on an 8-core machine shared with
other jobs. The times are the range over two runs.

.. table:: Model sizes (``make model``)

   ================== ============ ============= ==========
   Model              States       Rules fired   Time
   ================== ============ ============= ==========
   ``bya_epoch``      10,066,543   36,947,994    84 to 144 s
   ``bya_loadpath``   373,677      2,401,764     39 to 137 s
   ================== ============ ============= ==========

The time limit of a run is 300 s. A run that reaches it, an error, a
deadlock, or a cover point that is never hit fails the target.

2 Epoch protocol model
======================

2.1 Scope
---------

The primary runs one of five programs of at most five instructions. Their
instructions are register operations, stores, device-region stores, actuator
stores, checked device loads, device loads in the speculative-read window, a
WFI, and two loads whose address leaves the device region when a parameter
apply is done (one checked, one in the window). Two programs begin with a
WFI, followed by a checked read in one and by a read in the window in the
other. Epochs close after two instructions,
after two stores, after an actuator store, after an interrupt trap, or at any
time by age or force when they hold an instruction. Epoch identifiers wrap at
four. At most three epochs are unconfirmed. The store FIFO and the replay log
hold two entries each and the delta FIFO holds three slots.

A checked read is issued only when every older instruction is in a
confirmed epoch and the checker has presented the same request. A read in
the window is issued at once. Both wait for every older device-class store to
be written. A WFI puts the primary to sleep until live lines wake it, which
is logged as a wake entry with the WFI's index, or until an interrupt is
taken. After a rollback, replay starts at the first entry at or after the
restored index. The first difference between the re-execution and the log
ends replay: the differing entry and every younger one are discarded, and
live interrupts are unmasked. An apply, once accepted, holds new
device-class requests before AR until the shadows load.

The environment may corrupt the primary's state (every later instruction
until the restore is wrong), corrupt one beat of the open epoch (only that
epoch's signature differs), corrupt the address of a device load, or send a
device store to RAM instead (a mis-addressed channel select). A corrupted
primary may also run past a WFI without sleeping. At most two faults occur
in a run. The retry budget is two rollbacks. One live interrupt and, in the
program with the region-dependent loads, one parameter apply may occur.

The model holds these checks:

* No store of an unconfirmed or corrupted epoch leaves on the write channel,
  confirmed stores leave in program order, and none is lost or written twice.
* No corrupted epoch is merged into the golden image, and confirms reach the
  checkpoint in epoch order.
* A checked read is issued on AXI at most once for an instruction and never
  with a corrupted address. A read in the window may be issued again.
* A load answered from the log gets data that was read with every older
  device store already written, that is, data the correct run would read.
* A normal load never passes a device entry of its own instruction that the
  log still holds, so an apply never repeats or skips a logged read.
* Replayed entries are consumed in order. A confirm frees no entry that the
  replay has not consumed.
* At most three epochs are unconfirmed and a delta slot is free for every
  new epoch.
* A single fault never leads to safe state.
* A message that an agent does not expect in its state is an error, and a
  state with no enabled event that is not a finished program or safe state is
  a deadlock.

Cover points show that the model reaches a replayed load waiting for late
device data, a second rollback during replay, a replayed interrupt, an apply
pending during recovery, a store waiting for a slot, a device load waiting on
an unconfirmed device store, three closed epochs, a full log, a device read
dropped by a rollback, a replay ended by a difference while a discarded read
is still in flight, a wake entry replayed at its WFI, a window read logged
with a corrupted address, a window read logged before an older device store
was written, a device request held for an apply, and a checked read waiting
for confirmation after the checker's request.

2.2 Decisions of the model
--------------------------

The model had to fix the following points, which the RTL must follow:

1. The confirm and the flush are pulses that every unit takes in the same
   cycle. The store FIFO and the log act on a confirm at once, and every unit
   acts on the flush at once. The checkpoint queues confirms, because its
   merge takes several cycles, and it accepts confirms back to back. Faults,
   the restore request, the end of the restore and the release travel with
   any latency.
2. The sync controller counts an epoch as unconfirmed from its close until its
   confirm or the flush. A mismatched epoch therefore keeps its place in the
   count of three, although the signature unit has popped it. A checked read
   is therefore never issued between a mismatch and the flush.
3. After a mismatch the signature unit raises no further event, neither a
   confirm nor a fault, until the flush (counterexample E1).
4. The primary is also halted while the oldest epoch's merge still holds its
   delta slot and the other two slots are in use (counterexample E2).
5. The replay log raises replay at the flush, when it holds any entry, so that
   no device read can reach AR between the flush and the release of the cores.
   At the end of the restore it frees the entries older than the restored
   index and leaves replay if none remains (counterexample E9).
6. During replay a device load goes to the log without waiting for the
   checker's request. A load that differs from the next entry, for example
   by a corrupted address, ends replay and is then issued as in normal
   operation, where a checked read is compared with the checker's request.
7. Live interrupts are masked while the replay log is full, because an
   interrupt entry needs a free entry.
8. An apply is accepted only when recovery and replay have ended. From its
   acceptance until its load the memory path holds every new device-class
   request before AR (counterexample E6). The apply closes the open epoch and
   halts the primary only after every device read already issued has been
   answered and its load has committed (counterexample E7). Holding requests
   from the write of CTRL.APPLY instead, while recovery still runs, deadlocks
   (counterexample E13). A held request is classified again after the load.
9. A wake entry carries the index of its WFI and is consumed just after the
   re-executed WFI commits. The WFI's epoch can close and be confirmed while
   the re-executed core still sleeps, so a confirm in replay frees only
   consumed entries and a later confirm frees the wake entry. With the free
   taken at the boundary alone, the model freed an unconsumed wake entry.
10. A difference can discard a pending entry whose read is still in flight
    from before the rollback. Its data is dropped when R returns and is
    never written into a younger entry. The discarded pending entries are the
    youngest pending ones, so their reads are the youngest in flight.
11. An entry passes unconsumed when the primary commits its index (a device
    or interrupt entry) or an index after it (a wake entry), and that is a
    difference.

2.3 Findings
------------

With every switch on, the revised rules hold in every reachable state. The
first runs of the revised model found two faults in the rules as first
written. An apply that held device-class requests from the write of
CTRL.APPLY deadlocked when it was written during recovery and the first
instruction after the restore point was a device-class load: the load was
held, so no epoch could be confirmed and recovery never ended (E13, decision
8). A confirmation in replay freed a wake entry that the re-executed core had
not yet consumed (decision 9).

2.4 Left out
------------

The model has no notion of time, so it does not check D, the checker
margins, the arrival timeout, the DEVREQ time-out, the watchdog, the
checker-ahead check or the safe-state bound. Signatures are one flag per
epoch. Store data, read and write errors, ECC, the retry window, the
registers and stall counting are left out. Whether a load lies in the window
is fixed per instruction, so a change of the window alone is not modelled,
and the interrupt lines that woke a WFI are one wake event. An interrupt that
the restored core cannot take is not modelled. A core commits a whole
instruction in one step, and the one-cycle halt is taken as exact. It is
checked by an assertion in the RTL instead. Nothing is explored after safe
state is entered.

3 Load-path model
=================

3.1 Scope
---------

Each step of the load-path model is one clock cycle. Its inputs in a cycle
are the core's action (idle, a store commit to one of three addresses with
one of three strobe patterns, or a load request), a write response, a read
response, a drain of the oldest confirmed store, a confirm of the oldest
unconfirmed store and a flush. Right-hand sides read the values of the cycle
and updates happen at its closing edge. The FIFO has two entries, a word has
two byte lanes, and the three addresses are a normal word, a device-region
word and an actuator-region word. A run holds at most three stores, two loads
and one flush.

The lookup follows the store FIFO's design. A load presented in cycle T
compares its word address with every valid entry in cycle T and issues AR in
the same cycle. In cycle T+1 it picks the matching entry per lane. When R
returns, forwarded lanes replace the read data. A store committed in cycle T
is written into the FIFO at the closing edge of T and is visible to a load in
T+1. Entries stay searchable until their write response. Age is decided at
push time with per-lane superseded bits. Device-class loads (device or
actuator region) are never forwarded and are issued only when no device-class
store remains in the FIFO.

The model holds these checks:

* A load returns what in-order memory holds, that is, memory with every
  store committed before it and not rolled back.
* A device read is issued only after every older device-class store has its
  write response.
* At most one entry forwards a lane.
* Confirmed stores are older than unconfirmed ones, and no unconfirmed store
  is issued on the write channel.

3.2 Decisions of the model
--------------------------

1. A write is performed at its write response and a read at its AR, the
   latest and earliest moments AXI allows, so that a read that may miss a
   write always does.
2. At a rollback the superseded bits are recomputed from the entries that
   remain (counterexample L3).
3. The pick in cycle T+1 uses the match vector of cycle T even when the
   matching entry received its write response in cycle T. The slot cannot be
   reused before the pick, because no store commits while a load is
   outstanding (counterexample L4).
4. Reads in flight at a rollback are dropped. Device reads then go to the log,
   which this model does not hold.
5. Each store is its own epoch, since only the order of confirms matters here.

3.3 Left out
------------

Fetches, read and write errors, access sizes other than a word, AR and AW
back-pressure (an AR in the request cycle is the worst case), the slot
reservation of the store request, and the log path of device reads are
left out.

4 Counterexamples
=================

Each counterexample below was found by turning one rule off and is kept as a
test case for the top-level testbench. Of the rules of the device-read
revision, E7 covers review finding DR-11, E9 DR-12, E12 DR-13, and E8 and E11
DR-14. E10 is the recovery of the first replay difference, and E13 is a
finding of this model. The following table names the switch
of each rule and the check that fails without it.

.. table:: Rules and the checks they keep

   ==== ========================== ===================================================
   ID   Switch                     Check that fails when the switch is off
   ==== ========================== ===================================================
   E1   ``QUIET_AFTER_MISMATCH``   A single fault reaches safe state
   E2   ``HALT_ON_CKPT_FULL``      Delta slot overrun
   E3   ``APPLY_WAITS_REPLAY``     Device read repeated as a normal load
   E4   ``BLOCK_CONFIRMS``         Confirm is not for the oldest delta slot
   E5   ``CHECKER_GATES_DEVRD``    Device read issued with a corrupted address
   E6   ``APPLY_FENCES_DEVRD``     Device read repeated as a normal load
   E7   ``APPLY_HOLDS_DEVRD``      Deadlock
   E8   ``CHECKED_WAITS_CONFIRM``  Side-effecting device register read twice
   E9   ``REPLAY_FROM_INDEX``      Side-effecting device register read twice
   E10  ``DIFF_IS_RECOVERED``      A single fault reaches safe state
   E11  ``STORE_ENDS_REPLAY``      Replayed load answered with data the faulty run read
   E12  ``WFI_ENDS_REPLAY``        Deadlock
   E13  ``HOLD_FROM_ACCEPTANCE``   Deadlock
   L1   ``PUSH_AT_COMMIT``         Load data differs from in-order memory
   L2   ``SEARCH_UNTIL_B``         Load data differs from in-order memory
   L3   ``SUPERSEDE_UNDO``         Load data differs from in-order memory
   L4   ``PICK_KEEPS_FREED``       Load data differs from in-order memory
   L5   ``DEVLOAD_WAITS_B``        Device read overtakes an older device-class store
   L6   ``ACT_IS_DEVICE``          Device read overtakes an older device-class store
   ==== ========================== ===================================================

The next two tables give each case as a stimulus and the result expected
with the rule in place.

.. table:: Counterexamples of the epoch model

   ==== ============================================================ ============================================================
   ID   Stimulus                                                     Expected
   ==== ============================================================ ============================================================
   E1   Corrupt a primary register that every later instruction      One rollback (ROLLBACKS = 1), FAULT_CAUSE = MISMATCH, no
        reads, one instruction before an actuator store that is      safe state. The mismatch of the second short epoch raises no
        followed at once by a second actuator store (two one-        second fault.
        instruction epochs closed back to back), D = 8.
   E2   At D = 1, close three epochs so that the primary halts,      The restored image equals the confirmed state. No word of the
        with the oldest epoch writing many image words. When it      epoch that started during the merge reaches the golden image.
        confirms, the primary writes x1 to x31 at once. Force a
        mismatch in that new epoch and check the restore.
   E3   Take an interrupt, then issue a read in the speculative-     The apply waits until replay has ended. The log entry is
        read window while the trap's epoch is unconfirmed. Force a   consumed once, the device sees one read, and no safe state
        mismatch of that epoch and request an apply that moves the   follows.
        load's address out of the device region during recovery.
   E4   Corrupt one commit beat of epoch n only, with epoch n+1      Epoch n+1 is not confirmed and none of its stores is
        closed and correct, so that the checker reaches n+1 before   written. Both epochs are re-executed after one rollback.
        the rollback halts it.
   E5   Corrupt the primary's address of a device load.              Fault CAUSE_DEVREQ and one rollback. No read at the corrupted
                                                                     address. The re-executed load reads the device once, at the
                                                                     correct address, with no replay fault.
   E6   Present a checked device load, then request an apply that    The read is held before AR until the apply has loaded, and
        moves its address out of the device region while the read    then goes to memory as a normal load. The device sees no
        waits for AR. Then force a mismatch in the epoch that        read of the address, and no replay difference or safe
        commits the load.                                            state follows.
   E7   Issue a device read with slow R, write CTRL.APPLY while it   The load is answered and commits, then the epoch closes
        is outstanding, with a region change. Repeat with the apply  and the apply loads. The run ends correctly, with no hang
        written in the cycle of the request, of AR, of R and of the  and no safe state.
        commit.
   E8   Store a channel select to a device register with its         No checked read is issued before the store's epoch is
        address corrupted (the store goes to RAM), then do a checked confirmed. After the rollback the select reaches the device,
        read of the result register (outside the window).            and the device sees exactly one read of the result.
   E9   WFI at index w, idle past INTERVAL so that its epoch is      One rollback. The wake entry is freed at the restore, the
        confirmed, wake without a trap, then a checked read and a    checked read's entry is consumed by the re-executed load,
        mismatch in the next epoch.                                  and the device sees one read.
   E10  Corrupt the address of a read in the window, let its epoch   One rollback and one replay difference (REPLAY_DIFFS = 1),
        mismatch, and corrupt nothing else.                          no fault event from the difference and no safe state.
   E11  Corrupted select store as in E8, followed by a read in the   The corrected run's device store ends replay. The read is
        window of the result register.                               issued again and returns the new channel's value.
   E12  In ``while (!tick) wfi;``, corrupt the tick flag in the      One rollback. The re-executed WFI ends replay, live
        primary so that it skips the WFI and logs window reads.      interrupts are unmasked, and the core wakes on the live
                                                                     interrupt.
   E13  Force a mismatch so that recovery starts, write CTRL.APPLY   The read is issued and commits, recovery ends with the
        during the restore, and let the first instruction after      next confirm, and the apply then completes. No hang.
        the restore point be a device-class load with no log entry.
   ==== ============================================================ ============================================================

.. table:: Counterexamples of the load-path model

   ==== ============================================================ ============================================================
   ID   Stimulus                                                     Expected
   ==== ============================================================ ============================================================
   L1   Store to word A lane 1 at cycle T, load of A at T+1, every   The load returns the stored lanes.
        strobe pattern.
   L2   Two confirmed stores to A (lane 0, then both lanes) issued   The load returns the second store's data although memory
        on AW and W, with B held back. Load A before either B.       still holds the old word.
   L3   Store A lane 1 (value 1), then store A lane 1 (value 2) and  The load returns value 1 in lane 1 from the FIFO although
        confirm the first. Roll back before the first one drains,    memory still holds the old word.
        then load A.
   L4   Drain a confirmed store to A and load A in the cycle of its  The load returns the stored data.
        write response, with R served before the write.
   L5   Store to a device-region register (unconfirmed), then load   The load reaches AR only after the store's write response.
        another register of the same device.
   L6   Store to the actuator region, then load an actuator-region   The load waits for the store's write response and is never
        address.                                                     forwarded.
   ==== ============================================================ ============================================================

5 Formal proofs
===============

SymbiYosys proves the stagger line, the store FIFO and the replay log at small
sizes. Each proof harness instantiates one unit, drives its inputs freely within
assumptions that follow the unit's port rules, and states the properties as
immediate assertions. ``make formal`` runs the proofs outside CI in
``build/formal`` (or the folder given by ``FORMAL_BUILD``). An error, an
unknown result or a time-out fails the target.

5.1 Stagger line
----------------

The stagger line is instantiated with DEPTH = 4 and D fixed per proof at 1,
2 or 3. Reset is applied in the first cycle only. The primary bundle, both
preload inputs and the forced checker halt are free in every cycle. The
harness keeps its own history of the primary register and counts the cycles
since reset or the last preload.

The proven properties are the following:

* The primary register holds the bundle of the previous cycle, and all zeros
  in the first cycle after reset.
* Every field of the checker bundle except halt equals the primary register of
  D cycles earlier, or a halt entry within D cycles of reset or a preload.
* The checker's halt follows the same rule while the forced halt is low in
  this and the previous cycle, and is high while the forced halt is high in
  both. The first and last cycle of a forced halt are not checked, because
  the unit's description does not fix whether the force is registered.

5.2 Store FIFO
--------------

The store FIFO is instantiated with DEPTH = 4. The harness holds an abstract
environment:

* A core that presents one data request at a time, at the earliest in the
  cycle after the previous commit, and commits a store only after its
  response and only while not halted. The halt reaches the core one cycle
  late, as it does through the stagger register.
* Epochs closed at any time while fewer than three are unconfirmed, and
  confirmed oldest first.
* A rollback of at least three cycles: halt, the flush pulse, then a restore
  of any length. No confirm is given while it runs.
* An AXI memory with its own queues. A write takes effect at its write
  response and a read samples memory at its AR, so that a read that may miss
  a write always does. Write responses come only for accepted writes and read
  data only for accepted reads.
* One watched byte of one memory word, chosen freely and kept stable. Store
  and load addresses fall on the watched word or a second free word, both in
  normal memory. Byte values are limited to two bits, which is enough to tell
  every store apart.

The proven properties are the following:

* Every write on AW and W belongs to a confirmed store, and the stores leave
  in commit order with their address, strobes and data, once each.
* No more stores are held than the FIFO has entries.
* A confirmed store at the head leaves within eight cycles while AW and W are
  ready.
* AW and AR carry single INCR beats with the data protection bits, and W is
  always the last beat.
* A load returns the watched byte as in-order memory holds it, with no error.
* No response comes without an outstanding request, outside the restore
  window.

The forwarding proof takes the write-order properties as assumptions, which
is sound because the order proof establishes them without the forwarding
properties. Cover points show a write with the FIFO full, a write response
in the flush cycle, a forwarded load, a forwarded load right after a store,
and a drain during the restore.

Fetches, device-class loads, replay, the checker's requests, read and write
errors, safe state, the status outputs and reset during traffic are left out
of the store FIFO proofs.

5.3 Replay log
--------------

The replay log is instantiated with DEPTH = 4. The harness runs a program of
eight instructions. Each instruction is chosen freely as a device load or
not when it first runs, with a free address and size, and keeps that choice
when it is executed again. A device load outside replay allocates its entry,
receives its data at any later time and then commits. In replay it sends its
request to the log and commits after the answer. Epochs close at commits
while fewer than three are unconfirmed, and a confirm comes at the earliest
in the cycle after the log has seen the close. A rollback halts the core,
pulses the flush, restores for any number of cycles and releases the core at
the first instruction after the last confirmed epoch. Data of a device read
that was in flight at the rollback is still delivered. Interrupts are left
out.

The checked properties are the following:

* Every answer of the log belongs to an outstanding replay request and
  carries the data and error flag of the original read.
* The log raises no fault.
* The log is in replay within six cycles whenever the next instruction is a
  recorded device load, and leaves replay within six cycles whenever it is an
  unrecorded one, so no entry is lost or replayed twice.

Cover points show a replayed answer, a second rollback in the cycle of a
replayed answer, and read data that arrives during the restore.

5.4 Results
-----------

The following table lists each proof of the last run of ``make formal``
(``FORMAL_JOBS=4``, 3 min 47 s in all). Every proof is unbounded. The store
FIFO and replay log proofs are k-induction with strengthening invariants in
their harnesses, described in the Biya-DCLS Verification Results, section 3.

.. table:: Proof results (``make formal``)

   ============================ ================== ================== ====== ========
   Proof                        Engine             Result             Depth  Time (s)
   ============================ ================== ================== ====== ========
   Stagger line, D = 1          abc pdr            proved             full   1
   Stagger line, D = 2          abc pdr            proved             full   7
   Stagger line, D = 3          abc pdr            proved             full   13
   Store FIFO, write order      smtbmc bitwuzla    proved             full   13
   Store FIFO, forwarding       smtbmc bitwuzla    proved             full   32
   Store FIFO, cover points     smtbmc             all reached        24     24
   Replay log                   smtbmc bitwuzla    proved             full   213
   Replay log, cover points     smtbmc             all reached        30     36
   ============================ ================== ================== ====== ========

The replay log's harness ties the interrupt lines to zero and has no traps,
so its proof covers the replay of device reads. Interrupt and WFI entries
are not recorded in it, and WFIs and device-class stores appear only as
differences. Interrupt replay is covered by simulation only.

The stagger proof fails when its harness expects a delay of D + 1. The
stagger and store FIFO checkers fail in simulation when one of their
properties is inverted. The store FIFO and replay log harnesses rely on their
cover points to show that their assumptions leave the cases of interest
reachable.

5.5 Simulation copies
---------------------

Every proven property of the stagger line and the replay log is written
again as a concurrent assertion in a checker module bound to its unit, so
that it also runs in every simulation that contains the unit. These checkers
keep their own shadow state, as their harnesses do, but take D, the confirms
and the flush from the unit's ports. The store FIFO's properties are written
once, in its property checker, which the proof harness places and the
simulation binds.

.. table:: Bound property checkers

   =============================== ====================================================
   Checker                         Properties
   =============================== ====================================================
   ``bya_stagger_prop_chk``        Primary register, delayed checker bundle, forced
                                   halt. Checks pause after a change of D that has no
                                   preload next to it.
   ``bya_store_fifo_prop_chk``     Write order and confirmation, single beats, entry
                                   bound, drain progress, response with a request,
                                   forwarded bytes equal the stores held at the
                                   request.
   ``bya_replay_log_prop_chk``     Answer with a request, answer equal to the first
                                   read of the same instruction.
   =============================== ====================================================
