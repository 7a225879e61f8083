# Murter-COT

Murter-COT is an eight-phase digital constant-on-time controller for a buck
rail: 12 V in, 0.5 V to 1.52 V out, 300 kHz to 1.5 MHz per phase. Each pulse
is counted in 2.5 ns core cycles and finished on a tap of the phase's 16-tap
delay line, which gives 156.25 ps on-time resolution. The delay lines trim
themselves by successive approximation against a reference counter, a replica
line tracks drift in the background, and a phase whose line fails is degraded
to coarse-only timing while the rail stays up.

The block is written in SystemVerilog for a 400 MHz core clock. What is seen
at its ports and registers is specified in `doc/interface.rst`. This is
release 1.1, which the ID register reports (0x4D520101, MAJOR 1, MINOR 1).
It adds to release 1.0 the fixes to calibration, recovery, boost and the
protection responses listed in `doc/design_review.rst` (R31 to R44), among
them a per-phase valley current limit (ILIM_CFG) and STATUS.BOOST_ARMED.
Since release 1.1 it also carries the fixes R45 to R51 of the design review
(a fine phase's return during its take-out attempt, the line of a cut pulse,
the exactly rounded base on-time, the held STATUS.CAL_DONE, a PHASE_EN commit
with every phase out, the bounds of the pulse edges in the layout, and the
verdict of a pulse that ends just before a stage disable). The register map
is unchanged, so the ID register still reads release 1.1. R52, the on-time
accuracy with one characterized insertion offset, is a miss (see Known
issues).

Release 1.1 also adds Murter-DPC (`mrt_dpc_top`), a processor droop-response
and power-capping controller with its own ID register (0x44500101, release
1.1), described in its own section below.

```
             APB4                   error ADC            Vin, temperature
               |                        |                       |
          +----v-----+   config    +----v-----+  trigger   +----v------+
          | mrt_regs |------------>| mrt_vloop|----------->| mrt_phase |
          +----+-----+             |  PID,    |  boost     |   _seq    |
               | status            |  ramp    |            +-----+-----+
               |                   +----^-----+                  | start
          +----v-----+  ref code        |                  +-----v-----+   pwm, en
          | mrt_ref  |------------------+----------------->| mrt_ontime|-------------> power stages
          +----^-----+                                     |  Ton, C+k |
               | rail state                                +--^-----+--+   tap, launch
          +----+-----+  retry, mode     +----------+  trim    |     +---------------> delay lines
          | mrt_fault|<---------------->| mrt_cal  |----------+     <---------------- end of pulse
          |  log     |     results      |  SAR,    |<-------------------------------- ring clocks
          +----^-----+                  |  replica |
               | overcurrent            +----------+
          +----+-----+  balance
          |mrt_isense|-----------------> on-time
          +----^-----+
               | current sense
```

## Features

- Voltage loop with a carry-save PID (integrator clamp and freeze), a
  two-term synthetic ramp and a hold-off trigger, sample to PWM in 6 cycles,
  and boost with hysteresis. An overshoot, a loop that already triggers as
  fast as it can, or an error that keeps rising under boost disarms boost
  until the error has settled, so boost helps on load ramps and never adds
  charge on top of a step that the loop is answering.
- Round-robin sequencer with a pending trigger that only a start clears,
  minimum off-time, a per-phase valley current limit that holds a phase's
  next start and passes the request on, boost overlap with one boost start
  per phase in each boost interval, and phase add and shed with hysteresis.
  Every shed phase returns on the first error sample above BOOST_CFG.ON.
  One take-out state per phase serves shedding and PHASE_EN alike, so
  PHASE_EN can change while the rail runs, even with every phase out, and
  no pulse is ever cut.
- On-time arithmetic Vref / Vin x Tsw with an iterative reciprocal, correctly
  rounded to a fine LSB (an exact half rounds up), per-phase balance
  correction and insertion offset, pulse cut at C + 2 and an end-of-pulse
  verdict at C + 4.
- Calibration of nine lines in parallel: Gray ring counters crossed into the
  core clock, a 256-cycle ring health check, a six-step SAR, a verify with
  bracket and distance limits, replica tracking whose passing retries are
  handed on to the phases too, and a trim hand-off of one LSB between pulses.
  A coarse-only phase's attempt writes its codes at any time, because its
  pulses never launch the line, and an attempt takes at most 41,900 cycles.
  A phase in fine mode returns to rotation only once no attempt holds its
  line and its last good trim is back on it, and a fine pulse cut by the
  stage disable frees its line at once.
- Fault manager with a 16-entry cause log, three retries, coarse-only
  fallback with a background recovery attempt on the line (its retries a
  window or two apart and kept through a hiccup or a shutdown, so a phase
  recovers from a transient stop), a take-out recalibration that survives a
  dropped retry, a trim-limit cause for a phase held at code 0 or 63, a
  dead line kept out of the log after its give-up, tracking freeze, and
  latch, shutdown or hiccup responses to overvoltage, undervoltage,
  overcurrent and over-temperature. A shutdown keeps the rail off for at
  least HICCUP_CFG.WAIT_US, and shutdowns and hiccups share one restart
  bound that ends in LATCHED. STATUS.CAL_DONE holds the end of the startup
  calibration until the rail next enters OFF.
- Current sense with offset and gain correction, a sharing loop and
  telemetry.
- APB4 registers with shadow groups applied at safe points, and a C header
  (`sw/mrt_regs.h`, generated by `sw/gen_regs_header.py`).
- Parameters `ENABLE_TRACKING` and `ENABLE_SHEDDING` remove background
  tracking and phase shedding.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one folder per unit, file list `rtl/mrt.f`; the droop and power controller in `rtl/dpc/`, file list `rtl/mrt_dpc.f` |
| `dv/sim/` | `mrt_sim`, the C++ bench with the plant and delay-line models |
| `dv/common/` | the APB master, check report and random source that both benches build from |
| `dv/model/` | transaction-level reference model |
| `dv/tb/` | unit testbenches of the calibration engine and the on-time generator |
| `dv/checkers/` | bound assertion checkers |
| `dv/formal/` | SymbiYosys proofs |
| `dv/mutants/` | mutant table and scripts |
| `dv/tests/` | top-level test list, known issues, test inputs |
| `dv/gate/` | netlist reset testbench |
| `dv/dpc/` | the droop and power controller's bench `mrt_dpc_sim` (`sim/`), reference model (`model/`), unit testbenches (`tb/`), checkers and tests |
| `doc/` | specification, design review, test plan |
| `syn/` | timing constraints, router settings and the layout report check |
| `sw/` | register header |
| `tools/` | recipes for the team's synthesis, layout, simulation and equivalence tools |

## Running

You need Verilator 5, slang, Verible, Yosys with SymbiYosys, g++ and Python
3. The synthesis and layout steps use the tools described in
`tools/README.rst`.

| Command | What it does |
|---|---|
| `make lint elab test formal coverage mutants` | the test command that CI runs (`.ci/run`) |
| `make lint` | the RTL's formatting, then Verilator `-Wall` and slang on the four builds of `mrt_top` and both builds of `mrt_dpc_top` |
| `make elab` | synthesis lint of `mrt_top` and both builds of `mrt_dpc_top`: no latch, loop, undriven or multiply driven net |
| `make test` | unit and top-level tests of both blocks |
| `make formal` | proofs of the SAR, the trim hand-off, the cause log, the pulse bound, the sequencer's pending trigger, timing safe point and take-out states, the rail state machine's off time, restart bound and held CAL_DONE, and the droop and power controller's throttle, event log, limiter and shadow commit |
| `make simcheck` | the on-time unit tests, `top_fault_stop_600k` and `recov_phase_en_live`, and four `mrt_dpc_sim` tests and the limiter bench of the droop and power controller, with every bound checker, in the team's simulator (see `tools/`) |
| `make coverage` | tests with line and branch coverage, and the test plan's cover points; given with `test`, as CI does, it is the only run of the tests and `test` takes its verdict |
| `make mutants` | the mutant table of both blocks |
| `make synth` | synthesis of the full design at 400 MHz |
| `make synth-dpc` | synthesis of `mrt_dpc_top` (four domains) at 400 MHz |
| `make pnr` | place and route of the full design at the slow and fast corners, the layout report check, the pulse gate check on the routed netlist and the equivalence of the routed netlist |
| `make pulse-gate` | checks that each phase's pulse gate is one cell in the synthesized netlist |
| `make gate-test` | `top_coarse_600k` and `top_rand_init` on the synthesized netlist |
| `make gate-reset` | the synthesized netlist from unknown state through reset |
| `make pnr-dpc`, `make gate-test-dpc`, `make gate-reset-dpc` | the same layout, equivalence and netlist runs for `mrt_dpc_top`, whole at four domains, from `syn/dpc_config.mk` and `syn/mrt_dpc_top.sdc` |

`make pnr` places and routes the full design in one piece, from the
constraints in `syn/mrt_top.sdc` and the settings in `syn/config.mk`. It runs
outside CI. `JOBS` sets the number of cores that it uses, and with
`make pnr JOBS=4` the whole run, synthesis and the proof included, takes five
to ten minutes. `make gate-test` and `make gate-reset` simulate the
synthesized netlist unless `GATE_NETLIST` names another, for example
`GATE_NETLIST=build/pnr/results/asap7/mrt_top/base/6_final.v` for the routed
one.

`mrt_sim` is built by `make -f dv/sim/sim.mk` into `build/sim/mrt_sim` and
takes the commands that `dv/sim/README.rst` describes, for example:

```
build/sim/mrt_sim startup --phases 8 --vin 12 --vout 0.80 --fsw 600e3 --spread 0.35 --seed 11
build/sim/mrt_sim step --load 20:140 --at 300us
build/sim/mrt_sim fault --inject ring_stop:phase=5@150us
build/sim/mrt_sim regs dv/tests/cases/cal.apb
```

## Measured results

Every figure below was measured on this machine by the make target named
with it. The targets are the requirements' figures.

| Figure | Measured | Target | Measured by |
|---|---|---|---|
| On-time error after startup, 8 phases, 35 % spread, 3 % tap mismatch, one characterized INS_OFFSET (625 ps) on every phase, seeds 1 to 6 | 1.058 to 1.590 fine LSB worst, missed (see Known issues); 0.127 to 0.227 fine LSB beyond each line's insertion gap | 1 fine LSB | `make test` (`top_startup_seed1` to `6`) |
| The same with INS_OFFSET from each line's own insertion delay at 25 C, seed 1 | 0.489 fine LSB worst | 1 fine LSB | `make test` (`top_startup_ins_matched_seed1`) |
| Calibration of all eight phases and the replica | 104.3 us after rail enable | 1 ms | `make test` (`top_startup_seed*`) |
| Power good at 0.80 V | 262.7 us after rail enable | | `make test` (`top_startup_seed*`) |
| Stopped line to coarse-only, stuck low and stuck high | in soft-start: 1.4 us at 1.5 MHz, 2.5 us at 600 kHz, 4.6 us at 300 kHz (worst of each); in regulation at 60 A: 1.09, 1.04 and 1.73 switching periods | three switching periods (2, 5 and 10 us) | `make test` (`top_fault_stop_*`, `top_fault_stuck_high_*`, `recov_stop_*`) |
| Runaway line at startup to give-up | 0.71 us after the first attempt | 50 us | `make test` (`top_fault_runaway_startup`) |
| Rail deviation through each recovery, scored from 20 us before the event to the end of the run | 1.62 mV worst at 60 A for line stops (stuck low at 300 kHz, 600 kHz and 1.5 MHz, stuck high, 20 us stops), 1.86 mV on a single-phase rail at 20 A; 5.02 mV worst for PHASE_EN take-outs and add-backs, CAL_CTRL starts and a fine pulse cut by a RAIL_EN clear at 60 A; 9.75 mV for the add-backs during a take-out attempt under a forced boost at 1 MHz and 70 A; 8.31 mV for a shed inside a pulse; 2.66 mV with every phase taken out and returned at 5 A; 4.79 mV worst for 30 us line stops through a hiccup or a shutdown, scored while power good is high | 20 mV | `make test` (`recov_*`, except `recov_shed_boost_in_pulse` and `recov_shed_boost_step_in_pulse`, known issues) |
| Background retries in regulation | 5,132 to 8,221 cycles (12.8 to 20.6 us) from each failure to its retry; a line that stops for 20 us passes a retry and its phase returns to fine mode | | `make test` (`recov_stop_*`, `recov_transient_*`) |
| Error sample to PWM | 6 cycles | 8 cycles | `make test` (`top_latency`, `top_latency_kp6`) |
| Load step 20 A to 140 A at 600 kHz | 39.6 mV undershoot, 13.7 us to within 1 % | | `make test` (`top_step_600k`) |
| Load step 20 A to 140 A with boost at 600 kHz (ON 20 mV, step 17 us after power good) | 41.72 mV undershoot, boost held for 7.32 us, or 8.64 us with OFF at 5 mV | | `make test` (`top_boost_step`, `top_boost_step_held`) |
| Load step 20 A to 140 A with boost at 300 kHz with two phases shed (ON 30 mV and 20 mV, step 137 us after power good) | 40.00 mV undershoot and 9.4 mV overshoot; boost does not set, because the loop saturates before the error passes ON, and the shed phases return on the first sample above ON | | `make test` (`top_boost_step_shed`, `top_boost_step_shed_on40`) |
| Load step 20 A to 140 A with boost at 300 kHz, ON 10, 20, 30, 40 and 50 mV with OFF at half of ON | within 1 % from 12.7 us (ON 10 mV) and 13.1 us (ON 20 to 50 mV) after the step to the end of the 300 us run (limit 20 us); 41.97 to 42.21 mV undershoot and 9.64 to 10.34 mV overshoot; boost sets only at ON 10 mV | | `make test` (`top_boost_settle_on10` to `top_boost_settle_on50`) |
| The same step at 600 kHz and 1.5 MHz with ON 10 mV, and at 300 kHz with SETTLE 127 or with OFF (30 mV) above ON (20 mV) | within 1 % from 7.9, 13.3, 13.1 and 13.1 us after the step to the end of the run | within 20 us | `make test` (`top_boost_settle_600k_on10`, `top_boost_settle_1m5_on10`, `top_boost_settle_300k_settle127`, `top_boost_settle_300k_off_above`) |
| Load step 20 A to 140 A at 300 kHz with three phases shed, 17 us after power good, ON 10, 20, 30 and 40 mV (the design review's R40, valley limit on) | no cause logged; within 1 % from 8.8, 13.4, 14.5 and 14.5 us after the step to the end of the 500 us run; 42.7 to 42.9 mV undershoot, 10.7 to 13.7 mV overshoot | no protection response, within 1 % within 20 us | `make test` (`top_boost_r40_on10` to `top_boost_r40_on40`) |
| Persistent per-phase overcurrent, total overcurrent and undervoltage with their response at shutdown (HICCUP_CFG.WAIT_US 20, MAX 3) | three restarts, each FAULT_OFF left exactly at the tick the off-time rule gives (20.2 to 20.8 us after entry), then LATCHED with the cause 14 entry (index 0, action latch); stages and PWM low from F+2 after the cycle F in which each condition rises | every retry bounded | `make test` (`top_prot_oc_phase_restart_bound`, `top_prot_oc_total_restart_bound`, `top_prot_uv_restart_bound`) |
| Load ramp of 120 A at 600 kHz with boost (ON 10 mV, OFF 5 mV) against BOOST_CFG.EN at 0 | over 1 us: 18.89 mV undershoot with boost, 38.93 mV without; over 5 us: 13.32 mV with boost, 30.38 mV without; within 1 % 9.2 us and 9.0 us after the ramp starts | | `make test` (`top_boost_ramp_1us`, `top_boost_ramp_5us`) |
| SAR, trim hand-off (ready only on a free line), cause log, pulse, pending trigger with the timing safe point, take-out, rail state machine (with the held CAL_DONE) and one boost start per phase proofs | every property proved, unbounded (cause log with three slots); a bounded search reaches a timing safe point with a request held | | `make formal` |
| Line and branch coverage of the RTL of both blocks | 95.7 % of lines (2,788 of 2,912), 96.0 % of branches (2,656 of 2,766) over 317 tests and the nine known issues, no exclusion | 90 % | `make coverage` |
| Test plan cover points of both blocks | 224 of 224 hit over every test (122 of the buck controller, 102 of the droop and power controller), none waived | every point hit or waived with a reason | `make coverage` |
| Mutants of the buck controller (m001 to m030, deliberate test bugs) killed or proved equivalent | 24 killed; 6 (m002 to m004, m007, m009, m011) proved equivalent by eqy, unbounded (k-induction), at the ports of their unit or of the top level | every one killed or proved equivalent, two waived at most | `make mutants` |
| CI test command (`make lint elab test formal coverage mutants`, as `.ci/run` gives it) on a clean clone with an empty HOME, both blocks, pinned to two cores with `taskset -c 0,1` | commit 46936ec: passed in 70 min 4 s (lint, elab, the test and coverage run in 39 min 12 s with every test passed but the nine known issues, the proofs, then the 15 mutant shares), while other runs used the remaining six cores; the same command on six cores (`taskset -c 2-7`) passed in 27 min 19 s | under 90 min on two cores | `.ci/run` under `taskset` |
| Synthesis of the full design at 2.5 ns, slow corner | 43,024 cells, 6,977 um2; worst slack before layout +147 ps on the core clock, +1,580 ps on the ring clocks (worst of nine) and +192 ps at the outputs; +144 ps in the synthesis tool's layout estimate | no negative slack | `make synth` |
| Layout of the full design, 2.5 ns core and ring clocks, slow (WC) and fast (BC) corners | every net routed, no router DRC violation; worst setup slack +83.1 ps (WC) and +166.2 ps (BC), worst hold slack +58.7 ps (WC) and +26.7 ps (BC); 50,333 standard cells in the flow's final report, 7,476 um2 at 48 % utilization | every net routed, no DRC violation, no negative slack | `make pnr` |
| Routed netlist against the RTL | proved equal | proved equal | `make pnr` (`make pnr-equiv` alone) |
| Pulse gate, `dl_eop_i[n]` to `ps_pwm_o[n]` | one AOI21 cell on every phase; after layout the same cell between the port buffers | one cell | `make pulse-gate`, `make pnr` |
| Pulse gate delay after layout, port buffers and wires included | 65.3 to 70.0 ps at the slow corner (latest path of each phase), 29.9 to 31.3 ps at the fast corner (earliest) | | `make pnr` |
| Launch path less PWM-rise path of each phase after layout, clock tree included | -23.0 to -3.6 ps at the slow corner, -11.4 to -6.5 ps at the fast corner; worst spread between the corners 11.6 ps (0.074 fine LSB) | within -30 to 0 ps at both corners | `make pnr` |
| On-time term between the corners, that spread plus the pulse gate's (latest paths) | 38.2 ps (0.244 fine LSB) worst of the eight phases | | `make pnr` |
| Synthesized and routed netlists in `top_coarse_600k` and `top_rand_init` | both pass on both netlists, with every check of the bench and the reference model | one top-level test passes | `make gate-test`, and with `GATE_NETLIST` set to the routed netlist |
| Synthesized and routed netlists from unknown state | every output at its specified reset value while in reset, and every output known for 400 cycles after release, on both netlists | every control output known | `make gate-reset`, and with `GATE_NETLIST` set to the routed netlist |

Boost against BOOST_CFG.EN at 0, undershoot and overshoot in mV, with OFF at
half of ON, 8 phases at 0.8 V, the steps 20 A to 140 A at 1 A/ns and the
ramps 120 A over 1 us and 5 us at 600 kHz. It is measured by `make test`
(`top_boost_sweep_step_300k`, `_600k`, `_1m5`, `top_boost_sweep_ramp_1us`,
`_5us`), which fails a run whose undershoot or overshoot is more than 2 mV
above the EN 0 run, or a ramp whose undershoot at ON 10 mV is not cut to two
thirds of it.

| Case | EN 0 | ON 10 mV | ON 20 mV | ON 30 mV | ON 40 mV | ON 50 mV |
|---|---|---|---|---|---|---|
| Step, 300 kHz | 42.21 / 10.34 | 41.97 / 9.64 | 42.21 / 10.34 | 42.21 / 10.34 | 42.21 / 10.34 | 42.21 / 10.34 |
| Step, 600 kHz | 41.73 / 12.19 | 41.72 / 0.97 | 41.72 / 0.95 | 41.73 / 12.19 | 41.73 / 12.19 | 41.73 / 12.19 |
| Step, 1.5 MHz | 40.80 / 12.23 | 40.80 / 12.23 | 40.80 / 12.23 | 40.80 / 12.23 | 40.80 / 12.23 | 40.80 / 12.23 |
| Ramp over 1 us | 38.93 / 12.39 | 18.89 / 9.39 | 36.90 / 0.75 | 34.42 / 2.30 | 38.93 / 12.39 | 38.93 / 12.39 |
| Ramp over 5 us | 30.38 / 11.70 | 13.32 / 11.47 | 21.27 / 6.26 | 30.38 / 7.73 | 30.38 / 11.70 | 30.38 / 11.70 |

Where a cell equals the EN 0 run, boost did not set: the loop saturated
before the error passed ON, or the error never reached it. Release 1.0 gave
52.7, 36.1, 36.1 and 36.0 mV overshoot on the 300 kHz step at ON 10 to 40 mV.

The bench's plant is eight 150 nH phases with 1.3 mOhm each, a 3 mF output
bank with 0.3 mOhm ESR, 12 V in and a 60 A load unless a test says otherwise.
The loop registers are at their reset values in every figure above, except
BOOST_CFG in the boost rows, and the boost runs that step 17 us after power
good, or 137 us after it with shedding, start with REF_CFG.SS_STEP at 20.

## Known issues

Each item is also in `dv/tests/known_issues.txt` where a test shows it.

- The on-time accuracy of 1 fine LSB is missed with one characterized
  insertion offset. Nothing in the design measures a line's insertion delay,
  so a fine pulse is off by its line's insertion gap (the insertion delay
  less INS_OFFSET x 156.25 ps) plus the error of the taps and their
  calibration. The bench's lines spread and drift their 625 ps insertion
  delay with their taps. With INS_OFFSET at 4 (625 ps) on every phase and
  35 % process spread, the worst error is 1.058 to 1.590 fine LSB over
  seeds 1 to 6, of which 0.127 to 0.227 fine LSB lies beyond the insertion
  gap (`top_startup_seed1` to `6`). With INS_OFFSET from each line's own
  insertion delay at 25 C, rounded to a whole LSB, seed 1 gives 0.489 fine
  LSB (`top_startup_ins_matched_seed1`), the 25 C to 105 C ramps over 2 ms
  give 0.529 fine LSB (`top_drift_25_105`, `top_drift_phase_out`), and the
  ramp over 1 ms with VID changes gives 1.255 fine LSB, 0.678 of it beyond
  the insertion gap (`top_drift_vid_ramp`). The accuracy therefore holds
  only with INS_OFFSET within about 0.7 fine LSB of each line's insertion
  delay across temperature, which needs a per-line characterization and a
  slower ramp than that test's. Every other test that is not about this
  accuracy runs with INS_OFFSET from each line's insertion delay
  (`--ins-offset-per-line`).
- The window of 30 ps on the difference of each phase's launch path and
  PWM-rise path is checked by the layout report (`syn/pnr_report.py`), not
  by the router's timer, which accepts the data checks of the constraints
  but reports no path for them, so timing repair never acts on the skew.
  The window held in the layout of this release (worst skew spread between
  the corners 11.6 ps) on the grouping of each phase's pins and on the
  structure of the two paths. The pulse gate alone spreads by 33.2 to 36.1 ps
  between the corners, and the launch and PWM-rise paths only partly offset
  it, which no constraint guarantees.
- `recov_shed_boost_in_pulse` fails its rail window by 61.6 mV above the
  reference. The test forces boost by setting BOOST_CFG.ON to 0 for about 20
  cycles at a constant 60 A load at 300 kHz, which starts every pickable
  phase at once. Eight pulses of 222 ns add about 16.6 A to each inductor,
  and the currents fall back at only 5.3 A/us per phase, which leaves about
  0.22 mC beyond what the load draws, or 74 mV on the 3 mF bank. No
  controller can take that charge back out, so the window cannot be held
  for this stimulus. Its take-out checks pass, and the same stimulus without
  the boost (`recov_shed_in_pulse`) keeps the rail within 8.3 mV.
- `recov_shed_boost_step_in_pulse` places a real 120 A load step at the start
  of phase 7's pulse at 300 kHz, so that boost starts inside the pulse in
  which the shed lands. The shed is cancelled as it must be. The step puts
  36 mV across the 0.3 mOhm ESR within 120 ns, before any error sample can
  act, and the rail falls 39.0 mV, so no controller can hold the 20 mV
  window for this step. The rail then rises 10.1 mV above the reference
  (10.9 mV when the same command is run with BOOST_CFG.EN at 0). The cycle
  of dips and overshoots that release 1.0 showed here is gone: the rail trace
  of the same command (`--rail-csv`) stays within 8 mV from 13.0 us after
  the step, which the test itself does not score. The test sets BOOST_CFG.ON
  to 12.5 mV, because at 15 mV boost no longer sets before the pulse-done
  with the bench's present delay lines, and the case does not arise.
- A held background retry is dropped when the rail enters OFF or LATCHED,
  and a retry held in OFF is dropped when the rail leaves OFF. The phase then
  stays coarse-only until its line next passes, which the startup
  calibration of the next start from OFF gives it. A hiccup or a
  shutdown keeps the retry. A line that gives up during a hiccup or a
  shutdown stays coarse-only after the restart, as it does without one.
- The recovery runs through a hiccup or a shutdown (`recov_stop_hiccup`,
  `recov_stop_hiccup_restart`, `recov_stop_shutdown`) do not score the rail
  window, the stage-enable falls, the on-time or the gaps between
  coarse-only pulses while power good is low, nor the on-time of pulses that
  start less than one switching period before power good falls. The rail is
  scored again from the moment power good returns. The runs do not check by
  themselves that a retry was held when the rail stopped. Their logs show it
  for the present design: the hiccup at 410 us comes between the first
  failure (402 us) and the first retry (416 us), and the shutdown at 420 us
  while the second retry is held.
- The bracket check has no margin for drift during an attempt (see Drift
  during an attempt in the specification). The drift test logs one bracket
  failure at startup, whose retry passes.
- The six equivalent mutants (m002, m003, m004, m007, m009 and m011) are
  proved with every clock taken as the core clock, with the asynchronous
  resets modelled at clock edges, and for the default parameters only. Four
  of them are proved on the top level with the instances outside their scope
  cut at their ports (see Scopes in Mutant equivalence).
- `top_log_wrap` places its causes next to the 256 us steps of the
  timestamp with waits, and fails unless at least one of its three starts
  has its first failures stamped in the last microsecond before its step
  and followed by an entry after it. The stamps do not show whether that
  entry was written to the log after the step, which the placement aims at
  but the test cannot see.
- The reference model predicts the protection responses and the restart
  count, but not the cause log's timing or the end of calibration, and it
  scores add and shed decisions within windows of 4,000 and 8,000 cycles
  rather than to the cycle, so it cannot check that a shed cancel restarts a
  dwell of 11 us or less. It does not model a RAIL_EN clear that meets a
  protection response in one cycle, takes the strongest response when two
  conditions with different responses rise in one cycle, and accepts the
  restart counter's clear after WAIT_US in REGULATE within one tick. It
  follows line readiness, the shed mark and the exact pulse-done of a
  draining phase from the ports, and reports every resynchronization. The
  fallback, recovery and take-out sequences are checked by the bench's
  `recover` and `corner` commands from the specification, and the protection
  responses by its `protect` command.
- The reference model judges CAL_STATUS.DONE from what follows a read: a
  DONE 0 with no line busy must be followed by a ring start (the retry) or a
  rail drop within 8,400 cycles, or come within 16 cycles of a ring stop. It
  cannot see the fault manager's answer, so any ring stop opens that
  16-cycle allowance, and it treats a replica ring start as a retry, since
  the replica's ring also runs while it tracks.
- The proof that no phase gets two boost starts in one boost interval
  (`boost_once` in the pending trigger proof) holds by k-induction, but no
  task of `make formal` reaches a second start under one boost. A bounded
  search on a copy with the earlier rule, outside CI, found the violation at
  step 8.
- A shutdown on overvoltage lasts until the output has fallen below
  OV_CFG.THRESHOLD, about 220 us in `top_prot_ov_shutdown`, because the
  reference code is 0 in FAULT_OFF and the error is then minus the output.
  A shutdown on undervoltage or overcurrent restarts after
  HICCUP_CFG.WAIT_US, because both conditions clear as soon as the stages
  are off. Both follow the specification's rules.
- A shutdown condition that is seen clear once in FAULT_OFF counts as
  cleared even if it rises again before the off time ends. The rail then
  restarts, and the condition is answered again when the rail enters
  SOFTSTART and counts against the restart bound.
- The persistent undervoltage of `top_prot_uv_restart_bound` is a load that
  steps again 5 us after each power good, not a standing short, because the
  bench's plant has no short to ground.
- The valley current limit acts on the latest corrected current sample of
  each phase, not on a sample taken at the valley, so a LIMIT or EN change
  acts at each phase's next sample set, and a sample taken near the peak can
  hold a start for up to one set (80 ns). A current sense that reads high
  holds its phase's starts through the valley flag, so that phase stops
  switching without reaching the overcurrent response and without a cause.
- On release 1.0 only one of the four R40 runs (`top_boost_r40_on10`, ON
  10 mV) ended in the phase overcurrent hiccup; the other three passed there
  too. With the boost rule of R41 that run passes with the valley limit off
  as well, so the tests show the boost and shed fixes more than the limit.
- No test shows the rule that a loop saturated outside REGULATE does not
  disarm boost changing a result, and the rise-under-boost disarm is reached
  by one test (`top_boost_rise_disarm`), whose step is placed to reach it.
- The ramp's cut of the undershoot by a third is met at ON 10 mV, the setting
  of release 1.0's ramp figures. At ON 20 mV and above the ramps set boost
  later or not at all, and the cut is smaller (see the boost table).
- The layout slack figures are timed on wires extracted from the routed
  layout with the PDK's one set of extraction rules, which serves both
  corners, so the RC spread between the corners is not modelled. The layout
  is checked by the router's own DRC only. No other DRC deck and no LVS have
  been run on it.
- The routed netlist is proved equal to the RTL with registers matched freely
  and the glitch rule off, because the design has ten clocks. Glitches on
  clocks and resets and the ring clock crossings are therefore not checked by
  the proof. They rest on the synchronizers of the RTL and the bounds in the
  constraints.
- `make gate-test` and `make gate-reset` run a netlist with the PDK's cell
  models and no cell timing. No simulation with back-annotated delays has
  been run. `make gate-reset` holds every input low and the ring clocks
  stopped, so it shows reset behaviour only, with no APB traffic and the rail
  off.
- At the fast corner the layout's timer sets aside the unconditional A to Y
  arc that the fast library gives the XOR2 and XNOR2 cells beside their
  conditional arcs, because the slow library, to which the netlist is linked,
  has no such arc. The conditional arcs, which both libraries share, are
  timed.
- The layout report check (`syn/pnr_report.py`) has only seen reports with no
  router DRC violation. It counts lines that begin with `violation type:` and
  fails on any other line that it does not understand.
- `make pnr`, `make pulse-gate`, `make gate-test` and `make gate-reset` are not
  part of CI.
- The interleave and current-share limits in the bench are bench figures,
  because the requirements give none.

## Droop and power controller

Murter-DPC (`mrt_dpc_top`) is a processor droop-response and power-capping
controller for up to four voltage domains, a block of its own beside the buck
controller. It shares only the synchronizer wrappers with `mrt_top`, and it
builds, lints and tests without it. Its ports and registers are specified in
`doc/dpc_interface.rst`, its file list is `rtl/mrt_dpc.f`, and software sees
it through `sw/mrt_dpc_regs.h` (generated from `sw/mrt_dpc_regs.csv` by
`sw/gen_regs_header.py`). The ID register reads 0x44500101.

```
  die voltage, reference                          telemetry V, I
          |                                              |
   +------v-------+  judge   +-------------+      +------v-------+  averages  +-------------+
   | mrt_dpc_sense|--------->|mrt_dpc_droop|      |mrt_dpc_power |----------->|mrt_dpc_limit|--> cap, update
   | deficit,     |          | levels,     |      | V x I, energy|            | PI engine,  |
   | slope, lost  |          | events      |      | trips, stale |            | caps, floor |
   +------+-------+          +------+------+      +--+-------+---+            +------+------+
          | health                  | level          | trips | stale                 | floor
          |                  +------v-----------------v-------v----------------------v------+
          +----------------->|                     mrt_dpc_throttle                         |--> throttle level,
                             |      action map, hold and release, PROCHOT minimum time      |    boost, PROCHOT
                             +--------------------------------------------------------------+
   APB4 <-> mrt_dpc_regs (shadow groups, counters, energy copy, time base) <-> mrt_dpc_log (16 entries) --> irq
```

The meter's corrected current also feeds the load-line term of the sense
unit, and every unit sends its events to the log.

Features:

- Fast path per domain, one sample per cycle: sample offset, reference from
  the port or a register, load-line correction from the telemetry current (or
  a programmed stale current while the telemetry is lost), deficit, three
  levels with thresholds, filters and hysteresis, a slope trip over 1, 2, 4
  or 8 samples, reference-step blanking, a sense-lost watchdog and stuck-code
  detection. The throttle level changes at the port four cycles after the
  sample.
- Droop events with start time, peak level, deepest deficit and duration,
  merged within a programmed time, and per-level trip and residency counters.
- Throttle arbiter per domain: action map (level, boost, PROCHOT), package
  power and domain current trips, software force, stale and blind levels,
  hold and one-level-per-interval release, PROCHOT with a minimum time.
- Power meter: telemetry offset and gain, V x I per domain, package sum, a
  64-bit energy counter and running averages (package long and short
  windows, domain currents) updated at a microsecond tick by a shared engine,
  instant trips, a telemetry-lost watchdog with programmed stale power, and
  reads that are never torn.
- Limiter: one five-stage PI engine shared by two package loops and one
  current loop per domain, anti-windup against each loop's applied value,
  per-domain cap as the minimum of the loops, a software maximum and a
  fail-safe cap, immediate decrease and rate-limited increase, floor
  detection with a PROCHOT request.
- APB4 registers with shadow groups applied at their safe points or by a
  forced commit, and a 16-entry event log with a drop count and an
  interrupt.
- `NumDomains` from 1 to 4; the one-domain and four-domain builds are both
  linted and tested.

`mrt_dpc_sim` is built by `make -f dv/dpc/sim/sim.mk` into
`build/dpc_sim/mrt_dpc_sim` and takes the commands that `dv/dpc/sim/README.rst`
describes, for example:

```
build/dpc_sim/mrt_dpc_sim droop
build/dpc_sim/mrt_dpc_sim cap --ratio 1.5
build/dpc_sim/mrt_dpc_sim fault --inject sense_stuck_high:domain=2@20us
build/dpc_sim/mrt_dpc_sim regs dv/dpc/tests/cases/dpc_levels.apb
build/dpc_sim/mrt_dpc_sim random --seed 3 --domains 1
```

Every run compares every output of the RTL with the reference model of
`dv/dpc/model` after every clock edge. `make test` runs the block's top-level
list (`dv/dpc/tests/tests.txt`) and its unit benches (`dv/dpc/tb/`) with the
buck controller's lists, `make lint` and `make elab` cover both of its
builds, and `make synth-dpc` synthesizes it at 400 MHz.

### Measured results

Every figure below was measured on this machine by the make target named
with it, against the requirements' and the plan's figures where they give
one. The bench's plant, loop gains and load are those of
`dv/dpc/sim/README.rst`.

| Figure | Measured | Target | Measured by |
|---|---|---|---|
| Fast sample to throttle level at the port | 4 cycles, four and one domains | 4 cycles | `make test` (`dpc_droop`, `dpc_droop_d1`) |
| Telemetry sample over an instant limit to throttle and PROCHOT | 5 cycles for a domain current, 7 cycles for package power | 10 cycles | `make test` (`dpc_cap_120`) |
| Droop on a 20 A to 120 A step, response on and off | deepest droop 81.7 mV against 126.1 mV, first droop 61.4 mV against 70.4 mV, current overshoot none (-21.4 % of the step) against 19.4 % | | `make test` (`dpc_droop`) |
| Package power at 120 % of its long-window limit | average -0.02 % of the limit in steady state, overshoot of the average +2.19 %, largest cap swing 1 code | within 2 %, at most 5 %, at most 2 codes | `make test` (`dpc_cap_120`) |
| Package power at 150 % of its long-window limit | -0.03 %, +3.04 %, 0 codes | within 2 %, at most 5 %, at most 2 codes | `make test` (`dpc_cap_150`) |
| One domain at 120 % | -0.03 %, +2.13 %, 1 code | within 2 %, at most 5 %, at most 2 codes | `make test` (`dpc_cap_d1`) |
| One domain current-limited while the package loops bind the others | average +1.05 %, overshoot +3.44 %, no windup on release | | `make test` (`dpc_cur_limited`) |
| Energy counter over a run | equal to the reference model at every read, within 0.04 % of the sum formed from the telemetry at the ports | exact | `make test` (`dpc_cap_*`, `dpc_energy_carry`) |
| Torn energy reads | none in 2,113 low-then-high reads placed at every phase of the update, across 31 carries into the high word | none | `make test` (`dpc_energy_carry`) |
| Synthesis at 2.5 ns, slow corner, four domains | 51,419 cells, 7,900 um2; worst slack before layout +54 ps on the core clock, +285 ps in the synthesis tool's layout estimate | no negative slack | `make synth-dpc` |
| Test plan cover points of this block | 102 of 102 hit, none waived; lines 96.96 % and branches 94.81 % of its RTL in a coverage run of its own test lists alone (the figure for both blocks together is in the buck controller's table) | every point hit or waived with a reason, 90 % | `make coverage` |
| Proofs of the throttle hold and release, the event log, the caps and raise limit, and the shadow commit | every property proved, unbounded (k-induction at depths 1 to 3 with lemmas, at one or two domains); each also run as concurrent SVA in `mrt_dpc_sim` and in the team's simulator | | `make formal`, `make simcheck` |
| Layout of the whole four-domain block, 2.5 ns core clock, slow (WC) and fast (BC) corners | every net routed, no router DRC violation; worst setup slack +421.5 ps (WC) and +1,267.7 ps (BC), worst hold slack +67.6 ps (WC) and +31.2 ps (BC); 58,956 cells without fill, 8,417.5 um2 at 48.1 % utilization | every net routed, no DRC violation, no negative slack | `make pnr-dpc` |
| Routed netlist against the RTL | proved equal | proved equal | `make pnr-dpc` |
| Synthesized and routed netlists in `dpc_droop`, `dpc_cap_120` and `dpc_rand_init_random` | all pass against the reference model | one top-level test passes | `make gate-test-dpc` |
| Synthesized and routed netlists from unknown state | every output at its reset value in reset, every output known for 3,000 cycles after release, and a droop on domain 0 raises its throttle level | every control output known | `make gate-reset-dpc` |
| Mutants of its seven units (30 rows, m031 to m060, deliberate test bugs) | 27 killed (m036, m037, m053 and m057 by checks that the state is clear in reset), m041 proved equivalent by eqy, unbounded, at the throttle arbiter's ports, m032 and m059 waived as equivalent by reasoning (see Known issues) | every one killed or proved equivalent, two waived at most | `make mutants` |

### Known issues

Each item is also in `dv/dpc/tests/known_issues.txt` where a test shows it.
That list is empty at present: every test of the block passes.

- The routed netlist is proved equal to the RTL with the equivalence
  checker's control rule off, as for the buck controller, because with the
  rule on the proof finds no partner for the reset synchronizer's output
  flop and gives no answer. Glitches on the clock and the resets are
  therefore not checked by the proof.
- The limiter proof covers the cap bounds, the raise limit and the cycle in
  which a cap changes, not the loop arithmetic, the package cap, the
  anti-windup or the floor request. The commit proof does not cover the
  decoding of COMMIT and FORCE_COMMIT or the reset values of the live copies.
  The throttle proof runs at two domains and the log proof at one.
- The cover point `lim_cap_raise_limited` is hit when a cap rises by exactly
  RAISE_STEP, which it cannot tell apart from a loop whose output happens to
  equal that value. The unit benches do not bind the cover modules, and the
  fast-path bench is not built with coverage, so only `mrt_dpc_sim` tests
  count towards the points and only the other benches towards lines.
- `make pnr-dpc`, `make gate-test-dpc` and `make gate-reset-dpc` each run the
  synthesis again, so two of them must not run at once. They are not part
  of CI.
- Mutant m032 is waived as equivalent by reasoning, not proved. The count
  that it changes is written only while the sense is lost or stuck, is read
  as 0 in that state, and is reloaded by the valid sample that ends it, so
  the change never reaches an output. eqy's k-induction at the sense unit
  found no proof, because the states that tell the two apart are unreachable
  only over the sense timeout.
- Mutant m059 is waived as equivalent by reasoning, not proved. It widens a
  zero extension inside a sum that is assigned to a result of the original
  width, so the extra zeros are cut off again. eqy's k-induction at the
  limiter did not finish within ten minutes.
- With the bench's thresholds of 20, 40 and 60 mV and a demand of 120 A,
  each one-level release of the throttle is a 30 A step whose droop reaches
  level 1 again, so the output keeps returning to level 1 while the load
  stays high (`dpc_droop`, the D2 cases). This follows from the settings and
  the plant, not from a fault, but the reset release settings do not let the
  output settle at that load.
- A loop whose own output rose by exactly RAISE_STEP in one control tick
  is given one step of headroom like a loop above its cap, so its cap can
  rise one further step at the next tick while its error stays positive.
- The unit testbenches of the fast path, the power meter, the limiter and
  the event log (`dv/dpc/tb/`) compare against models that were written
  with the RTL of each unit, so they are not independent of it. The
  top-level reference model (`dv/dpc/model`), written from the specification
  alone, is.
- The droop detector's section describes a forced close with no open event,
  which the registers never raise, because they raise a close only while an
  event is open.
- The event log takes about 11,000 cells of the block's 51,000, mostly its
  16 entries and the steering that writes up to 29 requests of one cycle.
- The register slave front end of `mrt_dpc_sim` repeats the buck bench's.
  The APB master, the report and the random source are shared by both
  benches from `dv/common/`.
