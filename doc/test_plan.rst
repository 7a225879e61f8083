Murter-COT test plan
====================

The block is verified at two levels. The on-time generator and the
calibration engine have testbenches of their own, because their timing and
arithmetic are the easiest to get subtly wrong. Everything else is tested at
the top level through ``mrt_sim``, the C++ bench that links the RTL with a
buck plant, the samplers and a delay-line model. Expected values come from
the transaction-level reference model in ``dv/model``, which is written from
the interface specification alone. Assertions sit in bound checker modules in
``dv/checkers`` and are on in every simulation.

``make test`` runs every case listed in ``dv/tests/tests.txt``. A case passes
only when its command exits 0 and prints ``TEST PASSED``. Cases listed in
``dv/tests/known_issues.txt`` still run and are reported, but they do not fail
the target.

Cover points
------------

Each row is a behaviour that a test must reach. The status column says
whether the test exists and runs in ``make test`` (written), or is planned
because the feature or the test is not built yet.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Behaviour
     - Test
     - Status
   * - Every fine code 0 to 15, pulse width against command
     - ``tb_ontime_fine_codes``
     - written
   * - Codes 14 and 15 with the largest insertion delay, no bad pulse
     - ``tb_ontime_late_eop``, ``tb_ontime_fine_codes``
     - written
   * - Missing and early end of pulse, pulse bounded at C + 2
     - ``tb_ontime_stuck_eop``
     - written
   * - Ton limits at 300 kHz, 1.5 MHz, 0.5 V and 1.52 V
     - ``tb_ontime_ton_range``
     - written
   * - BASE_TON rounded exactly on and next to an exact half and at the register extremes, and the arithmetic against integer rounding over the rated range
     - ``tb_ontime_ton_rounding``, ``tb_ontime_ton_exact``
     - written
   * - Coarse-only soft-start and regulation at 600 kHz
     - ``top_coarse_600k``
     - written
   * - Eight phases at 1.50 V and 1.52 V from 12 V, steady interleave
     - ``top_eight_1v50``, ``top_eight_1v52``
     - written
   * - VID change with slew
     - ``top_vid_change``
     - written
   * - Every register, shadow and commit, PSLVERR
     - ``top_regs_all``, ``top_apb_unmapped``, ``top_commit_live``
     - written
   * - Core reset mid-pulse and mid-APB, access in the first cycle after reset
     - ``top_reset_midrun``, ``tb_ontime_reset_pulse``
     - written
   * - Random initial state
     - ``top_rand_init``, ``tb_ontime_random_*``
     - written
   * - Error sample to PWM within 8 cycles
     - ``top_latency``, ``top_latency_kp6``
     - written
   * - Restart into a charged output, no false overvoltage
     - ``top_restart_rail_en``, ``top_restart_overtemp``
     - written
   * - Insertion offset removed from the pulse width
     - ``tb_ontime_balance_offset``, ``top_ins_offset``
     - written
   * - Startup calibration across 35 % spread and 3 % mismatch, many seeds
     - ``top_startup_seed1`` to ``top_startup_seed6``
     - written
   * - All eight phases calibrated within 1 ms
     - ``top_startup_seed*``
     - written
   * - Line stopped in operation, stuck low and stuck high, at 300 kHz and 1.5 MHz, fallback within three periods
     - ``top_fault_stop_*``, ``top_fault_stuck_high_*``
     - written
   * - Lasting stop in operation: fallback, then ring stopped with three spaced retries and a give-up
     - ``top_fault_stop_*``, ``top_fault_stuck_high_*``, ``recov_stop_low_300k``,
       ``recov_stop_low_600k``, ``recov_stop_low_1m5``, ``recov_stop_high_600k``
     - written
   * - Transient stop in operation: the recovery attempt passes and the phase returns to fine mode
     - ``top_fault_stop_transient``, ``recov_transient_one_phase``,
       ``recov_transient_eight`` (20 us stops), ``recov_upset_one_phase``,
       ``recov_upset_eight``
     - written
   * - CAL_CTRL with the rail on: fine-mode phases skipped, a coarse-only phase calibrated while it switches
     - ``top_cal_rail_on``, ``recov_cal_rail_on``
     - written
   * - Add-back during a coarse-only phase's attempt, which continues and passes
     - ``top_addback_recovery``, ``recov_addback_coarse`` (PHASE_EN cleared
       and set), ``top_shed_retry_addback`` (shed, and added back by a load
       step)
     - written
   * - Phase taken out by PHASE_EN receives the tracking deltas
     - ``top_drift_phase_out``, ``recov_drift_phase_en``
     - written
   * - PHASE_EN cleared and set in regulation, no pulse cut, and a clear and a set inside one pulse
     - ``top_phase_en_live``, ``top_phase_en_pulse_300k``,
       ``top_reduced_phase_en_pulse_300k``, ``recov_phase_en_live``,
       ``recov_phase_en_in_pulse``
     - written
   * - A shed, and a shed with a boost add, inside one pulse
     - ``recov_shed_in_pulse``, ``recov_shed_boost_in_pulse``
     - written, the second fails its rail window (a known issue)
   * - Held background retry dropped when the rail enters OFF or LATCHED,
       answered in LATCHED, or held in OFF as the rail leaves OFF
     - ``top_retry_drop_rail_off``, ``tb_cal_held_retry_drop``,
       ``tb_cal_held_retry_drop_off``, ``tb_cal_held_retry_leave_off``
     - written
   * - The rail state at a failed result, not at its answer, picks an
       immediate or a held retry
     - ``tb_cal_retry_rule_at_result``
     - written
   * - CAL_STATUS.DONE rises only once a failed line of a START has passed
       its retry or given up
     - ``tb_cal_ctrl_done_retry``, ``top_cal_done_retry``
     - written
   * - Held background retry kept through a hiccup or a shutdown, and a
       phase that recovers through a hiccup
     - ``recov_stop_hiccup``, ``recov_stop_hiccup_restart`` (the passing
       retry runs across the restart), ``recov_stop_shutdown``,
       ``top_retry_hiccup_held``,
       ``tb_cal_held_retry_hiccup``, ``tb_cal_held_retry_fault_off``,
       ``tb_cal_held_retry_reset`` (a reset with the retry held)
     - written
   * - Stopped or runaway ring at startup out of retries within 50 us
     - ``top_fault_runaway_startup``
     - written
   * - Non-monotonic trim detected by the bracket distance limit
     - ``top_fault_trim_nonmono``, ``make formal``
     - written
   * - Failed retry leaves the phase coarse-only when it is added back
     - ``make formal`` (hand-off proof), ``top_shed_retry_addback``,
       ``tb_cal_add_continue_coarse``
     - written
   * - Replica glitch never moves a phase trim, and a retry that passes
       moves the phases by its change of code
     - ``top_fault_glitch_replica``, ``top_fault_glitch_persistent``
     - written
   * - Shed phase receives the tracking deltas before it is ready again
     - ``top_shed_held_drift``, ``top_shed_replica_step``
     - written
   * - Boundary code within one count of the target, no cause
     - ``top_boundary_seed1`` to ``top_boundary_seed6``, ``top_boundary_above``
     - written
   * - Ring stopping mid-window, reset mid-SAR, voltage ramp during tracking
     - ``top_ring_stop_mid_sar``, ``top_reset_mid_sar``, ``make formal``
       (reset mid-SAR), ``top_drift_vid_ramp``
     - written
   * - Per-phase overcurrent held on one phase, every trigger served
     - ``top_oc_phase_held``
     - written
   * - Pending trigger: no trigger lost or started twice, a held request
       served at the next edge once a phase is pickable, rotation order
     - ``make formal`` (pending trigger proof), ``top_oc_phase_held``
     - written
   * - Take-out states: stage enabled for every phase in rotation and
       disabled out of it, a set bit or an add while draining cancels the
       take-out
     - ``make formal`` (take-out proof), ``recov_phase_en_in_pulse``,
       ``recov_shed_in_pulse``
     - written
   * - Load step during a shed phase's recalibration
     - ``top_step_shed``, ``top_shed_addback_windows``,
       ``top_shed_addback_windows_seed2``
     - written
   * - Boost through a real load step: STATUS.BOOST against the boost of the
       error samples, its hysteresis, each phase started once per boost
       interval as soon as it is pickable and only on request after that,
       and every shed phase added
     - ``top_boost_step``, ``top_boost_step_held``, ``top_boost_step_shed``,
       ``top_boost_step_shed_on40``
     - written
   * - No limit cycle from boost: a 20 A to 140 A step at 300 kHz with ON
       from 10 mV to 50 mV and OFF at half of ON, the rail within 1 % from
       20 us after the step to the end of a 300 us run, and boost low when
       the step does not reach ON
     - ``top_boost_settle_on10``, ``top_boost_settle_on20``,
       ``top_boost_settle_on30``, ``top_boost_settle_on40``,
       ``top_boost_settle_on50``
     - written
   * - Boost on a load ramp of 120 A over 1 us and over 5 us, with an
       undershoot smaller than with BOOST_CFG.EN at 0
     - ``top_boost_ramp_1us``, ``top_boost_ramp_5us``
     - written
   * - A shed inside one pulse with boost from a real load step in the same
       pulse
     - ``recov_shed_boost_step_in_pulse``
     - written, fails its rail window (a known issue)
   * - Boost never worse than BOOST_CFG.EN at 0: for ON 10 mV to 50 mV with
       OFF at half of ON, on the 1 A/ns step at 300 kHz, 600 kHz and
       1.5 MHz and on both ramps, undershoot and overshoot at most 2 mV
       above the EN 0 run, and the ramps' undershoot cut to two thirds at
       ON 10 mV
     - ``top_boost_sweep_step_300k``, ``top_boost_sweep_step_600k``,
       ``top_boost_sweep_step_1m5``, ``top_boost_sweep_ramp_1us``,
       ``top_boost_sweep_ramp_5us``
     - written
   * - Settling within 1 % inside 20 us at 600 kHz and 1.5 MHz with ON
       10 mV, at 300 kHz with SETTLE 127 and with OFF above ON, a slow
       re-arm before a second step, and a step whose error rises past ON
       under boost; STATUS.BOOST_ARMED against the arming of the error
       samples on every STATUS read
     - ``top_boost_settle_600k_on10``, ``top_boost_settle_1m5_on10``,
       ``top_boost_settle_300k_settle127``, ``top_boost_settle_300k_off_above``,
       ``top_boost_settle_600k_slow_rearm``,
       ``top_boost_settle_1m5_slow_rearm``, ``top_boost_rise_disarm``
     - written
   * - The design review's R40: three phases shed, a 20 A to 140 A step
       17 us after power good at 300 kHz, ON 10 mV to 40 mV, no protection
       cause and the rail within 1 % from 20 us after the step
     - ``top_boost_r40_on10`` to ``top_boost_r40_on40``
     - written
   * - A persistent per-phase overcurrent, total overcurrent and
       undervoltage with their response at shutdown: restarts after the
       minimum off time, to the tick, and LATCHED with the cause 14 entry at
       the bound; the response timing, entry index and action of every
       ``top_prot_*`` test checked exactly
     - ``top_prot_oc_phase_restart_bound``,
       ``top_prot_oc_total_restart_bound``, ``top_prot_uv_restart_bound``
     - written
   * - Shed dwell and hysteresis
     - ``top_shed_dwell``
     - written
   * - Current sharing with offset and gain errors
     - ``top_share_errors``
     - written
   * - Telemetry read over APB
     - ``top_telemetry``
     - written
   * - Protections and responses
     - ``top_protect_states``, ``top_hiccup_limit``, ``top_overtemp_hot``,
       ``top_oc_total_responses``, ``top_oc_phase_held``
     - written for over-temperature shutdown, every total overcurrent
       response and per-phase overcurrent hiccup and log only, the others
       in the row below
   * - Each protection from regulation at 12 V, 0.8 V, 600 kHz and eight
       phases: overvoltage after a load release and undervoltage after a load
       step, each with latch, shutdown, hiccup and log only, per-phase
       overcurrent from a sense offset with latch and shutdown, and
       over-temperature on a ramp with latch, hiccup and log only. Each run
       checks the entry, the state, the stages, the restart and the hiccup
       count, and the hiccup runs reach the hiccup limit or its clearing
     - ``top_prot_ov_latch``, ``top_prot_ov_shutdown``,
       ``top_prot_ov_hiccup``, ``top_prot_ov_log_only``,
       ``top_prot_uv_latch``, ``top_prot_uv_shutdown``,
       ``top_prot_uv_hiccup``, ``top_prot_uv_log_only``,
       ``top_prot_oc_phase_latch``, ``top_prot_oc_phase_shutdown``,
       ``top_prot_ot_latch``, ``top_prot_ot_hiccup``,
       ``top_prot_ot_log_only``
     - written
   * - Rail enabled before the first temperature sample, no over-temperature
     - ``top_temp_late``
     - written
   * - Cause raised in the last cycles before a 256 us step of the timestamp
     - ``top_log_wrap``
     - written
   * - Reduced builds
     - ``top_reduced_*``
     - written
   * - Calibration engine alone: clean startups at 35 % spread, boundary
       codes, every ring fault, non-monotonic trim, SAR rails, verify and
       replica glitches, replica tracking, drift and freeze, the trim hand-off
       slots, reset mid-SAR, CAL_CTRL with the rail off and on, a ring at the
       crossing's limit, recovery starts, take-out recalibration, add-back
       aborts and deltas out of rotation
     - ``tb_cal_*`` (``dv/tb/cal/tests.txt``)
     - written
   * - Phase line whose trim range ends short of the target or past it, with
       SAR on a rail, three retries, the give-up, a coarse-only phase and a
       regulated rail
     - ``top_cal_sar_rail_slow``, ``top_cal_sar_rail_fast``
     - written
   * - Replica stopped, ending on a rail or failing its bracket while it
       tracks, each with its retries, the tracking freeze and no phase delta
       afterwards
     - ``top_replica_ring_stop``, ``top_replica_sar_rail``,
       ``top_replica_bracket_fail``
     - written, the bracket failure comes at startup because the
       non-monotonic trim acts from time zero
   * - Replica drift raised before a step past DRIFT_BOUND, no delta from
       the bad window, and a passing retry whose code the phases follow
     - ``top_replica_drift``, ``top_replica_retry_rebase``,
       ``tb_cal_replica_drift``
     - written
   * - A phase trim walked into code 63 by tracking deltas, logged once
     - ``top_drift_trim_limit``
     - written
   * - Background attempts of coarse-only phases in rotation at 1.5 MHz and
       1.52 V, trial codes written during their pulses, held retries started
       on the window grid from a window start inside a pulse
     - ``top_retry_in_pulse_1m5``
     - written
   * - A take-out recalibration absorbed by a held retry that the rail drops
     - ``top_recal_after_drop``
     - written
   * - A dead line taken out and added back ten times, then a cause of
       another source still logged
     - ``top_log_dead_line_takeout``
     - written
   * - Request held by MIN_OFF and served past a phase over its current limit
     - ``top_pending_passes_held_phase``
     - written
   * - Rail stopped while a taken-out phase drains its pulse, by CTRL.RAIL_EN
       or by an over-temperature shutdown, and a restart
     - ``top_takeout_drain_rail_off``, ``top_takeout_drain_shutdown``
     - written
   * - A phase in fine mode added back 2 to 4 cycles after the pulse-done
       that starts its take-out attempt, with and without a boost start
       waiting, returning on its last good trim with its ring off
     - ``recov_addback_attempt_start_d2`` to ``_d4``,
       ``recov_addback_attempt_boost_d2`` to ``_d4``,
       ``tb_cal_add_at_first_code``, ``tb_cal_add_at_command_start``
     - written
   * - A fine pulse cut by a RAIL_EN clear two cycles after its start, with
       the rail enabled again at once or a CAL_CTRL start with the rail off
     - ``recov_cut_pulse_rail_restart``, ``recov_cut_pulse_cal_start``,
       ``tb_cal_cut_fine_pulse``
     - written
   * - STATUS.CAL_DONE and IRQ_STATUS.CAL_DONE through PHASE_EN sets and
       clears in REGULATE
     - ``top_cal_done_phase_en``
     - written
   * - Every phase taken out of a running rail by PHASE_EN and brought back
       150 or 400 cycles later, coarse-only and in fine mode
     - ``recov_phase_en_all_out_coarse``, ``recov_phase_en_all_out_fine``
     - written
   * - Stage disables one, two and three cycles after a fine pulse's coarse
       count on stuck-low, good and stuck-high lines, and starts refused by
       the disable
     - ``tb_ontime_cut_after_pulse``
     - written
   * - CAL_CTRL start of the replica with the rail off, the rail enabled
       during its attempt or just after its pass while it tracks
     - ``tb_cal_replica_command_then_rail``
     - written
   * - BASE_TON in regulation at 1.513 V and TSW 39347, just above a half LSB
     - ``top_ton_round_1v513``
     - written
   * - On-time accuracy with one characterized INS_OFFSET and with each
       line's own, across 35 % spread
     - ``top_startup_seed1`` to ``6`` (known issues),
       ``top_startup_ins_matched_seed1``
     - written

Measured cover points
~~~~~~~~~~~~~~~~~~~~~

The behaviours that can be seen at the design's signals are also written as
cover properties in bound cover modules (``dv/checkers/mrt_*_cover.sv``), so
that ``make coverage`` measures them. A point is named by its label and
counts the cycles in which it holds, summed over every instance of its module
(all eight phases, for example). The coverage data merges points that share a
source line, so each point is written on a line of its own.

``make coverage`` merges the data of every test and then runs
``dv/cover_report.py`` on it. The target fails on a point with no hit that has
no line in ``dv/tests/cover_waivers.txt``, on a point that is missing from the
data, and on a waiver that has no reason, and it keeps the line and branch
check. It writes the table of points and hits to
``build/coverage/cover_points.txt``. You can run the flow on some tests with
``make coverage TESTS='a b'``, but the targets can only be reached with every
test.

The last column names tests that hit each point, read from their own
coverage data. The full ``make coverage`` run hits every one of the 122
points, and none is waived.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Behaviour
     - Cover points
     - Test
   * - Every fine code launched
     - ``fine_code_00`` to ``fine_code_15``
     - ``tb_ontime_fine_codes``, ``top_commit_live``
   * - Missing and early end of pulse at the phase
     - ``eop_missing``, ``eop_early``
     - ``tb_ontime_stuck_eop``
   * - Missing and early end of pulse logged as phase causes
     - ``phase_eop_missing``, ``phase_eop_early``
     - ``top_fault_stop_600k``, ``top_fault_stuck_high_300k``
   * - Coarse-only after two bad pulses in a row
     - ``coarse_only_bad_pulses``
     - ``top_fault_stop_600k``, ``top_fault_stuck_high_300k``
   * - Coarse-only after a give-up with the rail on
     - ``coarse_only_give_up``
     - ``top_fault_trim_nonmono``
   * - Coarse-only after a startup calibration failure
     - ``coarse_only_startup``
     - ``top_fault_runaway_startup``, ``top_ring_stop_mid_sar``
   * - Line causes on a phase line
     - ``phase_line_ring_runaway``, ``phase_line_bracket_fail``,
       ``phase_line_ring_stopped``, ``phase_line_meas_glitch``,
       ``phase_line_sar_rail``, ``phase_line_trim_limit``
     - ``top_fault_runaway_startup``, ``top_fault_trim_nonmono``,
       ``top_ring_stop_mid_sar``, ``top_shed_retry_addback`` (for the
       glitch), ``top_cal_sar_rail_slow`` and
       ``top_cal_sar_rail_fast`` (``phase_line_sar_rail``),
       ``top_drift_trim_limit`` (``phase_line_trim_limit``)
   * - Line causes on the replica
     - ``replica_meas_glitch``, ``replica_ring_runaway``,
       ``replica_ring_stopped``, ``replica_sar_rail``,
       ``replica_bracket_fail``, ``replica_drift``
     - ``top_fault_glitch_replica``, ``top_fault_glitch_persistent``,
       ``top_replica_ring_stop``, ``top_replica_sar_rail``,
       ``top_replica_bracket_fail``, ``top_replica_drift``
   * - Rail causes
     - ``rail_oc_total``, ``rail_overtemp``, ``rail_oc_phase``,
       ``rail_overvoltage``, ``rail_undervoltage``
     - ``top_hiccup_limit``, ``top_protect_states``, ``top_oc_phase_held``,
       ``top_prot_ov_*`` (``rail_overvoltage``), ``top_prot_uv_*``
       (``rail_undervoltage``)
   * - Each retry count and the give-up on a phase line
     - ``phase_line_retry_1`` to ``phase_line_retry_3``,
       ``phase_line_gives_up``
     - ``top_fault_runaway_startup``, ``top_fault_trim_nonmono``,
       ``top_ring_stop_mid_sar``
   * - Each retry count and the give-up on the replica, tracking freeze
     - ``replica_retry_1`` to ``replica_retry_3``, ``replica_gives_up``,
       ``track_freeze``
     - ``top_fault_glitch_persistent``
   * - Replica step down and up
     - ``replica_step_down``, ``replica_step_up``
     - ``top_drift_25_105``, ``top_drift_vid_ramp``, and ``tb_cal_replica_ramp``
       for the step up
   * - Delta applied to a phase in and out of rotation
     - ``delta_in_rotation``, ``delta_out_of_rotation``
     - ``top_drift_25_105``, ``top_shed_held_drift``
   * - Add-back abort, and an abort in each SAR step and in verify
     - ``add_back_abort``, ``abort_sar_step_1`` to ``abort_sar_step_6``,
       ``abort_verify``
     - ``top_shed_addback_windows``, ``top_shed_addback_windows_seed2``
   * - Boost entry and exit
     - ``boost_entry``, ``boost_exit``
     - ``top_boost_step``, ``top_boost_step_shed``,
       ``recov_shed_boost_step_in_pulse``
   * - Boost armed again after an overshoot, and a sample above ON while
       boost is disarmed
     - ``boost_rearmed``, ``boost_held_unarmed``
     - ``top_boost_settle_on10``, ``top_boost_ramp_5us``
   * - Boost disarmed by a saturated loop, by an error that rises past ON
       under boost, and a loop saturated while boost holds
     - ``boost_saturated_disarm``, ``boost_rise_disarm``,
       ``boost_saturated_under_boost``
     - ``top_boost_settle_on10``, ``top_boost_sweep_step_300k``,
       ``top_boost_rise_disarm`` (``boost_rise_disarm``)
   * - A start passed to another phase by the valley limit, and shed marks
       cleared by an error sample above ON
     - ``valley_passes_phase``, ``shed_cancel_clears``
     - ``top_step_shed``, ``top_boost_r40_on10`` to ``top_boost_r40_on40``,
       ``top_boost_step_shed``
   * - A shutdown that latches at the restart bound, and a FAULT_OFF exit
       held by the minimum off time
     - ``shutdown_restart_limit``, ``fault_off_held``
     - ``top_prot_oc_phase_restart_bound``,
       ``top_prot_oc_total_restart_bound``, ``top_prot_uv_restart_bound``
   * - A phase that already had its boost start pickable again under the same
       boost, and held back by its boost flag
     - ``boost_flag_blocks_pick``
     - ``top_boost_step``, ``top_boost_step_held``,
       ``top_boost_step_shed_on40``, ``recov_shed_boost_step_in_pulse``
   * - Minimum off-time holding a start while a request waits
     - ``min_off_holds_start``
     - ``top_step_600k``, ``top_step_shed``
   * - Request passed over a phase that is not pickable, and a pending
       request passed over one
     - ``request_passes_phase``, ``pending_passes_phase``
     - ``top_oc_phase_held``, ``top_pending_passes_held_phase``
       (``pending_passes_phase``)
   * - Phase shed and added back
     - ``phase_shed``, ``phase_added``
     - ``top_step_shed``
   * - Take-out states on ``seq_out_o.takeout``
     - ``takeout_in``, ``takeout_drain``, ``takeout_out``, ``takeout_recal``
     - ``top_phase_en_pulse_300k``, ``top_shed_dwell``
   * - Take-out transitions, a cancel from DRAIN included
     - ``takeout_in_to_drain``, ``takeout_in_to_recal``,
       ``takeout_drain_cancel``, ``takeout_drain_to_recal``,
       ``takeout_recal_to_out``, ``takeout_out_to_in``,
       ``takeout_in_to_out``, ``takeout_drain_to_out``,
       ``takeout_recal_to_in``
     - ``top_phase_en_pulse_300k``, ``top_takeout_drain_rail_off``
       (``takeout_drain_to_out``)
   * - Each protection with each response
     - ``ov_``, ``uv_``, ``oc_phase_``, ``oc_total_`` and ``overtemp_``, each
       with ``latch``, ``shutdown``, ``hiccup`` and ``log_only``
     - ``top_hiccup_limit``, ``top_oc_total_responses`` (every
       ``oc_total_`` point), ``top_oc_phase_held`` (``oc_phase_hiccup``,
       ``oc_phase_log_only``), ``top_protect_states``
       (``overtemp_shutdown``), and for every ``ov_``, ``uv_`` and
       ``overtemp_`` point and ``oc_phase_latch`` and ``oc_phase_shutdown``
       the ``top_prot_`` test of the same cause and response (for example
       ``top_prot_ov_log_only`` for ``ov_log_only`` and
       ``top_prot_ot_hiccup`` for ``overtemp_hiccup``)
   * - Hiccup limit reached
     - ``rail_hiccup_limit``
     - ``top_hiccup_limit``, ``top_prot_ov_hiccup``, ``top_prot_ot_hiccup``
   * - Commit of each group at its safe point
     - ``commit_loop``, ``commit_timing``, ``commit_isense``,
       ``commit_limits``
     - ``top_commit_live``
   * - Commit held back until the group's safe point
     - ``commit_loop_waited``, ``commit_timing_waited``,
       ``commit_isense_waited``
     - ``top_commit_live``, ``top_phase_en_pulse_300k``
   * - PSLVERR on a transfer
     - ``apb_slave_error``
     - ``top_apb_unmapped``, ``top_regs_all``
   * - Full and dropping cause log
     - ``log_full``, ``log_drop``
     - ``top_coarse_600k``

Droop and power controller cover points
---------------------------------------

The droop and power controller (``mrt_dpc_top``) has cover modules of its own
in ``dv/dpc/checkers`` (``mrt_dpc_*_cover.sv``), bound by the files that
``dv/dpc/checkers/checkers.f`` includes, so ``mrt_dpc_sim`` carries them
whenever it is built with its checkers. Most points watch a unit's internal
state (a filter, the merge timer, the update engine, the integrator
write-back), which the ports cannot show. A point counts the cycles in which
it holds, summed over every instance of its module, which means every domain
of both the four-domain and the one-domain build. The unit testbenches in
``dv/dpc/tb`` do not bind the cover modules, so only the top-level tests
count.

``make coverage`` checks these points together with the buck controller's,
under the rules given above, and reads the block's waivers from
``dv/dpc/tests/cover_waivers.txt``. A label must be unique across both
blocks, which is why the event log's points begin with ``event_log_``. No
point is waived.

The last column names tests that hit each point, read from each test's own
coverage data in a run of the block's two lists (``dv/dpc/tests/tests.txt``
and ``dv/dpc/tb/*/tests.txt``) with ``MRT_COVERAGE=1``, as ``make coverage``
runs them. The random tests (``dpc_random_*``, ``dpc_rand_init_*``) hit most
points as well and are not named.

.. list-table::
   :header-rows: 1
   :widths: 34 36 30

   * - Behaviour
     - Cover points
     - Test
   * - Trip of each detector level, and a jump from 0 to 3
     - ``droop_trip_level_1`` to ``droop_trip_level_3``,
       ``droop_jump_0_to_3``
     - ``dpc_levels``, ``dpc_levels_d1``, ``dpc_counters``
   * - Release from a level to a lower one above 0
     - ``droop_release_to_lower``
     - ``dpc_droop``, ``dpc_droop_d1``
   * - Slope trip that raises level 1, and a slope trip over each span
     - ``droop_slope_trip``, ``sense_slope_span_1``, ``sense_slope_span_2``,
       ``sense_slope_span_4``, ``sense_slope_span_8``
     - ``dpc_slope_span1`` to ``dpc_slope_span8``
   * - Reference step, the blank it starts, and a sample over level 1
       ignored while blanked
     - ``sense_ref_step``, ``droop_blank_start``, ``droop_blanked_over``
     - ``dpc_blanking``
   * - Event opened, a trip inside the merge time and in its last cycle, the
       close at the end of the merge time, a trip in the first cycle after
       it, and a close with a merge time of 0
     - ``droop_event_open``, ``droop_merge_inside``,
       ``droop_merge_last_cycle``, ``droop_merge_expired``,
       ``droop_open_after_merge``, ``droop_close_no_merge``
     - ``dpc_merge_inside`` (``droop_merge_last_cycle``),
       ``dpc_merge_outside`` (``droop_open_after_merge``),
       ``dpc_counters`` (``droop_close_no_merge``)
   * - Forced close with the level above 0 and in the merge time
     - ``droop_forced_close_tripped``, ``droop_forced_close_merging``
     - ``dpc_close_sweep``
   * - Sense lost, lost by a sample that arrives as the timeout expires, and
       released
     - ``sense_lost``, ``sense_lost_at_expiry``, ``sense_lost_released``
     - ``dpc_sense_lost``, ``dpc_sweep_timeouts`` (``sense_lost_at_expiry``)
   * - Sense stuck at 4095 and at 0, and released
     - ``sense_stuck_high``, ``sense_stuck_low``, ``sense_stuck_released``
     - ``dpc_stuck_high``, ``dpc_stuck_low``
   * - Blind paths: the detector held at 0 while tripped, the blind level,
       and a mark dropped by the domain mask
     - ``droop_held_lost``, ``droop_held_stuck``, ``thr_blind_lost``,
       ``thr_blind_stuck``, ``sense_mark_dropped``
     - ``dpc_lost_while_tripped``, ``dpc_stuck_low``, ``dpc_sense_lost``,
       ``dpc_stuck_high``
   * - Stale paths: telemetry lost and returned, the stale level, the stale
       current in the load line, the stale power in the package sum, the
       current average held, the package and current loops held, the
       fail-safe cap, and the stale flag dropped by the domain mask
     - ``meter_telem_lost``, ``meter_telem_returned``, ``thr_stale_level``,
       ``sense_stale_load_line``, ``power_stale_term``,
       ``power_avg_held_stale``, ``lim_loop_held_pkg``,
       ``lim_loop_held_cur``, ``lim_cap_at_failsafe``,
       ``meter_stale_cleared``
     - ``dpc_telem_lost``, ``dpc_d2_current``, ``dpc_d2_high``,
       ``dpc_d2_low`` (``power_stale_term``), ``dpc_lost_while_tripped``
       (``meter_stale_cleared``)
   * - Action map of each detector level, with boost and PROCHOT
     - ``thr_action_level_1`` to ``thr_action_level_3``,
       ``thr_action_boost``, ``thr_action_prochot``
     - ``dpc_action_map``, ``dpc_levels``
   * - Package power trip and domain current trip, each with its level and
       its PROCHOT
     - ``power_pkg_trip``, ``meter_cur_trip``, ``thr_pkg_trip_level``,
       ``thr_pkg_trip_prochot``, ``thr_cur_trip_level``,
       ``thr_cur_trip_prochot``
     - ``dpc_trip_boundary``, ``dpc_cur_trip``, ``dpc_cap_120``
   * - Software force as the highest request
     - ``thr_force``
     - ``dpc_force``
   * - Rise by two levels at once, hold, one-level release step, a step with
       RELEASE_TIME at 0, and a due step stopped by a request that reaches
       the falling output
     - ``thr_rise_two_levels``, ``thr_hold``, ``thr_release_step``,
       ``thr_release_step_zero_time``, ``thr_release_step_stopped``
     - ``dpc_hold_release``, ``dpc_sweep_commit`` and
       ``dpc_sweep_timeouts`` (``thr_release_step_stopped``)
   * - PROCHOT asserted, renewed while asserted, held by its minimum time,
       released, and released by clearing CTRL.ENABLE
     - ``prochot_assert``, ``prochot_renewed``, ``prochot_min_time_hold``,
       ``prochot_release``, ``prochot_release_disable``
     - ``dpc_hold_release``, ``dpc_merge_inside`` (``prochot_renewed``),
       ``dpc_sweep_enable`` (``prochot_release_disable``)
   * - Control tick, and a control tick skipped inside a pass
     - ``lim_control_tick``, ``lim_tick_skipped``
     - ``dpc_rate_limit``, ``dpc_tick_overlap``
   * - Cap lowered, lowered by more than RAISE_STEP, raised by exactly
       RAISE_STEP, raised by less, and set to SW_MAX
     - ``lim_cap_fall``, ``lim_cap_fall_past_step``,
       ``lim_cap_raise_limited``, ``lim_cap_raise_short``,
       ``lim_cap_at_sw_max``
     - ``dpc_rate_limit``, ``dpc_cap_120``, ``dpc_cur_limited``
   * - Cap at CAP_FLOOR, the floor request and its PROCHOT, and the release
       of the request
     - ``lim_cap_at_floor``, ``lim_floor_request``, ``thr_floor_prochot``,
       ``lim_floor_release``
     - ``dpc_floor_prochot``, ``dpc_sweep_stale`` (``lim_floor_release``)
   * - Integrator write-back of a loop below its applied value, of a loop
       that integrates under the rate limit, and of a loop given one raise
       step of headroom
     - ``lim_loop_below_cap``, ``lim_loop_integrates``,
       ``lim_loop_headroom``
     - ``dpc_rate_limit``, ``dpc_cap_120``
   * - Detector and throttle groups applied at their safe points, held back,
       and forced, with the close of an open event
     - ``commit_det_safe``, ``commit_det_waited``, ``commit_det_forced``,
       ``commit_det_forced_close``, ``commit_thr_safe``,
       ``commit_thr_waited``, ``commit_thr_forced``
     - ``dpc_commit``, ``dpc_close_sweep``
   * - Both limiter groups applied at a control tick and while disabled, and
       held back until the tick
     - ``commit_lim_dom_tick``, ``commit_lim_dom_disabled``,
       ``commit_lim_dom_waited``, ``commit_lim_pkg_tick``,
       ``commit_lim_pkg_disabled``, ``commit_lim_pkg_waited``
     - ``dpc_commit``, ``dpc_rate_limit``
   * - A COMMIT write that ends at the edge of an apply of the same group,
       which stays pending
     - ``commit_kept_pending``
     - ``dpc_tick_overlap``
   * - Event log full, a drop, a drop with writes in the same cycle, a pop of
       a full log in a cycle with requests, several writes in one cycle, and
       a pop of an empty log
     - ``event_log_full``, ``event_log_drop``,
       ``event_log_drop_some_written``, ``event_log_pop_frees_room``,
       ``event_log_multi_write``, ``event_log_pop_empty``
     - ``dpc_log_full``, ``dpc_log_order``, ``dpc_log_pop_full``,
       ``dpc_register_map`` (``event_log_pop_empty``)
   * - Energy carry into the high word
     - ``power_energy_carry_high``
     - ``dpc_energy_carry``, ``dpc_energy_carry_d1``
   * - A microsecond tick ignored during an update, an update abandoned by
       clearing CTRL.ENABLE, and a domain masked during an update
     - ``power_tick_ignored``, ``power_update_abandoned``,
       ``power_update_domain_cleared``
     - ``dpc_tick_overlap``, ``dpc_sweep_enable``, ``dpc_domain_mask``

Note that ``lim_cap_raise_limited`` is a new cap equal to the old one plus
RAISE_STEP. It cannot tell a rise that the rate limit bound from one where
the lowest loop output happens to equal that value.

The lines and branches of the block's RTL that no test reaches are the
saturation of long counters (an event duration of 2^24 - 1 cycles, the sense
and telemetry silence counters at 65535, the rail run at 255 and the drop
count at 65535), the low clips in the limiter's and the meter's arithmetic,
and parts of the one-domain build that only the four-domain build reaches,
such as floor detection and a held current loop. None of them is excluded.
