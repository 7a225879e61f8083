Design review
=============

The architecture plan was reviewed before any design work began. The reviewers
had no part in writing it and were given only the requirements and the plan.
They worked concrete operating cases through the plan step by step, with
operations meeting on the same state, errors and resets in mid-operation and
mode changes among them, recomputed its budgets, and reported only the faults
that they could show with a failing case. Each fault was fixed in the plan
before the RTL was written. A second review of the corrected plan found five
further cases (R11 to R15), which were fixed in the same way. Two rules were
added after the first RTL (a bad-pulse fallback starts a background attempt,
and PHASE_EN changes while the rail runs take the shed and add paths), and a
review of them found R16 to R19. R20 was found when the first tests of the
background recovery ran, and its fix changes when retries start. R21 was
found from a known issue of that fix, and changes which rail states drop a
held retry. R22 was found by the boost load-step tests, and its fix changes
the boost pick. A later review of R20 to R22, given only the requirements,
the plan and the specification, found R23 to R30 in the retry and replica
tracking rules and no fault in R22. A review of release 1.0 found R31 to R35
in the calibration and recovery rules, whose fix of R33 settles R30, and R36
to R40 in boost and in the cause-log test. A review of the fixes of that
release found R41 to R43 in boost and in the protection responses, and gave
R40 its fix. R44 was found by a new assertion of the boost arming. A review
of release 1.1 found R45 to R50 and R52, and R51 was found by the on-time
unit tests once R47 was fixed. The table below gives each failing case, its
severity, the fix and the test or run that covers it. A case whose test is
not written yet says so.

.. list-table::
   :header-rows: 1
   :widths: 6 44 8 30 12

   * - Id
     - Case
     - Severity
     - Fix
     - Covering test or run
   * - R1
     - At 0.80 V from 12 V and about 593 kHz the on-time is 44 cycles plus tap
       15. End-of-pulse then arrives after the clock edge that follows the
       launch edge, so the two-flop synchronizer shows it only three edges
       after launch. A verdict two edges after launch calls it missing on every
       pulse, and a healthy phase falls back to coarse-only timing.
     - high
     - The pulse flop still clears two cycles after launch. A sticky flag set
       from the synchronizer is judged four cycles after launch, when
       pulse-done is strobed. The minimum off-time floor covers this wait, and
       the delay-line model includes insertion delay.
     - ``tb_ontime_late_eop`` and ``tb_ontime_fine_codes`` (codes 14 and 15 with 800 ps insertion), ``top_ins_offset``
   * - R2
     - A line that stops with end-of-pulse high gives only early events, never
       a missing one, so its phase never falls back and runs up to 15 taps
       short. A line that stops just after a good pulse reaches a third bad
       verdict only after more than three switching periods.
     - high
     - Early and missing end-of-pulse are both bad pulses. The second bad
       pulse in a row puts the phase in coarse-only mode, within two periods
       plus a few cycles. Pulse-done never waits for the line, and a run of bad
       pulses is logged once with a repeat count.
     - ``top_fault_stop_300k``, ``top_fault_stop_600k``, ``top_fault_stop_1m5``, ``top_fault_stuck_high_300k``, ``top_fault_stuck_high_1m5``
   * - R3
     - Phase 3 is over its current limit when the trigger comes, so its start
       is skipped. Without an on-time the ramp does not rise, no new crossing
       occurs, and no phase starts again until undervoltage.
     - high
     - A trigger is a pending request that only an actual start clears, and it
       passes to the next eligible phase in rotation. Eligibility (ready,
       minimum off-time, overcurrent) is registered.
     - ``top_oc_phase_held``
   * - R4
     - With retries aligned to measurement windows, a runaway ring gives up
       after up to 51.2 µs, a SAR that ends on a rail after about 246 µs and a
       failed bracket after about 369 µs. The rail waits for all of this before
       soft-start, so a load step at 300 µs lands before power good.
     - high
     - Every phase starts in coarse-only mode and enters fine mode only after
       a passing attempt. A ring health check of 256 cycles (stall, count
       range, steps of more than two per cycle) retries at once. Soft-start
       begins after the first attempt of every line, and later retries run in
       the background.
     - ``top_fault_runaway_startup``, ``top_fault_trim_nonmono``
   * - R5
     - A replica window reads the target plus 40 after one that read the target
       plus 10 at the same code. Tracking steps and queues deltas for every
       phase in the same gap in which the glitch check fires. After a step the
       first window has no partner at its code, so a glitch there is never
       compared.
     - medium
     - The replica steps only after two windows at one code agree within 4
       counts and both are past the tracking threshold. A pair that disagrees
       raises a measurement glitch and queues nothing.
     - ``top_fault_glitch_replica``, ``top_fault_glitch_persistent``
   * - R6
     - Phase 7 is shed and recalibrating when a load step adds it back under
       boost. It starts at once while its ring and trial trim are still on the
       line, and the trim changes in mid-pulse.
     - high
     - The calibration engine reports a ready flag per line (ring off, line
       output idle through its synchronizer, trim written). The sequencer makes
       an added phase eligible only when it is ready.
     - ``top_step_shed`` (add under boost), ``top_shed_addback_windows`` and
       ``top_shed_addback_windows_seed2`` (an add-back in each of the six SAR
       windows and the three verify windows)
   * - R7
     - A line whose boundary code reads 2047 or 2048 from window to window
       fails a strict bracket about a third of the time, so about 0.75% of
       clean startups leave a healthy line in coarse-only mode.
     - high
     - The bracket allows one count: count(k) at least the target minus one,
       and count(k+1) at most the target.
     - ``top_startup_seed1`` to ``top_startup_seed6``, ``top_boundary_seed1``
       to ``top_boundary_seed6`` and ``top_boundary_above`` (every line placed
       within one count of the target)
   * - R8
     - With eight phases, 12 V in and 1.50 V out, exactly one phase is always
       on, the emulated ripple is flat and noise sets the triggers. Near 1.52 V
       a single trigger cannot lift the ramp back above the PID output.
     - high
     - A second ramp term restarts at each trigger and falls at a programmed,
       bounded slope, specified bit-exactly.
     - ``top_eight_1v50``, ``top_eight_1v52``
   * - R9
     - At the edge where the pulse flop clears, pulse and armed fall together.
       If armed falls first, ``pwm`` is high for the skew after the pulse has
       ended.
     - medium
     - Armed falls only at pulse-done, after the pulse flop.
     - the on-time checker's armed assertions in every simulation, the pulse
       proof in ``make formal``, and ``make pulse-gate`` and ``make pnr``
       (one AOI21 cell on every phase, before and after layout)
   * - R10
     - Summing Kp·e and Ki·e with the integrator and Kd·Δe takes two chained
       32-bit adds (2.2 ns), and the Δe subtraction sits in front of the 1.5 ns
       multiply, so two PID stages do not fit in 2.5 ns.
     - medium
     - Kd·e(n−1) is stored, and the terms are reduced by a carry-save tree into
       one add. Seven stages remain.
     - ``top_latency``, ``top_latency_kp6`` (6 cycles measured), and ``make
       synth`` (see the README for the slack)
   * - R11
     - The rail restarts while the output still holds 0.6 V. Soft-start begins
       at a reference of 0 V, the error clips at −256 mV, and overvoltage fires
       and latches.
     - high
     - During soft-start the power stages stay disabled, the integrator is held
       and relative overvoltage is masked until the rising reference meets the
       output (the error is no longer negative) or the ramp ends.
     - ``top_restart_rail_en``, ``top_restart_overtemp``
   * - R12
     - A SAR always ends with count(k) at or above the target and count(k+1)
       below it, whatever the trim curve. A faulty code 32 that reads 2260
       instead of 1873 gives k = 32, the bracket passes, and code 33 is chosen
       with taps 11% slow (1.65 LSB at tap 15).
     - high
     - The bracket also fails when the chosen code's count is further from the
       target than a programmable limit, 24 counts by default.
     - ``top_fault_trim_nonmono``, and the bracket proof in ``make formal``
   * - R13
     - A phase that is added back during a retry returns a failed line to fine
       mode.
     - high
     - A phase goes coarse-only at its first failed attempt, and only a passing
       attempt restores fine mode. An abort restores the last good trim only if
       no attempt has failed since the last pass.
     - the trim hand-off proof in ``make formal``, ``top_shed_retry_addback``
   * - R14
     - The line's insertion delay alone is larger than the on-time error limit.
     - high
     - A per-line insertion offset, a register in fine LSBs, is subtracted from
       Ton before Ton is split into count and tap. The measured pulse width is
       scored.
     - ``top_ins_offset``, ``tb_ontime_balance_offset``
   * - R15
     - A phase that stays shed after its recalibration misses the tracking
       deltas.
     - medium
     - Deltas are queued for every calibrated phase in fine mode, shed phases
       included, and applied before the phase is reported ready. After a
       passing recalibration only the deltas since that calibration count.
     - ``top_shed_held_drift``, ``top_shed_replica_step``
   * - R16
     - A single enabled phase whose line stops for a microsecond falls back,
       and its background attempt turns the ring on. If the phase then needed
       a ready line to be picked, nothing would switch for about 100 us.
     - high
     - A coarse-only phase never launches its line and stays pickable while
       its ring runs. Only a phase in fine mode needs a ready line to return.
     - ``top_fault_stop_transient``, ``recov_transient_one_phase``,
       ``recov_upset_one_phase``, and the launch assertion in the on-time
       checker
   * - R17
     - At 300 kHz a PHASE_EN clear is committed ten cycles into a pulse and a
       set twenty cycles later, or a shed lands while the last pulse is in
       flight and a boost add follows. At pulse-done the stage enable falls,
       or a recalibration writes code 32 to a phase that is back in rotation
       in fine mode.
     - high
     - One take-out state per phase (in rotation, draining, out,
       recalibrating) owns the stage enable and the recalibration request. A
       set or an add while draining cancels both, and a recalibration starts
       only if the phase is still out at its pulse-done.
     - ``top_phase_en_pulse_300k``, ``recov_phase_en_in_pulse``,
       ``recov_shed_in_pulse``, ``recov_shed_boost_in_pulse`` and
       ``recov_shed_boost_step_in_pulse`` (their rail checks are known
       issues), the take-out assertions in the sequencer and calibration
       checkers, and the take-out proof in ``make formal``
   * - R18
     - A transient puts phase 7 in coarse-only mode and starts its attempt,
       and the phase is shed and added back before the attempt ends. An abort
       at the add leaves it coarse-only for good with no failed retry.
     - medium
     - Only a phase that returns in fine mode aborts its attempt. A coarse-only
       phase returns at once and its attempt continues with its retry count.
     - ``top_addback_recovery``, ``recov_addback_coarse``
   * - R19
     - PHASE_EN bit 6 is cleared during a drift run, the recalibration passes,
       the replica steps five codes and the bit is set again. The phase
       returns about 1.1 LSB off at tap 15.
     - medium
     - Every phase out of rotation with a passed trim receives the deltas,
       however it was taken out.
     - ``top_drift_phase_out``, ``recov_drift_phase_en``
   * - R20
     - A line stops for 20 us in regulation. The phase falls back and its
       background attempt fails the health check, and with retries that start
       at once all three retries fail within about 1.3 us. The line gives up
       while it is still stopped, and the phase stays coarse-only for good
       after a transient upset.
     - high
     - A retry starts at once only while the rail calibrates, which keeps a
       stopped or runaway line at startup out of retries within 50 us. In
       every other rail state the retry is held to the second window start
       after the answer, so the three retries span at least three windows.
       A held retry is dropped when the rail stops or latches, and since
       R21 kept through a hiccup or a shutdown.
     - ``recov_transient_one_phase``, ``recov_transient_eight``,
       ``top_retry_drop_rail_off``, ``top_retry_hiccup_held``, and the
       spacing check of the ``recover`` command on every background retry
   * - R21
     - Line 5 stops for 30 us in regulation at 600 kHz. Phase 5 falls back
       and its recovery attempt fails the health check, and the retry is held
       for the window grid. A total overcurrent trips a hiccup within 10 us,
       and entering HICCUP_WAIT drops the held retry with its count. The rail
       restarts by itself, the line has run again for a long time, and no
       attempt is ever started on it, so the phase switches coarse-only until
       the rail is taken through OFF, CAL_CTRL is written or the phase is
       taken out. An over-temperature shutdown does the same.
     - medium
     - FAULT_OFF and HICCUP_WAIT keep a held retry, and a retry answered at
       their entry is held too. The stages are disabled there, so trial codes
       can be written at any time, and the attempt starts at its second
       window start as in regulation. Only OFF and LATCHED, from which the
       rail restarts through CALIBRATE, drop the retry.
     - ``recov_stop_hiccup``, ``recov_stop_hiccup_restart``,
       ``recov_stop_shutdown``, ``tb_cal_held_retry_hiccup``,
       ``tb_cal_held_retry_fault_off``, ``tb_cal_held_retry_drop``,
       ``tb_cal_held_retry_drop_off``, ``top_retry_hiccup_held``, and the
       retry assertions of the calibration checker in every simulation
   * - R22
     - At 300 kHz with three phases shed at 20 A, BOOST_CFG.ON at 20 mV and
       OFF at 10 mV, the load steps from 20 A to 140 A. The error passes ON,
       boost sets, the shed phases are added and every pickable phase is
       started. Boost holds until the error falls below OFF, which lags the
       inductor currents. Each phase is pickable again as soon as its pulse
       has ended and its minimum off-time has passed, and boost starts it
       again at once, so every phase runs back to back while boost holds.
       Boost sets five times within 40 us, the inductor currents rise far
       past the load, and the rail stops in a per-phase overcurrent hiccup.
       With the step at the start of the pulse of a phase that is being shed
       and ON at 15 mV, the summed inductor current reaches 267 A against the
       140 A load and the rail overshoots by 63.5 mV.
     - high
     - Each phase has a boost flag that is set while boost is low and cleared
       by a start picked under boost. Boost picks only the pickable phases
       whose flag is set, so each phase gets one boost start per boost
       episode, and later starts under the same boost come from requests in
       rotation order.
     - ``top_boost_step``, ``top_boost_step_held``, ``top_boost_step_shed``,
       ``top_boost_step_shed_on40``, ``recov_shed_boost_step_in_pulse`` (its
       rail check is a known issue, 39.3 mV below and 36.5 mV above the
       reference), the boost assertions in the sequencer checker, and the
       pick and one boost start proofs of the sequencer in ``make formal``
   * - R23
     - A tracking failure at the end of window W2 holds the replica's retry to
       W4. If the replica went on tracking, the pair W2, W3 would be judged
       again, and each failure would reset RETRIES and get a new answer, so
       the retry could be pushed back at every window.
     - medium
     - None in the RTL, which already behaves as proposed. The failure writes
       the replica's table entry with its cause, which clears PASSED, and
       tracking needs PASSED, so the replica neither tracks nor raises a
       cause until its next pass. The specification now says so under
       Replica tracking.
     - ``tb_cal_replica_glitch``, ``tb_cal_replica_drift``, whose model
       fails any tracking result of the replica between its tracking
       failure and its next pass
   * - R24
     - The replica passes at 30 with DRIFT_BOUND 8, steps to 38 and is
       refused at 39. Its retry passes at 39, which becomes the calibrated
       code. Drift goes on to 47 and the phases get eight more deltas, 16 in
       all, while the replica moved 17. The phases lag one code for good.
     - medium
     - None here. The difference between the pass code and the last tracked
       code would have to be queued to the phases at the pass.
     - None, listed in the known issues
   * - R25
     - Tracking deltas can push a phase's code past 63 or below 0, and the
       specification does not say what happens.
     - medium
     - None in the RTL, which already holds the trim at 0 or 63 and drops
       the delta. The specification now says so under Trim hand-off. No
       cause is raised.
     - None, listed in the known issues
   * - R26
     - Line 5 stops for 20 us in regulation, its recovery fails and retry 1
       is held. PHASE_EN bit 5 is cleared, the phase drains and its
       recalibration request is absorbed by the held retry. RAIL_EN is
       cleared before the grid start, which drops the retry, the startup
       attempt covers only the enabled lines, and when bit 5 is set in
       regulation the phase returns coarse-only for good with a working line.
     - medium
     - None here. The proposed fix keeps an absorbed take-out request pending
       and starts it when the retry is dropped.
     - None, listed in the known issues
   * - R27
     - A retry answered while the rail is already in OFF or LATCHED is held.
       When RAIL_EN is set within two windows the held retry starts at once
       in CALIBRATE with its old count, and a START on the line has no
       effect.
     - low
     - A retry answered in LATCHED is dropped. A retry answered across an
       OFF boundary from its failure is dropped, and leaving OFF drops a
       held retry, so the startup attempt calibrates the line from a retry
       count of 0. A failure in OFF answered in OFF keeps its held retry, so
       that a CAL_CTRL start in OFF still retries a failed line.
     - ``tb_cal_held_retry_leave_off``, ``tb_cal_held_retry_drop``, and the
       retry assertions of the calibration checker
   * - R28
     - With the rail in OFF, CAL_CTRL starts every line and line 3 fails its
       bracket in the last verify window. BUSY goes low everywhere and DONE
       rises while retry 3 is held for up to 8,320 cycles, so a poll for DONE
       followed by a read of CAL_TABLE[3] sees cause 5 with PASSED and
       GAVE_UP both 0.
     - medium
     - CAL_STATUS.DONE also waits while any line has a failed attempt
       waiting for its answer or a held retry, so every line of a START
       shows a pass, a give-up or a dropped retry once DONE is high.
     - ``tb_cal_ctrl_done_retry``, ``top_cal_done_retry`` (its reference
       model check of DONE is a known issue), and the waiting assertion of
       the calibration checker
   * - R29
     - The rail leaves CALIBRATE once every first attempt has ended. A line
       whose failure ends last is answered in SOFTSTART, so its retry is
       held and its give-up comes 31 to 63 us later, not within 50 us.
     - low
     - The rail state in the cycle of the failed result, not of the answer,
       decides whether the retry starts at once or is held.
     - ``tb_cal_retry_rule_at_result`` (a failure in CALIBRATE answered in
       SOFTSTART), and the retry assertions of the calibration checker
   * - R30
     - A held retry of a coarse-only phase in rotation starts at a window
       start, and its first step needs the trim at 32 before the ring
       enable. About 13 % of window starts fall inside a pulse at 1.5 MHz
       and 1.52 V, and the specification does not say whether the ring
       enable moves, which breaks the 4,160 to 8,320-cycle bound, or the trim
       is written during the pulse.
     - low
     - See R33.
     - See R33.
   * - R31
     - The replica passes at 30, tracks to 38, is refused at 39 with replica
       drift, and its retry passes at 39. The pass re-bases tracking at 39,
       but the phases have had eight deltas, not nine, and stay one code
       behind the replica for good.
     - medium
     - The replica keeps the code that the phases follow. A pass after an
       earlier one since OFF queues the difference to the phases as deltas,
       one per cycle, through the usual hand-off between pulses.
     - ``top_replica_retry_rebase`` (34 to 42, refused at 43, retry at 43),
       ``top_replica_drift`` (DRIFT_BOUND 1), ``tb_cal_replica_drift``
   * - R32
     - Line 5 stops for 20 us and its recovery retry is held. PHASE_EN bit 5
       is cleared, so the phase drains and asks for its recalibration, which
       the held retry absorbs. RAIL_EN is cleared before the retry starts,
       which drops it, and nothing is left: after the next start and a set
       of bit 5 the phase switches coarse-only with a working line.
     - medium
     - A take-out request stays pending until an attempt on its line passes
       or gives up, and starts a fresh attempt once the line is free again.
       It waits out LATCHED, where every answer is dropped.
     - ``top_recal_after_drop``
   * - R33
     - A coarse-only pulse never launches its line, yet the rule that no trim
       changes between a start and its pulse-done delays the trial codes of
       its own background attempt. A window start inside a pulse (13 % of
       them at 1.5 MHz and 1.52 V) holds the ring enable of a held retry
       back, and a pulse in a window gap costs a trial one window.
     - low
     - The attempt of a coarse-only phase writes its codes at any time, and
       only a pulse started in fine mode holds the trim. An attempt takes at
       most 41,900 cycles, and a held retry enables its ring 3 or 4 edges
       after its window start.
     - ``top_retry_in_pulse_1m5``, the attempt-length and retry-ring
       assertions of the calibration checker
   * - R34
     - A phase calibrated near code 63 is walked there by tracking deltas as
       the line cools. Every further delta up is dropped at the hand-off, so
       the phase can no longer follow the replica, and nothing shows it.
     - low
     - The first clipped delta after the line's last pass logs cause 15
       (trim at its limit) against the line, with action logged.
     - ``top_drift_trim_limit``
   * - R35
     - A line that has given up starts a fresh attempt with three retries at
       every take-out of its phase, so each shed adds four entries to the
       16-entry log. Shedding at light load pushes every other cause out.
     - medium
     - A line that has given up logs no failed attempt until it passes or
       the rail is in OFF.
     - ``top_log_dead_line_takeout``
   * - R36
     - At 300 kHz with BOOST_CFG.ON at 15 mV and OFF at 7.5 mV, a 20 A to
       140 A step leaves the rail cycling every 3.2 us from 19.4 mV below to
       22.9 mV above the reference for the rest of the run. Each boost
       starts every phase together, the rail overshoots, and the next dip
       sets boost again. On release 1.0, ``top_boost_settle_on10`` (ON at
       10 mV, no phase shed) sets boost 31 times in the 100 us after the
       step and never settles.
     - high
     - A sample below -ON disarms boost, and boost is armed again only by a
       run of (SETTLE + 4) x 16 samples within the smaller of ON and OFF,
       taken with boost low. A rising load still gets a boost on each new
       dip, and the recovery from an overshoot is left to the loop. SETTLE
       is a new field of BOOST_CFG, and the run has a floor of 64 samples.
     - ``top_boost_settle_on10`` to ``top_boost_settle_on50`` (within 1 %
       from 14.5 us after the step at the latest, to the end of the run),
       the boost assertions of the loop checker, and the ``boost_rearmed``
       and ``boost_held_unarmed`` cover points
   * - R37
     - No test showed boost making an undershoot smaller. The bench's
       1 A/ns step of 120 A drops 36 mV across the 0.3 mOhm ESR within
       120 ns, before the first error sample that could set boost reaches
       the sequencer.
     - medium
     - None in the entry, which stays on the level of the error. Load ramps
       of 120 A over 1 us and over 5 us, which the loop can act on, are
       compared with and without boost.
     - ``top_boost_ramp_1us`` (19.01 mV with boost, 38.67 mV without) and
       ``top_boost_ramp_5us`` (13.12 mV against 30.43 mV)
   * - R38
     - ``recov_shed_boost_in_pulse`` and ``recov_shed_boost_step_in_pulse``
       fail the recovery window of 20 mV, and the second also showed the
       cycle of R36.
     - medium
     - None beyond R36, whose fix ends the cycle. The windows remain out of
       reach for reasons of the stimulus and the output bank, given in the
       known issues: the step alone puts 36 mV across the ESR, and a boost
       forced at a constant 60 A load adds the charge of eight pulses with
       no load step to take it.
     - The two tests, listed as known issues with their figures
   * - R39
     - ``top_log_wrap`` places its causes next to the 256 us steps of the
       timestamp by fixed waits. A change of the latency from a CAL_CTRL
       write to the cause leaves it passing without reaching a step.
     - low
     - The test now requires, for at least one of its three steps, two
       entries in a row read out of the log that are stamped in the last
       microsecond before the step and at the step or later.
     - ``top_log_wrap``
   * - R40
     - At 300 kHz with three phases shed (SHED_DWELL.DWELL_US at 0,
       REF_CFG.SS_STEP at 20) and a 20 A to 140 A step 17 us after power
       good, boost with ON at 10 mV ends in a phase overcurrent hiccup. A
       phase that had its boost start is started again by requests as soon
       as its off-time allows, and one phase reaches 44.6 A against the
       40 A limit. The rail is back within 1 % only 286.5 us after the step.
     - medium
     - A per-phase valley limit (ILIM_CFG, LIMIT 25.0 A at reset, off at
       reset because the limit depends on the plant) holds a phase's next
       start while its corrected current sample is above the limit, and the
       request passes to another phase. An error sample above BOOST_CFG.ON
       in REGULATE clears every shed mark, whether boost is enabled or
       armed, so a step brings the shed phases back even when boost cannot
       set. With the boost rule of R41 the case passes with the valley limit
       off as well (a single run at ON 10 mV), and the tests run it on.
     - ``top_boost_r40_on10`` to ``top_boost_r40_on40`` (no protection
       cause, within 1 % from 20 us after the step to the end of the run),
       the sequencer's ``a_start_not_held`` assertion, and the
       ``valley_passes_phase`` and ``shed_cancel_clears`` cover points
   * - R41
     - On the 1 A/ns step of 20 A to 140 A at 300 kHz, boost with ON from
       10 mV to 40 mV leaves the undershoot at 42.2 to 42.5 mV, as without
       boost, and raises the overshoot to 36.0 to 52.7 mV against 10.2 mV
       without it. The loop already triggers every third edge on such a
       step, and boost starts every remaining phase on top of it (about
       16.6 A a phase at 300 kHz). A step that sets boost before the loop
       saturates sets it again on the slow dip that follows, which adds the
       same charge a second time.
     - high
     - A cycle in REGULATE in which triggers were registered at the edge and
       three edges before (the loop saturated) disarms boost and cannot set
       it, and a sample taken under boost whose error has risen by more than
       ON since the sample that set it disarms boost too. Both wait for the
       settled run of R36 to arm again. STATUS.BOOST_ARMED shows the arming
       state.
     - ``top_boost_sweep_step_300k``, ``_600k``, ``_1m5``,
       ``top_boost_sweep_ramp_1us`` and ``_5us`` (ON 10 mV to 50 mV against
       BOOST_CFG.EN at 0), ``top_boost_rise_disarm``, the settle tests, the
       loop checker's ``boost_saturated_a``, ``boost_saturated_disarm_a`` and
       ``boost_rise_disarm_a`` assertions and their cover points
   * - R42
     - With OC_PHASE_CFG.RESPONSE, OC_TOTAL_CFG.RESPONSE or UV_CFG.RESPONSE
       at shutdown, a persistent fault restarts the rail without bound.
       FAULT_OFF is left as soon as the condition clears, which takes a few
       cycles once the stages are off (the phase currents fall, and
       undervoltage is masked without power good), and shutdowns are not
       counted. ``top_prot_oc_phase_shutdown`` on release 1.0 enters
       SOFTSTART 0.2 us after FAULT_OFF.
     - high
     - FAULT_OFF is also held for HICCUP_CFG.WAIT_US ticks, and shutdowns
       count in STATUS.HICCUP_COUNT with hiccups, so that a response that
       finds the count at HICCUP_CFG.MAX latches with a cause 14 entry.
     - ``top_prot_oc_phase_restart_bound``, ``top_prot_oc_total_restart_bound``,
       ``top_prot_uv_restart_bound``, the ``mrt_fault_rail`` proof and the
       fault checker
   * - R43
     - The specification gave no cycle count from the sample that completes
       a protection condition to the stage enables falling, no action code
       for the hiccup-limit entry and no index for rail entries other than
       per-phase overcurrent, so the tests accepted the fall 2 to 4 cycles
       late and did not check the entries.
     - low
     - The specification gives the response timing (new state at F+1,
       stages and PWM low from F+2 after the cycle F in which the condition
       rises, with F for each condition), index 0 for every rail entry but
       per-phase overcurrent, and action latch for the hiccup-limit entry.
     - The ``top_prot_*`` tests, which check each exactly
   * - R44
     - Boost was armed again after (SETTLE + 4) x 16 + 16 samples in the
       band, 80 at SETTLE 0, instead of the specified 64.
     - low
     - The run is compared against (SETTLE + 4) x 16 - 1, so the sample
       that completes the specified run arms boost.
     - The loop checker's ``boost_armed_a`` assertion and the bench's
       STATUS.BOOST_ARMED check on every STATUS read of the boost tests
   * - R45
     - A phase in fine mode is taken out inside a pulse and added back in the
       cycles after its take-out attempt has written its first code (32) and
       before its ring is enabled. The line reads ready, the phase enters
       rotation on code 32, the add aborts the attempt, and the restore of its
       code (37) never lands because the phase has started. It runs 62 pulses
       on 32, and the restore also blocks every queued delta. Without a start
       waiting, its trim jumps from 32 to its code in one step in rotation.
     - high
     - A line is not ready from the cycle in which an attempt is started or
       retried on it to its result or abort, nor while a restore or a delta
       is pending, so a returning phase in fine mode enters rotation only
       after the abort and the restore.
     - ``recov_addback_attempt_start_d2`` to ``_d4``,
       ``recov_addback_attempt_boost_d2`` to ``_d4``, ``tb_cal_add_at_first_code``,
       ``tb_cal_add_at_command_start``, the calibration checker's
       ``fine_entry_line_free`` and the hand-off proof's ``ready_line_free``
   * - R46
     - A fine pulse is cut by clearing RAIL_EN two cycles after its start, and
       the rail is enabled again at once, or CAL_CTRL START is written with
       the rail off. The startup attempts ask every line for code 32, and the
       cut phase's line follows only at its nominal pulse-done, so the SAR
       checker's two-cycle rule fires.
     - medium
     - The hand-off treats a pulse cut by the stage disable as over from the
       cut, because its pulse and launch flops are cleared and it cannot
       launch again, so the line follows the attempt at once.
     - ``recov_cut_pulse_rail_restart``, ``recov_cut_pulse_cal_start``,
       ``tb_cal_cut_fine_pulse``
   * - R47
     - At VID_TARGET 3026, TSW 39347 and VIN_AVG 3000, R x TSW / (16 x V) is
       2480.50046 and BASE_TON read 2480. The truncated reciprocal made the
       product low by up to R x TSW / 2^37, and exact halves rounded down.
     - medium
     - The reciprocal is floor(2^41 / V), formed two bits a cycle, and the
       product uses Q + 1 with a shift of 45. Its error is below half the
       spacing of the values that can round differently, so BASE_TON is the
       correctly rounded value for every register value, an exact half
       rounding up. The model scores it exactly and every pulse within half
       a fine LSB.
     - ``top_ton_round_1v513``, ``tb_ontime_ton_rounding``,
       ``tb_ontime_ton_exact`` (the arithmetic against exact rounding)
   * - R48
     - PHASE_EN bit p is clear when RAIL_EN is set, and set and committed in
       REGULATE. STATUS.CAL_DONE falls for as long as the bit stays set, and a
       later clear raises IRQ_STATUS.CAL_DONE a second time.
     - medium
     - The rail state machine holds the end of the startup calibration from
       the CALIBRATE exit to the next entry to OFF, and the status bit and the
       interrupt follow that flag.
     - ``top_cal_done_phase_en``, the register checker's CAL_DONE
       assertions and the rail proof
   * - R49
     - In REGULATE every phase is taken out by PHASE_EN. The loop's request
       stays pending with no phase to serve it, so the timing group never
       finds its safe point and the PHASE_EN write that brings the phases
       back never applies while the rail stays up.
     - high
     - The timing group's safe point also holds in a cycle in which no phase
       is in rotation and none enters it at the next edge. The held request
       is served by the first phase that returns.
     - ``recov_phase_en_all_out_coarse``, ``recov_phase_en_all_out_fine``, the
       sequencer proof's ``safe`` task and the register checker
   * - R50
     - The constraints bounded only the pulse gate inside the fine on-time.
       The launch path and the PWM-rise path met only the general output
       delay, so a layout in which one leaves 300 ps after the other passes
       sign-off, and that skew moves by about a fine LSB between corners.
     - medium
     - Each phase's PWM-rise and launch paths are bounded from the clock pins
       of their flops, and their difference must lie in a window of 30 ps at
       both corners. The layout report gives both paths, their difference and
       the gate for every phase and corner, and fails on a missing line or a
       value outside its bound. The router's timer does not evaluate the
       window (see Known issues in the README).
     - ``make pnr``, ``pnr_report_reader``
   * - R51
     - A fine pulse on a stopped line ends at C+2, and the stages are disabled
       in cycle S+C+2 or S+C+3. The cut flag was keyed on busy, so the pulse
       lost its missing verdict although the disable came after it ended.
     - medium
     - Only a start refused by the disable or a pulse flop cleared by it marks
       a cut.
     - ``tb_ontime_cut_after_pulse``, ``tb_ontime_random_1``
   * - R52
     - The on-time accuracy was measured with each line's insertion delay
       known exactly, fixed over temperature and written into INS_OFFSET.
       Nothing in the design measures the insertion delay, so with one
       characterized INS_OFFSET and a 35 % process spread the on-time misses
       by up to 1.59 fine LSB.
     - high
     - None in this release. The bench's lines now spread and drift their
       insertion delay with the taps, INS_OFFSET is written from one
       characterized value, and the miss is listed with its figures. The
       specification states the condition on INS_OFFSET under which the
       accuracy holds.
     - ``top_startup_seed1`` to ``6`` (known issues),
       ``top_startup_ins_matched_seed1``

Droop and power controller
--------------------------

The plan of the droop and power controller was reviewed in the same way
before its RTL was written, by a reviewer who had only the requirements and
the plan. The plan was fixed as below, and each case has its test at the top
level of ``mrt_dpc_sim``.

.. list-table::
   :header-rows: 1
   :widths: 6 44 8 30 12

   * - Id
     - Case
     - Severity
     - Fix
     - Covering test or run
   * - D1
     - PREADY was held low until the block was enabled, and the enable bit is
       written over APB, so the first write after reset never completes.
     - high
     - PREADY is low only in reset. Only the throttle, cap, boost, PROCHOT and
       interrupt outputs wait for CTRL.ENABLE.
     - ``dpc_d1_enable``, ``dpc_reset_early_access``, ``dpc_reset_traffic``
   * - D2
     - Domain 2 is current-limited at 150 A when its telemetry stops at
       153 A. The frozen average keeps its error at -24 codes, its cap walks
       to the floor and PROCHOT holds every domain. The package sum keeps a
       stale 120 W for a domain that now draws 30 W, or the reverse lets real
       package power reach 132 % of its limit and the energy counter count
       short.
     - high
     - A stale domain's loops hold their integrators, and it takes no part in
       floor detection or its peak-current trip. A programmed stale power
       replaces its term in the package sum and the energy counter. The
       fail-safe cap joins its minimum and never raises a cap.
     - ``dpc_d2_current``, ``dpc_d2_high``, ``dpc_d2_low``, ``dpc_telem_lost``
   * - D3
     - With 1 mOhm of load line, telemetry lost at 150 A and the current
       falling to 40 A, the deficit sits at -110 mV and every droop shallower
       than that is missed. Lost at 20 A and rising to 140 A, level 3 trips
       for the whole outage.
     - high
     - While stale, the load-line term uses a programmed stale current and the
       domain's throttle request is at least a programmed stale level. Both
       are logged.
     - ``dpc_d3_fall``, ``dpc_d3_rise``
   * - D4
     - With a merge time of 4 us, event A closes and is pushed, is popped, and
       the domain trips again inside the merge time. The merged entry cannot
       be amended, so either a second entry or a lost peak results, and a
       detector commit between the trips mixes two threshold sets in one
       event.
     - medium
     - The entry is pushed only once the merge time has run out with no new
       trip, and the event counts as open, for safe points and forced
       commits, until then.
     - ``dpc_merge_inside``, ``dpc_merge_outside`` (each with a log pop and a
       commit between the trips), ``dpc_close_sweep``
   * - D5
     - The energy counter 0x0000_0007_FFFF_F000 gains 3,200,000 units. Its
       low half is written in one cycle and its high half in the next, so a
       read of the low word in between returns a value 2^32 units low.
     - medium
     - APB reads a copy whose halves are written in the same cycle after the
       whole update, and a read of the low word captures the high word of the
       same copy. Every split average and counter that APB can read is
       handled the same way.
     - ``dpc_energy_carry``, ``dpc_energy_carry_d1``
   * - D6
     - A sense ADC stuck at 4095 makes the deficit hugely negative, so
       detection is off after one log entry.
     - high
     - A sample at code 0 or 4095 for a programmed count is handled as a lost
       sense, with a cause of its own.
     - ``dpc_stuck_high``, ``dpc_stuck_low``
   * - D7
     - One domain is current-limited while a package loop binds the others.
       The package loops have no single applied value, so they either wind
       up or are held by that one domain.
     - medium
     - A package loop's applied value is the package cap after the minimum
       over the package loops and the rate limit, before any domain's own
       limits.
     - ``dpc_cur_limited``
