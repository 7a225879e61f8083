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
   * - Stopped or runaway ring at startup out of retries within 50 us
     - ``top_fault_runaway_startup``
     - written
   * - Non-monotonic trim detected by the bracket distance limit
     - ``top_fault_trim_nonmono``, ``make formal``
     - written
   * - Failed retry leaves the phase coarse-only when it is added back
     - ``make formal`` (hand-off proof)
     - proof only, no simulation test
   * - Replica glitch never moves a phase trim
     - ``top_fault_glitch_replica``, ``top_fault_glitch_persistent``
     - written
   * - Shed phase receives the tracking deltas before it is ready again
     - drift run with a phase held shed
     - planned
   * - Boundary code within one count of the target, no cause
     - line model on a boundary code
     - planned
   * - Ring stopping mid-window, reset mid-SAR, voltage ramp during tracking
     - ``top_fault_stop_*``, ``make formal`` (reset mid-SAR), ``top_drift_25_105``
     - written, a VID ramp during tracking is planned
   * - Per-phase overcurrent held on one phase, every trigger served
     - one phase held over its limit
     - planned
   * - Load step during a shed phase's recalibration
     - ``top_step_shed``
     - written, a step in each SAR step is planned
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
     - ``top_protect_states``, ``top_hiccup_limit``, ``top_overtemp_hot``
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
