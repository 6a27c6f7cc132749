=====================================
Biya-DCLS Interface Specification
=====================================

1 Overview
==========

Biya-DCLS connects two identical RV32IMF-class cores to the system and makes
them run as a staggered lockstep pair. The primary core runs ahead and is the
only core whose requests reach the system. The checker core receives exactly
the inputs that the primary received, D cycles later, so a fault-free checker
repeats the primary cycle for cycle. Execution is divided into epochs. At the
end of every epoch a 64-bit signature of each core's commit stream is
compared. A match confirms the epoch: its stores are released to AXI in commit
order and its register updates are merged into a SECDED-protected golden
image. A mismatch rolls both cores back to the golden image, discards every
unconfirmed store and re-executes, while device reads and interrupts are
replayed from a log. Repeated or unrecoverable faults raise the safe-state
(feathering) request.

The block has one clock (``clk_i``) and one active-low asynchronous reset
(``rst_ni``). The reset must be deasserted synchronously to the clock by the
integrator. APB4, AXI4 and the interrupt lines are synchronous to ``clk_i``.
The reference implementation closes at 575 MHz on ASAP7.

2 Port list
===========

All struct types are defined in the package ``bya_pkg``. The cores are
outside the block and connect through two identical lockstep ports.

.. table:: Ports of ``bya_dcls``

   ======================= ====== ===================== ==============================================
   Port                    Dir    Type / width          Description
   ======================= ====== ===================== ==============================================
   ``clk_i``               in     1                     Clock
   ``rst_ni``              in     1                     Asynchronous reset, active low
   ``pri_commit_i``        in     bya_commit_beat_t     Primary commit beat
   ``pri_fetch_req_i``     in     bya_fetch_req_t       Primary fetch request
   ``pri_data_req_i``      in     bya_data_req_t        Primary data request
   ``pri_core_in_o``       out    bya_core_in_t         Primary input bundle, from flops
   ``pri_restore_o``       out    bya_restore_t         Primary restore port
   ``chk_commit_i``        in     bya_commit_beat_t     Checker commit beat
   ``chk_fetch_req_i``     in     bya_fetch_req_t       Checker fetch request (signature only)
   ``chk_data_req_i``      in     bya_data_req_t        Checker data request (signature, checked reads)
   ``chk_core_in_o``       out    bya_core_in_t         Checker input bundle, from flops
   ``chk_restore_o``       out    bya_restore_t         Checker restore port
   ``irq_i``               in     3                     Interrupt lines, level, active high
   ``axi_*``               --     AXI4, 32 bits         Manager port (section 5)
   ``apb_*``               --     APB4, 12-bit address  Target port (section 6)
   ``safe_state_o``        out    1                     Feathering request, from a flop
   ======================= ====== ===================== ==============================================

3 Lockstep port
===============

3.1 Signals
-----------

The input bundle ``bya_core_in_t`` holds every input of a core. The checker's
bundle is the primary's bundle delayed by D cycles as a whole.

.. table:: Fields of ``bya_core_in_t``

   ===================== ===== ==========================================================
   Field                 Width Meaning
   ===================== ===== ==========================================================
   ``halt``              1     Commit nothing and present no request in this cycle
   ``irq``               3     Interrupt lines: [0] software, [1] timer, [2] external
   ``fetch_ready``       1     A fetch request presented in this cycle is accepted
   ``fetch_rsp_valid``   1     Fetch response in this cycle
   ``fetch_rsp_err``     1     Fetch access fault
   ``fetch_rsp_data``    32    Instruction word
   ``data_ready``        1     A data request presented in this cycle is accepted
   ``data_rsp_valid``    1     Data response in this cycle
   ``data_rsp_err``      1     Load access fault
   ``data_rsp_data``     32    Load data as the 32-bit bus word (byte lanes as on AXI)
   ===================== ===== ==========================================================

A commit beat ``bya_commit_beat_t`` describes one image-word update of one
instruction. The memory fields and the flags are valid on the instruction's
last beat only.

.. table:: Fields of ``bya_commit_beat_t``

   ================= ===== ==============================================================
   Field             Width Meaning
   ================= ===== ==============================================================
   ``valid``         1     Beat present
   ``last``          1     Final beat of the instruction; instruction counts count these
   ``trap``          1     The instruction is a trap entry
   ``interrupt``     1     The trap entry was taken for an interrupt
   ``wfi``           1     The instruction is a WFI
   ``pc``            32    PC of the instruction (for a trap entry, the PC it was taken at)
   ``next_pc``       32    PC of the next instruction
   ``rd_valid``      1     An image word is written
   ``rd_index``      7     Image index 1 to 83 (table 3.4)
   ``rd_value``      32    Value written
   ``mem_valid``     1     Memory instruction
   ``mem_write``     1     Store
   ``mem_size``      2     Access size, log2 bytes
   ``mem_addr``      32    Byte address
   ``mem_wdata``     32    Store data as the bus word
   ``mem_wstrb``     4     Store byte strobes
   ================= ===== ==============================================================

A fetch request ``bya_fetch_req_t`` holds ``valid`` and ``addr``. A data
request ``bya_data_req_t`` holds ``valid``, ``write``, ``size`` and ``addr``.
The restore port ``bya_restore_t`` holds ``active``, ``write``, ``index`` and
``value``.

3.2 Rules
---------

A core connected to the lockstep port must obey the following rules. The
block relies on them and the testbench core models implement them.

1. A core is a deterministic function of its reset or restored state and the
   sequence of its input bundles.
2. In a cycle where ``halt`` is high, the core presents no commit beat and no
   request. This holds between two beats of one instruction too: the core
   pauses and presents the remaining beats once ``halt`` falls.
3. A fetch request keeps ``valid`` and ``addr`` stable until it is accepted.
   It is accepted in a cycle where ``valid`` and ``fetch_ready`` are both high.
   Fetch responses return in request order, at most one per cycle and at
   least one cycle after acceptance. Several fetches may be outstanding.
4. At most one data request is outstanding. A data request belongs to the
   next instruction to commit: it is presented only once every older
   instruction has committed in an earlier cycle. It is accepted in a cycle
   where ``valid`` and ``data_ready`` are both high, and its response arrives
   at least one cycle later. A load's response carries the bus word, or an
   access fault in ``data_rsp_err``, after which the core takes a load
   access-fault trap. A store's response carries no data and means that the
   store holds a slot in the store FIFO. The core commits the store after
   that response. A data request that has not been accepted may be
   withdrawn, when the core takes an interrupt at that boundary instead. It
   then has no effect on the block.
5. Commit beats are driven from core flops, at most one per cycle. An
   instruction that writes several image words (a trap entry, a CSR
   instruction, an FP operation that sets ``fflags``) uses one beat per word
   in consecutive cycles, and only halt can separate them. A load's value is
   its ``rd_value``. The PC is not written with ``rd_index``; it follows from
   ``next_pc`` of the last beat.
6. Interrupts are taken only at instruction boundaries. A core that sees a
   pending, enabled interrupt at a boundary takes it there. A trap entry is an
   instruction with beats for ``mepc``, ``mcause``, ``mtval`` and
   ``mstatus``, and its last beat has ``trap`` set.
7. While ``restore.active`` is high the core presents no commit beat and no
   request, drops its in-flight requests and pipeline, ignores responses and
   writes ``restore.value`` into image word
   ``restore.index`` in every cycle with ``restore.write``. When ``active``
   falls the core resumes at the restored PC in the next cycle, unless
   ``halt`` is high.
8. A WFI commit has ``wfi`` set. The core is idle after WFI from that commit
   until its next commit.
9. While its own reset is asserted, a core presents no commit beat and no
   request.

3.3 Timing of halt
------------------

The halt for cycle t+1 is computed from the primary's unregistered commit
beat of cycle t and written into the primary's input register. Halt therefore
stops the primary after any beat with a latency of exactly one cycle, and no
commit can pass a limit that the beat of cycle t reached. The checker sees the
same halt D cycles later. During a rollback the checker's halt is also forced
high directly at its input register. The forced halt leaves the rest of the
checker's bundle as it is, so until the restore the checker can receive
responses to requests that it did not present, and it must ignore them.

3.4 Image words
---------------

The golden image holds 84 architectural words. Counter CSRs (``mcycle``,
``minstret`` and their upper halves) are not part of the image, because a
staggered checker cannot share their values with the primary.

.. table:: Image word indices

   ========== ======================================================
   Index      Word
   ========== ======================================================
   0          PC
   1 to 31    ``x1`` to ``x31``
   32 to 63   ``f0`` to ``f31``
   64         ``fcsr`` (``fflags`` and ``frm`` are views of it)
   65 to 83   ``mstatus``, ``mstatush``, ``misa``, ``mie``, ``mtvec``,
              ``mcounteren``, ``mcountinhibit``, ``mscratch``,
              ``mepc``, ``mcause``, ``mtval``, ``mip``, ``menvcfg``,
              ``menvcfgh``, ``mseccfg``, ``mseccfgh``, ``mtinst``,
              ``mtval2``, ``mconfigptr``
   ========== ======================================================

At reset the image holds 0 in every word except the PC (0x8000_0000) and
``misa`` (0x4000_1120). The cores must leave reset in the same state.

4 Epochs
========

4.1 Epoch rules
---------------

An epoch opens with the first instruction the primary commits after the
previous close. Epochs carry a 2-bit wrapping identifier. After a rollback
the re-executed epochs take the identifiers of the discarded ones, so
identifiers continue from the last confirmed epoch. Instruction indices count
the primary's instructions from 0 at reset, and a restore sets the count back
to the index of the restored instruction. At most three epochs are
unconfirmed at a time, counting the open one. When three are unconfirmed and
the newest is closed, the primary is halted until the oldest is confirmed.

The open epoch is closed after the primary's last beat that meets any trigger
of table 4.1, or in a cycle without a beat for the triggers marked "at the
last instruction". An epoch with no instruction is never closed, and no epoch
is closed between two beats of one instruction.

.. table:: Close triggers

   ===================================== ===============================================================
   Trigger                               Condition
   ===================================== ===============================================================
   Count                                 The epoch holds INTERVAL instructions
   Age (at the last instruction)         INTERVAL cycles have passed since the first beat of the epoch's
                                         first instruction, counting the cycle of that beat as the first
   Store count                           The epoch holds 8 stores
   Actuator write                        The instruction is a store to the actuator region
   Interrupt entry                       The instruction is a trap entry taken for an interrupt
   High water (at the last instruction)  The store FIFO holds 48 entries or the replay log 192
   Forced (at the last instruction)      A store waits for a FIFO slot, a device-class load waits on an
                                         unconfirmed store or on log space, a checked read waits for
                                         its older instructions to be confirmed, a parameter apply is
                                         pending, or a rollback or escalation starts
   ===================================== ===============================================================

The checker closes its own epoch after the same instruction. At each checker
close the two signatures are compared. Equal signatures confirm the epoch.
Different signatures, a checker close later than D + 8 cycles after the
primary's close, a checker instruction count that passes the primary's, or a
primary that commits nothing for WATCHDOG cycles while the block owes it
nothing, are fault events. The watchdog counts only once the primary has
committed a beat after the block's reset, so cores held in their own reset
raise no fault however long they are held (section 9). The block owes the
primary something while one of its requests is presented and unanswered,
while its halt is high, and while it is idle after WFI. The watchdog sees a
request one cycle late, so the count pauses from the cycle after the request
is presented up to the cycle after its answer. Owed cycles pause the count,
only a commit or a rollback restarts it, and the fault event follows within
three cycles of the count reaching WATCHDOG.

4.2 Signature
-------------

Each core's signature is a CRC-64 (polynomial 0x42F0E1EBA9EA3693, initial
value all ones, no reflection, no final inversion) over the epoch's valid
commit beats. For every beat one signature word ``bya_sig_word_t`` (249 bits)
is folded, most significant bit first. The word carries the core's own
requests as well as the beat, so an upset that changes only what a core asks
for (a load or fetch address, for example) is found at the sync point even
though both cores then receive the same data.

.. table:: Fields of ``bya_sig_word_t``, most significant first

   ============== ===== =========================================================
   Field          Width Value
   ============== ===== =========================================================
   ``beat``       181   The commit beat, packed as ``bya_commit_beat_t``
   ``data_fold``  36    Fold of the data requests accepted in the beat's span,
                        each packed as ``bya_data_req_t`` with ``valid`` set
   ``fetch_fold`` 32    Fold of the addresses of the fetch requests accepted
                        in the beat's span
   ============== ===== =========================================================

A fold starts at zero, and each request r of the span, in the order of
acceptance, turns the fold f into (f rotated left by one bit) XOR r, within
the field's width. A span with one data request therefore carries exactly that
request, and a span without requests carries zero. The rotation keeps a
repeated address error or two requests in swapped order from cancelling.

A request is accepted in a cycle where its ``valid`` and the matching ready of
the same core's input bundle are both high. The checker's readies are the
primary's, delayed by D, so a fault-free checker accepts the same requests D
cycles later. The span of a beat runs from the cycle of the core's previous
valid beat up to the cycle before this beat, so a request accepted in the same
cycle as a beat counts toward the next beat. An epoch close does not end a
span, so requests accepted after an epoch's last beat count toward the first
beat of the next epoch. The span of the first beat after reset starts at
reset. After a rollback, requests accepted up to the last cycle with
``restore.active`` high are never folded, and the span of each core's first
beat after the restore starts in the first cycle with ``restore.active`` low.

4.3 Events that meet
--------------------

Confirm events follow epoch order. From the cycle of a mismatch or other
fault event until the rollback's restore has ended, no epoch is confirmed, so
a later epoch whose signatures already matched is discarded with the failed
one. A close trigger and a halt in the same cycle are independent: the close
applies to the beat of that cycle, and the halt to the next cycle. New commits
in the cycle of a confirm belong to the open epoch and are never released by
that confirm.

5 AXI4 manager
==============

5.1 Transfers
-------------

Every transfer is a single beat (``axlen`` 0, ``axburst`` INCR) on a 32-bit
bus with one ID per direction, so responses return in order. Several reads
and several writes may be outstanding. Fetches are word reads with
``arprot`` 3'b100. Loads use ``arprot`` 3'b000 and stores ``awprot`` 3'b000.
A response other than OKAY on R is returned to the core as an access fault. A
fetch whose address is device-class (section 5.3) is never issued on AR. It is
answered in its turn among the outstanding reads, as an access fault with
``fetch_rsp_err`` set and data zero, at least one cycle after acceptance. Code
must therefore never be placed in the device or actuator region, and an upset
fetch address that points at a device register reads nothing from it.
A response other than OKAY on B is recorded in STATUS and WERR_ADDR and does
not roll back, because the store was confirmed.

5.2 Normal loads and forwarding
-------------------------------

A load outside the device and actuator regions is issued as a word read at
once. The store FIFO is searched in parallel. Every byte held by a store that
was committed in an earlier cycle than the load's request and that has not
yet received its B response is taken from the youngest such store. The other
bytes come from the R data. The core therefore receives exactly what
in-order memory would return. A store and a later load of the same word may
leave in either order on AXI, because the load's bytes are forwarded.

5.3 Device-class loads
----------------------

An address is device-class when it lies in the device region or in the
actuator region (``(addr & MASK) == BASE``). A device-class load is never
forwarded and always logged, with its data, before the core gets its
response. Every device-class load waits until every older store to a
device-class address has received its B response, so a device sees its reads
and writes in program order, and until the replay log has a free entry. If
one of those stores is unconfirmed, the open epoch is closed at once.

How the read is then issued depends on the speculative-read window
(``(addr & SPEC_MASK) == SPEC_BASE`` with SPEC_EN set, disabled after
reset).

* A device-class load inside the window is a speculative read. It is issued
  at once, without waiting for the checker. Its address and data are folded
  into both signatures, so a faulty address is found at the sync point.
* Every other device-class load is a checked read. The open epoch is closed
  before it as a forced sync point. It is issued only when every older
  instruction is in a confirmed epoch and the checker has presented a data
  request for the same instruction index with the same address and size. A
  difference in the checker's request, or no checker request within D + 16
  cycles of the primary's, is a fault event (cause DEVREQ) and no read is
  issued. A checked read costs about D + 5 stall cycles.

The window is a contract with software. A faulty run can read a register in
the window before the fault is detected, and after the rollback the corrected
run reads it again. Only registers whose read has no side effect (latched
samples, status that does not clear on read) may be placed in the window. A
register whose read has a side effect (a FIFO pop, a counter that clears on
read) must stay outside it, and is then read exactly once, by a run whose
every older instruction was confirmed.

5.4 Stores
----------

Stores are held in a 64-entry FIFO until their epoch is confirmed. Confirmed
stores leave on AW and W in commit order, at one per cycle, with several
writes outstanding. No store of an unconfirmed epoch ever reaches AXI. A
store of a discarded epoch never reaches AXI. A data request whose direction
differs from its committed instruction (a store presented as a load, for
example) is found at the sync point, and the store of such an instruction is
never pushed into the FIFO or issued on AXI. An actuator write leaves within
D + 20 cycles of its commit while AW and W are ready. While either is held
off, confirmed stores wait in commit order and no bound holds.

A store whose B response is not OKAY is not sent again. Memory then holds
whatever the subordinate left at that address, and a later load of it returns
that, because the store leaves the FIFO with its B response. Only STATUS and
WERR_ADDR show the error.

6 APB4 target
=============

The target has zero wait states: ``apb_pready_o`` is high from the first
clock edge after reset ends. Reads return the register value in the access phase. A
write takes effect only when ``apb_pstrb_i`` is all ones. The access
completes with ``apb_pslverr_o`` high and changes nothing when the address
is unmapped, the register is read-only, the value is out of range, or the
write strobes are not all ones. Transfers can follow one another with no
idle cycle between them. The target decodes the register and checks the
value in the setup phase, so the requester must hold ``apb_pwrite_i``,
``apb_paddr_i``, ``apb_pwdata_i`` and ``apb_pstrb_i`` from the setup phase
through the access phase, as APB4 requires.

7 Registers
===========

7.1 Register map
----------------

Registers are 32 bits wide at word addresses. The C header of the block
gives the same map.

.. table:: Register map

   ======= ================== ==== ============== =========================================================
   Offset  Name               Type Reset          Fields
   ======= ================== ==== ============== =========================================================
   0x000   ID                 RO   0x4259_4443    Block identifier
   0x004   VERSION            RO   0x0001_0000    Version
   0x008   CTRL               WO   0              [0] APPLY, [1] CLR_FAULT, [2] CLR_COUNTERS, [3] CLR_WERR
   0x00C   STATUS             RO   --             [0] safe state, [1] recovery, [2] replay, [3] apply
                                                  pending, [4] fault valid, [5] write error, [6] idle,
                                                  [7] replay difference, [9:8] unconfirmed epochs
   0x010   DELAY              RW   8              [5:0] D, 1 to 32
   0x014   INTERVAL           RW   256            [16:0] 16 to 65,536
   0x018   DEV_BASE           RW   0x4000_0000    Device region base
   0x01C   DEV_MASK           RW   0xF000_0000    Device region mask
   0x020   ACT_BASE           RW   0x5000_0000    Actuator region base
   0x024   ACT_MASK           RW   0xFFFF_0000    Actuator region mask
   0x028   RETRY_BUDGET       RW   3              [3:0] rollbacks per window, 0 to 15
   0x02C   RETRY_WINDOW       RW   1,000,000      Window in cycles, 1 or more
   0x030   WATCHDOG           RW   4096           [19:0] cycles, 64 or more
   0x034   ECC_INJECT         RW   0              [6:0] word, [13:8] bit a, [21:16] bit b, [24] double,
                                                  [31] armed
   0x038   SPEC_BASE          RW   0              [31:2] speculative-read window base, [0] SPEC_EN
   0x03C   SPEC_MASK          RW   0              Speculative-read window mask, bits [1:0] zero
   0x050   ACT_DELAY ...      RO   as above       Active copies of 0x010 to 0x030 and of 0x038 and
                                                  0x03C at offset + 0x40
   0x080   FAULT_CAUSE        RO   0              [3:0] cause, [9:8] epoch, [31] valid
   0x084   FAULT_INSTR_IDX    RO   0              Index of the first instruction of the failed epoch
   0x088   FAULT_PC           RO   0              PC of that instruction
   0x08C   FAULT_PRI_SIG_LO   RO   0              Primary signature, low word (mismatch only)
   0x090   FAULT_PRI_SIG_HI   RO   0              Primary signature, high word
   0x094   FAULT_CHK_SIG_LO   RO   0              Checker signature, low word
   0x098   FAULT_CHK_SIG_HI   RO   0              Checker signature, high word
   0x09C   FAULT_CYCLE_LO     RO   0              CYCLES at the fault event, low word
   0x0A0   FAULT_CYCLE_HI     RO   0              High word
   0x0A4   WERR_ADDR          RO   0              Address of the first failed write
   0x0C0   CYCLES_LO          RO   0              Cycles since reset, low word
   0x0C4   CYCLES_HI          RO   0              High word
   0x0C8   STALL_CYCLES       RO   0              Cycles with the primary's halt high or one of its
                                                  data requests held by the block (note below)
   0x0CC   CONFIRMED_EPOCHS   RO   0              Confirmed epochs
   0x0D0   ROLLBACKS          RO   0              Rollbacks started
   0x0D4   ECC_CORRECTED      RO   0              Image words corrected during restores
   0x0D8   REPLAY_DIFFS       RO   0              Replays ended by a difference
   ======= ================== ==== ============== =========================================================

A data request is held by the block while a store waits for a FIFO slot, or
while a device-class load waits for older device-class stores, for log space,
for its older instructions to be confirmed, for the checker's matching
request or for a pending apply. Waits on the AXI bus itself are not counted.
A checked read, or a request accepted while an apply is pending, is counted
from the cycle of its acceptance, and any other held request from the next
cycle. Counting ends in the cycle before the request is issued or answered.
A read is issued in the cycle before ``axi_arvalid_o`` presents it on AR.
CLR_COUNTERS clears the counters from CYCLES_LO to REPLAY_DIFFS and
STATUS[7]. STATUS[7] is set when a replay ends at a difference (section 8).
A clear (CLR_FAULT, CLR_COUNTERS, CLR_WERR) removes what a read in the cycle
of its access phase returns. A fault record, write error or replay difference
that such a read does not yet show is kept, and the counters from CYCLES_LO
to ECC_CORRECTED count from zero after that cycle, so a count that a read
would first show in the cycle after the access phase is lost. A read of CYCLES_LO latches
CYCLES_HI, so a read of CYCLES_LO followed by CYCLES_HI gives one 64-bit
value. CYCLES_HI returns the upper half latched by the last read of
CYCLES_LO, or zero when no read of CYCLES_LO has come since reset or the last
CLR_COUNTERS. A write to CYCLES_LO is refused and latches nothing.

A region mask must be a contiguous run of ones from bit 31 and the base must
have no bit set outside the mask. SPEC_MASK must in addition have bits [1:0]
clear, and SPEC_BASE bits [31:2] must have no bit set outside SPEC_MASK, with
bit 1 clear. Other values are refused. Every value is checked as the whole
32-bit word, so a value with a bit set above its field is out of range. A
mask of zero is legal and places every address in its region. ECC_INJECT is
refused when its word exceeds 83 or a bit number exceeds 38, and its other
bits are ignored. An armed injection flips its bits as the next restore reads
the word, whatever confirmations wrote to it before, and ARMED reads 0 once a
restore has read that word. With [24] set and bit a equal to bit b the two
flips cancel. CTRL reads as 0 and STATUS reads 0x0000_0040 (idle) after
reset. Only the word addresses of the map are decoded, and any other address
answers PSLVERR. Epoch identifiers start at 0 after reset.

7.2 Fault causes
----------------

.. table:: FAULT_CAUSE codes

   ==== ================= ============================================================
   Code Name              Event
   ==== ================= ============================================================
   1    MISMATCH          Signatures differ at the checker's close
   2    TIMEOUT           The checker closed later than D + 8 cycles after the primary
   3    WATCHDOG          The primary made no progress while owed nothing
   4    CHECKER_AHEAD     The checker's instruction count passed the primary's
   5    DEVREQ            The checker's device request differs or is missing
   6    REPLAY            Not used; a replay difference is not a fault event (section 8)
   7    ECC               Uncorrectable image word during a restore (unrecoverable)
   8    BUDGET            Retry budget exceeded
   ==== ================= ============================================================

The fault record latches at the first fault event after reset or after
CTRL.CLR_FAULT. A fault event that exceeds the retry budget is recorded with
cause BUDGET, not with its own cause. When several causes meet in one cycle,
the record keeps the first of MISMATCH, CHECKER_AHEAD, TIMEOUT, WATCHDOG and
DEVREQ.

7.3 Parameter apply
-------------------

Parameter writes go to shadow registers. Writing CTRL.APPLY sets STATUS.apply
pending. An apply is accepted at the earliest in the second cycle after the
access phase of its CTRL write, and one written during recovery or replay is
accepted only once both have ended. A request issued on AR before the
acceptance is not held. From its acceptance on, every device-class request that has
not yet been issued on AR, including one already waiting, is held before AR,
while a device-class read already issued is answered and its load commits.
The block then closes the open epoch, halts the primary and waits until
every epoch is confirmed, nothing but the held request is owed to the
primary and the checker has seen every input the primary saw. A primary that
is idle after WFI does not delay the apply. The block then loads the shadows
into the active copies, refills the stagger line for the new D and releases
the primary. A held request is classified again under the new regions and
window, and goes on as any new request. A fault during an apply aborts it,
and it restarts once recovery has ended. STATUS.apply pending is high until
the load.

8 Rollback and escalation
=========================

8.1 Rollback
------------

On a fault event the block halts both cores, discards every unconfirmed
store, signature and register delta, streams the 84 golden words into both
restore ports in parallel (one word per cycle, SECDED-corrected on the way),
refills the stagger line with halt entries and releases the primary. A word
with a single-bit error is corrected on its way to the cores, written back
corrected into the image and counted once in ECC_CORRECTED. A word with a
double-bit error is uncorrectable and raises safe state. The
checker restarts exactly D cycles later. The restore completes within 128
cycles of the fault event.

8.2 Replay
----------

The replay log holds device reads and interrupt entries with the instruction
index at which the primary consumed them. An entry belongs to the epoch of
its consuming instruction. A device read whose instruction had not committed
when the rollback started stays in the log, pending or completed, and is
replayed as well. After a rollback, replay starts at the oldest entry whose
instruction index is at or after the restored index. Older entries are
freed, because the restored core has already passed them. Live interrupts
are masked while replay lasts. Replayed entries stay in the log as entries of
the re-executed epochs, so a second rollback replays them again.

* A device load that matches the next device entry on instruction index,
  address and size is answered from the log without an AXI read, after R
  returns if it has not yet.
* An interrupt entry is presented with the primary halted just before the
  recorded instruction, so the trap is taken at the same instruction.
* A WFI that ended without a trap is logged with the interrupt lines that
  woke it. In replay those lines are presented from the WFI's commit until
  the core's next commit, so the core wakes at the same point.

Replay ends when every entry has been consumed, or at the first difference
between the re-execution and the log. These are differences:

* a device load whose instruction index, address or size differs from the
  next device entry;
* a device or interrupt entry whose instruction index passes without being
  consumed;
* an interrupt entry that the restored core does not take, because it
  commits the recorded instruction instead of a trap entry;
* a WFI commit with no WFI entry at its index and no interrupt entry at the
  next index;
* a trap entry for an interrupt that consumes no interrupt entry (live lines
  are masked, so only a logged line may cause it);
* a device-class store commit while entries remain.

The faulty run may have diverged before some of its logged entries, so a
difference is expected and is recovered. At the difference the differing
entry and every younger entry are discarded, live interrupts are unmasked,
and the load and every later device read are issued as in normal operation.
The difference increments REPLAY_DIFFS and sets STATUS[7]. It is not a fault
event and never raises safe state by itself. Only entries of reads in the
speculative-read window can come from a faulty run, so only side-effect-free
registers are ever read twice. If the re-execution is itself faulty, the
signature compare or the checked-read compare finds it as a fault during
recovery.

8.3 Escalation
--------------

At most RETRY_BUDGET rollbacks are allowed per RETRY_WINDOW cycles. The
window is fixed, not sliding. A rollback that starts while no window is open
opens one and counts as its first rollback. The window covers the
RETRY_WINDOW cycles after the one in which its first rollback starts. Every
rollback that starts inside the window counts against the budget, and the
count returns to zero when the window ends. A rollback in the window's last
cycle counts against it and opens the next window.

Recovery lasts from the fault event until the first epoch after the restore
is confirmed, and STATUS[1] is high from the next cycle up to the cycle of
that confirm. Fault events reported up to the cycle after the flush, the
cycle in which the block discards the unconfirmed epochs, report on work that
the flush removes, so they join the rollback already under way. They start
no rollback of their own and do not count against the budget. This window
runs from the cycle after the first fault event to the second cycle before
the first cycle with ``restore.active`` high. It lasts three cycles when the
primary's halt is already high in the cycle after the first event, and four
cycles otherwise.

``safe_state_o`` is raised within 8 cycles of a fault event that would exceed
the budget, an uncorrectable image word, or a fault event later in recovery.
In safe state both cores stay halted, no new AXI transfer starts, transfers
already started complete, and the request holds until reset.

9 Reset
=======

While ``rst_ni`` is low every ready and valid output is low: ``axi_*valid_o``,
``axi_bready_o``, ``axi_rready_o``, ``apb_pready_o``, and the ready and
response fields of both input bundles. No port accepts a transfer while the
block is in reset. The checker's bundle holds halt high for D cycles after
reset ends, so both cores must leave reset in the same cycle as the block. A
system that holds the cores in reset longer must release the checker exactly
D cycles after the primary. The registers take their reset values, the image takes its reset
value, and every FIFO and the replay log are empty. The block has one reset
domain, so no part of it can be reset alone. A transfer that is open on AXI
or APB when reset is asserted is abandoned, and the system must reset its
side of those interfaces with the block.
