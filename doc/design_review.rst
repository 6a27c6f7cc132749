========================
Biya-DCLS Design Review
========================

1 Method
========

The architecture was reviewed before design work by reviewers who had no
part in it and read only the requirements and the plan. Each finding below
has a concrete failing case and was accepted. A second reading of the plan
against the requirements added the findings R2-1 to R2-5, which were worked
by hand and not run at the time they were raised. The revision of the
device-read rules (the speculative-read window, checked reads after
confirmation and recoverable replay differences) was read once more by a
reviewer who had no part in it, which added DR-11 to DR-15. The findings M-1
to M-4 came from the epoch-protocol Murphi model. V-1 was found by reasoning
about the fault model while verification was closed. Its fix, the signature
word, was read by a reviewer who had no part in it, which added V-2 to V-8,
worked by hand from the specification. The table gives the fix
and the test or run that covers each finding. A test named here is in the
test lists of the Makefile, and its present result is in the README's
known-issues list when it fails.

2 Findings
==========

The findings of every reading and of the models are listed in the following table.

.. list-table:: Review findings
   :header-rows: 1
   :widths: 6 34 7 30 23

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - Halt reached the primary two cycles after the commit that needed it,
       so three back-to-back actuator writes at D = 32 opened a fourth
       unconfirmed epoch and overflowed the sync-point and delta FIFOs.
     - high
     - Halt for cycle t+1 is computed from the unregistered commit beat of
       cycle t and written into the primary's input register.
     - Assertion in the sync controller's checker (no commit after a
       halt-raising cycle), sync controller unit test ``limit_d32``,
       top-level test ``dr1_actuator_burst``.
   * - DR-2
     - A store committed at T and a load of the same word requested at T+1
       missed the store in the forwarding search.
     - high
     - The store is written into the FIFO from the unregistered commit beat
       and is visible to a lookup in the next cycle.
     - Store FIFO unit test ``dr2_strobes``, top-level test
       ``dr2_store_load``, load-path Murphi model (case L1).
   * - DR-3
     - A flat youngest-first pick over 64 entries plus a 64:1 byte mux in one
       stage is about 2.1 ns against 1.74 ns.
     - high
     - Age is decided when a store is pushed (per-byte superseded bits), so
       the second stage is an AND-OR.
     - ``make synth``: stage 1 of the lookup has 833 ps and stage 2 has
       1,204 ps of slack at 1,739 ps with ideal clocks.
   * - DR-4
     - A device load went to AR ahead of an older unconfirmed store to
       another register of the same device.
     - high
     - A device-class load waits for the B response of every older
       device-class store, and a wait on an unconfirmed one closes the epoch.
     - Store FIFO unit test ``device_order``, top-level test
       ``dr4_device_order``, load-path Murphi model (case L5).
   * - DR-5
     - The stall budget assumed a close period of (D + 5) / 3 and missed the
       open epoch in the limit of three.
     - medium
     - Budget corrected, both corners measured on the pitch-loop programs.
     - Top-level tests ``dr5_stall_main_d8_i256``,
       ``dr5_stall_main_d32_i16`` and the same for the store and
       interrupt programs. The main program misses both targets (README,
       known issues).
   * - DR-6
     - 16 to 56 ordinary stores ahead of an actuator write put the write out
       at D + 23 to D + 61.
     - high
     - Close trigger at eight stores per epoch, drain at one store per cycle
       with several writes outstanding.
     - Top-level tests ``dr6_release_d8`` and ``dr6_release_d32``.
   * - DR-7
     - A 20-cycle stall inside an epoch put detection 11 cycles late, and a
       primary in WFI never closed its epoch.
     - high
     - Age trigger after INTERVAL cycles.
     - Sync controller unit tests ``age_stall`` and ``age_wfi``,
       top-level tests ``dr7_ipc1_d8_i256``, ``dr7_ipc1_d32_i16``,
       ``dr7_stall_d8_i256``, ``dr7_wfi_d8_i256`` and
       ``dr7_wfi_d32_i16``.
   * - DR-8
     - A device read in flight at a rollback had no instruction index.
     - high
     - Device reads issue only as the next instruction to commit, the log
       entry is allocated at AR, and the re-executed load waits for its data.
     - Top-level tests ``rb_devread_early`` and ``rb_devread_late``,
       store FIFO unit test ``orphan_devload``, epoch-protocol Murphi
       model.
   * - DR-9
     - The watchdog counted a slow device read or a WFI as a hang.
     - high
     - The watchdog counts only while nothing is owed to the primary.
     - Sync controller unit tests ``wdog_devread``, ``wdog_wfi`` and
       ``wdog_hung``, top-level tests ``dr9_slow_device``,
       ``dr9_long_wfi`` and ``dr9_hung_primary``.
   * - DR-10
     - An apply completed inside recovery turned a replayed device load
       into a normal load.
     - high
     - An apply waits for the end of recovery and of replay, and a fault
       aborts it.
     - Sync controller unit test ``apply_fault``, top-level test
       ``dr10_apply_fault``, epoch-protocol Murphi model (case E3).
   * - R2-1
     - A transient fault in a base register sent a device read to the wrong
       address before any comparison. After the rollback the log did not
       match, so one transient ended in safe state.
     - high
     - A device-class read outside the speculative-read window is a checked
       read, issued only after its older instructions are confirmed and the
       checker presents the same instruction index, address and size. A
       difference is an ordinary fault (DEVREQ). A read inside the window is
       issued at once and a wrong address is found at the sync point.
     - Store FIFO unit tests ``devreq_mismatch`` and ``devreq_timeout``,
       top-level tests ``fault_devreq``, ``r2_1_devread_corrupt``,
       ``r2_1_devread_corrupt_d32``, ``r2_1_devread_corrupt_window`` and
       ``r2_1_devread_corrupt_window_d32``, epoch-protocol Murphi model
       (case E5).
   * - R2-2
     - A later epoch was confirmed in the cycle after an older epoch's
       mismatch, so its delta was merged and the older command was lost.
     - high
     - No confirm event from the mismatch cycle until the restore ends.
     - Assertions in the signature unit's checker, top-level tests
       ``rb_later_epoch`` and ``r2_2_confirm_after_mismatch``,
       epoch-protocol Murphi model (case E4).
   * - R2-3
     - A primary that failed to wake from WFI while the checker took the
       interrupt was never detected.
     - high
     - Fault when the checker's instruction count passes the primary's.
     - Sync controller unit tests ``ahead`` and ``ahead_wfi``, top-level
       tests ``fault_checker_ahead`` and ``r2_3_wfi_no_wake``.
   * - R2-4
     - Replay hung at a WFI that had woken without a trap, because live
       interrupts were masked.
     - high
     - A WFI wake-up without a trap is logged with its interrupt lines and
       presented again in replay.
     - Top-level test ``pitch_main_rb_wfi`` (a rollback across the last
       WFI of the main pitch-loop program, which ends without a trap).
   * - R2-5
     - A load from the actuator region was forwarded and not logged, and a
       status read passed an older held command.
     - high
     - The actuator region is device-class for ordering, forwarding and
       logging.
     - Store FIFO unit test ``actuator_load``, top-level test
       ``r2_5_actuator_order``, load-path Murphi model (case L6).
   * - M-1
     - After a mismatch, a second mismatch from the next short epoch (the
       same corrupted register) counted as a fault during recovery and
       escalated (epoch-protocol model, case E1).
     - high
     - The signature unit also suppresses fault events from the mismatch
       until the flush.
     - Epoch-protocol Murphi model, top-level test ``rb_later_epoch``.
   * - M-2
     - At D = 1 a new epoch could start writing deltas while the merge
       still held the oldest slot, overrunning the three slots
       (epoch-protocol model, case E2, with a merge of several cycles).
     - medium
     - The merge takes one cycle, in the cycle after the confirm, so the
       slot is free before the next beat reaches the checkpoint.
     - Assertion in the state checkpoint's checker (no beat without an
       open slot), top-level tests ``pitch_*_d1_i16``.
   * - M-3
     - A device read answered but not yet committed when an apply halts
       the primary passes the apply's wait. A changed region then turns
       its replay after a later rollback into a second device read
       (epoch-protocol model, case E6).
     - medium
     - Taken up by DR-11. The apply holds new device-class requests and
       halts only once no device read is issued and uncommitted.
     - Sync controller unit test ``apply_device``, top-level tests
       ``dr11_apply_devread`` and ``apply_device_read_life``,
       epoch-protocol Murphi model (cases E6 and E7).
   * - DR-11
     - An apply written while a device read is in flight closed and halted
       the primary, the answered load could not commit under halt, and the
       apply waited for that commit forever with the watchdog off.
     - high
     - From its acceptance an apply holds every device-class request not
       yet on AR. Older reads are answered and commit, then the epoch is
       closed and the primary halted. A held request is classified again
       under the new regions.
     - Store FIFO unit test ``apply_hold``, sync controller unit test
       ``apply_device``, top-level tests ``dr11_apply_devread``,
       ``dr11_apply_devread_d32`` and ``apply_device_read_life``,
       epoch-protocol Murphi model (case E7).
   * - DR-12
     - A WFI wake without a trap was logged after its epoch was confirmed.
       A rollback of the next epoch started replay at that entry, the
       restored core had already passed it, and the first difference
       discarded the whole epoch's entries.
     - high
     - Replay starts at the first entry at or after the restored
       instruction index. Older entries are freed.
     - Top-level test ``dr12_wfi_wake_replay``, epoch-protocol Murphi
       model (case E9).
   * - DR-13
     - A corrupted tick flag made the faulty run skip a WFI. In replay the
       correct run slept at the WFI with live interrupts masked and
       nothing to wake it.
     - high
     - A WFI commit with no wake entry at its index and no interrupt entry
       at the next index is a replay difference, which unmasks live
       interrupts.
     - Top-level test ``dr13_skipped_wfi``, epoch-protocol Murphi model
       (case E12).
   * - DR-14
     - A fault sent an ADC select store to RAM, so the following read
       logged the old channel, and the re-executed read matched its entry
       and took the wrong channel.
     - high
     - A checked read is issued only when every older instruction is
       confirmed. In replay a device-class store commit while entries
       remain is a difference.
     - Top-level tests ``dr14_select_checked`` and
       ``dr14_select_window``, epoch-protocol Murphi model (cases E8 and
       E11).
   * - DR-15
     - Speculative issue of every device read let a faulty run pop sample
       FIFOs and clear status registers before detection, and the
       corrected run read them again.
     - high
     - Only reads in the speculative-read window, which software sets over
       side-effect-free registers, are issued at once. Every other
       device-class read is a checked read.
     - Side-effect checks of the device model in every top-level test,
       top-level tests ``dr15_faulty_older`` and ``dr15_faulty_address``,
       stall cost in the six ``dr5_stall_*`` tests.
   * - M-4
     - An apply written during a restore held the first device-class load
       after the restore point, which had no log entry, so recovery could
       not end and the apply could not be accepted (epoch-protocol model,
       case E13).
     - high
     - The hold starts at the apply's acceptance, after recovery and
       replay have ended.
     - Epoch-protocol Murphi model (case E13), sync controller unit test
       ``apply_fault``, top-level test ``dr10_apply_fault``.
   * - V-1
     - An upset in a core's request path alone (the address or size of a
       load request, or a fetch address) read the wrong word. Both cores
       received the same data and committed the same fields, so the
       signatures matched and the wrong data went undetected.
     - high
     - Each core's signature folds, with every commit beat, the data
       requests and fetch addresses that the core accepted since its
       previous beat (specification section 4.2).
     - Top-level tests ``reqpath_*`` (load address and size, store, fetch,
       speculative and checked reads, in either core at D = 1, 8 and 32,
       in the stagger window, during recovery, and a campaign over 12
       seeds).
   * - V-2
     - Spans restarted at the flush. Requests that the two cores accepted
       between the fault event and their halt belong to different points of
       their streams, so the first beat after every restore could differ
       and raise safe state.
     - high
     - Requests accepted up to the last cycle of the restore are never
       folded. Both spans start when ``restore.active`` falls.
     - Every rollback test, with the signature monitor on.
   * - V-3
     - Fetch addresses were combined by XOR alone. One upset bit held over
       an even number of fetches in a span, or two fetches swapped, cancelled
       and left wrong control flow undetected.
     - high
     - Each request rotates the fold left by one bit before it is XORed in.
     - ``reqpath_fetch_*``, assertion of the fold step in the signature
       unit's checker.
   * - V-4
     - Only the last data request of a span was kept, so a phantom request
       raised by an upset before the real one was hidden.
     - medium
     - Every data request of the span is folded in order, by the same rule.
     - ``reqpath_load_*``, checker assertion of at most one request per
       span in fault-free runs.
   * - V-5
     - A fetch to a device-class address was issued on AR. An upset fetch
       address could pop a device register, which a rollback cannot undo.
     - medium
     - A device-class fetch is never issued. It is answered in order as an
       access fault (specification section 5.1).
     - Store FIFO unit tests ``fetch_device``, ``fetch_device_order``,
       ``fetch_device_load``, ``fetch_actuator``, ``fetch_device_flush``
       and ``fetch_random``.
   * - V-6
     - Nothing said whether an epoch close ends a span. Clearing spans at a
       primary's age close without a beat would cut the two cores' spans at
       different points.
     - low
     - A close never ends a span (specification section 4.2).
     - Closes by age in every top-level test, with the signature monitor on.
   * - V-7
     - Nothing said that a core in reset or in a restore presents no
       request.
     - low
     - Rules 7 and 9 of the lockstep port.
     - Reset tests, signature checker assertion of no request during a
       restore.
   * - V-8
     - A read in the speculative window held by an apply and turned into a
       checked read by the new regions would wait for a checker request that
       had already passed, and raise DEVREQ.
     - medium
     - None needed. The memory path records the checker's request while
       the primary's request is held, whatever its class, and a
       reclassified checked read is issued on that record.
     - Store FIFO unit test ``apply_reclassify`` (which fails on a copy that
       stops recording during the hold), top-level test
       ``apply_device_read_life`` (three held reads that became checked).

3 Sensor voter
==============

The findings VR-1 to VR-6 were raised on the sensor voter's design, each
with a failing case. Their fixes are part of the Biya Sensor Voter
Interface Specification, and each is covered by a directed test of the
voter's testbench, named in the table. The expected values of these tests
were worked by hand from the specification. A test that fails is listed
with its reason in the voter's known-issues list.

The findings on the sensor voter are listed in the following table.

.. list-table:: Sensor voter review findings
   :header-rows: 1
   :widths: 6 34 7 30 23

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - VR-1
     - The software enabled the block before writing the group enables,
       so a tick loaded shadows with every group disabled. No slot was
       issued and frame done never came. The channels of a disabled group
       also counted as enabled but not usable and latched out after
       PERSIST frames.
     - high
     - Every group takes its slot in every frame, and a disabled group's
       slot is a bubble that leaves its channels' state unchanged
       (specification sections 5.3 and 6.2).
     - Directed test ``vr1_disabled_group_bubble``.
   * - VR-2
     - With DRIFT_LIMIT 2 and DRIFT_SHIFT 1, a channel 3 LSB high in every
       frame has an estimate that converges to 3 - 2^-16. Compared in whole
       LSBs it never exceeds 2, so the channel never latched out.
     - high
     - The new estimate is compared with the thresholds at full precision
       (specification section 6.5).
     - Directed test ``vr2_drift_full_precision`` (3 LSB high and low,
       latch-out in the second frame).
   * - VR-3
     - Two usable channels at 1003 and 1000 vote 1001, and the deviations
       were not exactly +2 and -1, so the drift estimates accumulated the
       rounding of the mean.
     - medium
     - Each deviation is exactly the value minus the result (specification
       section 6.3).
     - Directed test ``vr3_two_channel_exact_deviation`` (drift estimates
       at DRIFT_SHIFT 0).
   * - VR-4
     - An external sync in the frame-done cycle was taken as a new tick,
       and a channel clear pending at that moment was lost.
     - medium
     - The frame-done cycle counts as in flight, so the sync is dropped and
       counted as an overrun, and the clear is applied at the next accepted
       tick (specification section 5.1).
     - Directed test ``vr4_sync_in_done_cycle``.
   * - VR-5
     - At DRIFT_SHIFT 1, full-range samples of opposite signs in two frames
       make (dev << 16) - E reach about -1.65e12, past the 41 bits of the
       estimate, and the new estimate wrapped to the wrong sign.
     - medium
     - The difference is formed at 42 bits (specification section 6.5).
     - Directed test ``vr5_drift_wide_difference``.
   * - VR-6
     - A frame period of 2^24 needed a 25-bit register. The fault record
       of two channels latching out in one cycle, and the causes of a
       channel meeting both limits, were not defined. The age counter reset
       to zero, so a channel never sampled looked fresh. The timing of
       ENABLE and TICK_SRC was not defined.
     - low
     - FRAME_PERIOD holds the period minus one. The record takes the lowest
       channel index, and a channel meeting both limits has both cause bits.
       The age resets saturated at 65,535. ENABLE and TICK_SRC act from the
       cycle after their write, and a frame in flight always completes
       (specification sections 4, 5.1, 6.6 and 7.2).
     - Directed tests ``vr6_record_age_ctrl`` and
       ``vr6_frame_period_max`` (one frame of 2^24 cycles).

4 Current-loop controller
=========================

The findings FR-1 to FR-6 were raised on the current-loop controller's
plan, each with a failing case, before its RTL was written. Their fixes are
part of the Biya Current-Loop Controller Interface Specification, and each
is covered by a directed test of the controller's testbench, named in the
table. The expected values of these tests come from the controller's
reference model, which was written from the specification. A test that
fails is listed with its reason in the controller's known-issues list.

The findings on the current-loop controller are listed in the following
table.

.. list-table:: Current-loop controller review findings
   :header-rows: 1
   :widths: 6 34 7 30 23

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - FR-1
     - SAMPLE_WINDOW had no bound against the period. At PERIOD 256 and
       SAMPLE_WINDOW 600 with the ADC stopped, every trigger reopened the
       window before it timed out, so no bad step was counted and the axis
       never tripped. At SAMPLE_WINDOW 480 a step was still in flight at
       the next trigger, which reloaded its shadow under it.
     - high
     - SAMPLE_WINDOW + 128 must not exceed 2 x PERIOD, and writes of
       SAMPLE_WINDOW or PERIOD that break it are refused. A trigger that
       finds a window open closes it as a bad step first, and the shadow
       cannot change under a step in flight (specification sections 5.6
       and 8.2).
     - Directed test ``fr1_window_bound``.
   * - FR-2
     - With one growth bit, both PI outputs saturated at 32,767 gave a
       vector of K x 1.414 = 2.33, which wrapped in the vectoring
       iterations, so the magnitude was wrong and the step was not marked
       limited.
     - high
     - Two growth bits (range +-4), and id and iq saturate to 16 bits after
       the gain correction (specification section 6.8).
     - Directed test ``fr2_saturated_vector``.
   * - FR-3
     - The angle advance took delta from the previous trigger's angle even
       when that angle carried the error flag. With ADVANCE 384, a flagged
       angle of 40,000 between valid angles of 10,000 and 10,400 turned the
       output angle by 114 degrees for a whole period.
     - high
     - delta is formed from raw angles, a flagged angle never becomes the
       previous angle, and delta is zero while the previous angle is
       invalid. ANGLE_OFFSET is shadowed (specification section 5.2).
     - Directed test ``fr3_flagged_angle_advance``.
   * - FR-4
     - Window membership was decided after calibration, so a stray sample
       presented two cycles before the trigger was taken into the new
       window and the fresh sample of that phase was dropped.
     - medium
     - Every sample is classified in the cycle it is presented, and a
       sample in the trigger cycle is stray (specification section 5.3).
     - Directed test ``fr4_stray_before_trigger``.
   * - FR-5
     - The dead-time rule and its proof disagreed. At PERIOD 256, DEAD_TIME
       100 and a compare of 254, one reading drove a duty of 0.990 and
       failed the proof.
     - low
     - Each gate turns on only after its own command has been on for more
       than DEAD_TIME cycles, so short command pulses vanish
       (specification section 4.3).
     - Directed test ``fr5_dead_time_short_pulse``.
   * - FR-6
     - An error-flagged sample followed by a clean one, a commit in a
       valley cycle, a trip clear without a new enable, and a trip bound of
       two cycles each had two readings.
     - low
     - The error clears the phase and a later clean sample completes the
       set, a commit in a valley cycle waits for the next valley, a trip
       clears ENABLE, and the system and software trip bound is three
       cycles (specification sections 4.2, 5.3, 7.1 and 7.2).
     - Directed tests ``fr6_error_then_clean``, ``fr6_valley_commit``,
       ``fr6_clear_needs_enable`` and ``fr6_trip_latency``.
