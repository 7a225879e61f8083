Power meter
===========

The power meter (``mrt_dpc_power``) turns each domain's regulator telemetry
into corrected voltage and current, the domain's power and the package power.
It trips the throttle when the package power or a domain current is over its
instant limit, and it watches each domain's telemetry for silence. At every
microsecond tick a shared update engine adds the package power to the energy
counter and moves the three kinds of running average (package power over a
long and a short window, and each domain's current). The results that software
and the limiter read come from copies that change in one cycle at the end of
each update.

All arithmetic is integer, so a reference model can match every value exactly.
Throughout this section a value computed in cycle *c* and registered at the
edge that ends cycle *c* is visible in cycle *c+1*. A telemetry sample is
presented at the ports in cycle *s*.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - Port
     - Direction
     - Meaning
   * - ``tel_valid_i[d]``, ``tel_volt_i[d]``, ``tel_cur_i[d]``
     - in
     - Telemetry sample of domain *d*: voltage in 0.5 mV codes and current in
       0.125 A codes, both 12-bit unsigned. A sample is taken in every cycle
       in which valid is high.
   * - ``regs_pwr_glb_i``
     - in
     - Global settings. Only ``enable`` and ``domain_mask`` are used.
   * - ``regs_pwr_time_i``
     - in
     - Time base. ``us_tick`` starts an update and ``now`` stamps the log
       requests.
   * - ``regs_pwr_cfg_i[d]``, ``regs_pwr_pkg_cfg_i``
     - in
     - Meter settings per domain and for the package (see Registers).
   * - ``pwr_all_meter_o[d]``
     - out
     - Latest corrected ``volt`` and ``current``, ``power``, ``stale`` and
       ``cur_trip`` of domain *d*.
   * - ``pwr_all_pkg_trip_o``
     - out
     - Package power over ``peak_power``.
   * - ``pwr_regs_pkg_power_o``
     - out
     - Copy of the package power that the last update added to the energy.
   * - ``pwr_regs_energy_o``
     - out
     - Copy of the 64-bit energy counter.
   * - ``pwr_all_pkg_avg_o``
     - out
     - Copies of the integer parts of the long and short package averages.
   * - ``pwr_all_cur_avg_o[d]``
     - out
     - Copy of the integer part of domain *d*'s current average.
   * - ``pwr_lim_avg_done_o``
     - out
     - High for one cycle in the first cycle in which new copies are visible.
   * - ``pwr_log_telem_lost_o[d]``, ``pwr_log_telem_returned_o[d]``,
       ``pwr_log_cur_trip_o[d]``, ``pwr_log_pkg_trip_o``
     - out
     - Log requests (see Log requests).

Every output comes from a flop except the ``time_stamp`` of a log request,
which is ``regs_pwr_time_i.now`` of the request's cycle.

Enable and domain mask
----------------------

In a cycle in which ``enable`` is 0, every flop of the unit is cleared at the
edge that ends the cycle. In a cycle in which ``domain_mask[d]`` is 0, the
flops that belong to domain *d* are cleared in the same way. Cleared means 0
for every value and flag, including the energy counter, the averages and their
copies. A masked domain adds 0 to the package power, and its meter output and
current average read 0. The clear takes priority over every other update in
the same cycle. Reset leaves the unit in the same cleared state.

Sample pipeline
---------------

A sample of domain *d* at the ports in cycle *s* moves through these stages.
Stages 1 to 3 advance only with the sample's valid, so a stage holds its value
until the next valid sample reaches it.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - Visible result
   * - *s+1*
     - Raw voltage and current and a valid flag registered from the ports.
   * - *s+2*
     - Products ``(raw + offset) x gain`` of voltage and current.
   * - *s+3*
     - ``meter.volt`` and ``meter.current``, the corrected codes.
   * - *s+4*
     - ``meter.power``, and ``meter.stale`` cleared. ``meter.cur_trip``
       computed from the new current.
   * - *s+5*
     - Package power with the new domain power.
   * - *s+6*
     - ``pwr_all_pkg_trip_o`` from that package power.

The throttle arbiter registers its output one cycle after it sees a trip, so
a sample over the current limit moves the throttle in cycle *s+5* and a sample
that takes the package over its limit moves it in cycle *s+7*.

Correction
~~~~~~~~~~

The voltage and the current are corrected alike, each with its own offset and
gain:

.. code-block:: text

   sum       = raw + offset                    14-bit signed, exact
   product   = sum x gain                      26-bit signed, exact
   corrected = clamp(product >>> 11, 0, 4095)

The offset is 10-bit signed and the gain 12-bit unsigned with 11 fraction
bits, so a gain of 2048 is 1.0. The shift is arithmetic and truncates toward
minus infinity, and a negative result clamps to 0. The sum and the product
form stage 2 in cycle *s+1*, with the offset and gain of that cycle, and the
shift and the clamp form stage 3.

Power and package sum
~~~~~~~~~~~~~~~~~~~~~

``meter.power`` is the 24-bit unsigned product ``volt x current`` of the
corrected codes, in 62.5 uW units, with no rounding.

The package power is 26-bit unsigned and is registered in every cycle from the
values visible in the cycle before:

.. code-block:: text

   term[d]   = 0                 if domain_mask[d] is 0
             = stale_power[d]    else if meter.stale[d] is 1
             = meter.power[d]    otherwise
   pkg_power(c+1) = sum over d of term[d](c)

The sum cannot overflow, because four full-scale products total 67,076,100.
``meter.power`` keeps the last measured value while the domain is stale.

Instant trips
-------------

Both trips are registered in every cycle from the values of the cycle before,
and use strict compares:

.. code-block:: text

   pkg_trip(c+1)    = pkg_power(c) > peak_power(c)
   cur_trip[d](c+1) = current[d](c) > peak_current[d](c) and not stale[d](c+1)

``stale[d](c+1)`` is the stale flag that the same edge writes, so a domain
never shows ``cur_trip`` in a cycle in which it is stale. A change of
``peak_power`` or ``peak_current`` acts in the next cycle. The reset value of
both limits is the largest code, at which neither trip can fire.

Telemetry watchdog
------------------

Each domain has a 16-bit silence counter and a stale flag. Both are updated at
every edge from the stage-3 valid flag, which is high in cycle *s+3* for a
sample at the ports in cycle *s*. ``T`` is the domain's ``telem_timeout``:

.. code-block:: text

   if valid3:                        silence = 0, stale = 0
   else:                             silence = min(silence + 1, 65535)
         if T != 0 and silence + 1 >= T:                 stale = 1

The sum ``silence + 1`` is formed in 17 bits from the counter's value before
the edge. A ``telem_timeout`` of 0 turns the watchdog off, and a stale domain
then stays stale until its next valid sample. Because the compare is at or
above, lowering ``telem_timeout`` below the current silence makes the domain
stale at the next edge.

Seen from the ports, a domain whose last valid sample was in cycle *s* goes
stale in cycle *s+T+4* when cycles *s+1* to *s+T* carry no valid sample. A
valid sample in cycle *s+T*, the cycle in which the timeout would expire,
keeps the domain from going stale. After an enable or an unmask the pipeline
starts empty and the counter at 0, so the domain first goes stale in cycle
*e+T*, where *e* is the first enabled cycle, unless a valid sample in cycles
*e* to *e+T-4* reaches stage 3 first.

While a domain is stale the package sum uses its ``stale_power``, its current
average is held, and it shows no current trip. The limiter, the sense unit and
the throttle arbiter react to ``meter.stale`` as their own sections describe.

Energy and averages
-------------------

A microsecond tick (``us_tick`` high in cycle *t*) starts an update when no
update is running. The edge that ends cycle *t* takes a snapshot of:

* the package power visible in cycle *t*,
* each domain's ``meter.current`` and ``meter.stale`` visible in cycle *t*,
* ``long_avg_k``, ``short_avg_k`` and each domain's ``cur_avg_k`` of cycle *t*.

A sample at the ports in cycle *t-5* or earlier is in the package power that
the update adds, and one in cycle *t-3* or earlier is in the current snapshot.
Later samples wait for the next tick. A domain that goes stale during the
update is still updated from its snapshot.

Arithmetic
~~~~~~~~~~

With *P* the snapshot package power:

.. code-block:: text

   energy      = (energy + P) mod 2^64
   long_avg    = long_avg  + ((P << 20) - long_avg)  >>> min(long_avg_k, 20)
   short_avg   = short_avg + ((P << 20) - short_avg) >>> min(short_avg_k, 20)
   cur_avg[d]  = cur_avg[d] + ((I[d] << 20) - cur_avg[d]) >>> min(cur_avg_k[d], 20)
                 (held when the snapshot of meter.stale[d] is 1)

The averages keep 20 fraction bits: 46 bits for the package and 32 bits for a
current. The difference is formed exactly in 64-bit two's complement and
shifted arithmetically, so a negative difference rounds toward minus infinity
(for example -1 >>> 4 is -1). The result always lies between the old average
and the new input, so no average can overflow or go negative, and an average
reaches its input exactly from above. From below it can settle up to
2^k - 1 fraction units short. A ``k`` above 20 acts as 20. The integer part
of an average is ``avg >> 20``.

Update timing
~~~~~~~~~~~~~

The engine runs one job per cycle in this order: energy, long average, short
average, then the current average of domains 0 to *N-1* (*N* is
``NumDomains``), so an update has *J = N + 3* jobs. Job *j* passes four
stages in cycles *t+1+j* to *t+4+j*, each on one 32-bit half of the 64-bit
operands with the carry or borrow registered between halves:

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Cycle
     - Stage of job *j*
   * - *t+1+j*
     - Low half of ``(x << 20) - avg``, reading the live average's bits 31:0.
   * - *t+2+j*
     - High half of the difference, reading bits 63:32.
   * - *t+3+j*
     - Arithmetic shift of the 64-bit difference by *k*, and the low half of
       ``avg + shifted``, reading bits 31:0.
   * - *t+4+j*
     - High half of the sum, reading bits 63:32, written at the edge that ends
       the cycle.

The energy job takes *P* in place of ``x << 20``, 0 in place of the
subtracted average and a shift of 0, so its sum is ``energy + P``. Apart from
a clear, no live value is written during an update except by its own job, so
every job gives exactly the arithmetic above on the live values of cycle *t*. The live values
are internal, so only the copies are seen:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Event
     - Cycle
     - N = 4
   * - Tick taken
     - *t*
     - *t*
   * - Copies change, ``pwr_lim_avg_done_o`` high
     - *t + N + 8*
     - *t + 12*
   * - Next tick accepted from
     - *t + N + 8*
     - *t + 12*

The copies are the energy, the package power *P* of the update, the integer
parts of both package averages and every domain's current average. All of
them are written at the one edge that ends cycle *t+N+7*. A tick in cycles
*t+1* to *t+N+7* is ignored and adds nothing to the energy. If you need an
exact energy, keep ``tick_div`` at ``NumDomains + 7`` or above. The reset
value of ``tick_div`` is far above that.

Clear during an update
~~~~~~~~~~~~~~~~~~~~~~

A clear cancels the work in flight of what it clears, so nothing of a cleared
domain is written after its clear:

* A cycle with ``enable`` at 0 in cycles *t* to *t+N+7* abandons the update.
  No copy is written, ``pwr_lim_avg_done_o`` stays low, and the first tick
  after the enable returns starts a new update.
* If ``domain_mask[d]`` is 0 in any cycle from *t* to *t+N+7*, the update
  writes nothing of domain *d*. Its current average stays at the cleared value
  0, and its copy reads 0 from the cycle after the clear and after the update.
  The other jobs, the package copies and the copies of the other domains are
  written as usual.

Reads during an update
~~~~~~~~~~~~~~~~~~~~~~

APB reads the copies only. A read that samples the energy in any cycle up to
*t+N+7* returns the value before the update, and from *t+N+8* the value after
it, with both halves always from the same copy. The registers unit captures
the high word when software reads the low word, as its own section describes.

Log requests
------------

Each request is valid for exactly one cycle, in the first cycle in which its
condition is visible at the outputs. Its entry carries ``time_stamp`` equal to
``now`` in that cycle, ``duration``, ``level`` and ``deficit`` of 0, and the
domain index (0 for the package trip).

.. list-table::
   :header-rows: 1
   :widths: 32 20 48

   * - Request
     - Cause
     - Valid in
   * - ``pwr_log_telem_lost_o[d]``
     - ``CAUSE_TELEM_LOST``
     - the first cycle in which ``meter.stale[d]`` is 1
   * - ``pwr_log_telem_returned_o[d]``
     - ``CAUSE_TELEM_RETURNED``
     - the first cycle in which ``meter.stale[d]`` is 0 again
   * - ``pwr_log_cur_trip_o[d]``
     - ``CAUSE_DOM_CURRENT``
     - each cycle in which ``meter.cur_trip[d]`` rises
   * - ``pwr_log_pkg_trip_o``
     - ``CAUSE_PKG_POWER``
     - each cycle in which ``pwr_all_pkg_trip_o`` rises

A clear by ``enable`` or the domain mask drops flags without a request, and
the first rise after it gives a request as usual.

Registers
---------

The registers unit gives the addresses, and its section is the reference for
the reset values. The fields below are the members of
``dpc_pwr_cfg_t`` (one per domain) and ``dpc_pkg_cfg_t``. They act at once,
from the cycle after they are written.

.. list-table::
   :header-rows: 1
   :widths: 22 10 56

   * - Field
     - Width
     - Meaning
   * - ``volt_offset``
     - 10 s
     - Added to the raw voltage code before the gain.
   * - ``volt_gain``
     - 12
     - Voltage gain, 2048 is 1.0.
   * - ``cur_offset``
     - 10 s
     - Added to the raw current code before the gain.
   * - ``cur_gain``
     - 12
     - Current gain, 2048 is 1.0.
   * - ``peak_current``
     - 12
     - Current trip when the corrected current is above it.
   * - ``telem_timeout``
     - 16
     - Cycles without telemetry before the domain goes stale, 0 is off.
   * - ``stale_power``
     - 24
     - Power term of a stale domain in the package sum, 62.5 uW units.
   * - ``cur_avg_k``
     - 5
     - Shift of the domain's current average.
   * - ``peak_power``
     - 26
     - Package trip when the package power is above it.
   * - ``long_avg_k``
     - 5
     - Shift of the long package average.
   * - ``short_avg_k``
     - 5
     - Shift of the short package average.

The read-only results are the meter fields of each domain (``volt``,
``current``, ``power``, ``stale``, ``cur_trip``), the package trip, and the
copies of the package power, the energy and the averages. All of them read 0
after reset and while the block is disabled.
