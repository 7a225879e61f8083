Registers
=========

The registers unit (``mrt_dpc_regs``) is the APB4 slave of the droop and
power controller. It holds every setting of the other units, applies the
shadowed settings at their safe points, counts the time base, shows the status
and counters of the units, reads the event log and drives the interrupt.

Throughout this section, *edge n* is a rising edge of ``clk_i``, and a value
registered at edge n is visible in *cycle n*, the cycle that follows edge n.
The settings structures are named by the package types (``dpc_det_cfg_t`` and
so on) and the units' signals by their port names. The register map assumes
the four-domain build. In a build with fewer domains, the blocks and bits of
the missing domains are treated as described under `Errors`_.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Port
     - Dir
     - Meaning
   * - ``clk_i``, ``rst_ni``
     - in
     - clock, synchronized active-low reset
   * - ``apb_psel_i``, ``apb_penable_i``, ``apb_pwrite_i``, ``apb_paddr_i``,
       ``apb_pwdata_i``, ``apb_pstrb_i``
     - in
     - APB4 request, 12-bit byte address, 32-bit data
   * - ``apb_prdata_o``, ``apb_pready_o``, ``apb_pslverr_o``
     - out
     - APB4 response, each from a flop
   * - ``droop_regs_open_i``
     - in
     - per domain, a droop event is open (merge time included)
   * - ``droop_regs_level_i``
     - in
     - per domain, detector level (``droop_thr_level_q3``)
   * - ``droop_regs_counters_i``
     - in
     - per domain, trip and residency counters
   * - ``sense_regs_health_i``, ``sense_regs_judge_i``
     - in
     - per domain, sense health and the last judged sample
   * - ``pwr_regs_meter_i``, ``pwr_regs_pkg_power_i``, ``pwr_regs_pkg_trip_i``
     - in
     - meter results and the package peak-power trip
   * - ``pwr_regs_energy_i``, ``pwr_regs_pkg_avg_i``, ``pwr_regs_cur_avg_i``
     - in
     - energy counter and averages, each from a copy written whole in one cycle
   * - ``lim_regs_cap_i``, ``lim_regs_floor_i``
     - in
     - per domain, applied cap and floor request
   * - ``lim_regs_apply_i``
     - in
     - safe point of the limiter groups
   * - ``thr_regs_level_i``, ``thr_regs_prochot_i``
     - in
     - per domain throttle output level, PROCHOT asserted
   * - ``log_regs_head_i``, ``log_regs_count_i``, ``log_regs_drops_i``
     - in
     - oldest log entry (all zero while empty), entries held, drop count
   * - ``log_regs_pushed_i``, ``log_regs_dropped_i``
     - in
     - log write and drop strobes
   * - ``regs_all_glb_o``, ``regs_all_time_o``
     - out
     - global settings and the time base
   * - ``regs_det_cfg_o``, ``regs_thr_cfg_o``, ``regs_lim_pkg_cfg_o``,
       ``regs_lim_dom_cfg_o``
     - out
     - live copies of the shadow groups
   * - ``regs_thr_force_o``, ``regs_pwr_cfg_o``, ``regs_pwr_pkg_cfg_o``
     - out
     - direct settings
   * - ``regs_droop_close_o``
     - out
     - per domain, close the open event (forced commit)
   * - ``regs_log_pop_o``
     - out
     - remove the head entry of the log
   * - ``irq_o``
     - out
     - interrupt, from a flop

Every output is driven from a flop except ``regs_droop_close_o``, which is the
AND of a flop and ``droop_regs_open_i``.

Transfers
---------

The slave has one wait state. A transfer takes a setup cycle (``psel`` high,
``penable`` low) and two access cycles (``psel`` and ``penable`` high).
``apb_pready_o`` is low in the first access cycle and high in the second.
``apb_prdata_o`` and ``apb_pslverr_o`` are valid while ``apb_pready_o`` is
high and are 0 in every other cycle. The next transfer can start with its
setup cycle in the cycle that follows the second access cycle. ``apb_pprot_i``
is ignored (the top does not connect it).

The address, ``apb_pwrite_i`` and the decode are taken in the setup cycle.
A read returns the register's content as it is in the first access cycle. A
write takes ``apb_pwdata_i`` and ``apb_pstrb_i`` in the second access cycle
and is registered at the edge that ends it, so if that is edge n, the new
value is visible in cycle n, both over APB and at the unit outputs of the
direct registers.

Byte strobes and access types
-----------------------------

``apb_pstrb_i`` selects the byte lanes of a write. A field bit in a lane whose
strobe is low keeps its value. A W1 or W1C bit acts only if its lane's strobe
is high. Strobes are ignored on reads. Reserved bits read as 0 and ignore
writes.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Access
     - Behaviour
   * - RW
     - read and write
   * - RO
     - read only, a write is refused with PSLVERR
   * - W1
     - writing 1 acts once, writing 0 does nothing, reads as 0
   * - W1C
     - writing 1 clears the bit, writing 0 does nothing

Errors
------

``apb_pslverr_o`` is raised with ``apb_pready_o``, and the transfer has no
effect, for:

* an address that is not word aligned (``apb_paddr_i[1:0]`` not 0);
* a word address that holds no register in the map below, which includes the
  gaps in each block and every domain block of a domain at or above
  ``NumDomains``;
* a write to a register whose fields are all RO.

A refused read returns 0. A read of a W1 register (COMMIT, FORCE_COMMIT,
LOG_POP) is not an error and returns 0. In a build with fewer than four
domains, the bits of the missing domains in CTRL, COMMIT, FORCE_COMMIT and
PENDING are reserved: they read as 0 and writes to them have no effect.

Settings and shadow groups
--------------------------

The global, meter, package meter and force registers act directly. Their
value drives the unit outputs from the cycle after the write
(``regs_all_glb_o``, ``regs_pwr_cfg_o``, ``regs_pwr_pkg_cfg_o``,
``regs_thr_force_o``).

The other settings are held in shadow groups. A write changes the shadow,
and a read returns the shadow. The units work from a live copy, which takes
the whole shadow of its group at once when the group is applied.

.. list-table::
   :header-rows: 1
   :widths: 22 38 40

   * - Group
     - Registers
     - Safe point (cycle in which a pending group applies)
   * - Detector, per domain d
     - DET_LEVEL1 to DET_LEVEL3, DET_SLOPE, DET_BLANK, DET_TIMING, DET_REF,
       DET_LOAD_LINE, DET_STALE
     - ``droop_regs_open_i[d]`` is low
   * - Throttle, per domain d
     - THR_ACTION, THR_FAULT, THR_TIMING
     - ``thr_regs_level_i[d]`` is 0
   * - Limiter, per domain d
     - LIM_CUR_LIMIT, LIM_CUR_GAINS, LIM_CAPS
     - ``lim_regs_apply_i`` is high, or CTRL.ENABLE is 0
   * - Package limiter
     - LIM_LONG_LIMIT, LIM_LONG_GAINS, LIM_SHORT_LIMIT, LIM_SHORT_GAINS,
       LIM_ERR_SHIFT, LIM_CTL
     - ``lim_regs_apply_i`` is high, or CTRL.ENABLE is 0

CTRL.ENABLE in the safe point is the register's value in that cycle. The
limiter is held in its reset state while the block is disabled and then never
raises ``lim_regs_apply_i``, so its groups apply while it is disabled too.

Commit
~~~~~~

Writing 1 to a bit of COMMIT marks its group pending. A pending group
applies in the first cycle in which its safe point holds. If the COMMIT
write ends at edge n, the group is pending in cycle n, so the earliest it can
apply is cycle n. A group that applies in cycle c copies the shadow as it is
in cycle c into the live copy at edge c+1. The unit sees the new settings from
cycle c+1 on, and the group is no longer pending in cycle c+1. For the
limiter groups, this is the cycle after ``lim_regs_apply_i``, as the limiter
expects.

PENDING shows the pending flags. A write to a shadow register that ends at
the same edge as an apply changes only the shadow, and needs another commit
to reach the live copy. A COMMIT write that ends at the same edge as an apply
of the same group leaves the group pending, so it applies once more at its
next safe point.

Note that an event that the droop unit opens at edge c+1, after a detector
group applied in cycle c, was judged with the old settings and runs with the
new ones.

Forced commit
~~~~~~~~~~~~~

Writing 1 to a bit of FORCE_COMMIT applies the detector or throttle group at
once, whether it is pending or not. If the write ends at edge n, the group
applies in cycle n (live copy from cycle n+1, pending flag cleared in cycle
n+1) without regard to its safe point. For a detector group of domain d,
``regs_droop_close_o[d]`` is high in cycle n if ``droop_regs_open_i[d]`` is
high in cycle n, and the droop unit closes the event at edge n+1, the same
edge at which the new settings arrive. The limiter groups have no forced
commit. To apply them while the block runs, wait for the next control tick.

Timing summary
--------------

The table collects the cycles at which an access takes effect. A write
transfer ends at edge n, and the first access cycle of a read is cycle c.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Access
     - Effect
   * - write to a direct register (CTRL, TICK, PROCHOT_MIN, PKG_PEAK_POWER,
       PKG_AVG_K, PWR_*, THR_FORCE, IRQ_ENABLE)
     - new value at the unit outputs and over APB from cycle n
   * - write to a shadow register
     - new shadow value over APB from cycle n, live copy unchanged
   * - COMMIT
     - PENDING set from cycle n, the group applies in the first cycle at or
       after cycle n in which its safe point holds, live copy from the cycle
       after that
   * - FORCE_COMMIT
     - applies in cycle n, live copy from cycle n+1, ``regs_droop_close_o``
       in cycle n if the event is open
   * - LOG_POP
     - ``regs_log_pop_o`` high in cycle n, head removed at edge n+1
   * - IRQ_STATUS (W1C)
     - bit clear from cycle n, unless its event is also registered at edge n
   * - read of ENERGY_LO
     - high word captured at edge c+1
   * - any read
     - returns the content in cycle c

The live copies of the shadow groups cannot be read over APB.

The interrupt
-------------

IRQ_STATUS has two bits, set by the log's strobes. LOG_PUSH is set at edge
c+1 if ``log_regs_pushed_i`` is high in cycle c, and LOG_DROP likewise by
``log_regs_dropped_i``. A W1C write clears a bit at the edge that ends the
transfer, and an event at the same edge wins over the clear. IRQ_ENABLE
selects the bits that raise the interrupt.

``irq_o`` comes from a flop that is loaded from the next values of the
registers, so in every cycle it equals CTRL.ENABLE AND the OR of (IRQ_STATUS
AND IRQ_ENABLE), all three taken in that same cycle. It is low in reset and
while CTRL.ENABLE is 0. Status bits are still set while the block is
disabled.

Status, counters and energy
---------------------------

The RO registers show the units' outputs as they are in the first access
cycle of the read, without a register stage in between. Each counter and
average fits in one word and is read whole. No counter is cleared by a read.
The trip and residency counters, the energy counter and the averages are held
at 0 by their units while the block is disabled.

The energy counter is 64 bits wide. A read of ENERGY_LO returns bits 31:0 of
``pwr_regs_energy_i`` in its first access cycle, and at the edge that ends
that cycle it captures bits 63:32 of the same value. A read of ENERGY_HI
returns the captured word, not the live one, so read ENERGY_LO first and then
ENERGY_HI to get one value of the counter. The captured word is 0 after reset
and changes only on a read of ENERGY_LO.

The time base
-------------

The registers unit counts the time base, described in the reset section
(see the section "Reset and enable"). NOW reads ``regs_all_time_o.now`` in the
first access cycle of the read.

Register map
------------

Offsets are byte offsets from the block base. The Content column names the
field of the package structure that a setting drives: ``glb`` is
``regs_all_glb_o``, ``det``, ``thr``, ``pwr`` and ``lim_dom`` are element d of
``regs_det_cfg_o``, ``regs_thr_cfg_o``, ``regs_pwr_cfg_o`` and
``regs_lim_dom_cfg_o``, ``thr_force`` is ``regs_thr_force_o[d]``, ``pkg`` is
``regs_pwr_pkg_cfg_o`` and ``lim_pkg`` is ``regs_lim_pkg_cfg_o``. A status
field names the input that it shows: ``judge``, ``health``, ``meter`` and
``counters`` are element d of ``sense_regs_judge_i``, ``sense_regs_health_i``,
``pwr_regs_meter_i`` and ``droop_regs_counters_i``. A signed field is two's
complement within its bits, and the bits above it read as 0. Times are in
``clk_i`` cycles unless the name says otherwise.

The ID register reads 0x44500101: design code 0x4450 ("DP"), release 1.1.

Global
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 16 14 7 6 9 40

   * - Offset
     - Register
     - Field
     - Bits
     - Access
     - Reset
     - Content
   * - 0x000
     - ID
     - MINOR
     - 7:0
     - RO
     - 1
     - release minor
   * -
     -
     - MAJOR
     - 15:8
     - RO
     - 1
     - release major
   * -
     -
     - DESIGN
     - 31:16
     - RO
     - 0x4450
     - design code, "DP"
   * - 0x004
     - CTRL
     - ENABLE
     - 0
     - RW
     - 0
     - ``glb.enable``
   * -
     -
     - DOMAIN_MASK
     - 11:8
     - RW
     - 0xF
     - ``glb.domain_mask``, bit d for domain d
   * - 0x008
     - COMMIT
     - DET
     - 3:0
     - W1
     - 0
     - bit d, detector group of domain d
   * -
     -
     - THR
     - 11:8
     - W1
     - 0
     - bit 8+d, throttle group of domain d
   * -
     -
     - LIM_DOM
     - 19:16
     - W1
     - 0
     - bit 16+d, limiter group of domain d
   * -
     -
     - LIM_PKG
     - 24
     - W1
     - 0
     - package limiter group
   * - 0x00C
     - FORCE_COMMIT
     - DET
     - 3:0
     - W1
     - 0
     - bit d, detector group of domain d
   * -
     -
     - THR
     - 11:8
     - W1
     - 0
     - bit 8+d, throttle group of domain d
   * - 0x010
     - PENDING
     - DET
     - 3:0
     - RO
     - 0
     - bit d, detector group of domain d
   * -
     -
     - THR
     - 11:8
     - RO
     - 0
     - bit 8+d, throttle group of domain d
   * -
     -
     - LIM_DOM
     - 19:16
     - RO
     - 0
     - bit 16+d, limiter group of domain d
   * -
     -
     - LIM_PKG
     - 24
     - RO
     - 0
     - package limiter group
   * - 0x014
     - STATUS
     - PROCHOT
     - 0
     - RO
     - 0
     - ``thr_regs_prochot_i``
   * -
     -
     - PKG_TRIP
     - 1
     - RO
     - 0
     - ``pwr_regs_pkg_trip_i``
   * - 0x018
     - IRQ_STATUS
     - LOG_PUSH
     - 0
     - W1C
     - 0
     - an entry was written to the log
   * -
     -
     - LOG_DROP
     - 1
     - W1C
     - 0
     - a log request was dropped
   * - 0x01C
     - IRQ_ENABLE
     - LOG_PUSH
     - 0
     - RW
     - 0
     - enable of LOG_PUSH
   * -
     -
     - LOG_DROP
     - 1
     - RW
     - 0
     - enable of LOG_DROP
   * - 0x020
     - TICK
     - DIV
     - 15:0
     - RW
     - 399
     - ``glb.tick_div``
   * - 0x024
     - PROCHOT_MIN
     - TIME
     - 15:0
     - RW
     - 400
     - ``glb.prochot_min``, cycles
   * - 0x028
     - NOW
     - TIME
     - 31:0
     - RO
     - 0
     - ``regs_all_time_o.now``

Event log
~~~~~~~~~

The log's read-out and pop are described in the section "Event log". The
LOG_TIME, LOG_INFO and LOG_DURATION words show the oldest entry, and read as
0 while the log is empty.

.. list-table::
   :header-rows: 1
   :widths: 8 16 14 7 6 9 40

   * - Offset
     - Register
     - Field
     - Bits
     - Access
     - Reset
     - Content
   * - 0x040
     - LOG_STATUS
     - COUNT
     - 4:0
     - RO
     - 0
     - ``log_regs_count_i``, entries held, 0 to 16
   * -
     -
     - DROPS
     - 31:16
     - RO
     - 0
     - ``log_regs_drops_i``
   * - 0x044
     - LOG_TIME
     - TIME_STAMP
     - 31:0
     - RO
     - 0
     - ``log_regs_head_i.time_stamp``
   * - 0x048
     - LOG_INFO
     - CAUSE
     - 3:0
     - RO
     - 0
     - ``log_regs_head_i.cause``
   * -
     -
     - DOMAIN
     - 5:4
     - RO
     - 0
     - ``log_regs_head_i.domain``
   * -
     -
     - LEVEL
     - 9:8
     - RO
     - 0
     - ``log_regs_head_i.level``
   * -
     -
     - DEFICIT
     - 29:16
     - RO
     - 0
     - ``log_regs_head_i.deficit``, signed
   * -
     -
     - VALID
     - 31
     - RO
     - 0
     - ``log_regs_count_i`` is not 0
   * - 0x04C
     - LOG_DURATION
     - DURATION
     - 23:0
     - RO
     - 0
     - ``log_regs_head_i.duration``
   * - 0x050
     - LOG_POP
     - POP
     - 0
     - W1
     - 0
     - remove the head entry

Package meter
~~~~~~~~~~~~~

PKG_PEAK_POWER and PKG_AVG_K act directly. The other words are read only.

.. list-table::
   :header-rows: 1
   :widths: 8 16 14 7 6 9 40

   * - Offset
     - Register
     - Field
     - Bits
     - Access
     - Reset
     - Content
   * - 0x080
     - PKG_PEAK_POWER
     - POWER
     - 25:0
     - RW
     - 0x3FFFFFF
     - ``pkg.peak_power``
   * - 0x084
     - PKG_AVG_K
     - LONG_K
     - 4:0
     - RW
     - 14
     - ``pkg.long_avg_k``
   * -
     -
     - SHORT_K
     - 12:8
     - RW
     - 10
     - ``pkg.short_avg_k``
   * - 0x090
     - PKG_POWER
     - POWER
     - 25:0
     - RO
     - 0
     - ``pwr_regs_pkg_power_i``
   * - 0x094
     - PKG_LONG_AVG
     - POWER
     - 25:0
     - RO
     - 0
     - ``pwr_regs_pkg_avg_i.long_power``
   * - 0x098
     - PKG_SHORT_AVG
     - POWER
     - 25:0
     - RO
     - 0
     - ``pwr_regs_pkg_avg_i.short_power``
   * - 0x0A0
     - ENERGY_LO
     - ENERGY
     - 31:0
     - RO
     - 0
     - ``pwr_regs_energy_i[31:0]``, captures bits 63:32
   * - 0x0A4
     - ENERGY_HI
     - ENERGY
     - 31:0
     - RO
     - 0
     - bits 63:32 captured by the last ENERGY_LO read

Package limiter group
~~~~~~~~~~~~~~~~~~~~~

Every register here belongs to the package limiter group (COMMIT.LIM_PKG).

.. list-table::
   :header-rows: 1
   :widths: 8 16 14 7 6 9 40

   * - Offset
     - Register
     - Field
     - Bits
     - Access
     - Reset
     - Content
   * - 0x0C0
     - LIM_LONG_LIMIT
     - POWER
     - 25:0
     - RW
     - 0x3FFFFFF
     - ``lim_pkg.long_limit``
   * - 0x0C4
     - LIM_LONG_GAINS
     - KP
     - 15:0
     - RW
     - 256
     - ``lim_pkg.long_gains.kp``
   * -
     -
     - KI
     - 31:16
     - RW
     - 16
     - ``lim_pkg.long_gains.ki``
   * - 0x0C8
     - LIM_SHORT_LIMIT
     - POWER
     - 25:0
     - RW
     - 0x3FFFFFF
     - ``lim_pkg.short_limit``
   * - 0x0CC
     - LIM_SHORT_GAINS
     - KP
     - 15:0
     - RW
     - 256
     - ``lim_pkg.short_gains.kp``
   * -
     -
     - KI
     - 31:16
     - RW
     - 16
     - ``lim_pkg.short_gains.ki``
   * - 0x0D0
     - LIM_ERR_SHIFT
     - LONG
     - 4:0
     - RW
     - 8
     - ``lim_pkg.long_gains.err_shift``
   * -
     -
     - SHORT
     - 12:8
     - RW
     - 8
     - ``lim_pkg.short_gains.err_shift``
   * - 0x0D4
     - LIM_CTL
     - PERIOD_M1
     - 9:0
     - RW
     - 9
     - ``lim_pkg.ctl_period_m1``, ticks less 1
   * -
     -
     - RAISE_STEP
     - 23:16
     - RW
     - 4
     - ``lim_pkg.raise_step``
   * -
     -
     - FLOOR_TICKS
     - 31:24
     - RW
     - 16
     - ``lim_pkg.floor_ticks``

Domain blocks
~~~~~~~~~~~~~

Domain d has a block at 0x100 + 0x100 x d (0x100, 0x200, 0x300 and 0x400).
The offsets below are from the start of the block. DET_* registers belong to
the detector group of the domain, THR_ACTION, THR_FAULT and THR_TIMING to
its throttle group, and LIM_* to its limiter group. THR_FORCE and the PWR_*
registers act directly. The DOM_* registers are read only. Level n of the
detector (DET_LEVELn, Ln, DOM_TRIPSn, DOM_RESIDn) is index n-1 of the
package's arrays.

.. list-table::
   :header-rows: 1
   :widths: 8 16 14 7 6 9 40

   * - Offset
     - Register
     - Field
     - Bits
     - Access
     - Reset
     - Content
   * - 0x00
     - DET_LEVEL1
     - THRESHOLD
     - 11:0
     - RW
     - 40
     - ``det.threshold[0]``
   * -
     -
     - FILTER_M1
     - 19:16
     - RW
     - 0
     - ``det.filter_m1[0]``
   * -
     -
     - HYSTERESIS
     - 31:24
     - RW
     - 10
     - ``det.hysteresis[0]``
   * - 0x04
     - DET_LEVEL2
     - THRESHOLD
     - 11:0
     - RW
     - 80
     - ``det.threshold[1]``
   * -
     -
     - FILTER_M1
     - 19:16
     - RW
     - 0
     - ``det.filter_m1[1]``
   * -
     -
     - HYSTERESIS
     - 31:24
     - RW
     - 10
     - ``det.hysteresis[1]``
   * - 0x08
     - DET_LEVEL3
     - THRESHOLD
     - 11:0
     - RW
     - 120
     - ``det.threshold[2]``
   * -
     -
     - FILTER_M1
     - 19:16
     - RW
     - 0
     - ``det.filter_m1[2]``
   * -
     -
     - HYSTERESIS
     - 31:24
     - RW
     - 10
     - ``det.hysteresis[2]``
   * - 0x0C
     - DET_SLOPE
     - THRESHOLD
     - 11:0
     - RW
     - 40
     - ``det.slope_threshold``
   * -
     -
     - SPAN
     - 13:12
     - RW
     - 2
     - ``det.slope_span``
   * -
     -
     - EN
     - 15
     - RW
     - 0
     - ``det.slope_en``
   * -
     -
     - FLOOR
     - 29:16
     - RW
     - 20
     - ``det.slope_floor``, signed
   * - 0x10
     - DET_BLANK
     - STEP
     - 11:0
     - RW
     - 20
     - ``det.blank_step``
   * -
     -
     - TIME
     - 31:16
     - RW
     - 400
     - ``det.blank_time``
   * - 0x14
     - DET_TIMING
     - MERGE_TIME
     - 15:0
     - RW
     - 400
     - ``det.merge_time``
   * -
     -
     - SENSE_TIMEOUT
     - 31:16
     - RW
     - 400
     - ``det.sense_timeout``
   * - 0x18
     - DET_REF
     - OVERRIDE
     - 11:0
     - RW
     - 1600
     - ``det.ref_override``
   * -
     -
     - SEL_REG
     - 16
     - RW
     - 0
     - ``det.ref_sel_reg``
   * - 0x1C
     - DET_LOAD_LINE
     - OFFSET
     - 9:0
     - RW
     - 0
     - ``det.offset``, signed
   * -
     -
     - RLL
     - 27:16
     - RW
     - 0
     - ``det.rll``
   * - 0x20
     - DET_STALE
     - CURRENT
     - 11:0
     - RW
     - 0
     - ``det.stale_current``
   * -
     -
     - STUCK_COUNT
     - 23:16
     - RW
     - 64
     - ``det.stuck_count``
   * - 0x40
     - THR_ACTION
     - L1_LEVEL
     - 1:0
     - RW
     - 1
     - ``thr.action[0].level``
   * -
     -
     - L1_BOOST
     - 2
     - RW
     - 0
     - ``thr.action[0].boost``
   * -
     -
     - L1_PROCHOT
     - 3
     - RW
     - 0
     - ``thr.action[0].prochot``
   * -
     -
     - L2_LEVEL
     - 9:8
     - RW
     - 2
     - ``thr.action[1].level``
   * -
     -
     - L2_BOOST
     - 10
     - RW
     - 1
     - ``thr.action[1].boost``
   * -
     -
     - L2_PROCHOT
     - 11
     - RW
     - 0
     - ``thr.action[1].prochot``
   * -
     -
     - L3_LEVEL
     - 17:16
     - RW
     - 3
     - ``thr.action[2].level``
   * -
     -
     - L3_BOOST
     - 18
     - RW
     - 1
     - ``thr.action[2].boost``
   * -
     -
     - L3_PROCHOT
     - 19
     - RW
     - 1
     - ``thr.action[2].prochot``
   * - 0x44
     - THR_FAULT
     - BLIND_LEVEL
     - 1:0
     - RW
     - 2
     - ``thr.blind_level``
   * -
     -
     - STALE_LEVEL
     - 5:4
     - RW
     - 1
     - ``thr.stale_level``
   * -
     -
     - PKG_TRIP_LEVEL
     - 9:8
     - RW
     - 2
     - ``thr.pkg_trip_level``
   * -
     -
     - PKG_TRIP_PROCHOT
     - 10
     - RW
     - 1
     - ``thr.pkg_trip_prochot``
   * -
     -
     - CUR_TRIP_LEVEL
     - 13:12
     - RW
     - 2
     - ``thr.cur_trip_level``
   * -
     -
     - CUR_TRIP_PROCHOT
     - 14
     - RW
     - 1
     - ``thr.cur_trip_prochot``
   * - 0x48
     - THR_TIMING
     - HOLD
     - 15:0
     - RW
     - 400
     - ``thr.hold_time``
   * -
     -
     - RELEASE
     - 31:16
     - RW
     - 200
     - ``thr.release_time``
   * - 0x4C
     - THR_FORCE
     - LEVEL
     - 1:0
     - RW
     - 0
     - ``thr_force``
   * - 0x60
     - PWR_VOLT_CORR
     - OFFSET
     - 9:0
     - RW
     - 0
     - ``pwr.volt_offset``, signed
   * -
     -
     - GAIN
     - 27:16
     - RW
     - 2048
     - ``pwr.volt_gain``
   * - 0x64
     - PWR_CUR_CORR
     - OFFSET
     - 9:0
     - RW
     - 0
     - ``pwr.cur_offset``, signed
   * -
     -
     - GAIN
     - 27:16
     - RW
     - 2048
     - ``pwr.cur_gain``
   * - 0x68
     - PWR_PEAK
     - CURRENT
     - 11:0
     - RW
     - 4095
     - ``pwr.peak_current``
   * - 0x6C
     - PWR_CTRL
     - TELEM_TIMEOUT
     - 15:0
     - RW
     - 400
     - ``pwr.telem_timeout``
   * -
     -
     - CUR_AVG_K
     - 20:16
     - RW
     - 10
     - ``pwr.cur_avg_k``
   * - 0x70
     - PWR_STALE
     - POWER
     - 23:0
     - RW
     - 0
     - ``pwr.stale_power``
   * - 0x80
     - LIM_CUR_LIMIT
     - CURRENT
     - 11:0
     - RW
     - 4095
     - ``lim_dom.cur_limit``
   * -
     -
     - ERR_SHIFT
     - 20:16
     - RW
     - 0
     - ``lim_dom.cur_gains.err_shift``
   * - 0x84
     - LIM_CUR_GAINS
     - KP
     - 15:0
     - RW
     - 256
     - ``lim_dom.cur_gains.kp``
   * -
     -
     - KI
     - 31:16
     - RW
     - 16
     - ``lim_dom.cur_gains.ki``
   * - 0x88
     - LIM_CAPS
     - SW_MAX
     - 7:0
     - RW
     - 255
     - ``lim_dom.sw_max``
   * -
     -
     - FAILSAFE
     - 15:8
     - RW
     - 128
     - ``lim_dom.failsafe_cap``
   * -
     -
     - FLOOR
     - 23:16
     - RW
     - 16
     - ``lim_dom.cap_floor``
   * - 0xC0
     - DOM_STATUS
     - DROOP_LEVEL
     - 1:0
     - RO
     - 0
     - ``droop_regs_level_i[d]``
   * -
     -
     - THR_LEVEL
     - 5:4
     - RO
     - 0
     - ``thr_regs_level_i[d]``
   * -
     -
     - OPEN
     - 8
     - RO
     - 0
     - ``droop_regs_open_i[d]``
   * -
     -
     - SENSE_LOST
     - 9
     - RO
     - 0
     - ``health.lost``
   * -
     -
     - SENSE_STUCK
     - 10
     - RO
     - 0
     - ``health.stuck``
   * -
     -
     - TELEM_STALE
     - 11
     - RO
     - 0
     - ``meter.stale``
   * -
     -
     - CUR_TRIP
     - 12
     - RO
     - 0
     - ``meter.cur_trip``
   * -
     -
     - CAP_FLOOR
     - 13
     - RO
     - 0
     - ``lim_regs_floor_i[d]``
   * -
     -
     - CAP
     - 23:16
     - RO
     - 255
     - ``lim_regs_cap_i[d]``
   * - 0xC4
     - DOM_JUDGE
     - DEFICIT
     - 13:0
     - RO
     - 0
     - ``judge.deficit``, signed
   * -
     -
     - OVER
     - 18:16
     - RO
     - 0
     - ``judge.over``, bit 16+k for index k
   * -
     -
     - UNDER
     - 22:20
     - RO
     - 0
     - ``judge.under``, bit 20+k for index k
   * -
     -
     - SLOPE_TRIP
     - 24
     - RO
     - 0
     - ``judge.slope_trip``
   * -
     -
     - REF_STEP
     - 25
     - RO
     - 0
     - ``judge.ref_step``
   * -
     -
     - VALID
     - 31
     - RO
     - 0
     - ``judge.valid``
   * - 0xC8
     - DOM_METER
     - VOLT
     - 11:0
     - RO
     - 0
     - ``meter.volt``
   * -
     -
     - CURRENT
     - 27:16
     - RO
     - 0
     - ``meter.current``
   * - 0xCC
     - DOM_POWER
     - POWER
     - 23:0
     - RO
     - 0
     - ``meter.power``
   * - 0xD0
     - DOM_CUR_AVG
     - CURRENT
     - 11:0
     - RO
     - 0
     - ``pwr_regs_cur_avg_i[d]``
   * - 0xE0
     - DOM_TRIPS1
     - COUNT
     - 15:0
     - RO
     - 0
     - ``counters.trips[0]``
   * - 0xE4
     - DOM_TRIPS2
     - COUNT
     - 15:0
     - RO
     - 0
     - ``counters.trips[1]``
   * - 0xE8
     - DOM_TRIPS3
     - COUNT
     - 15:0
     - RO
     - 0
     - ``counters.trips[2]``
   * - 0xF0
     - DOM_RESID1
     - TIME_US
     - 31:0
     - RO
     - 0
     - ``counters.residency_us[0]``
   * - 0xF4
     - DOM_RESID2
     - TIME_US
     - 31:0
     - RO
     - 0
     - ``counters.residency_us[1]``
   * - 0xF8
     - DOM_RESID3
     - TIME_US
     - 31:0
     - RO
     - 0
     - ``counters.residency_us[2]``

Reset values
~~~~~~~~~~~~

After reset the block is disabled and every domain is in DOMAIN_MASK. Once
you set CTRL.ENABLE, the defaults give a working droop response on every
domain: levels 1 to 3 at deficits of 20, 40 and 60 mV (40, 80 and 120 codes),
a filter of one sample, 5 mV of hysteresis, throttle levels 1 to 3 with boost
from level 2 and PROCHOT at level 3, a hold time of 1 us and a release
interval of 0.5 us, and a 1 us sense and telemetry timeout. The microsecond
tick divides by 400. The slope trip and the load line are off, the reference
comes from ``vr_ref_i``, and the telemetry gains are 1.0. Every power and
current limit is at its maximum, so the limiter loops never bind and the caps
stay at 255 until you lower a limit, as long as telemetry arrives (a domain
with lost telemetry takes its fail-safe cap of 128).
