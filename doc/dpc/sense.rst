Sense unit
==========

The sense unit (``mrt_dpc_sense``) is the front of the fast path. For every
domain it registers the die-voltage sample and the regulator reference,
subtracts the load-line drop from the reference, and judges the sample: its
deficit, the three threshold compares, the slope compare and a reference-step
flag. The judged sample goes to the droop detector two cycles after the sample
is at the port. The unit also watches the sample stream. A domain that
delivers no valid sample for a while is marked lost, and one whose samples sit
on a rail code is marked stuck. Either mark makes the droop detector hold and
the throttle arbiter apply the blind level, and each is logged once.

Timing conventions
------------------

All fast-path sections count cycles of ``clk_i``. A value registered at the
end of cycle n is visible in cycle n+1. A sample *at the port in cycle c* is
the value of ``sns_valid_i[d]`` and ``sns_volt_i[d]`` during cycle c. The same
conventions hold in the droop detector and throttle arbiter sections.

A domain d is *active* in cycle n when ``regs_all_glb.enable`` is 1 and
``regs_all_glb.domain_mask[d]`` is 1 in that cycle. At the end of every cycle
in which a domain is inactive, the domain returns to its reset state in the
sense, droop and throttle units. Only the load-line drop keeps running (see
Load-line correction). Every setting is read in the cycle in which it is used,
and the settings tables name that cycle, so you can tell which sample sees a
change.

Pipeline
--------

For a sample at the port in cycle c:

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - Step
   * - c
     - The sample, the selected reference and the effective reference less
       the offset are registered (port register).
   * - c+1
     - The deficit, the threshold compares, the slope compare and the
       reference step are computed and registered in
       ``sense_droop_judge_q2_o[d]``. The lost and stuck marks are updated.
   * - c+2
     - The judge and the updated health are visible together. The droop
       detector uses both in this cycle.

A sample counts when ``sns_valid_i[d]`` is 1 and domain d is active in cycle
c and in cycle c+1. The unit takes one sample per domain in every cycle.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 30 8 22 40

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``clk_i``, ``rst_ni``
     - in
     - 1
     - Core clock, synchronized reset
   * - ``sns_valid_i``, ``sns_volt_i``
     - in
     - per domain 1, 12
     - Die-voltage sample, unsigned, 0.5 mV per LSB
   * - ``vr_ref_i``
     - in
     - per domain 12
     - Slew-limited regulator reference, 0.5 mV per LSB
   * - ``regs_sense_glb_i``
     - in
     - ``dpc_glb_cfg_t``
     - Enable and domain mask
   * - ``regs_sense_time_i``
     - in
     - ``dpc_time_t``
     - Time base, ``now`` stamps the log requests
   * - ``regs_sense_cfg_i``
     - in
     - per domain ``dpc_det_cfg_t``
     - Detector group (live copy)
   * - ``pwr_sense_meter_i``
     - in
     - per domain ``dpc_meter_t``
     - ``current`` and ``stale`` feed the load-line drop
   * - ``sense_droop_judge_q2_o``
     - out
     - per domain ``dpc_judge_t``
     - Judged sample, from a flop
   * - ``sense_all_health_q_o``
     - out
     - per domain ``dpc_health_t``
     - Lost and stuck marks, from flops
   * - ``sense_log_lost_o``, ``sense_log_stuck_o``
     - out
     - per domain ``dpc_log_req_t``
     - Log requests, causes ``CAUSE_SENSE_LOST`` and ``CAUSE_SENSE_STUCK``

Load-line correction
--------------------

The load-line drop of domain d is a 14-bit unsigned register, updated in every
cycle whether or not the domain is active, and reset to 0 only by ``rst_ni``.
At the end of cycle n it loads

.. code-block:: text

   current = pwr_sense_meter_i[d].stale ? stale_current : pwr_sense_meter_i[d].current
   drop    = (rll * current) >> 10

with every value taken in cycle n. The product is the full 24-bit unsigned
product and the shift truncates. An rll of 256 is 1 mOhm, so 100 A (code 800)
gives a drop of 200 codes (100 mV).

A sample at the port in cycle c uses the drop visible in cycle c, which was
computed from the meter and the settings of cycle c-1.

Deficit
-------

With every value taken in cycle c, the port register loads

.. code-block:: text

   reference  = ref_sel_reg ? ref_override : vr_ref_i[d]
   effective  = max(reference - drop, 0)
   base       = effective - offset

``reference`` and ``effective`` are 12-bit unsigned, ``offset`` is 10-bit
signed and ``base`` is 14-bit signed. The effective reference never exceeds
4095 because the drop is never negative. In cycle c+1 the deficit is

.. code-block:: text

   deficit = base - sample

a 14-bit signed value from -4606 to 4607, so it never saturates. A positive
deficit means the die voltage is below the effective reference.

Judge
-----

In cycle c+1 the unit judges the sample with the settings of that cycle.
Level l (1 to 3) uses index l-1 of each array.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Value for a counted sample
   * - ``valid``
     - 1
   * - ``deficit``
     - The deficit above
   * - ``over[l-1]``
     - deficit >= threshold[l-1]
   * - ``under[l-1]``
     - deficit < threshold[l-1] - hysteresis[l-1], computed signed, so the
       right side can be negative
   * - ``slope_trip``
     - slope_en, and the history holds at least k samples, and
       fall >= slope_threshold, and deficit > slope_floor
   * - ``ref_step``
     - The history holds at least one sample, and
       abs(reference - previous reference) > blank_step

k is 1, 2, 4 or 8 for ``slope_span`` ``SPAN_1`` to ``SPAN_8``. The fall is
the k-th previous counted sample less this sample, 13-bit signed, so a rising
voltage gives a negative fall. The previous reference is the reference
registered with the previous counted sample. Thresholds and slope_threshold
are unsigned and slope_floor is signed. Every compare is a signed compare of
the full values.

In a cycle without a counted sample the judge has ``valid``, ``over``,
``under``, ``slope_trip`` and ``ref_step`` at 0, and ``deficit`` keeps the
deficit of the latest counted sample (0 after reset or while the domain is
inactive).

Sample history
--------------

The history holds the last eight counted samples and the reference of the
latest one. A counted sample is added after it is judged, so it never compares
with itself.

While the domain is lost or stuck, the history counts as empty. In a cycle in
which the health marks (as visible in that cycle) show lost or stuck, the
sample being judged sees an empty history, so it gives no slope trip and no
reference step, and it starts a new history. The sample that releases a mark
is therefore judged against an empty history. Note that the sample that sets
the stuck mark is still judged against the full history, because the mark is
visible only from the next cycle.

Sense lost
----------

The unit counts the cycles since the last counted sample in a 16-bit counter
that stops at 65535. With T = ``sense_timeout``, the lost mark is set at the end of the cycle in which the port register has
held no counted sample for T cycles in a row. In port terms, if a counted
sample was at the port in cycle c and none is in cycles c+1 to c+T,
``health.lost`` is 1 from cycle c+T+2. After the domain becomes active in
cycle e with no sample, it is 1 from cycle e+T. It stays 1 until the next
counted sample. Write 0 to ``sense_timeout`` to turn the watchdog off. For a sample at the port in cycle v, ``health.lost`` is 0 from
cycle v+2, the cycle in which that sample's judge is visible.

A sample at the port in cycle c+T prevents the mark. A sample at the port in
cycle c+T+1 arrives as the timeout expires: the mark is 1 in cycle c+T+2 only,
the lost request is made in that cycle, and the sample's judge is visible in
cycle c+T+3 with the mark at 0.

Sense stuck
-----------

A counted sample is on a rail when its code is 0 or 4095. The unit counts the
counted samples on a rail in a row, in an 8-bit counter that stops at 255 and
clears on a counted sample off the rails. With K = ``stuck_count``, the stuck
mark is set by the counted sample that makes
the run K long or longer. For that sample at the port in cycle c,
``health.stuck`` is 1 from cycle c+2, the cycle in which its judge is visible,
so the droop detector never counts it. The mark is cleared by the next
counted sample off the rails (0 from cycle v+2 for that sample at the port in
cycle v). Samples at 0 and at 4095 both extend the same run. Write 0 to
``stuck_count`` to turn the check off.

The two marks are independent. A stuck domain whose samples then stop can be
lost as well, and a sample at a rail code releases the lost mark but not the
stuck mark. The lost mark rises only in a cycle without a counted sample and
the stuck mark only with one, so the two never rise in the same cycle.

Log requests
------------

A lost request is made in the cycle in which ``health.lost`` rises, and a
stuck request in the cycle in which ``health.stuck`` rises, each valid for
exactly that cycle and only if the domain is active in it. The entry carries:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Value
   * - ``time_stamp``
     - ``regs_all_time.now`` in the cycle of the request
   * - ``duration``, ``level``, ``deficit``
     - 0
   * - ``cause``
     - ``CAUSE_SENSE_LOST`` or ``CAUSE_SENSE_STUCK``
   * - ``domain``
     - d

The release of a mark makes no request. While a request is not valid its
entry is 0. If you clear the enable or the domain's mask bit while a mark is
set, the mark is dropped without a request.

Settings
--------

The detector group (``dpc_det_cfg_t``, one per domain) is a shadow group that
applies while the domain has no open droop event, or at once with a forced
commit. The sense unit reads these fields. Levels use index l-1. The register map
gives their addresses and reset values.

.. list-table::
   :header-rows: 1
   :widths: 18 10 12 52

   * - Field
     - Type
     - Read in
     - Meaning
   * - ``rll``
     - u12
     - c-1
     - Load-line resistance, 256 per mOhm
   * - ``stale_current``
     - u12
     - c-1
     - Current for the drop while the telemetry is stale, 0.125 A per LSB
   * - ``ref_sel_reg``
     - 1
     - c
     - 1 selects ``ref_override`` instead of ``vr_ref_i``
   * - ``ref_override``
     - u12
     - c
     - Reference used when ``ref_sel_reg`` is 1, 0.5 mV per LSB
   * - ``offset``
     - s10
     - c
     - Added to every sample before the deficit, 0.5 mV per LSB
   * - ``threshold[0..2]``
     - u12
     - c+1
     - Trip threshold of levels 1 to 3, deficit codes
   * - ``hysteresis[0..2]``
     - u8
     - c+1
     - Release margin below the threshold, deficit codes
   * - ``slope_en``
     - 1
     - c+1
     - Enables the slope trip
   * - ``slope_span``
     - ``dpc_span_e``
     - c+1
     - Span of the fall in counted samples
   * - ``slope_threshold``
     - u12
     - c+1
     - Fall that trips, codes
   * - ``slope_floor``
     - s14
     - c+1
     - The deficit must be above this for a slope trip
   * - ``blank_step``
     - u12
     - c+1
     - Reference change that is a step, codes
   * - ``sense_timeout``
     - u16
     - c+1
     - Cycles without a counted sample that mark the sense lost, 0 off
   * - ``stuck_count``
     - u8
     - c+1
     - Rail samples in a row that mark the sense stuck, 0 off

The column *Read in* gives the cycle relative to the port cycle c of the
sample that the setting affects. ``filter_m1``, ``blank_time`` and
``merge_time`` are read by the droop detector. ``regs_all_glb.enable`` and
``domain_mask`` act as given under Timing conventions.

Reset and enable
----------------

In reset and while a domain is inactive, its judge, health marks, counters,
history and log requests are 0. The load-line drop alone keeps being
computed. When the domain becomes active the history is empty, the lost
counter starts from 0 and no mark is set.
