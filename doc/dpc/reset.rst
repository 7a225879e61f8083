Reset and enable
================

The droop and power controller has one clock, ``clk_i``, and one reset,
``rst_ni``. The reset is asserted asynchronously and released through a
two-flop synchronizer in the top, so the core leaves reset at the second rising
edge of ``clk_i`` after ``rst_ni`` rises. In this section that edge is edge 0,
and cycle 0 is the first cycle out of reset. As in the section "Registers", a
value registered at edge n is visible in cycle n.

While in reset
--------------

While the core is in reset, every flop of the block holds its reset value and
the outputs are idle:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Output
     - Value in reset
   * - ``thr_level_o``
     - 0 on every domain
   * - ``vr_boost_o``
     - 0
   * - ``cap_value_o``, ``cap_update_o``
     - 255 on every domain, no update strobe
   * - ``prochot_no``
     - 1 (PROCHOT deasserted)
   * - ``irq_o``
     - 0
   * - ``apb_pready_o``, ``apb_pslverr_o``, ``apb_prdata_o``
     - 0, so no APB transfer completes

An APB transfer that is under way when reset is asserted is abandoned. A
write has no effect unless its last access cycle ended before the reset, and
the master must start it again after reset.

Leaving reset
-------------

Every register holds its reset value in cycle 0, as listed in the register
map. The APB port works from cycle 0 whether or not the block is enabled. A
transfer whose setup cycle is cycle 0 completes normally, with
``apb_pready_o`` high in cycle 2, and a write in it takes effect at edge 3.
Out of reset, ``apb_pready_o`` rises in the second access cycle of every
transfer and never waits for CTRL.ENABLE.

A transfer whose setup cycle falls before cycle 0 is not decoded, because no
port accepts a transfer while the logic behind it is in reset. The slave then
treats its first access cycle out of reset as an access without a setup cycle.
``apb_pready_o`` and ``apb_pslverr_o`` are high in the next cycle, the read
data is 0, and a write has no effect.

The throttle, cap, boost, PROCHOT and interrupt outputs stay idle until you
set CTRL.ENABLE. You can program every setting, commit the shadow groups and
read every register before that.

Enable
------

CTRL.ENABLE drives ``regs_all_glb_o.enable`` directly. While it is 0, every
unit except the registers and the time base is held in its reset state by a
synchronous clear: it raises no event and no log request, its counters, energy
and averages stay at 0, and its outputs are idle as in reset. The event log is
not cleared. Its entries and drop count stay, and you can read and pop it
while the block is disabled.

If the write that sets CTRL.ENABLE ends at edge n, the units see the enable in
cycle n and leave their reset state at edge n+1. If the write that clears it
ends at edge n, the units see 0 in cycle n and are back in their reset state
in cycle n+1. A power-meter or limiter request raised in cycle n still
reaches the log. A sense or droop request reaches it only if its domain is
active in the cycle in which the request is valid.
The interrupt follows CTRL.ENABLE in the same cycle (see the section
"Registers", the interrupt).

Domain mask
-----------

CTRL.DOMAIN_MASK drives ``regs_all_glb_o.domain_mask`` directly, one bit per
domain. A domain whose bit is 0 is held in its reset state exactly as the whole
block is while disabled, with the same timing. The package power sum, the
energy counter and the limiter ignore it (its power term is 0). Its
registers can still be written and read. Bits of ``domain_mask`` at or above
``NumDomains`` are 0.

Time base
---------

The registers unit counts the time base on ``regs_all_time_o``. It runs
whether or not the block is enabled, and only reset stops it.

``now`` is a 32-bit count of ``clk_i`` cycles. It is 0 in cycle 0, adds 1 at
every edge and wraps from 0xFFFFFFFF to 0.

``us_tick`` is high for one cycle in every TICK.DIV + 1 cycles. It comes from
a divider count that is 0 in cycle 0. At every edge, if the count is at least
TICK.DIV (the value in the cycle before the edge), the count becomes 0 and
``us_tick`` is high in the next cycle, otherwise the count adds 1 and
``us_tick`` is low in the next cycle. With TICK.DIV held at its reset value of
399, ``us_tick`` is high in the cycles in which ``now`` is 400, 800, 1200 and
so on, once per microsecond at 400 MHz. The first tick falls TICK.DIV + 1
cycles after reset ends. A new TICK.DIV is used from the cycle after its
write, and a count above a lowered TICK.DIV gives a tick at the next edge.
TICK.DIV = 0 gives a tick in every cycle from cycle 1 on.
