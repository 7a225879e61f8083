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
     - ontime unit testbench
     - written
   * - Codes 14 and 15 with the largest insertion delay, no bad pulse
     - ontime unit testbench
     - written
   * - Missing and early end of pulse, pulse bounded at C + 2
     - ontime unit testbench
     - written
   * - Ton limits at 300 kHz, 1.5 MHz, 0.5 V and 1.52 V
     - ontime unit testbench
     - written
   * - Coarse-only soft-start and regulation at 600 kHz
     - top ``startup_coarse``
     - written
   * - Eight phases at 1.50 V and 1.52 V from 12 V, steady interleave
     - top ``interleave_150``, ``interleave_152``
     - written
   * - VID change with slew
     - top ``vid_change``
     - written
   * - Every register, shadow and commit, PSLVERR
     - top ``regs_all``
     - written
   * - Core reset mid-pulse and mid-APB, access in the first cycle after
       reset
     - top ``reset_traffic``
     - written
   * - Random initial state
     - top ``rand_init``
     - written
   * - Error sample to PWM within 8 cycles
     - top ``latency``
     - written
   * - Restart into a charged output, no false overvoltage
     - top ``restart_charged``
     - written
   * - Insertion offset removed from the pulse width
     - ontime unit testbench, top ``ins_offset``
     - written
   * - Startup calibration across 35 % spread and 3 % mismatch, many seeds
     - top ``startup_spread``
     - planned
   * - All eight phases calibrated within 1 ms
     - top ``startup_spread``
     - planned
   * - Line stopped in operation, stuck low and stuck high, at 300 kHz and
       1.5 MHz, fallback within three periods
     - top ``fault_ring_stop``
     - planned
   * - Stopped or runaway ring at startup out of retries within 50 us
     - top ``fault_startup``
     - planned
   * - Non-monotonic trim detected by the bracket distance limit
     - cal unit testbench, top ``fault_trim_nonmono``
     - planned
   * - Failed retry leaves the phase coarse-only when it is added back
     - top ``shed_add_retry``
     - planned
   * - Replica glitch never moves a phase trim
     - top ``fault_meas_glitch``
     - planned
   * - Shed phase receives the tracking deltas before it is ready again
     - top ``shed_drift``
     - planned
   * - Boundary code within one count of the target, no cause
     - cal unit testbench
     - planned
   * - Ring stopping mid-window, reset mid-SAR, voltage ramp during tracking
     - cal unit testbench, top ``drift``
     - planned
   * - Per-phase overcurrent held on one phase, every trigger served
     - top ``oc_phase``
     - planned
   * - Load step during a shed phase's recalibration
     - top ``shed_step``
     - planned
   * - Shedding during a replica window
     - top ``shed_replica``
     - planned
   * - Current sharing with offset and gain errors
     - top ``share``
     - planned
