Murter-COT interface specification
==================================

Murter-COT is an eight-phase digital constant-on-time controller for a buck
rail. An error ADC feeds a PID compensator whose output is compared every core
cycle against a synthetic ramp. Each crossing is a trigger, and the triggers
are handed to the active phases in rotation. Every trigger becomes one pulse
of Ton = Vref / Vin x Tsw, counted in 2.5 ns core cycles and finished on one
of the 16 taps of the phase's delay line, which gives 156.25 ps resolution.
The delay lines sit outside the block. The calibration engine trims each line
against a reference counter, and a ninth line, the replica, tracks drift in
the background. The fault manager logs every cause, decides retries and
fallbacks, and runs the rail's protection.

The droop and power controller, a block of its own in the same repository,
is specified in the Murter-DPC interface specification.

This document gives what is seen at the ports and registers. A transaction
model written from it predicts every trigger, every pulse and every cause
code. Throughout, *edge n* is a rising edge of ``clk_i``, a value *registered
at edge n* is visible in *cycle n*, the cycle that follows edge n, and an
input *sampled at edge n* is the value it holds in cycle n-1.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Effect when 0
   * - ``ENABLE_TRACKING``
     - 1
     - No replica logic. ``dl_ring_en_o[8]`` is held low and ``dl_trim_o[8]``
       at 32. No replica cause is raised and no background delta is applied.
   * - ``ENABLE_SHEDDING``
     - 1
     - No add or shed. Every enabled phase stays active while the rail runs.

Clocks and reset
----------------

``clk_i`` is the core clock, 400 MHz nominal. Every register, the APB slave
and every output except ``ps_pwm_o`` are synchronous to it. Each
``dl_ring_clk_i[n]`` is asynchronous, up to 400 MHz, and runs only while the
matching ``dl_ring_en_o[n]`` is high.

``rst_ni`` is asserted asynchronously and released synchronously through a
two-flop reset synchronizer, so the core domain leaves reset on the second
``clk_i`` edge after ``rst_ni`` rises. Each ring domain has its own
synchronizer clocked by its ring clock. A ring domain whose ring is stopped
stays in reset, which is harmless because the core only uses differences of
its count. The ring domains have no reset input of their own.

While the core domain is in reset:

* ``ps_pwm_o``, ``dl_launch_o``, ``dl_ring_en_o`` and ``ps_en_o`` are low,
  ``dl_trim_o`` is 32 on every line and ``dl_tap_o`` is 0;
* ``dac_ref_code_o`` is 0, ``pgood_o``, ``fault_alert_o`` and ``irq_o`` are
  low;
* ``apb_pready_o`` is low, so no APB transfer completes, and
  ``apb_prdata_o`` and ``apb_pslverr_o`` are 0;
* every sample input is ignored.

Every register then holds its reset value. An APB transfer whose setup phase
falls in the first cycle after release completes normally, with the same
timing as any other.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 24 8 8 60

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk_i``
     - in
     - 1
     - Core clock, also PCLK
   * - ``rst_ni``
     - in
     - 1
     - Reset, active low, asynchronous assertion
   * - ``apb_psel_i``, ``apb_penable_i``, ``apb_pwrite_i``
     - in
     - 1
     - APB4 control
   * - ``apb_paddr_i``
     - in
     - 12
     - Byte address, word aligned
   * - ``apb_pwdata_i``, ``apb_prdata_o``
     - in, out
     - 32
     - Write and read data
   * - ``apb_pstrb_i``
     - in
     - 4
     - Byte strobes for writes
   * - ``apb_pprot_i``
     - in
     - 3
     - Ignored
   * - ``apb_pready_o``, ``apb_pslverr_o``
     - out
     - 1
     - Transfer completion and error
   * - ``adc_err_valid_i``
     - in
     - 1
     - One cycle per error sample, nominally every 16 cycles (25 MSPS), never
       in two consecutive cycles
   * - ``adc_err_sample_i``
     - in
     - 10
     - Signed, DAC minus Vout, 0.5 mV per LSB
   * - ``isns_valid_i``
     - in
     - 1
     - One cycle per current-sense set, nominally every 32 cycles (12.5 MSPS).
       A set less than 27 cycles after the last accepted one is ignored.
   * - ``isns_sample_i``
     - in
     - 8 x 10
     - Unsigned phase currents, nominally 0.1 A per LSB with zero at code 128
   * - ``vin_valid_i``, ``vin_sample_i``
     - in
     - 1, 12
     - Input voltage, unsigned, 4 mV per LSB, samples at least 6 cycles apart
   * - ``temp_valid_i``, ``temp_sample_i``
     - in
     - 1, 12
     - Die temperature, signed, 0.125 C per LSB
   * - ``dac_ref_code_o``
     - out
     - 12
     - Reference DAC code, 0.5 mV per LSB
   * - ``ps_pwm_o``
     - out
     - 8
     - High-side on request per phase
   * - ``ps_en_o``
     - out
     - 8
     - Power-stage enable per phase; low tri-states both switches
   * - ``dl_trim_o``
     - out
     - 9 x 6
     - Trim per line, index 8 is the replica; a higher code is a longer delay
   * - ``dl_tap_o``
     - out
     - 8 x 4
     - Tap select per phase line
   * - ``dl_launch_o``
     - out
     - 8
     - Launch per phase line
   * - ``dl_eop_i``
     - in
     - 8
     - End of pulse per phase line, asynchronous
   * - ``dl_ring_en_o``
     - out
     - 9
     - Ring-oscillator mode per line
   * - ``dl_ring_clk_i``
     - in
     - 9
     - Ring clock per line, asynchronous
   * - ``pgood_o``
     - out
     - 1
     - Power good
   * - ``fault_alert_o``
     - out
     - 1
     - High while the rail is in a fault state or the cause log is not empty
   * - ``irq_o``
     - out
     - 1
     - Interrupt, high while any enabled IRQ_STATUS bit is set

Every output except ``ps_pwm_o`` comes straight from a flop. ``ps_pwm_o[p]``
is formed by the pulse gate as ``pulse & ~(eop & armed)``, so its falling edge
in fine mode follows ``dl_eop_i[p]`` without a clock. Measured from the same
clock edge, the rise of ``dl_launch_o[p]`` comes 0 to 30 ps before the rise of
``ps_pwm_o[p]`` at every corner, so this skew moves a fine on-time by less than
0.2 fine LSB between corners.

Register interface
------------------

Transfers
~~~~~~~~~

The slave is APB4 with one wait state. ``apb_pready_o`` is low in the first
access cycle (``psel`` and ``penable`` high) and high in the second, so every
transfer takes a setup cycle and two access cycles. Read data and
``apb_pslverr_o`` are valid with ``apb_pready_o``. Writes take effect at the
edge that ends the transfer. ``apb_pprot_i`` is ignored.

``apb_pslverr_o`` is raised, and the transfer has no effect, for an address
that is not in the map, an address that is not word aligned, and a write to a
read-only register. Writes use ``apb_pstrb_i``: a byte lane whose strobe is low
keeps its old value, and a command bit acts only if its lane is enabled.
Reserved bits read as 0 and ignore writes.

Shadow registers and commit
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Configuration writes land in shadow registers, and a read returns the shadow.
Writing 1 to ``CTRL.COMMIT`` marks the four shadow groups pending. Each
pending group copies its shadow into the live copy that the logic uses in the
first cycle after the commit write in which its safe point holds, and then is
no longer pending. ``STATUS.COMMIT_PENDING`` is high while any group is
pending, and ``IRQ_STATUS.COMMIT_DONE`` sets when the last one applies.

.. list-table::
   :header-rows: 1

   * - Group
     - Registers
     - Safe point
   * - Loop
     - PID_KP, PID_KI, PID_KD, PID_INT_LIMIT, BOOST_CFG, RAMP1_CFG, RAMP2_CFG,
       RAMP2_FLOOR
     - a cycle with ``adc_err_valid_i`` high, or the rail not in SOFTSTART or
       REGULATE
   * - Timing
     - TSW, PULSE_CFG, PHASE_EN, INS_OFFSET_LO, INS_OFFSET_HI
     - a cycle with no pending trigger, no trigger and no start, a cycle in
       which no phase is in take-out state IN and none enters IN at the next
       edge, or the rail not in SOFTSTART or REGULATE
   * - Current sense
     - ISNS_CAL[0..7], SHARE_CFG
     - a cycle with ``isns_valid_i`` high and no set in flight, or no active
       phase and no set in flight
   * - Limits
     - OV_CFG, UV_CFG, OC_PHASE_CFG, OC_TOTAL_CFG, OT_CFG, HICCUP_CFG,
       SHED_CFG, SHED_DWELL, ILIM_CFG
     - every cycle

The other writable registers act directly.

Register map
~~~~~~~~~~~~

Access: RW read-write, RO read-only, W1 write 1 to act (reads 0), W1C write 1
to clear, WO write-only (reads 0). Addresses are byte offsets.

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 34 12 20

   * - Offset
     - Register
     - Access
     - Field (bits)
     - Reset
     - Note
   * - 0x000
     - ID
     - RO
     - MINOR (7:0), MAJOR (15:8), DESIGN (31:16)
     - 0x4D520101
     - release 1.1
   * - 0x004
     - CTRL
     - RW
     - RAIL_EN (0) RW, COMMIT (1) W1, FAULT_CLEAR (2) W1
     - 0
     - direct
   * - 0x008
     - STATUS
     - RO
     - RAIL_STATE (2:0), PGOOD (3), COMMIT_PENDING (4), BOOST (5), ALERT (6),
       CAL_DONE (7), HICCUP_COUNT (11:8), BOOST_ARMED (12)
     - 0, BOOST_ARMED 1
     - CAL_DONE is 1 from the end of the startup calibration until the rail
       next enters OFF
   * - 0x00C
     - IRQ_STATUS
     - W1C
     - FAULT (0), PGOOD_RISE (1), PGOOD_FALL (2), COMMIT_DONE (3),
       CAL_DONE (4), LOG_DROP (5)
     - 0
     - CAL_DONE sets once for each startup calibration
   * - 0x010
     - IRQ_ENABLE
     - RW
     - same bits as IRQ_STATUS
     - 0
     - direct
   * - 0x020
     - VBOOT
     - RW
     - CODE (11:0)
     - 1600
     - direct, 0.80 V
   * - 0x024
     - VID_TARGET
     - RW
     - CODE (11:0)
     - 1600
     - direct
   * - 0x028
     - REF_CFG
     - RW
     - SS_STEP (7:0), SLEW_STEP (15:8), TICK_DIV (24:16)
     - 10, 20, 399
     - direct
   * - 0x02C
     - REF_STATUS
     - RO
     - CODE (11:0), RAMPING (16), SS_DONE (17)
     - 0
     -
   * - 0x040
     - PID_KP
     - RW
     - KP (15:0)
     - 1024
     - loop
   * - 0x044
     - PID_KI
     - RW
     - KI (15:0)
     - 4
     - loop
   * - 0x048
     - PID_KD
     - RW
     - KD (15:0)
     - 0
     - loop
   * - 0x04C
     - PID_INT_LIMIT
     - RW
     - LIMIT (15:0)
     - 4096
     - loop
   * - 0x050
     - BOOST_CFG
     - RW
     - ON (8:0), SETTLE (15:9), OFF (24:16), EN (31)
     - 100, 0, 60, 1
     - loop
   * - 0x054
     - RAMP1_CFG
     - RW
     - GAIN (15:0), LEAK (19:16)
     - 21, 10
     - loop
   * - 0x058
     - RAMP2_CFG
     - RW
     - START (15:0, signed), SLOPE (31:16)
     - 40, 128
     - loop
   * - 0x05C
     - RAMP2_FLOOR
     - RW
     - FLOOR (15:0, signed)
     - -40
     - loop
   * - 0x060
     - TSW
     - RW
     - PERIOD (15:0), core cycles with 5 fraction bits
     - 21333
     - timing, 600 kHz
   * - 0x064
     - PULSE_CFG
     - RW
     - MIN_OFF (7:0), MIN_ON (24:16)
     - 20, 8
     - timing, cycles
   * - 0x068
     - PHASE_EN
     - RW
     - MASK (7:0)
     - 0xFF
     - timing, can change while the rail runs
   * - 0x06C
     - INS_OFFSET_LO
     - RW
     - P0 (4:0), P1 (12:8), P2 (20:16), P3 (28:24)
     - 0
     - timing, fine LSBs
   * - 0x070
     - INS_OFFSET_HI
     - RW
     - P4 (4:0), P5 (12:8), P6 (20:16), P7 (28:24)
     - 0
     - timing, fine LSBs
   * - 0x074
     - TON_STATUS
     - RO
     - BASE_TON (12:0), VIN_AVG (27:16)
     - 0, 3000
     -
   * - 0x080
     - OV_CFG
     - RW
     - THRESHOLD (8:0), COUNT (19:16), RESPONSE (25:24)
     - 200, 4, latch
     - limits
   * - 0x084
     - UV_CFG
     - RW
     - THRESHOLD (8:0), COUNT (19:16), RESPONSE (25:24)
     - 200, 4, hiccup
     - limits
   * - 0x088
     - OC_PHASE_CFG
     - RW
     - LIMIT (11:0), COUNT (19:16), RESPONSE (25:24)
     - 400, 8, hiccup
     - limits, 0.1 A
   * - 0x08C
     - OC_TOTAL_CFG
     - RW
     - LIMIT (15:0), COUNT (19:16), RESPONSE (25:24)
     - 3000, 8, hiccup
     - limits, 0.1 A
   * - 0x090
     - OT_CFG
     - RW
     - LIMIT (11:0), HYSTERESIS (23:12), RESPONSE (25:24)
     - 960, 80, shutdown
     - limits, 0.125 C
   * - 0x094
     - HICCUP_CFG
     - RW
     - WAIT_US (15:0), MAX (19:16)
     - 200, 3
     - limits
   * - 0x098
     - SHED_CFG
     - RW
     - SHED_THRESHOLD (15:0), ADD_THRESHOLD (31:16)
     - 50, 100
     - limits, 0.1 A per phase
   * - 0x09C
     - SHED_DWELL
     - RW
     - DWELL_US (15:0), MIN_PHASES (19:16), EN (24)
     - 50, 2, 0
     - limits
   * - 0x0A0 + 4n
     - ISNS_CAL[n]
     - RW
     - OFFSET (9:0), GAIN (27:16)
     - 128, 2048
     - current sense, n = 0..7
   * - 0x0C0
     - SHARE_CFG
     - RW
     - GAIN (7:0), CLAMP (12:8), FILTER (19:16)
     - 16, 8, 6
     - current sense
   * - 0x0C4
     - ILIM_CFG
     - RW
     - LIMIT (11:0), EN (31)
     - 250, 0
     - limits, 0.1 A
   * - 0x100
     - CAL_CTRL
     - RW
     - PHASES (8:0) RW, START (16) W1
     - 0
     - direct, bit 8 is the replica
   * - 0x104
     - CAL_STATUS
     - RO
     - BUSY (8:0), DONE (15), SKIPPED (24:16)
     - 0
     -
   * - 0x108
     - CAL_RESULT
     - RO
     - PASSED (8:0), FAILED (24:16)
     - 0
     -
   * - 0x10C
     - CAL_CFG
     - RW
     - STALL_LIMIT (7:0), GLITCH_TOL (11:8), TRACK_THRESHOLD (23:16),
       DRIFT_BOUND (29:24)
     - 64, 4, 16, 8
     - direct
   * - 0x110
     - CAL_TARGET
     - RW
     - TARGET (12:0), BRACKET_LIMIT (23:16)
     - 2048, 24
     - direct
   * - 0x114
     - CAL_LIMITS
     - RW
     - MIN_COUNT (12:0), MAX_COUNT (28:16)
     - 1024, 4096
     - direct
   * - 0x120 + 4n
     - CAL_TABLE[n]
     - RO
     - CODE (5:0), CAUSE (11:8), RETRIES (13:12), PASSED (16), GAVE_UP (17)
     - 32, 0, 0, 0, 0
     - n = 0..8
   * - 0x150 + 4n
     - CAL_COUNT[n]
     - RO
     - COUNT_K (12:0), COUNT_K1 (28:16)
     - 0
     - n = 0..8
   * - 0x180
     - LOG_STATUS
     - RO
     - LEVEL (4:0), DROPPED (15:8)
     - 0
     -
   * - 0x184
     - LOG_TIME
     - RO
     - TIME_US (31:0) of the oldest entry
     - 0
     -
   * - 0x188
     - LOG_ENTRY
     - RO
     - SOURCE (1:0), INDEX (7:4), CAUSE (11:8), ACTION (14:12),
       REPEATS (23:16), VALID (31)
     - 0
     - oldest entry
   * - 0x18C
     - LOG_POP
     - WO
     - POP (0)
     - 0
     - removes the oldest entry
   * - 0x1A0
     - PHASE_STATE
     - RO
     - ACTIVE (7:0), FINE (15:8), READY (23:16), CALIBRATING (31:24)
     - 0, 0, 0xFF, 0
     - ACTIVE is ``ps_en_o``: IN or DRAIN while the rail runs, 0 otherwise.
       READY is each phase line's ready flag (see Trim hand-off), high from
       reset because an idle line is ready
   * - 0x1C0 + 4n
     - TEL_PHASE[n]
     - RO
     - CURRENT (11:0, signed), PEAK (27:16, signed)
     - 0
     - 0.1 A, n = 0..7
   * - 0x1E0
     - TEL_TOTAL
     - RO
     - CURRENT (15:0, signed), PEAK (31:16, signed)
     - 0
     - 0.1 A
   * - 0x1E4
     - TEL_VIN
     - RO
     - VIN (11:0)
     - 0
     - 4 mV
   * - 0x1E8
     - TEL_TEMP
     - RO
     - TEMP (11:0, signed), PEAK (27:16, signed)
     - 0
     - 0.125 C
   * - 0x1EC
     - TEL_PEAK_CLR
     - WO
     - CLEAR (0)
     - 0
     - clears every peak

ID.DESIGN reads 0x4D52 (the letters MR), and MAJOR and MINOR give the
release of the design, 1.1 for this one. Response codes are 0 latch, 1
shutdown, 2 hiccup and 3 log only. Rail states are 0 OFF, 1 CALIBRATE, 2
SOFTSTART, 3 REGULATE, 4 FAULT_OFF, 5 HICCUP_WAIT and 6 LATCHED. The C header
``sw/mrt_regs.h`` holds the same map.

STATUS.BOOST and STATUS.BOOST_ARMED show the voltage loop's boost and arming
state as registered at edge E0+1 of each sample (see Voltage loop, Boost).
IRQ_STATUS.PGOOD_RISE and PGOOD_FALL set one edge after ``pgood_o`` changes.
BOOST_ARMED is 1 after reset, because boost is armed from reset, and it
changes in every rail state. ILIM_CFG sets the valley current limit (see
Current sense). LIMIT is unsigned in 0.1 A, and EN at 0 turns the limit off.
The limit is off after reset, because the right LIMIT depends on the
inductor, the switching frequency and the number of phases in use.

Reference and rail sequencing
-----------------------------

The rail state machine runs in the fault manager.

.. list-table::
   :header-rows: 1

   * - State
     - Stages
     - Reference code
     - Leaves to
   * - OFF
     - disabled
     - 0
     - CALIBRATE when ``CTRL.RAIL_EN`` is 1
   * - CALIBRATE
     - disabled
     - 0
     - SOFTSTART once every enabled line and the replica has passed or failed
       its first attempt, at most 7 edges after the ring of the last first
       attempt falls. STATUS.CAL_DONE sets one edge before that entry and
       IRQ_STATUS.CAL_DONE at the entry edge.
   * - SOFTSTART
     - held off until the output is met, then enabled
     - rises by SS_STEP each microsecond tick up to VBOOT
     - REGULATE at the edge after the cycle in which the code reaches VBOOT
   * - REGULATE
     - enabled
     - slews by SLEW_STEP each tick towards VID_TARGET
     - fault states on a protection response
   * - FAULT_OFF
     - disabled
     - 0
     - SOFTSTART once the shutdown condition has cleared and the rail has
       been in FAULT_OFF for HICCUP_CFG.WAIT_US ticks
   * - HICCUP_WAIT
     - disabled
     - 0
     - SOFTSTART after HICCUP_CFG.WAIT_US
   * - LATCHED
     - disabled
     - 0
     - OFF on ``CTRL.FAULT_CLEAR``

``dac_ref_code_o`` takes the code of a new state one edge after the state, so
at a protection response it is 0 from edge F+2 (see Protection).

Clearing ``CTRL.RAIL_EN`` sends every state except LATCHED to OFF at once.
Power good (``pgood_o`` and ``STATUS.PGOOD``) is high exactly while the rail is
in REGULATE. Disabled stages have ``ps_en_o`` low and ``ps_pwm_o`` low, and a
pulse in progress is cut at the next edge when the stages are disabled.

The microsecond tick is one cycle in every TICK_DIV + 1. The divider counts
from 0 in the first cycle out of reset and gives a tick in the cycle after it
has reached TICK_DIV, so, counting that cycle as cycle 0, the first tick is in
cycle TICK_DIV + 1. Every entry to
SOFTSTART restarts the code at 0, and it becomes min(code + SS_STEP, VBOOT)
at each tick. ``REF_STATUS.SS_DONE`` rises in the cycle the code reaches
VBOOT and stays high until the rail leaves SOFTSTART and REGULATE. In
REGULATE the code becomes min(code + SLEW_STEP, target) or max(code -
SLEW_STEP, target) at each tick, and ``REF_STATUS.RAMPING`` is high while the
code differs from VID_TARGET. RAMPING is low in every other state. A write to VID_TARGET during a slew redirects it
from the current code.

A restart can find the output still charged. While the rail is in SOFTSTART
the stages stay disabled, the integrator is held at 0 and the overvoltage
check is masked, until the first error sample that is not negative or until
the code reaches VBOOT, whichever is first. A sample registered at edge E0
that is not negative releases the hold at edge E0+1, and the code reaching
VBOOT releases it at the edge at which the rail enters REGULATE. All three
are then released together and stay released until the rail leaves
SOFTSTART. The output is
therefore picked up where it stands instead of being discharged or tripping
overvoltage.

The restart counter (``STATUS.HICCUP_COUNT``) counts hiccup and shutdown
responses. It is cleared when the rail has stayed in REGULATE for WAIT_US, by
FAULT_CLEAR and in OFF. A hiccup or shutdown response that finds the counter
at HICCUP_CFG.MAX latches the rail instead. Its cause is then logged with
action latch, followed by a second entry with cause 14 (hiccup limit), source
rail, index 0, action latch (4) and repeat count 1. A persistent fault
therefore restarts the rail at most MAX times, whichever response it has.

FAULT_OFF and HICCUP_WAIT count microsecond ticks from the edge that enters
them, and a tick in cycle t counts from edge t+1. The rail goes to SOFTSTART
at the edge after the first cycle in which WAIT_US ticks have been counted
and, in FAULT_OFF, every shutdown condition that entered it has been seen
clear in some cycle since the entry. A condition that rises again after it
was seen clear does not hold the rail in FAULT_OFF, and it is answered when
the rail enters SOFTSTART.

Protection is answered only in SOFTSTART and REGULATE. A condition present in
another state is answered when the rail next enters SOFTSTART.

Voltage loop
------------

The loop works on the error samples e(n), in 0.5 mV LSBs, positive when the
output is below the reference. The rail is *running* in a cycle when the
fault manager's state is SOFTSTART or REGULATE and the stages are enabled.

PID
~~~

Let a sample be registered at edge E0. All coefficients are unsigned 16-bit
values with 8 fraction bits.

* At edge E0+1: P = KP x e, D = KD x e and I_in = KI x e are registered, with
  I_in forced to 0 while the integrator is frozen (boost active, or the
  integrator held by the rail sequencing).
* At edge E0+2: S = P + D - D_prev + I + I_in (30-bit signed), where D_prev is
  the D of the previous sample and I the integrator, and the integrator's
  candidate I + I_in, are registered.
* At edge E0+3: the output u = S >>> 8, saturated to 16-bit signed, is
  registered; I becomes the candidate clamped to plus or minus
  (INT_LIMIT << 8); D_prev becomes this sample's D.

After any cycle in which the rail is not running, I, D_prev and u are 0. The product
terms are computed without a subtraction in front of a multiply.

Ramp
~~~~

The ramp has two terms. Let n_on(t) be the number of phases whose pulse flop
is set in cycle t, n_act(t) the number of phases whose ``ps_en_o`` is high in
cycle t, Vavg(t) the averaged Vin (``TON_STATUS.VIN_AVG``) and R(t) the
reference code.

Term one emulates the summed inductor ripple. With
s(t) = n_on(t) x Vavg(t) - n_act(t) x (R(t) >> 3), the 32-bit accumulator A1
is updated at every edge t+1 as

  A1(t+1) = sat32(A1(t) + GAIN x s(t-2) - leak(A1(t)))

where leak(a) is 0 for LEAK = 0 and a >>> LEAK otherwise, and the product
uses the GAIN of cycle t-1. Term one is A1 >>> 16.

Term two restarts at each trigger and falls at a fixed slope. The accumulator
A2 has 8 fraction bits. At edge t+1, A2 becomes START << 8 if a trigger was
registered in cycle t, and max(A2 - SLOPE, FLOOR << 8) otherwise. Term two is
A2 >>> 8.

While the rail is not running, A1 is 0 and A2 is FLOOR << 8. The ramp is
registered: ramp(t+1) = (A1(t) >>> 16) + (A2(t) >>> 8), 17-bit signed.

Trigger
~~~~~~~

The comparison c(t) = u(t) > ramp(t) runs every cycle. A trigger is
registered at edge t+1 when c(t) holds, the rail is running in cycle t and no
trigger was registered at edge t or edge t-1. The hold-off covers the two
cycles in which the ramp register does not yet show the restarted term two,
so the comparison cannot chatter at the crossing. While u stays above the
restarted ramp, triggers therefore follow every third edge and the sequencer
serves them as phases become pickable. A trigger is a one-cycle strobe to the sequencer, which holds it as a
pending request (see Phase sequencer).

An error sample registered at edge E0 that makes c true gives its trigger at
edge E0+4 at the latest, and the pulse starts at edge E0+6. The sample-to-PWM
latency is therefore 6 cycles after the registering edge, within the 8-cycle
limit.

Boost
~~~~~

Boost and its arming state are registers of the voltage loop. STATUS.BOOST
and STATUS.BOOST_ARMED show them with the same timing, and *armed in cycle n*
means the arming state registered at edge n or earlier. A cycle t is
*saturated* when the rail is in REGULATE and triggers were registered at both
edge t and edge t-3, that is, when the loop triggers as fast as the hold-off
allows.

Boost is evaluated at edge E0+1 of each sample. It sets when e > ON, boost is
armed in cycle E0 and cycle E0 is not saturated. It clears when e < OFF and
holds in between. With OFF above ON a sample that is above ON and below OFF
sets boost. Boost is cleared at any edge while BOOST_CFG.EN is 0 or the rail
is not in REGULATE. The sample that sets boost still adds its KI x e, because
the freeze takes effect from the next sample. The soft-start hold works the
other way round: the sample that releases it is still frozen. While boost is
high the integrator is frozen, every shed phase is added, and the sequencer
starts each phase once without waiting for a trigger (see Phase sequencer,
Boost starts).

Boost is armed after reset. The arming state and the run described below
change at two kinds of edge:

* At edge t+1 after a saturated cycle t, boost is disarmed and the run is
  set to 0. This takes precedence over the sample rules when t is E0.
* At edge E0+1 of each sample, a sample with e < -ON disarms boost. So does
  a sample taken with boost high and e > L, where L is e + ON of the sample
  that set this boost, registered at the edge that set it. Otherwise the
  sample that completes a run of (SETTLE + 4) x 16 samples in a row arms
  boost. Each sample of the run is taken with boost low and with
  -B <= e <= B, where B is the smaller of ON and OFF. A sample taken with
  boost high, or outside that band, sets the run to 0.

The sample rules apply in every rail state. With SETTLE at 0 and samples 16
cycles apart the run takes 64 samples, 2.56 us. Boost, once set, is not
cleared by a disarm. The steps of the reference in SOFTSTART can saturate
the loop too, and they do not disarm boost, because a long run after them
would leave boost disarmed well into REGULATE.

Boost is meant for a load that rises faster than the loop follows but slower
than a step, such as a ramp over a few microseconds. While the load keeps
rising, boost can set again on each new dip. On a fast step the loop
saturates within a few cycles of the first large sample and already starts
the phases as fast as it can. A boost on top of that would start every
remaining phase as well (at 300 kHz a boost start adds about 16.6 A per phase),
so a saturated loop disarms boost until the error has settled. A step can also
set boost before the loop saturates. The error then keeps rising by more than
ON under boost, and the slow dip that follows the recovery would set boost
again and add the charge of every phase a second time. That rise therefore
disarms boost as well. On a ramp the boost starts stop the rise within a few
samples, so boost stays armed for the next dip. Once the output has overshot
by more than ON, the recovery is also left to the loop until the error has
settled within the band. Without this rule a boost that sets on the dip
after its own overshoot starts every phase together again, and the rail can
be held in a cycle of dips and overshoots at a constant load. The run has a
floor of 64 samples, and the band never reaches past ON, at every setting for
the same reason. With ON or OFF at 0 the band is e = 0 alone, so boost is
in practice armed only once after reset.

Overvoltage and undervoltage
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

At edge E0+1 the overvoltage count increments when e < -OV_CFG.THRESHOLD and
clears otherwise, and likewise the undervoltage count with e >
UV_CFG.THRESHOLD. The flag is high while the count has reached max(COUNT, 1).
Undervoltage is masked until power good, and overvoltage while the rail
sequencing masks it.

Phase sequencer
---------------

Each phase has a take-out state that decides whether it gets starts and
whether its power stage is enabled. A phase in IN or DRAIN is *in rotation*,
and while the rail runs it is shown as active (``PHASE_STATE.ACTIVE``, which
follows ``ps_en_o``). A phase is *wanted* in cycle
t when its live PHASE_EN bit is set and shedding has not marked it (see Add
and shed). A phase is *pickable* in cycle n when:

* its take-out state is IN and it is wanted in cycle n;
* the rail was running and the phase was neither over its overcurrent limit
  nor over its valley limit in cycle n-1;
* it has no pulse in progress and was not picked in cycle n-1;
* a pulse started at edge n+2 would start no earlier than
  max(MIN_OFF, 4) cycles, with MIN_OFF of cycle n-1, after the edge that
  registered its last pulse-done.

The request in cycle n is the pending flag or a trigger registered at edge n.
The pending flag is cleared in any cycle in which the rail is not running.
If the request is present and a phase is pickable, the first pickable phase in
rotation order, starting from the phase after the last one started, is
picked. Its start strobe is registered at edge n+1 and the pending flag is
cleared at that edge. Otherwise the pending flag takes the request. A trigger
that arrives while the pending flag is set is merged with it. Boost changes
the pick as given in Boost starts.

In normal operation the next phase is always pickable, so the rotation is
strict. A phase that is over its overcurrent or valley limit is skipped and
the request passes to the next pickable phase, so no trigger is lost.

``ps_en_o[p]`` is registered at edge t+1 high when the rail is running in
cycle t and the phase's take-out state from edge t+1 is IN or DRAIN. While the rail is not
running (OFF, CALIBRATE, FAULT_OFF, HICCUP_WAIT, LATCHED, or SOFTSTART with the
stages still disabled) every ``ps_en_o`` is low.

Boost starts
~~~~~~~~~~~~

When boost sets, it starts every phase once, at the same time, and
constant-on-time operation continues from there while boost still holds.
Boost in cycle n is the voltage loop's boost state in cycle n, that is the
value registered at edge n or earlier (see Voltage loop, Boost) and shown in
STATUS.BOOST.

Each phase has a boost flag. At every edge n+1 for which boost was low in
cycle n, the flag is set. A start picked in a cycle n in which boost is high
clears the phase's flag at edge n+1, the edge that registers its start
strobe. This holds for a start picked by a request as well.

Under boost, in cycle n, every pickable phase whose boost flag is set is
picked, whether or not a request is present. If at least one phase is picked
this way, these starts serve the request of cycle n (the pending flag or a
trigger), the pending flag is cleared at edge n+1, and the last of them in
rotation order sets the next rotation point. If no phase is picked this way,
the request is handled exactly as outside boost: the first pickable phase in
rotation order is picked, or the pending flag takes the request.

While boost is high, every shed phase is also added, the integrator is
frozen and no phase is shed.

As an example, take eight phases at 300 kHz. Boost is first high in cycle n,
phase 2 is in its pulse and the other seven are pickable. Those seven are
picked in cycle n and their start strobes are registered at edge n+1. Phase 2
is picked by boost in the first later cycle of the same boost in which it is
pickable. A phase that has had its boost start gets any further start under
the same boost from a request, in rotation order, as outside boost. Its flag
is set again only after a cycle with boost low.

Take-out states
~~~~~~~~~~~~~~~

You can change PHASE_EN at any time. The live copy changes when the timing
group is applied (see Shadow registers and commit). A cleared bit takes its
phase out of rotation and a set bit brings it back, through the same states
that shedding uses. A phase that is taken out gets no start after the take-out, keeps its
stage enabled until the pulse-done of a pulse still in progress, and is then
recalibrated.

.. list-table::
   :header-rows: 1
   :widths: 14 16 70

   * - State
     - ``ps_en_o`` while the rail runs
     - Meaning
   * - IN (0)
     - high
     - In rotation and pickable
   * - DRAIN (1)
     - high
     - Taken out with a pulse in progress, not pickable, waiting for its
       pulse-done
   * - OUT (2)
     - low
     - Out of rotation
   * - RECAL (3)
     - low
     - Out of rotation, its recalibration requested and not yet ended

Every phase is in IN after reset. The state changes at edge t+1 by the first
row below, in this order, whose condition holds in cycle t. *Busy* is the
on-time generator's busy flag of the phase and *start* its start strobe, both
in cycle t. *Fine mode* is the fault manager's flag, and *ready* and
*calibrating* are the calibration engine's flags for the phase's line, all in
cycle t. A state with no matching row is kept.

.. list-table::
   :header-rows: 1
   :widths: 12 58 10 20

   * - From
     - Condition in cycle t
     - To
     - Strobes
   * - IN
     - not wanted, rail not running
     - OUT
     -
   * - IN
     - not wanted, busy or start
     - DRAIN
     -
   * - IN
     - not wanted
     - RECAL
     - ``shed``, ``recal``
   * - DRAIN
     - wanted
     - IN
     -
   * - DRAIN
     - rail not running
     - OUT
     -
   * - DRAIN
     - pulse-done strobe of the phase
     - RECAL
     - ``shed``, ``recal``
   * - RECAL, OUT
     - wanted, and not in fine mode or the line ready
     - IN
     -
   * - RECAL
     - calibrating low, and high in an earlier cycle of this stay in RECAL
     - OUT
     -

Strobes are registered at edge t+1 and last one cycle. ``shed`` and
``recal`` always strobe together, so a phase is recalibrated only when it
leaves rotation from DRAIN at its pulse-done or from IN with no pulse in
progress. A phase taken out while the rail is not running goes to OUT with no
strobe and is not recalibrated.

A return starts in the first cycle in which a phase in RECAL or OUT is wanted,
whether or not the rail is running, and ``add`` strobes at the following edge.
A phase in fine mode whose line is not ready stays in RECAL or OUT and is
*returning* from edge t+1 whenever it is wanted in cycle t without entering IN.
While it is returning, no further ``add`` is given. It enters IN at the edge
after the first cycle in which it is wanted and its line is ready (or it has
left fine mode), and a return given up because the phase is no longer wanted
ends with no strobe, so a later return strobes ``add`` again. A returning
phase in RECAL can still move to OUT by the last row.

The calibration engine starts an attempt on the phase's line in the cycle
after the ``recal`` strobe when the line is free and the rail is not in
LATCHED (see Attempt starts for a busy line), and RECAL is left for OUT only
once calibrating has risen and fallen. A phase whose line never starts an
attempt stays in RECAL, which differs from OUT only in what is shown, and
returns from it in the same way.

As an example, with a 300 kHz pulse started at edge S, a PHASE_EN clear that
reaches the live copy ten cycles later and a set twenty cycles after that, the
phase is in DRAIN for those twenty cycles, is back in IN at the edge after the
live bit is set, and keeps its stage enable throughout. Its next start comes in
its normal turn, and no ``shed``, ``recal`` or ``add`` strobe is given. Had the
set come after the pulse-done, the phase would have been in RECAL from the edge
after the pulse-done, with its stage disabled at that edge, and would return
as in the table.

Requests that meet on one phase are resolved as follows:

.. list-table::
   :header-rows: 1

   * - Requests in one cycle
     - Outcome
   * - PHASE_EN bit cleared and an add by shedding
     - An add never picks a phase whose bit is clear, so that phase stays out
       and keeps its mark, and the add goes to the next marked phase.
   * - PHASE_EN bit set and the phase marked by shedding
     - The phase is not wanted and stays out until shedding adds it.
   * - Take-out and a pick of the same phase
     - The phase is not picked. A start strobe already registered, at edge t
       or earlier, is drained.
   * - Take-out and a boost pick of the same phase
     - The phase is not picked and keeps its boost flag. If it returns to IN
       while the same boost holds, it gets its boost start once it is
       pickable.
   * - Set bit or add, and the pulse-done of a draining phase
     - The phase returns to IN with no strobe and no recalibration.
   * - Return and the end of recalibration
     - A return that can enter IN does so. Otherwise the phase moves to OUT
       and keeps returning.

A PHASE_EN bit cannot be cleared and set in one cycle, because each commit
changes the live copy once. Shedding decides one add or shed at a time and
never while boost is high, so a shed and an add never meet.

Add and shed
~~~~~~~~~~~~

Shedding runs when SHED_DWELL.EN is 1 and ``ENABLE_SHEDDING`` is set. It takes
phases out and back by setting and clearing a shed mark per phase, which acts
through the take-out states. With n phases in rotation and the filtered total
current I (signed, 0.1 A), one phase is shed when I < SHED_THRESHOLD x (n - 1)
has held for DWELL_US microsecond ticks, n is above MIN_PHASES and boost is
low, and one phase is added when I > ADD_THRESHOLD x n. A shed marks the
highest-index phase in IN, and an add clears the mark of the lowest-index
marked phase whose PHASE_EN bit is set. The mark changes at the edge after the
decision. A decision in cycle t compares the total of cycle t-1 against the
thresholds of cycle t-2 scaled by the n of that cycle, and is taken only if n
has not changed since, so it comes up to two cycles after its conditions first
hold. A phase that leaves or enters rotation at edge e changes n at that edge
and therefore counts as settled from cycle e+2. A tick counts towards the
dwell only if the shed comparison holds, with every phase settled, in the
tick's cycle, and the dwell restarts at 0 after any other cycle and after a
shed. A decision is taken only in a cycle in which every phase has
settled, that is, it is in IN and wanted, or it is in RECAL or OUT, not wanted
and not returning, so one add or shed runs at a time. Boost, a cleared
SHED_DWELL.EN or the rail not running clears every mark at the next edge, so
every shed phase whose PHASE_EN bit is set returns. An error sample
registered at edge E0 with e > BOOST_CFG.ON while the rail is in REGULATE
does the same at edge E0+2, whether or not boost is enabled or armed, and
restarts the dwell, so a load step brings every shed phase back even when
boost cannot set. A clear of the marks overrides a shed or an add decided in
the same cycle.

Without ``ENABLE_SHEDDING`` no phase is ever marked, and a phase is wanted
exactly when its PHASE_EN bit is set. PHASE_EN takes phases out and back
through the same states as in the full build.

On-time generator
-----------------

Ton arithmetic
~~~~~~~~~~~~~~

Vin is averaged over blocks of four valid samples: VIN_AVG becomes the sum of
a block shifted right by 2 after the fourth sample of the block. It is 3000
(12.0 V) from reset until the first block completes. With V = max(VIN_AVG,
1024), the reciprocal Q = floor(2^41 / V) is produced by an iterative
shift-subtract unit that takes two quotient bits per cycle and restarts on
every new VIN_AVG, and the base on-time in fine LSBs (1/16 of a core cycle) is

  BASE_TON = clamp((R x TSW x (Q + 1) + 2^44) >> 45, MIN_ON x 16, 8191)

where R is the reference code. Before the clamp this is the correctly rounded
value of R x TSW / (16 x V), which equals Vref / Vin x Tsw in fine LSBs, and an
exact half rounds up. It equals floor((R x TSW + 8 x V) / (16 x V)) for every
value of R, TSW and VIN_AVG, because Q + 1 places the product above the exact
quotient by at most R x TSW / 2^45, which is under half of 1 / (16 x V), the
spacing of the values that the quotient can take.

The pulse whose flop sets at edge S latches the per-phase on-time formed from
the BASE_TON of cycle S-1. BASE_TON in cycle S-1 is computed from a reference
code, a TSW and a VIN_AVG each present in some cycle between S-48 and S-1.

For phase p in fine mode, with its balance correction B(p) (signed, fine
LSBs) and insertion offset O(p) (INS_OFFSET, fine LSBs):

  T(p) = clamp(BASE_TON + B(p) - O(p), MIN_ON x 16, 8191)

and the pulse has coarse count C = T(p) >> 4 and tap k = T(p) & 15. B(p),
O(p) and MIN_ON are taken from cycle S-2. A MIN_ON of 0 acts as 1. The
insertion offset removes the line's own launch-to-output delay, net of the
PWM path, so the pulse width is T(p) x 156.25 ps plus the line's residual.

Nothing in the block measures a line's insertion delay, because the ring
calibration runs through the 16 taps alone. The on-time error of a fine pulse
is therefore its line's insertion gap (the insertion delay at the present
temperature less O(p) x 156.25 ps) plus the error of the taps and their
calibration, which was at most 0.28 fine LSB on the testbench's lines over a
temperature ramp of 25 C to 105 C in 2 ms and 0.68 fine LSB over the same
ramp in 1 ms. The ±1 fine LSB of on-time accuracy therefore needs every
INS_OFFSET within about 0.7 fine LSB (110 ps) of its own line's insertion
delay, over the whole temperature range. One value characterized for every
line does not meet that across a 35 % process spread, which moves a 625 ps
insertion delay by up to 220 ps.

In coarse-only mode the offset is not applied and the count is the on-time
rounded to the nearest cycle: C = min((clamp(BASE_TON + B(p), MIN_ON x 16,
8191) + 8) >> 4, 511).

Pulse timing
~~~~~~~~~~~~

For a pulse whose flop sets at edge S with count C:

.. list-table::
   :header-rows: 1

   * - Edge
     - Fine mode
     - Coarse-only mode
   * - S
     - pulse flop sets, ``ps_pwm_o`` rises, ``dl_tap_o`` takes k
     - pulse flop sets, ``ps_pwm_o`` rises
   * - S + C
     - ``dl_launch_o`` and armed rise
     - pulse flop clears, ``ps_pwm_o`` falls
   * - S + C + 2
     - pulse flop and ``dl_launch_o`` clear
     -
   * - S + C + 4
     - verdict, pulse-done strobe, armed falls
     - pulse-done strobe

``ps_pwm_o`` falls at the earlier of the clearing of the pulse flop and the
first rise of ``dl_eop_i`` while armed. No pulse is longer than C + 2 cycles.
``dl_tap_o`` holds its value until the next start of the phase. Armed is low
at every start.

End of pulse is passed through a two-flop synchronizer, and a sticky flag is
set by the synchronized level in cycles S+C to S+C+3. The verdict at edge
S+C+4 is:

* early, when the synchronized level was already high in cycle S+C-1, that is
  before the launch could have reached the line;
* missing, when the sticky flag is still clear;
* good otherwise.

Early wins when both hold. A missing or early verdict is a bad pulse. A pulse
cut because the stages were disabled gets no verdict. A pulse is cut when the
stages are disabled in the cycle of its start strobe or while its pulse flop
is set. A disable that comes after the flop has cleared at S+C+2 leaves the
verdict. The pulse-done strobe never waits for the line. ``dl_tap_o`` changes
only at fine-mode starts. A start strobe in a cycle in which the stages are
disabled starts no pulse but still sets ``dl_tap_o`` to its k. A phase is busy
from edge S to the edge that registers its pulse-done.

Calibration
-----------

Measurement
~~~~~~~~~~~

A free-running reference counter defines measurement windows of exactly 4,096
core cycles, each followed by a gap of 64 cycles, for all nine lines at once.
Each line has a 13-bit Gray counter clocked by its ring, never cleared during
operation. Its value is synchronized into the core domain by two flops per
bit and converted to binary there. A count is the difference of the values
read at both ends of a window, modulo 8,192. A ring period of 5.0 ns, the
nominal 16 taps of 156.25 ps traversed twice, gives 2,048 counts.

Attempt
~~~~~~~

Every line calibrates with its own successive-approximation register, all
lines in parallel. An attempt is:

#. Ring enable and health check. The ring is enabled with the trim at 32,
   that is ``dl_ring_en_o`` is registered high at an edge R with the trim
   already at 32. An attempt on the replica while it tracks stops the
   tracking, sets the trim to 32 and enables the ring again. R is then the
   third edge after the cycle in which the attempt starts when the replica's
   trim is already 32, and the ring keeps running. Otherwise R is the fourth
   edge, and the ring is stopped for the cycle before it. The ring is given
   31 cycles to start. The health count is
   then the difference of the synchronized ring values registered at edges
   R+31 and R+287, 256 core cycles independent of the windows. Over those
   cycles the count must change at least once every STALL_LIMIT cycles and
   must step by no more than two in one core cycle, and it must end between
   MIN_COUNT / 16 and MAX_COUNT / 16. The attempt then waits for the first
   window that starts at edge R+290 or later.
#. Six SAR windows. The trial codes set bits 5 down to 0 in turn, starting
   from 32. A trial keeps its bit when its count is at least TARGET. The
   result k is the largest code whose count reached the target.
#. If k is 0 or 63 the attempt fails as SAR on a rail. Otherwise three
   verify windows measure k, k again, and k + 1.
#. The two counts of k must differ by at most GLITCH_TOL. Then count(k) must
   be at least TARGET - 1 and count(k+1) at most TARGET. The final code is
   the nearer of k and k+1 to the target (k on a tie), and its distance from
   the target must be at most BRACKET_LIMIT counts.

The trim takes each trial code in the gap before its window. During every
window the ring is also watched continuously: no Gray change for more than
STALL_LIMIT cycles, or a count below MIN_COUNT, stops the attempt as a stopped
ring, and a count above MAX_COUNT as a runaway ring. CAL_TABLE and CAL_COUNT
take the result of every finished attempt. The ring is disabled at the end of
every attempt, pass or fail.

Causes
~~~~~~

Every failed attempt reports its first failing check, in this order of
detection:

.. list-table::
   :header-rows: 1

   * - Code
     - Cause
     - Detected when
   * - 1
     - ring stopped
     - no Gray change for more than STALL_LIMIT cycles while enabled, or a
       count below the minimum
   * - 2
     - ring runaway
     - a count above the maximum, or a step over two in one cycle
   * - 3
     - measurement glitch
     - two counts of one code differ by more than GLITCH_TOL
   * - 4
     - SAR on a rail
     - k is 0 or 63
   * - 5
     - bracket failed
     - count(k) below TARGET - 1, count(k+1) above TARGET, or the final code
       further than BRACKET_LIMIT from the target
   * - 6
     - replica drift
     - the next tracking step would take the replica's code more than
       DRIFT_BOUND from its calibrated code, or to 0 or 63 (that step is not
       taken, so the tracked code and the phases' deltas stay within the bound)

Cause 15 (trim at its limit) is not an attempt failure. It is logged against
a phase's line when a tracking delta finds the trim at 0 or 63 (see Trim
hand-off), and it starts no retry.

A failed attempt is answered by the fault manager with retry or give-up
within 8 cycles. After three retries (four failed attempts in a row) the line
gives up, and its retry count starts again from 0 for a later attempt: a
phase line stays in coarse-only mode until it next passes, and the replica
freezes tracking. While a failed attempt waits for its answer, and while its
retry is held, the line takes no new start, so the retry count is never reset
behind the fault manager.

When a retry starts depends on the rail state in the cycle in which the
failed attempt reports its result, not on the state at the answer, so the
rule is known before the answer comes:

* A failure in CALIBRATE retries at once when it is answered, in SOFTSTART
  too, so a stopped or runaway ring at startup uses up its retries within
  50 µs.
* A failure in any other rail state has its retry held, and its attempt
  starts at the second window start after the answer. The answer comes one
  cycle after its cause is raised, and a window start in the cycle of the
  answer does not count. A held retry therefore starts more than
  one window and at most two windows (4,160 to 8,320 cycles) after its
  answer, and the three retries of a line span at least three windows (about
  31 µs).

CAL_STATUS.BUSY shows a line with a held retry as not busy. A held retry is
kept when the rail enters FAULT_OFF or HICCUP_WAIT, and so is a retry
answered in the cycle of that entry. Its attempt starts at its second window
start, with the stages still disabled or after the rail has restarted. Both
states return to SOFTSTART by themselves, so a degraded phase goes on
recovering through a shutdown or a hiccup, with its retry count and spacing
unchanged.

A retry is dropped instead of started in these cases:

* the rail enters OFF or LATCHED from any other state, which drops a held
  retry and a retry answered in the cycle of that entry;
* the rail leaves OFF, which drops a held retry and a retry answered in that
  cycle;
* the answer comes while the rail is in LATCHED;
* the answer comes with the rail in OFF for a failure reported outside OFF,
  or with the rail out of OFF for a failure reported in OFF.

A failure in OFF that is answered in OFF keeps its held retry, which runs on
its window grid while the rail stays off, so an attempt started through
CAL_CTRL with the rail off is retried as usual. A drop wins over a window
start in the same cycle. No attempt starts for the retry, the line's retry
count starts again from 0 and GAVE_UP stays clear, so a phase line stays in
coarse-only mode until its next pass. A take-out request that the line took
over still stands and starts its own attempt (see Attempt starts). From OFF and
LATCHED the rail can only run again through OFF and CALIBRATE, whose startup
attempt calibrates every enabled line from a retry count of 0, and a later
CAL_CTRL start on the line calibrates it afresh. An attempt that is already
running when the rail enters any of these four states is not dropped and
finishes.

Drift during an attempt
~~~~~~~~~~~~~~~~~~~~~~~

The bracket check has no margin for a line that drifts while it calibrates.
Its one-count allowance only covers the count's own resolution, because a
window reads the floor or the ceiling of the true count. Let the true count
of a code move by d counts between the SAR window that measured it and its
verify window. Code k then fails the bracket when its true count lies less
than d above TARGET - 1 on a warming line, and code k+1 when its true count
lies less than d below TARGET on a cooling line. A clean line is
therefore certain to pass its first attempt only when its count does not move
between those windows. For a drifting line the chance of a bracket failure is
about d divided by the count step of one trim code (about 31 counts at 1.5 %
per code), and a retry, which measures afresh, usually passes.

The SAR window that measured k lies one to six windows (10.4 us to 62.4 us)
before the first verify window of k, and the one that measured k+1 up to
eight windows (83.2 us) before the verify window of k+1. A ring whose
period changes by r % per ms thus moves by up to d = 0.0205 x r x t counts,
with t the span in us. At 4 % per ms (a 0.1 %/C line warming 40 C per ms)
d reaches 5.1 counts over six windows, so roughly one clean line in six can
fail its first attempt. The drift test (``top_drift_25_105``, seed 1) shows
one such failure, on line 7 at about 103 us, and its retry passes. To keep
this chance below one in a hundred for every line, warming or cooling, the
drift must stay below about 0.18 % per ms (d under 0.31 counts over
83.2 us).

Attempt starts
~~~~~~~~~~~~~~

An attempt starts on a line for any of the reasons below. A start that finds
the line calibrating, waiting for the answer to a failed attempt or holding a
retry has no effect, and the attempt in progress or the held retry continues
with its retry count.

.. list-table::
   :header-rows: 1

   * - Start
     - When
   * - Startup
     - The rail is in CALIBRATE and the line (an enabled phase, or the
       replica) has not yet been started since the rail left OFF. An attempt
       that is running when the rail leaves OFF counts as the line's first
       attempt.
   * - Software
     - CAL_CTRL is written with START set (see Software calibration).
   * - Take-out
     - The sequencer's recalibration strobe for the phase, once the phase is
       out of rotation with no pulse in progress and no start, its line is
       free and the rail is not in LATCHED. The request stays pending until
       an attempt on the line passes or gives up, and an add strobe cancels
       it. A line that is calibrating, waiting for an answer or holding a
       retry takes the request over, and if the rail drops that retry, the
       request starts a fresh attempt once the line is free.
   * - Recovery
     - The fault manager's recovery strobe at a bad-pulse fallback (see
       Recovery of a degraded phase).
   * - Retry
     - The fault manager's answer to a failed attempt, at once for a failure
       in CALIBRATE and otherwise at the second window start after the
       answer, in FAULT_OFF and HICCUP_WAIT too (see Causes).

A phase is *in rotation* while it is active (see Phase sequencer). A line
that gave up is calibrated again when its phase is next taken out.

Timing mode
~~~~~~~~~~~

Every phase starts in coarse-only mode. After an attempt on its line passes,
the phase enters fine mode at the first edge that follows a cycle in which
its line is ready and the phase is not busy. A pass counts from the cycle in
which CAL_TABLE shows it, so an idle phase whose line is ready enters fine
mode 6 or 7 edges after its attempt's ring falls. A phase out of rotation
therefore changes at once, and a switching phase at the pulse-done after the
pass. It returns to coarse-only mode at its first failed attempt, at give-up,
and at its second bad pulse in a row. Only a passing attempt restores fine
mode. The mode is latched at each start, so a change never affects a pulse in
progress, and a phase in coarse-only mode never raises ``dl_launch_o``.

Recovery of a degraded phase
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A bad-pulse fallback (see Bad pulses) puts the phase in coarse-only mode and
starts an attempt on its line in the next cycle. The phase keeps switching
in coarse-only mode while its ring runs, because a coarse-only phase never
launches its line. Its attempt therefore writes the trial codes when it
needs them, during a pulse too. Only a pulse that launches the line, that is
one started in fine mode, holds the trim from its start to its pulse-done
(see Trim hand-off). An attempt takes the same time in rotation as out of
it, at most 41,900 cycles (104.75 µs) from its start to its result, and the
ring of a held retry is enabled at the third edge after the window start that
releases it, or at the fourth when the trim must first return to 32. The
attempt reports its own cause, so a line that has stopped fails
its health check as a stopped ring (cause 1) and one that runs away as a
runaway ring (cause 2), and the usual retries follow, each held to the
second window start after its answer (see Causes). A line that runs again
within three windows (about 31 µs) of its first failed attempt is therefore
measured afresh by its last retry at least. A pass returns the phase to fine
mode at a pulse-done, as given under Timing mode.

A hiccup or a shutdown does not stop the recovery. A retry held when the rail
enters HICCUP_WAIT or FAULT_OFF starts on its window grid while the stages
are disabled, or after the rail has restarted. A pass while the stages are
disabled returns the phase to fine mode as soon as its line is ready, since
it has no pulse in progress, and the phase switches in fine mode from the
restart. An attempt that runs across the restart continues in the background
while the phase switches in coarse-only mode.

After the third failed retry the phase stays in coarse-only mode until the
rail is restarted from OFF, you calibrate the line through CAL_CTRL, or the
phase is taken out and recalibrated. A retry dropped because the rail entered
OFF or LATCHED leaves the phase in coarse-only mode until its line next
passes, which the startup calibration of the next start from OFF gives
a line that runs.

A line that stops for good while its phase runs in fine mode therefore
leaves these entries in the cause log, in this order:

.. list-table::
   :header-rows: 1

   * - Source
     - Cause
     - Action
     - Repeats
   * - phase
     - 7 (end-of-pulse missing), or 8 when the line is stuck high
     - logged
     - 1
   * - phase
     - 7, or 8
     - coarse-only
     - 2
   * - line
     - 1 (ring stopped)
     - retry
     - 1, 2 and 3, one entry each
   * - line
     - 1 (ring stopped)
     - coarse-only
     - 4

Replica tracking
~~~~~~~~~~~~~~~~

After the replica passes, it measures every window at its own code. Two
consecutive windows at one code are compared. If they differ by more than
GLITCH_TOL, a measurement glitch is raised against the replica and nothing is
queued. If they agree and both are more than TRACK_THRESHOLD from the target
on the same side, the replica code steps by one towards the target (a count
above the target raises the code) and the same one-LSB delta is queued for
every phase whose last attempt passed and that is in fine mode, in rotation
or not, whether it was shed or its PHASE_EN bit cleared. A step changes the
replica's trim in the gap that follows the second window of its pair. The
first window after a step has no partner at its code. A drift past
DRIFT_BOUND, or a code
on a rail, raises replica drift.

The phases follow the replica's code. A replica pass moves tracking to its
own code, and when the replica has passed before since the rail left OFF,
the difference between the new code and the code that the phases last
followed is queued too, one delta per cycle from the cycle after the pass,
to the same phases as a tracking step. For example, a replica that passes at
30, tracks to 38, is refused at 39 with replica drift and passes its retry at
39 gives the phases one more delta up. The first pass after OFF only sets the
code, because the phases calibrate in the same startup.

A tracking failure (a measurement glitch or replica drift) writes the
replica's CAL_TABLE entry with its cause, which clears PASSED. It is raised,
and the replica's ring stopped, in the gap that follows the window that shows
it. Tracking
needs PASSED, so the replica stops tracking at its failure and resumes only
after its next passing attempt. While the failure waits for its answer and
while its retry is held, the replica measures nothing, queues no delta and
raises no further cause, and the retry count is not reset behind the fault
manager.

Trim hand-off
~~~~~~~~~~~~~

A queued delta is applied one LSB at a time, and only while the phase has no
pulse in progress and no start in that cycle:

* in the cycle after the phase's pulse-done strobe;
* in any cycle while the phase is out of rotation;
* in any cycle after the phase entered rotation and before its first start
  there.

A delta that would take a trim below 0 or above 63 is taken from the queue
and dropped, and the trim stays at 0 or 63. The first such delta after the
line's last pass is logged with source line, the phase's index, cause 15,
action logged and repeat count 1. The phase stays in fine mode at its end
code, and a later clipped delta is not logged again until the line has
passed another attempt.

A phase that is calibrating applies no delta. Its queue is kept, emptied when
the attempt passes or fails, and applied after an abort. SAR trial codes and
results are written to a phase line while the phase is out of rotation or in
coarse-only mode, except between the start and the pulse-done of a pulse
that launches the line. A fine-mode pulse cut by the stage disable launches
nothing after the cut, so its line is free for the attempt from the cycle
after the first cycle with the stages disabled, although the phase stays busy
up to its nominal pulse-done. For a phase in rotation in fine mode the trim
therefore changes by at most one LSB at a time from its first start, never
between a start and its pulse-done, and never by an attempt.

A phase's line is *ready* when no attempt holds it, its ring is off, its
synchronized end of pulse is low, it has no queued delta and no restore is
waiting. An attempt holds the line from the cycle in which it is started or
retried to its result or abort. Readiness
gates only the return to rotation of a phase in fine mode. A phase in
coarse-only mode is picked whatever its line does, because it never
launches its line, and a fine-mode phase in rotation applies its deltas after
its own pulses.

Take-out and return
~~~~~~~~~~~~~~~~~~~

A phase taken out of rotation, by a shed or a cleared PHASE_EN bit, is
recalibrated once its last pulse is done (see Attempt starts). If it is added
back while the attempt runs and the rail is in SOFTSTART or REGULATE, the
outcome depends on its mode at the add strobe:

* In fine mode (its last attempt passed and none has failed since), the
  attempt is aborted without a cause or a retry and the ring is stopped. The
  phase stays out of rotation until its last good trim plus every delta
  queued since that pass is back on its line, and then returns, so its first
  start launches on that trim. An attempt that is not yet calibrating at the
  add strobe, because it starts in that cycle or later, is not aborted, and
  the phase returns once that attempt has ended and its line is ready.
* In coarse-only mode, the phase returns at once and its attempt continues in
  the background with its retry count. A pass then returns it to fine mode.

An attempt whose result is reported in the cycle of the add strobe is not
aborted, and its result stands. In any other rail state an add strobe aborts
nothing, so a startup attempt and an attempt started with the rail off always
finish.

A take-out request waits until its attempt starts. The ring is enabled at the
third edge after the cycle in which the attempt starts, or at the fourth when
the trim must first return to 32. An add strobe up to the cycle in which the
attempt starts cancels the waiting request, and a later one meets the running
attempt.

Software calibration
~~~~~~~~~~~~~~~~~~~~

Writing CAL_CTRL with START set starts an attempt on each line in PHASES.
With the rail in OFF every masked line is calibrated. In every other rail
state a masked phase in fine mode is skipped and shown in CAL_STATUS.SKIPPED,
unless it has been taken out (take-out state OUT or RECAL). A phase left in
rotation while the rail is not running resumes switching, with no ready
check, as soon as the rail runs again, so it is skipped too. Every other
masked line is calibrated: a phase in
coarse-only mode calibrates in the background while it switches, like a
retry, and returns to fine mode if the attempt passes. A line already
calibrating is left alone. SKIPPED shows the phases skipped by the last
START write.

CAL_STATUS.BUSY shows the lines with an attempt in progress. BUSY is low
between a failed attempt and the start of its retry, for a few cycles after
a failure in CALIBRATE and for up to two windows while the retry is held.
CAL_STATUS.DONE is high when no line is busy, no line has a failed attempt
waiting for its answer or a held retry, and at least one line has passed or
given up. Once DONE is high after a START, every line of that START shows a
final result in CAL_TABLE: a pass, a give-up, or a failure whose retry was
dropped by the rail (see Causes). DONE waits for every line, including one
that was not in PHASES, such as the replica retrying after a tracking
failure or a phase recovering in the background. You can therefore start a
calibration and read its results with this sequence:

#. Write CAL_CTRL with START set and PHASES.
#. Poll CAL_STATUS until DONE is 1.
#. Read CAL_TABLE of each line.

STATUS.CAL_DONE shows instead that the startup calibration of the rail has
ended, which releases soft-start. The startup calibration is the stay in
CALIBRATE, and it ends in the cycle before the rail enters SOFTSTART from
CALIBRATE. CAL_DONE is 1 from that cycle until the rail next enters OFF, so
it stays 1 through SOFTSTART, REGULATE, FAULT_OFF, HICCUP_WAIT and LATCHED.
It is 0 in OFF and in CALIBRATE before that cycle. A restart from FAULT_OFF
or HICCUP_WAIT goes straight to SOFTSTART and runs no startup calibration,
and later PHASE_EN changes and software calibrations leave CAL_DONE alone.
IRQ_STATUS.CAL_DONE sets at the edge after CAL_DONE rises, once for each
startup calibration.

Each finished attempt writes its line's CAL_TABLE and CAL_COUNT entry, and so
does a tracking failure of the replica. An aborted attempt writes nothing.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - CODE
     - The final code of a pass. For a failure, the code where the attempt
       stopped: 32 in the health check, the trial code in a SAR window, k for
       SAR on a rail and in verify, and the tracked code for the replica.
   * - CAUSE
     - The cause of the last finished attempt, 0 for a pass.
   * - RETRIES
     - The retries started since the last start of another kind, 0 to 3. A
       retry is counted at the edge after the cycle in which its attempt
       starts, the edge at which CAL_STATUS.BUSY rises. A tracking failure of
       the replica also sets it to 0.
   * - PASSED
     - The last finished attempt passed.
   * - GAVE_UP
     - Set at a give-up and cleared at the next pass.
   * - COUNT_K, COUNT_K1
     - The verify counts of k and k+1 of the last finished attempt, 0 if it
       ended before them. For the replica's tracking failure, the two windows
       that were compared.

CAL_RESULT.PASSED and CAL_RESULT.FAILED collect the PASSED and GAVE_UP bits
of the nine lines.

Current sense
-------------

Each sample set is corrected per phase as I(p) = ((sample - OFFSET) x GAIN)
>>> 11, 12-bit signed, in 0.1 A, through one pipelined multiplier shared by
every product of the set. Each phase has a filter accumulator with 15
fraction bits, Facc(p) += ((I(p) << 15) - Facc(p)) >>> FILTER per set, and
F(p) = Facc(p) >>> 15 is TEL_PHASE.CURRENT. The active mask and count n are
latched when the set is accepted. The total T is the sum of F over the active
phases, and the average is A = (T x R(n)) >>> 15 with the constant table R =
0, 32768, 16384, 10923, 8192, 6554, 5461, 4681, 4096 for n = 0 to 8. Each
active phase's sharing integrator S(p), 18-bit signed, becomes clamp(S(p) +
SHARE_CFG.GAIN x (A - F(p)), plus or minus CLAMP << 12), and is 0 for an
inactive phase. The balance correction, in fine LSBs, is clamp(S(p) >>> 12,
plus or minus CLAMP). A phase above the average therefore gets a negative
correction. For a set accepted in cycle v, the overcurrent flags of phase p
register at edge v+4+p, the total overcurrent at v+12, the total at v+13 and
the balance correction of phase p at v+21+p. A CLAMP applied in cycle a
limits every phase's correction from edge a+2.

A phase is over its valley limit when ILIM_CFG.EN is 1 and its corrected
sample I(p), signed, is greater than ILIM_CFG.LIMIT. The valley flag of phase
p is registered at edge v+4+p, the edge of its overcurrent flag, and holds
until the phase's next set, so a change of LIMIT or EN acts on each phase at
its next flag. A phase whose flag is high is not pickable in the next cycle
(see Phase sequencer), so its next start waits and the request passes to
another phase. The flag raises no cause and takes no response.

In steady operation a phase is picked near the bottom of its ripple, so the
flag acts on a current close to the valley, and the peak of the pulse that
follows is at most LIMIT plus the rise of one pulse. Under boost, or when a
request comes early, the flag holds a phase whose current is still high from
its last pulse. LIMIT should therefore lie below OC_PHASE_CFG.LIMIT by about
one pulse's rise at the lowest switching frequency and highest output voltage
in use. For example, with 150 nH per phase, 12 V in, 0.8 V out and 300 kHz a
pulse adds about 16.6 A, so a LIMIT of 25.0 A (its reset value) and the
overcurrent limit of 40.0 A allow a peak of about 41.6 A. That peak stays
above 40.0 A for about 0.3 us, less than the eight consecutive sets that
OC_PHASE_CFG.COUNT requires at its reset value with sets 80 ns apart. If you
lower COUNT or run a larger ripple, you must lower LIMIT to match. LIMIT also
caps what one phase can carry at about LIMIT plus half its ripple, so it
must stay above the highest current that each phase must deliver, soft-start
included. With a single phase at 20 A, a 3 mF output and the reset soft-start
rate of 5 mV/us, a phase needs about 35 A, so 25.0 A holds its starts and
slows the soft-start.

A phase is over current while its corrected sample exceeds OC_PHASE_CFG.LIMIT,
which makes it not pickable from the next cycle. After max(COUNT, 1)
consecutive sets over the limit the configured response is taken. Every phase
over its limit counts as one condition, and its entry's index is the lowest
phase whose count has reached max(COUNT, 1) in the cycle the condition rises.
The sum of all eight corrected samples is checked the same way
against OC_TOTAL_CFG. A temperature sample above OT_CFG.LIMIT raises
over-temperature, which clears when a sample falls below LIMIT minus
HYSTERESIS. LIMIT and HYSTERESIS are unsigned.

Telemetry holds the filtered per-phase and total currents and their peaks,
the latest Vin sample and the temperature and its peak. TEL_TOTAL.PEAK takes
a new total one edge after CURRENT, at v+14. TEL_PEAK_CLR sets every peak to
the current value.

Fault manager
-------------

Cause log
~~~~~~~~~

The cause log is a FIFO of 16 entries. Each entry holds a microsecond
timestamp, the source (0 line, 1 phase, 2 rail), its index, the cause, the
action taken (0 logged, 1 retry, 2 coarse-only, 3 tracking freeze, 4 latch,
5 shutdown, 6 hiccup) and a repeat count. LOG_TIME and LOG_ENTRY show the
oldest entry, and writing LOG_POP removes it. When the log is full a new entry
is dropped, LOG_STATUS.DROPPED counts it (saturating at 255) at the edge at
which it would have been written and IRQ_STATUS.LOG_DROP sets one edge later,
so the first cause survives. Every entry sets
IRQ_STATUS.FAULT.

Every line, every phase and each rail cause 9 to 14 has one waiting slot.
The log takes one waiting slot per cycle, lines 0 to 8 first, then phases 0
to 7, then rail causes in code order, so causes raised in one cycle are
logged in that order. A cause raised in cycle t is in the log from cycle t+3
when it waits alone. It is in the log from cycle t+25 at the latest as long
as every slot below its own raises at most once in any 23 consecutive
cycles. A slot below that raises more often can hold it longer. The sources
keep this spacing as follows:

* A line raises once per failed attempt, once per tracking failure of
  the replica and once per pass for a trim at its limit. These come more
  than 30 cycles apart on one line, because an attempt spends 32 cycles
  starting its ring before any check, tracking runs only after a pass and
  judges once per window, and a phase takes deltas only in fine mode, which
  a failed attempt ends.
* A phase raises only at the verdict of a fine-mode pulse. Two verdicts of
  one phase are at least max(MIN_ON, 1) + max(MIN_OFF, 4) + 4 cycles apart,
  32 cycles with the reset values, so a phase keeps the spacing while MIN_ON
  + max(MIN_OFF, 4) is at least 19.
* The rail causes come after every line and phase, so they can delay only
  rail causes of a higher code. A rail cause is raised when its condition
  rises, which takes a new sample that clears it and one that sets it again.
  With error samples at least 12 cycles apart (nominally 16) and
  current-sense sets at least 27 cycles apart, as ``isns_valid_i`` enforces,
  over- and undervoltage and overcurrent keep the spacing. The exception is
  a condition that rises because the rail enters SOFTSTART or REGULATE or
  its soft-start hold ends, after which one setting sample can raise it
  again. Over-temperature keeps the spacing while temperature samples are at
  least 12 cycles apart, which the port does not enforce.

A cause that finds its own slot still waiting is dropped and counted in
LOG_STATUS.DROPPED. The
timestamp is the microsecond count of the cycle in which the cause was
raised. The repeat count of a line entry is its number of failed attempts in
a row (1 to 4), of a trim-limit entry 1 and of a rail entry 1. LOG_TIME and
LOG_ENTRY read 0 while the log is empty.

A line that has given up logs no further failed attempt until it passes or
the rail is in OFF. Without this bound every take-out of a phase whose line
is dead would start a fresh attempt and add four entries, so shedding at
light load would push every other cause out of the log. The line's give-up
stays its newest entry, and CAL_TABLE still takes every result.

Bad pulses
~~~~~~~~~~

The first bad pulse of a phase is logged with cause 7 (missing) or 8 (early),
action logged and repeat count 1. A second bad pulse in a row puts the phase
in coarse-only mode and is logged with action coarse-only and repeat count 2.
A good pulse ends the run. The fallback also starts an attempt on the phase's
line, whose causes are logged as line entries (see Recovery of a degraded
phase).

Protection
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Condition
     - Cause
     - Response
   * - Overvoltage
     - 9
     - OV_CFG.RESPONSE, default latch
   * - Undervoltage, after power good
     - 10
     - UV_CFG.RESPONSE, default hiccup
   * - Per-phase overcurrent, after COUNT sets
     - 11
     - OC_PHASE_CFG.RESPONSE, default hiccup
   * - Total overcurrent, after COUNT sets
     - 12
     - OC_TOTAL_CFG.RESPONSE, default hiccup
   * - Over-temperature
     - 13
     - OT_CFG.RESPONSE, default shutdown

Latch goes to LATCHED. Shutdown goes to FAULT_OFF, which is left when the
condition has cleared (for over-temperature, when the sample falls below
LIMIT minus HYSTERESIS) and the rail has been in FAULT_OFF for at least
HICCUP_CFG.WAIT_US ticks. The minimum off time is needed because
undervoltage and overcurrent clear as soon as the stages are off (the
reference is 0 in FAULT_OFF and the phase currents fall), and would otherwise
restart the rail at once. Hiccup goes to HICCUP_WAIT. Shutdown and hiccup
both count against HICCUP_CFG.MAX (see Reference and rail sequencing). Log
only writes the entry and changes nothing.

A protection cause is logged once per response, with source rail, the action
taken and repeat count 1. Its index is 0, except for per-phase overcurrent,
whose index is the lowest phase whose count has reached max(COUNT, 1) in the
cycle the condition rises. The hiccup-limit entry has index 0 and action latch
(4).

A condition counts in a cycle when its flag is high and the rail is in
SOFTSTART or REGULATE, with two exceptions: undervoltage counts only in
REGULATE, and overvoltage not while the soft-start hold masks it. The
condition rises in cycle F when it counts in cycle F and did not in cycle
F-1. The response is timed from F in the same way for latch, shutdown,
hiccup and the latch at the restart bound:

* at edge F+1 the rail enters its new state (``STATUS.RAIL_STATE``),
  ``pgood_o`` is low and ``fault_alert_o`` is high;
* from edge F+2, every ``ps_en_o`` and every ``ps_pwm_o`` is low, and a
  pulse in progress is cut at that edge;
* the entry is in the log from cycle F+3 when it waits alone (see Cause log).

While the rail already lets the condition count, F is the edge at which its
flag registers, and it follows from the sample that completes the condition.

.. list-table::
   :header-rows: 1

   * - Condition
     - Completing sample
     - Flag registered at F
     - ``ps_en_o`` low from
   * - Overvoltage, undervoltage
     - error sample registered at edge E0 (``adc_err_valid_i`` high in cycle
       E0-1)
     - E0+1
     - E0+3
   * - Per-phase overcurrent, where p is the lowest phase whose count
       reaches max(COUNT, 1) with the set
     - current-sense set accepted in cycle v
     - v+4+p
     - v+6+p
   * - Total overcurrent
     - current-sense set accepted in cycle v
     - v+12
     - v+14
   * - Over-temperature
     - temperature sample registered at edge T0 (``temp_valid_i`` high in
       cycle T0-1)
     - T0+1
     - T0+3

For example, take OV_CFG.COUNT at 2 and OV_CFG.RESPONSE at shutdown, with
the rail in REGULATE. ``adc_err_valid_i`` is high in cycles 999 and 1015,
and both samples are below -OV_CFG.THRESHOLD. They are registered at edges
1000 and 1016, and the count reaches 2 at edge 1017, which is F. At edge 1018
the rail enters FAULT_OFF, ``pgood_o`` falls and ``fault_alert_o`` rises.
From edge 1019 every ``ps_en_o`` and ``ps_pwm_o`` is low. The entry (source
rail, index 0, cause 9, action shutdown, repeat count 1) is in the log from
cycle 1020 and is stamped with the microsecond count of cycle 1017.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Requests in one cycle
     - Outcome
   * - APB write to a shadow register and that group's apply
     - The apply copies the old shadow value, and the new value waits for the
       next commit.
   * - COMMIT while groups are pending
     - Every group is pending again and applies at its next safe point.
   * - IRQ_STATUS clear and a new event on the same bit
     - The bit stays set.
   * - LOG_POP and a new entry
     - Both happen, and a full log accepts the new entry.
   * - LOG_POP with the log empty
     - No effect.
   * - FAULT_CLEAR and a new protection response
     - The response wins.
   * - RAIL_EN cleared and a protection response
     - OFF wins, except that a latch response still latches. The cause is
       logged with action logged.
   * - A trigger and a pending request
     - One request, served by one start.
   * - Several lines or phases raising causes
     - Every cause is logged, in the order given under Cause log.
   * - A queued delta and a pulse start on one phase
     - The start wins and the delta waits for the next pulse-done.
   * - CAL_CTRL.START, a recovery or a take-out recalibration on a line
       already calibrating, waiting for the answer to a failed attempt or
       holding a retry
     - The line's attempt, or its retry, continues with its retry count.
   * - A retry answer and a window start
     - The window start is not counted towards the held retry.
   * - The rail entering FAULT_OFF or HICCUP_WAIT, and a retry answer or a
       held retry
     - The retry is held and starts at its second window start.
   * - The rail entering OFF or LATCHED, and a retry answer, a held retry or
       its window start
     - The retry is dropped and the line's retry count starts again from 0.
   * - An add strobe and the result of the phase's attempt
     - The result stands and the attempt is not aborted.
   * - An add strobe and a waiting take-out recalibration
     - The recalibration is cancelled, also in the cycle in which its attempt
       would start.
   * - VID_TARGET write during a slew
     - The slew continues from the current code to the new target.
   * - TEL_PEAK_CLR and a new sample
     - The peak takes the new sample.

Checks and faults not listed here have no shared resource, so their order is
free.
