==========================================
Biya Sensor Voter Interface Specification
==========================================

1 Overview
==========

The sensor voter takes twelve sensor channels, three for each of four
measured quantities (the angles of the three blades and the rotor speed), and
produces one voted value per quantity at every control frame. A quantity and
its three channels form a group. At each frame the voter takes the latest
sample of every channel, decides which channels are usable, votes one value
per group, tracks each channel's slow drift from the voted value, and latches
a channel out after a persistent disagreement or an excessive drift. Software
and the pitch loop read one frame-coherent set of results, either at the
result ports or over APB. The result registers have no read side effects.

The block ``bya_voter`` stands alone. It has one clock (``clk_i``) and one
active-low asynchronous reset (``rst_ni``), which the integrator must
deassert synchronously to the clock. The sample inputs, the frame sync and
APB are synchronous to ``clk_i``. The reference implementation closes at
575 MHz on ASAP7.

Throughout this document, "in cycle c" means sampled by the rising edge that
ends cycle c. A register written by an APB access that completes in cycle c
holds its new value from cycle c + 1.

2 Parameters and formats
========================

The following table gives the parameter and the number formats.

.. table:: Parameter and formats

   ================= ===================================================================
   Item              Value
   ================= ===================================================================
   ``GROUPS``        Number of groups, 1 to 8, default 4. CHANNELS = 3 x GROUPS
   Channel index     Channel c of group g is index 3g + c (c = 0, 1, 2)
   Sample            24-bit two's complement, in sensor LSBs. Every limit is in the same
                     LSBs. No arithmetic in the block wraps around
   Deviation         25-bit two's complement, exactly value minus result
   Drift estimate    41-bit two's complement, 25 integer and 16 fraction bits
   Age               16-bit count of age ticks, saturating at 65,535
   Frame latency     Frame done exactly GROUPS + 8 cycles after the accepted tick
   ================= ===================================================================

3 Port list
===========

All struct types are defined in the package ``bya_voter_pkg``.

.. table:: Ports of ``bya_voter``

   ========================= ====== ====================================== ==================================================
   Port                      Dir    Type / width                           Description
   ========================= ====== ====================================== ==================================================
   ``clk_i``                 in     1                                      Clock
   ``rst_ni``                in     1                                      Asynchronous reset, active low
   ``sensor_sample_i``       in     bya_voter_sample_t [CHANNELS-1:0]      Per channel: ``valid``, ``error``, ``value``
   ``frame_sync_i``          in     1                                      External frame sync, one-cycle pulse
   ``result_o``              out    bya_voter_result_t [GROUPS-1:0]        Per group result, from flops
   ``frame_done_o``          out    1                                      High for one cycle when the results change
   ``fail_o``                out    1                                      An enabled group failed in the last frame
   ``irq_o``                 out    1                                      Interrupt, level, from a flop
   ``apb_psel_i``            in     1                                      APB4 select
   ``apb_penable_i``         in     1                                      APB4 enable
   ``apb_pwrite_i``          in     1                                      APB4 write
   ``apb_paddr_i``           in     12                                     APB4 byte address
   ``apb_pwdata_i``          in     32                                     APB4 write data
   ``apb_pstrb_i``           in     4                                      APB4 write strobes
   ``apb_pprot_i``           in     3                                      APB4 protection, ignored
   ``apb_prdata_o``          out    32                                     APB4 read data
   ``apb_pready_o``          out    1                                      APB4 ready, high in every cycle outside reset
   ``apb_pslverr_o``         out    1                                      APB4 error
   ========================= ====== ====================================== ==================================================

The following table gives the fields of the two port structs.

.. table:: Port structs

   ====================== ============== ======= ================================================================
   Struct                 Field          Width   Meaning
   ====================== ============== ======= ================================================================
   bya_voter_sample_t     ``valid``      1       A new sample is present in this cycle
                          ``error``      1       The front end flags this sample as faulty
                          ``value``      24      Sample, two's complement
   bya_voter_result_t     ``disagree``   3       Channels that disagreed in a three-channel vote (bit c = channel c)
                          ``usable``     3       Channels that were usable in the frame
                          ``fail``       1       The group failed
                          ``degraded``   1       The result comes from a single channel
                          ``valid``      1       The value is this frame's vote
                          ``value``      24      Voted value, or the last valid value when ``valid`` is low
   ====================== ============== ======= ================================================================

The packed order is the order of the table, first field most significant.

4 Capture
=========

Every channel has a sample register, an error flag and an age counter. A
sample whose ``valid`` is high in cycle c is stored with its ``error`` flag
at the end of cycle c, and the channel's age becomes zero. Samples are
accepted on every channel in every cycle, and the latest one wins. There is
no ready signal.

A prescaler shared by all channels makes the age tick. It counts clock cycles
from zero. In a cycle in which its count is equal to or greater than
PRESCALE, an age tick is raised and the count returns to zero in the next
cycle. Otherwise it counts up by one. The prescaler runs from the first cycle
after reset, whether the block is enabled or not, so an age tick comes every
PRESCALE + 1 cycles. In a cycle with an age tick and no sample, a channel's
age counts up by one unless it is already 65,535. A sample in the cycle of an
age tick leaves the age at zero.

After reset every channel's sample and error flag are zero and its age is
65,535 (never sampled). Such a channel is stale for every TIMEOUT.

5 Frame sequencing
==================

5.1 Ticks
---------

A frame starts at an accepted tick. CTRL.TICK_SRC selects the source of
ticks, and CTRL.ENABLE allows them. Both act from the cycle after their
write. While ENABLE is low no tick is raised, ``frame_sync_i`` is ignored and
nothing is counted.

With the external source, a tick is raised in every enabled cycle in which
``frame_sync_i`` is high. With the internal source, a period timer raises
the ticks. The timer is zero in every cycle in which ENABLE is low or the
external source is selected. In every other cycle, if the timer is equal to
or greater than FRAME_PERIOD, a tick is raised and the timer is zero in the
next cycle; otherwise it counts up by one. The first tick after the internal
source is enabled therefore comes FRAME_PERIOD cycles after the first cycle
in which the new CTRL value holds, and the next ones every FRAME_PERIOD + 1
cycles. FRAME_PERIOD acts at once, so a value written below the timer's count
raises a tick in the next cycle.

A frame is in flight from the cycle after its tick up to and including its
frame-done cycle. A tick raised while a frame is in flight is dropped. A
dropped tick increments OVERRUN_COUNT and sets IRQ_STATUS.OVERRUN, both
visible from the next cycle. Any other raised tick is accepted. A frame in flight always completes, also when the
block is disabled or the tick source changes during it.

5.2 At the accepted tick
------------------------

Let T be the cycle of an accepted tick. At the end of cycle T:

1. Every channel's sample, error flag and age are copied into the snapshot.
   The snapshot takes the values the capture registers hold after cycle T,
   so a sample whose ``valid`` is high in cycle T belongs to this frame, and
   so does an age tick in cycle T.
2. The shadowed configuration (section 7.3) is loaded from the registers as
   they are in cycle T. A write that completes in cycle T takes effect from
   the next accepted tick.
3. The pending channel clears are applied. A cleared channel is no longer
   latched out, and its cause bits, persistence count and drift estimate are
   zero from cycle T + 1. The channel takes part in this frame as a channel
   that is not latched out. A CHAN_CLEAR write that completes in cycle T
   stays pending for the next accepted tick.

5.3 Slots and commit
--------------------

Every group is processed in its own slot, in group order, whether it is
enabled or not. The per-channel state of group g (latch, cause bits,
persistence count, drift estimate, sticky status bits), the fault record and
the interrupt status bits LATCH_OUT and DRIFT_WARN change in cycle T + g + 9.
The frame-level state changes
together in cycle T + GROUPS + 8, the frame-done cycle: ``result_o``, the
result registers, ``fail_o``, STATUS.FAIL, FRAME_COUNT (incremented by one)
and the interrupt status bits FRAME_DONE and GROUP_FAIL. ``frame_done_o`` is
high in that cycle only. STATUS.BUSY is high from cycle T + 1 to cycle
T + GROUPS + 8.

At GROUPS = 4 the results appear 12 cycles after the tick and at GROUPS = 8
16 cycles after it. A new tick can be accepted from cycle T + GROUPS + 9.
The block's targets are results within 20 cycles of the tick at
GROUPS = 4, frames every 32 cycles, samples on every channel in every cycle
and a clock of 575 MHz on ASAP7.

6 Vote
======

6.1 Usable channels
-------------------

A group is enabled in a frame when its GROUP_ENABLE bit is set in the
shadowed configuration. A channel of an enabled group is usable in the frame
when all of the following hold, with the group's shadowed configuration:

* its CHAN_ENABLE bit is set,
* it is not latched out at the start of the frame (after the clears of
  section 5.2),
* its snapshot error flag is low,
* its snapshot age is less than TIMEOUT,
* RANGE_MIN <= value <= RANGE_MAX, compared as signed values.

Each condition that does not hold sets its sticky bit in CHAN_STATUS
(DISABLED, LATCHED_OUT, ERROR, STALE, RANGE), each on its own, so several
can be set in one frame.

6.2 Result
----------

The following table gives the result of an enabled group by its number of
usable channels.

.. table:: Vote

   ======= ======================================== ======= ======== ====
   Usable  Result value                             valid   degraded fail
   ======= ======================================== ======= ======== ====
   3       Median of the three                      1       0        0
   2       floor((a + b) / 2) if abs(a - b) <=      1       0        0
           DEV_LIMIT
   2       Held, when abs(a - b) > DEV_LIMIT        0       0        1
   1       The usable value, if SINGLE_OK is set    1       1        0
   1       Held, if SINGLE_OK is clear              0       0        1
   0       Held                                     0       0        1
   ======= ======================================== ======= ======== ====

"Held" means the value of the group's last valid result, or zero if it has
had none since reset. ``usable`` shows the usable channels in every case.
A disabled group's slot is a bubble: its result has ``valid``, ``degraded``,
``fail``, ``usable`` and ``disagree`` low and the held value, and its
channels' status, sticky bits, persistence counts, drift estimates and latch
state are left unchanged.

6.3 Deviation and agreement
---------------------------

Each usable channel's deviation is exactly its value minus the result value.
With two usable channels and d the higher value minus the lower, the
deviations are d - (d >>> 1) for the higher and -(d >>> 1) for the lower,
which is the same thing.

With three usable channels a channel disagrees when its deviation is greater
than DEV_LIMIT or less than -DEV_LIMIT. Its ``disagree`` bit and its sticky
DISAGREE bit are then set. With two usable channels both agree when
abs(a - b) <= DEV_LIMIT, and otherwise the group fails and neither channel
is blamed. ``disagree`` is zero for fewer than three usable channels. A
single usable channel counts as agreeing, also when the group fails because
SINGLE_OK is clear, but its drift estimate is not updated (section 6.5).

6.4 Persistence and latch-out
-----------------------------

Each channel has a persistence count of 4 bits, saturating at 15. In each
frame of an enabled group, per channel:

* enabled, not latched out, and not usable, or disagreeing: the count is
  incremented,
* usable and agreeing (section 6.3): the count is cleared,
* usable in a failed two-channel vote, disabled, or latched out: the count is
  unchanged.

A channel whose count was incremented in the frame and is now equal to or
greater than PERSIST is latched out with the persistence cause. A latched-out
channel stays out until software clears it (section 5.2).

6.5 Drift
---------

A channel's drift estimate E is updated in a frame in which the channel is
usable and at least two usable channels agree: with three usable channels,
when at least two have a deviation within plus and minus DEV_LIMIT, and with
two, when they agree. The update is

  E <- E + (((dev << 16) - E) >>> DRIFT_SHIFT)

with the difference formed at 42 bits and an arithmetic shift. The new
estimate lies between the old one and dev << 16, so it fits 41 bits. In a
frame in which E is updated, the new E is compared at full precision:

* E > DRIFT_WARN x 2^16 or E < -DRIFT_WARN x 2^16 sets the sticky DRIFT_WARN
  bit of the channel and IRQ_STATUS.DRIFT_WARN,
* E > DRIFT_LIMIT x 2^16 or E < -DRIFT_LIMIT x 2^16 latches the channel out
  with the drift cause.

A channel that meets PERSIST and the drift limit in the same frame is latched
out with both cause bits set. Every latch-out sets IRQ_STATUS.LATCH_OUT.

6.6 Fault record
----------------

The fault record holds the first latch-out since it was last cleared: the
channel index, its cause bits and the frame number. The frame number is the
value FRAME_COUNT takes at that frame's frame done. When several channels
latch out in one cycle the lowest channel index is recorded, with the cause
bits of that channel. The record is cleared by a write of 0x8000_0000 to
FAULT_RECORD, which zeroes FAULT_RECORD and FAULT_FRAME. A latch-out in the
cycle of that write is recorded.

7 Registers
===========

7.1 APB4 target
---------------

The target has no wait states: ``apb_pready_o`` is low while ``rst_ni`` is
low and high in every cycle outside reset. Reads return the register value
in the access phase. An access completes with ``apb_pslverr_o`` high and
changes nothing when any of these hold:

* the address is not in the register map for this GROUPS (including every
  address with bits [1:0] not zero),
* it is a write to a read-only register,
* it is a write with ``apb_pstrb_i`` not all ones,
* it is a write of a value out of range (section 7.2).

A read that answers PSLVERR returns zero, and ``apb_prdata_o`` is zero
during a write. Reads never fail on a mapped address. ``apb_pprot_i`` is ignored. An access in the first cycle after
reset is served as in any other cycle.

7.2 Register map
----------------

Registers are 32 bits wide. Every value is checked as the whole 32-bit word,
so a write with a bit set outside the fields listed is out of range. The C
header of the block gives the same map. Types are RW (read and write), RO
(read only), W1C (write one to clear) and W1S (write one to set).

.. table:: Block registers

   ====== ================ ==== ============= ==============================================================
   Offset Name             Type Reset         Fields and legal values
   ====== ================ ==== ============= ==============================================================
   0x000  ID               RO   0x4259_564F   Block identifier
   0x004  VERSION          RO   0x0001_0000   Version
   0x008  CONFIG           RO   --            [3:0] GROUPS, [12:8] CHANNELS
   0x00C  CTRL             RW   0             [0] ENABLE, [1] TICK_SRC (0 internal timer, 1 frame sync)
   0x010  STATUS           RO   0             [0] BUSY, [1] FAIL
   0x014  FRAME_PERIOD     RW   57,499        [23:0] frame period minus one, 31 to 16,777,215
   0x018  PRESCALE         RW   574           [15:0] age tick every PRESCALE + 1 cycles, 0 to 65,535
   0x01C  CHAN_ENABLE      RW   all ones      [CHANNELS-1:0] channel enables
   0x020  GROUP_ENABLE     RW   all ones      [GROUPS-1:0] group enables
   0x024  CHAN_CLEAR       W1S  0             [CHANNELS-1:0] pending clears, read back until applied
   0x028  LATCHED          RO   0             [CHANNELS-1:0] latched-out channels
   0x02C  FRAME_COUNT      RO   0             Completed frames, wrapping
   0x030  OVERRUN_COUNT    RO   0             Dropped ticks, wrapping
   0x034  FAULT_RECORD     W1C  0             [4:0] channel, [8] persistence cause, [9] drift cause,
                                              [31] valid; only bit 31 may be written
   0x038  FAULT_FRAME      RO   0             Frame number of the recorded latch-out
   0x03C  IRQ_STATUS       W1C  0             [0] FRAME_DONE, [1] LATCH_OUT, [2] DRIFT_WARN, [3] GROUP_FAIL,
                                              [4] OVERRUN
   0x040  IRQ_ENABLE       RW   0             [4:0] enables of the IRQ_STATUS bits
   ====== ================ ==== ============= ==============================================================

The following table gives the registers of group g, at 0x100 + 0x20 x g for
g below GROUPS.

.. table:: Group registers

   ====== ================ ==== ============= ==============================================================
   Offset Name             Type Reset         Fields and legal values
   ====== ================ ==== ============= ==============================================================
   0x00   GROUP_CFG        RW   0x0000_0083   [3:0] PERSIST, 1 to 15; [7:4] DRIFT_SHIFT, 0 to 15; [8] SINGLE_OK
   0x04   DEV_LIMIT        RW   64            [23:0] deviation limit, unsigned
   0x08   TIMEOUT          RW   1000          [15:0] age limit in age ticks
   0x0C   RANGE_MIN        RW   0xFF80_0000   Lowest valid sample, signed, -2^23 to 2^23 - 1
   0x10   RANGE_MAX        RW   0x007F_FFFF   Highest valid sample, signed, -2^23 to 2^23 - 1
   0x14   DRIFT_WARN       RW   32            [23:0] drift warning threshold, whole LSBs
   0x18   DRIFT_LIMIT      RW   128           [23:0] drift latch-out threshold, whole LSBs
   ====== ================ ==== ============= ==============================================================

RANGE_MIN and RANGE_MAX are written and read as 32-bit sign-extended values,
so bits [31:23] of a legal value are all equal. RANGE_MIN may be above
RANGE_MAX, and then no channel of the group is in range.

The following table gives the result registers of group g, at
0x200 + 0x8 x g.

.. table:: Result registers

   ====== ================ ==== ============= ==============================================================
   Offset Name             Type Reset         Fields
   ====== ================ ==== ============= ==============================================================
   0x0    RESULT_VALUE     RO   0             Result value, sign-extended to 32 bits
   0x4    RESULT_STATUS    RO   0             [0] VALID, [1] DEGRADED, [2] FAIL, [6:4] USABLE, [10:8] DISAGREE
   ====== ================ ==== ============= ==============================================================

The following table gives the registers of channel c, at 0x400 + 0x10 x c
for c below CHANNELS.

.. table:: Channel registers

   ====== ================ ==== ============= ==============================================================
   Offset Name             Type Reset         Fields
   ====== ================ ==== ============= ==============================================================
   0x0    CHAN_STATUS      W1C  0             Sticky, write one to clear: [0] ERROR, [1] STALE, [2] RANGE,
                                              [3] DISABLED, [4] LATCHED_OUT, [5] DISAGREE, [6] DRIFT_WARN.
                                              Read only: [8] LATCHED, [9] persistence cause,
                                              [10] drift cause, [15:12] persistence count.
                                              Only bits [6:0] may be written
   0x4    DRIFT_LO         RO   0             Drift estimate bits [31:0]
   0x8    DRIFT_HI         RO   0             Drift estimate bits [40:32], sign-extended to 32 bits
   0xC    CHAN_SAMPLE      RO   0             Latest captured sample, sign-extended to 32 bits
   ====== ================ ==== ============= ==============================================================

7.3 Shadowed and direct registers
---------------------------------

CTRL, FRAME_PERIOD and PRESCALE act from the cycle after their write, because
they drive the time bases that run between frames. CHAN_ENABLE, GROUP_ENABLE
and every group register are shadowed: a frame uses the values loaded at its
accepted tick throughout. After reset the shadows hold the reset values.

7.4 Sticky and write-one bits
-----------------------------

IRQ_STATUS, the sticky bits of CHAN_STATUS and FAULT_RECORD are cleared by a
write of one, and a write of zero to them, or to CHAN_CLEAR, changes
nothing. A state that section 5.3 says changes in cycle X is set by the
clock edge that ends cycle X - 1, and a write meets it when the write's
access completes in that same cycle X - 1. When a bit is set by an event in
the cycle of a write that clears it, the bit stays set. A write of one to CHAN_CLEAR adds the channel
to the pending clears, and the pending clears are read back until the next
accepted tick applies them. The channel clear does not change the sticky
bits.

7.5 Interrupt and fail outputs
------------------------------

``irq_o`` is high in every cycle in which IRQ_STATUS AND IRQ_ENABLE, as a
read in that cycle would return them, is not zero. ``fail_o`` and
STATUS.FAIL are high from the frame-done cycle of a frame in which any
enabled group failed until the frame-done cycle of a frame in which none
did.

7.6 Reads of several registers
------------------------------

A read returns the value that the register holds in the cycle of its access
phase. The result registers change together in the frame-done cycle, so a
read of several of them is coherent when FRAME_COUNT reads the same before
and after.

DRIFT_LO and DRIFT_HI are two words of one 41-bit estimate, and both words
change in the same cycle. The following table gives the cycles in which the
estimate of a channel of group g changes, for the frame of a tick accepted
in cycle T.

.. table:: Changes of a drift estimate

   ====================================== =====================================
   Event                                  Cycle in which both words change
   ====================================== =====================================
   Pending clear of the channel applied   T + 1, to zero
   Commit of group g with an update       T + g + 9
   ====================================== =====================================

A pair of reads whose access phases lie on either side of such a cycle
returns the old estimate in the word read first and the new estimate in the
word read second. At the commit of group 0, for example, DRIFT_LO read with
its access phase in T + 8 and DRIFT_HI read in T + 10 give the low word of
the old estimate and the high word of the new one.

Both kinds of change fall in cycles in which STATUS.BUSY is high. Software
obtains a coherent pair in one of two ways:

* It reads both words between frame done and the next accepted tick. With
  the internal timer the access phases of both reads must lie in the
  FRAME_PERIOD - GROUPS - 6 cycles that start with the frame-done cycle,
  which are 57,489 cycles at the reset value and four groups.
* It reads FRAME_COUNT, the two words, STATUS and FRAME_COUNT again, in this
  order, and keeps the pair when STATUS.BUSY is low and both FRAME_COUNT
  values are equal. A change between the two word reads lies in a frame that
  is either still busy at the STATUS read or has incremented FRAME_COUNT by
  the second FRAME_COUNT read.

FRAME_COUNT alone does not detect the commit of any group but the last,
because that commit comes before frame done. Reading DRIFT_HI, DRIFT_LO and
DRIFT_HI again, as for a counter, is not sufficient either, because the
estimate moves in both directions and can change twice, two cycles apart.
The last group commits in the frame-done cycle, and a clear applied at a
tick in the next cycle zeroes the estimate one cycle later.

8 Events that meet
==================

The following table gives the outcome wherever two events meet on one
register or channel.

.. table:: Events in one cycle or one frame

   ================================================ ==========================================================
   Case                                             Outcome
   ================================================ ==========================================================
   Sample ``valid`` in the tick cycle               The sample belongs to the frame (section 5.2)
   Sample and age tick in one cycle                 Age is zero
   Register write completing in the tick cycle      Takes effect from the next accepted tick
   Register write during a frame                    Takes effect from the next accepted tick (shadowed) or
                                                    from the next cycle (CTRL, FRAME_PERIOD, PRESCALE)
   CHAN_CLEAR write in the tick cycle               Stays pending for the next accepted tick
   CHAN_CLEAR write during a frame, and the         The channel is latched out by this frame and released
   channel latches out in that frame                at the next accepted tick
   Two or three channels latch out in one cycle     The fault record takes the lowest channel index
   One channel meets PERSIST and DRIFT_LIMIT        Latched out once, both cause bits set
   Frame sync in the frame-done cycle               Dropped and counted as an overrun
   Frame sync in the cycle after frame done         Accepted
   Disable or source change during a frame          The frame completes, then no tick or ticks from the new
                                                    source
   Group disable or enable during a frame           Takes effect from the next accepted tick
   W1C write and a setting event in one cycle       The bit stays set
   DRIFT_LO and DRIFT_HI read on either side of a   Each word is the estimate of its own access phase
   commit or clear of the channel                   (section 7.6)
   FAULT_RECORD clear and a latch-out in one cycle  The new latch-out is recorded
   APB access in the first cycle after reset        Served
   Reset during a frame                             The frame is abandoned and no partial result is shown
   ================================================ ==========================================================

9 Reset
=======

After reset the block is disabled: no tick is raised, every result is zero
and not valid, ``fail_o``, ``irq_o`` and ``frame_done_o`` are low, every
channel is never sampled (age 65,535) and not latched out, every drift
estimate, persistence count, sticky bit, counter and the fault record are
zero, and every register holds its reset value. Samples are captured from the
first cycle after reset. A reset during a frame abandons the frame.
