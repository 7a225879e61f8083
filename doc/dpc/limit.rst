Limiter
=======

The limiter (``mrt_dpc_limit``) sets a performance cap per domain from 0 to
255, where 255 means no cap. Two package loops hold the long-window and the
short-window package power averages under their limits, and one current loop
per domain holds that domain's current average under its limit. Every loop is
a PI controller, and all of them share one pipelined engine that steps one
loop per cycle at every control tick. A domain's cap is the lowest of the
loops that act on it, its software maximum and, while its telemetry is stale,
its fail-safe cap. A cap falls at once and rises by at most ``raise_step`` per
control tick. When a cap sits at its floor and its loop is still over its
limit, the limiter asks for PROCHOT.

All arithmetic is integer, so a reference model can match every cap exactly.
Throughout this section a value computed in cycle *c* and registered at the
edge that ends cycle *c* is visible in cycle *c+1*. *N* is ``NumDomains`` and
*C = N + 2* is the number of loops.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - Port
     - Direction
     - Meaning
   * - ``regs_lim_glb_i``
     - in
     - Global settings. Only ``enable`` and ``domain_mask`` are used.
   * - ``regs_lim_time_i``
     - in
     - Time base. Only ``now`` is used, to stamp log requests.
   * - ``regs_lim_pkg_cfg_i``, ``regs_lim_dom_cfg_i[d]``
     - in
     - Live limiter groups (see Registers).
   * - ``pwr_lim_meter_i[d]``
     - in
     - Meter results. Only ``stale`` is used.
   * - ``pwr_lim_pkg_avg_i``, ``pwr_lim_cur_avg_i[d]``
     - in
     - Integer parts of the package and current averages.
   * - ``pwr_lim_avg_done_i``
     - in
     - One-cycle pulse when the averages have changed.
   * - ``lim_regs_apply_o``
     - out
     - High in the control tick cycle. Pending limiter groups apply at the
       edge that ends it.
   * - ``cap_value_o[d]``, ``lim_all_cap_o[d]``
     - out
     - Cap of domain *d*. Both ports carry the same flops.
   * - ``cap_update_o[d]``
     - out
     - High for one cycle when ``cap_value_o[d]`` takes a new value.
   * - ``lim_thr_floor_o[d]``
     - out
     - PROCHOT request of domain *d* from floor detection.
   * - ``lim_log_floor_o[d]``
     - out
     - Log request with cause ``CAUSE_CAP_FLOOR``.

Every output comes from a flop except the ``time_stamp`` of a log request,
which is ``regs_lim_time_i.now`` of the request's cycle.

Enable and domain mask
----------------------

In a cycle in which ``enable`` is 0, every flop of the unit is cleared at the
edge that ends the cycle. In a cycle in which ``domain_mask[d]`` is 0, the
flops of domain *d* are cleared in the same way. The clear takes priority over
every other update in that cycle. Cleared state is:

* every cap and the package cap at 255, with no ``cap_update_o``,
* every integrator at 255 x 2^16 (16,711,680), so a loop starts at no cap,
* the control tick counter, the floor counters and the floor requests at 0.

Reset leaves the unit in the same state. A cap that is cleared to 255 by the
mask or the enable gives no ``cap_update_o``. The processor must treat ``cap_value_o`` as a level while
the block is disabled.

Control tick
------------

The limiter counts the pulses of ``pwr_lim_avg_done_i`` with a 10-bit counter.
At each pulse (cycle *A*) the counter restarts at 0 if it is at or above
``ctl_period_m1``, and counts up otherwise. A restart is a control tick, so
ticks fall every ``ctl_period_m1 + 1`` updates of the averages, which is every
``ctl_period_m1 + 1`` microseconds at the reset value of ``tick_div``. The
first tick after an enable comes at the ``ctl_period_m1 + 1``-th pulse.

A control tick starts a pass in cycle *T = A + 1*, in which
``lim_regs_apply_o`` is high. Pending limiter groups apply at the edge that
ends cycle *T*, and the pass reads the live groups from cycle *T+1*, so a
commit at a control tick always takes part in the pass that it starts. The
restart in cycle *A* itself compares with the ``ctl_period_m1`` that was live
before the commit.

A pass runs from cycle *T* to cycle *T + 2C + 5*. A control tick that falls
in one of these cycles (a pulse in cycle *A* with *A+1* in that range) is
skipped. It gives no ``lim_regs_apply_o`` and no pass, but the counter still
restarts. If you run with ``ctl_period_m1`` of 0, keep ``tick_div`` at
*2N + 9* or above and no tick is skipped.

Loops and engine
----------------

The loops are stepped in this order, one per cycle:

.. list-table::
   :header-rows: 1
   :widths: 14 26 30 30

   * - Loop *i*
     - Name
     - Limit
     - Average
   * - 0
     - long package loop
     - ``long_limit``
     - ``pwr_lim_pkg_avg_i.long_power``
   * - 1
     - short package loop
     - ``short_limit``
     - ``pwr_lim_pkg_avg_i.short_power``
   * - 2 + *d*
     - current loop of domain *d*
     - ``cur_limit`` of domain *d*
     - ``pwr_lim_cur_avg_i[d]``

Loop *i* uses its own ``kp``, ``ki`` and ``err_shift`` (``long_gains``,
``short_gains`` or the domain's ``cur_gains``) and its own integrator *I*, an
unsigned 24-bit value in units of 2^-16 cap codes. Loop *i* passes five stages
in cycles *T+1+i* to *T+5+i*:

.. code-block:: text

   S1  e    = clip((limit - average) >>> err_shift, -32768, 32767)
   S2  p    = kp x e
   S3  q    = ki x e
   S4  icand = clip(I + q, 0, 2^24 - 1)
   S5  o    = (p + icand) >>> 16
       out  = clip(o, 0, 255)

The difference ``limit - average`` is exact (27-bit signed for a package loop,
13-bit signed for a current loop). ``kp`` and ``ki`` are 16-bit unsigned and
``e`` 16-bit signed, so ``p`` and ``q`` are exact 32-bit signed products. Both
shifts are arithmetic and round toward minus infinity. ``o`` is kept as a
17-bit signed value for anti-windup. A positive error means the average is
under its limit and pushes the output up.

When you choose the gains, note that ``kp`` gives kp / 65536 cap codes per
unit of the shifted error, and ``ki`` adds ki / 65536 cap codes per unit of
the shifted error at every tick. As an example, with ``err_shift`` 8 a package error of 10 W (160,000
units) gives e = 625, and ``kp`` of 26,843 then moves the output by about 256
codes.

The averages and the limit are read in cycle *T+1+i*. Because the averages
change only in the cycle of ``pwr_lim_avg_done_i``, a pass always reads the
averages of the update that ended in cycle *A*.

Caps
----

Package cap
~~~~~~~~~~~

In cycle *T+7*, when both package loops are out, the package cap is
registered from its previous value ``pkg_cap`` (255 after a clear):

.. code-block:: text

   pkg_rise = min(255, pkg_cap + raise_step)
   pkg_cap  = min(out[0], out[1], pkg_rise)

Domain cap
~~~~~~~~~~

In cycle *T+C+5*, when every loop is out, each enabled and unmasked domain's
cap is registered from its previous value ``cap[d]``. Here and below,
``stale[d]`` is ``pwr_lim_meter_i[d].stale`` and ``domain_mask[d]``, both as
they were in cycle *T*.

.. code-block:: text

   bound[d] = min(pkg_cap, out[2+d], sw_max[d], stale[d] ? failsafe_cap[d] : 255)
   rise[d]  = min(255, cap[d] + raise_step)
   cap[d]   = max(cap_floor[d], min(bound[d], rise[d]))

The floor wins over every other term, so a ``sw_max`` or ``failsafe_cap``
below ``cap_floor`` gives a cap of ``cap_floor``. A fail-safe cap can only
lower a cap. Sums are formed in 9 bits, so ``cap + raise_step`` never wraps.

``cap_value_o[d]`` shows the new value in cycle *T+C+6*. ``cap_update_o[d]``
is high in that cycle, and only then, if the new value differs from the one
before. A pass that leaves the cap unchanged gives no strobe.

From the microsecond tick *t* that started the averages' update, the cap
changes in cycle *t + 2N + 17* (*t + 25* for four domains).

Anti-windup
-----------

Each loop has an applied value: the package cap for loops 0 and 1, and the
domain's cap for loop 2 + *d*, both as they are in the loop's write cycle.
Each applied value also has the rate limit of the pass, ``rise``, which is
``pkg_rise`` for loops 0 and 1 and ``rise[d]`` for loop 2 + *d*, as the pass
formed them for its caps. Loop *i* writes its integrator in cycle *T+C+6+i*,
one loop per cycle, so the last write is in cycle *T+2C+5*:

.. code-block:: text

   target = min(255, applied + raise_step)   if e > 0     formed in 9 bits
          = applied                          otherwise

   if held:                                  I = I        (unchanged)
   else if o < applied:                      I = clip(applied x 2^16 - p, 0, 2^24 - 1)
   else if o == applied and applied < rise:  I = icand
   else:                                     I = clip(target x 2^16 - p, 0, 2^24 - 1)

``e``, ``o`` and ``p`` are the loop's values of this pass, and ``o`` is
compared as the 17-bit signed value before its clip to 0 to 255. Both
products with 2^16 are exact, and each difference is formed in 33-bit signed
arithmetic before its clip. ``raise_step`` is the live value of the pass.

Only a loop that set its cap below the rate limit integrates. Every other loop
is set so that its output with the same proportional term equals a fixed
value:

* A loop below its applied value, because it was cut by the floor or lies
  below 0, is set to the applied value.
* A loop with a positive error that lies above its applied value, or whose
  output equals a cap that the rate limit set, is set to one raise step above
  the applied value.
* Any other loop above its applied value, or at a cap that the rate limit
  set, is set to the applied value.

A loop held at one raise step above the cap lets the cap rise by
``raise_step`` at the next tick, and the cap then sits at its rate limit, so
the loop is set one step higher again. A released cap therefore rises by
``raise_step`` per tick while every loop has a positive error, until a loop's
own output falls below the rate limit, and that loop then integrates from its
output. A loop whose error is 0 or negative gets no headroom, so it takes the
cap at the next tick in which its output falls, however small its integral
step. After every write that is not held, the loop's output with the same
``p`` lies from the applied value to ``target``, unless the integrator was
clipped at 0 or at 2^24 - 1.

A loop is held in these cases:

* loop 2 + *d* while domain *d* is stale,
* loops 0 and 1 while ``stale`` is set for any domain unmasked in cycle *T*.

The outputs of held loops still join the minimum. A domain masked in cycle
*T* takes no part in that pass, so its loop does not write its integrator. A
domain that goes stale
during a pass, or whose telemetry returns during one, counts from the next
pass.

Floor detection
---------------

A domain's binding loop in a pass is its current loop if ``out[2+d]`` is below
both package outputs, otherwise the package loop with the lower output, the
long loop on a tie. A pass *qualifies* for domain *d* when the domain is not
stale, its new cap equals ``cap_floor`` and its binding loop's error ``e`` is
negative. An 8-bit counter per domain counts qualifying passes in a row,
saturating at 255, and restarts at 0 on a pass that does not qualify.

In a qualifying pass in which no request is up and the counter, this pass
included, is at or above ``floor_ticks``, ``lim_thr_floor_o[d]`` rises and the
binding loop of that pass is latched. The counter goes on counting while the
request is up. The request falls in the
first later pass in which the latched loop's ``e`` is positive or the domain
is stale, and the counter then restarts at 0. An error of 0 keeps the request.
A ``floor_ticks`` of 0 turns floor detection off for new requests. The request
changes in cycle *T+C+6*, with the cap.

Log requests
------------

``lim_log_floor_o[d]`` is valid for one cycle in each cycle in which
``lim_thr_floor_o[d]`` rises. Its entry has cause ``CAUSE_CAP_FLOOR``, the
domain index, ``time_stamp`` equal to ``now`` in that cycle, and
``duration``, ``level`` and ``deficit`` of 0. A clear by the enable or the
mask drops the request without an entry.

Registers
---------

The registers unit gives the addresses, and its section is the reference for
the reset values. Both groups are shadowed. They
apply at the edge that ends a cycle with ``lim_regs_apply_o`` high, and at
once while the block is disabled, as the registers section describes.
``dpc_gains_t`` holds ``kp``, ``ki`` and ``err_shift`` of one loop.

.. list-table::
   :header-rows: 1
   :widths: 24 10 54

   * - Field (``dpc_lim_pkg_cfg_t``)
     - Width
     - Meaning
   * - ``long_limit``
     - 26
     - Limit of the long package average, 62.5 uW units.
   * - ``long_gains``
     - 16, 16, 5
     - Gains of the long package loop.
   * - ``short_limit``
     - 26
     - Limit of the short package average, 62.5 uW units.
   * - ``short_gains``
     - 16, 16, 5
     - Gains of the short package loop.
   * - ``ctl_period_m1``
     - 10
     - Control tick period less one, in average updates.
   * - ``raise_step``
     - 8
     - Largest rise of a cap per control tick.
   * - ``floor_ticks``
     - 8
     - Qualifying passes before a floor request, 0 is off.

.. list-table::
   :header-rows: 1
   :widths: 24 10 54

   * - Field (``dpc_lim_dom_cfg_t``)
     - Width
     - Meaning
   * - ``cur_limit``
     - 12
     - Limit of the domain's current average, 0.125 A units.
   * - ``cur_gains``
     - 16, 16, 5
     - Gains of the domain's current loop.
   * - ``sw_max``
     - 8
     - Software maximum of the cap.
   * - ``failsafe_cap``
     - 8
     - Cap bound while the domain's telemetry is stale.
   * - ``cap_floor``
     - 8
     - Lowest cap.

At the reset limits no error is negative, so the loops output 255 and the
reset values give no cap while telemetry is fresh. The read-only results are
each domain's cap and floor request. They read 255 and 0 after reset and
while the block is disabled.
