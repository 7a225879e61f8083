Droop detector
==============

The droop detector (``mrt_dpc_droop``) turns the judged samples of the sense
unit into a detector level from 0 to 3 for each domain. Each level has its own
trip filter and release filter. A slope trip raises level 1 at once, and a
reference step blanks the detector for a programmed time. The detector records
every droop as an event with its start time, peak level, deepest deficit and
duration, writes one log entry per event, and keeps per-level trip and
residency counters.

Cycles are counted as given in the sense unit section, Timing conventions.
The detector decides in the cycle in which a judge is visible in
``sense_droop_judge_i[d]`` (cycle c+2 for a sample at the port in cycle c)
and registers the level in ``droop_thr_level_q3_o[d]``, visible in cycle c+3.
Below, *decision cycle n* is the cycle in which the detector reads the judge,
the health marks and ``regs_droop_close_i``, and *L* is the level visible in
that cycle.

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
   * - ``regs_droop_glb_i``
     - in
     - ``dpc_glb_cfg_t``
     - Enable and domain mask
   * - ``regs_droop_time_i``
     - in
     - ``dpc_time_t``
     - ``now`` for the start time, ``us_tick`` for the residency
   * - ``regs_droop_cfg_i``
     - in
     - per domain ``dpc_det_cfg_t``
     - Detector group (live copy)
   * - ``regs_droop_close_i``
     - in
     - per domain 1
     - Forced commit, closes the open event
   * - ``sense_droop_judge_i``
     - in
     - per domain ``dpc_judge_t``
     - Judged sample
   * - ``sense_droop_health_i``
     - in
     - per domain ``dpc_health_t``
     - Lost and stuck marks
   * - ``droop_thr_level_q3_o``
     - out
     - per domain 2
     - Detector level, from a flop
   * - ``droop_regs_open_o``
     - out
     - per domain 1
     - An event is open, merge time included, from a flop
   * - ``droop_regs_counters_o``
     - out
     - per domain ``dpc_counters_t``
     - Trip and residency counters, from flops
   * - ``droop_log_event_o``
     - out
     - per domain ``dpc_log_req_t``
     - Event log request, cause ``CAUSE_DROOP``

Levels and filters
------------------

Each level l (1 to 3) has a tripped flag and a 4-bit filter count, both 0
after reset. Let F = ``filter_m1[l-1]`` + 1. A level trips on the F-th
consecutive counted sample with ``over[l-1]`` set, and releases on the F-th
consecutive counted sample with ``under[l-1]`` set. In a decision cycle with
a counted sample, for each level:

.. list-table::
   :header-rows: 1
   :widths: 20 25 55

   * - State
     - Sample
     - Result
   * - not tripped
     - ``over``
     - If the count is ``filter_m1`` or more, the level trips and the count
       clears. Otherwise the count increments.
   * - not tripped
     - not ``over``
     - The count clears.
   * - tripped
     - ``under``
     - If the count is ``filter_m1`` or more, the level releases and the
       count clears. Otherwise the count increments.
   * - tripped
     - not ``under``
     - The count clears.

A counted sample with ``slope_trip`` set trips level 1 at once and clears its
count, whatever its ``over`` and ``under`` bits and whether or not level 1 was
tripped. The other levels update as above.

A decision cycle without a counted sample changes no filter. The new level is
the highest tripped level after the update, or 0 when none is tripped, and it
is visible in the next cycle. One level can trip while another releases in
the same cycle, and the result is still the highest tripped level.

A sample is *counted* when the judge is valid and none of the following holds
in the decision cycle, checked in this order:

#. The domain is inactive. Every register of the domain loads its reset value
   and no log request is made.
#. ``regs_droop_close_i[d]`` is 1 (forced commit). See Forced close.
#. ``health.lost`` or ``health.stuck`` is 1. The detector is held at level 0:
   every tripped flag and filter count clears, so the new level is 0, and the
   event logic sees the level return to 0 as usual. The blanking timer keeps
   counting down.
#. The detector is blanked. The tripped flags and counts keep their values,
   so the level is kept.

Blanking
--------

The blanking timer is a 16-bit down counter, 0 after reset. A decision cycle
starts a blank when it is not held and not closed, the judge is valid with
``ref_step`` set and ``blank_time`` is not 0. A cycle is blanked when it
starts a blank or when the timer is not 0 in it. At the end of a cycle that
starts a blank, the timer loads ``blank_time`` - 1. Otherwise it decrements
while not 0. Blanking therefore covers exactly ``blank_time`` decision cycles,
starting with the one that holds the reference step, and a further step
restarts it. Write 0 to ``blank_time`` to turn blanking off. Set
``blank_step`` above the largest reference change that the regulator makes
between two samples while it slews, so that only a real step blanks.

Events
------

An event opens in the decision cycle whose new level is above 0 while no
event is open. It records:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Record
     - Value
   * - start time
     - ``regs_all_time.now`` in the opening decision cycle, one cycle before
       the level leaves 0 at ``droop_thr_level_q3_o``
   * - peak level
     - The highest level of the event
   * - deepest deficit
     - The largest deficit (signed) of the counted samples in the decision
       cycles from the opening one up to, but not including, the decision
       cycle at whose end the event closes
   * - duration
     - The number of cycles from the first cycle in which the level is above
       0 to the last such cycle of the event, both included, gaps of merged
       trips included. It stops at 2^24 - 1.

When the level returns to 0 the event enters its merge time. Let m be the
decision cycle whose new level is 0 while L is above 0, and M =
``merge_time`` read in cycle m. A decision cycle from m+1 to m+M whose new
level is above 0 re-trips the event: the same event goes on, with its peak,
deepest deficit and duration extended. A re-trip in cycle m+M, the last
cycle of the merge time, still extends the event. If no cycle re-trips, the
event closes at the end of cycle m+M, and at the end of cycle m when M is 0.
A trip in cycle m+M+1 opens a new event.

``droop_regs_open_o[d]`` is 1 from the first cycle in which the level is
above 0 up to and including the last cycle of the merge time. It is 0 in the
cycle in which the log request is valid, so a detector group that you wrote
during the event can apply in that cycle.

Log request
-----------

When an event closes at the end of cycle n, ``droop_log_event_o[d]`` is valid
in cycle n+1 only, and only if the domain is active in that cycle. While the
request is not valid its entry is 0.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Value
   * - ``time_stamp``
     - Start time
   * - ``duration``
     - Duration
   * - ``cause``
     - ``CAUSE_DROOP``
   * - ``domain``
     - d
   * - ``level``
     - Peak level
   * - ``deficit``
     - Deepest deficit

Forced close
------------

``regs_droop_close_i[d]`` is 1 in the cycle in which the registers apply the
domain's detector group with a forced commit. In such a decision cycle the
judge is ignored. At the end of the cycle every tripped flag, filter count,
the blanking timer and the merge state clear, and an open event closes, so its
request is valid in the next cycle. Its duration counts up to the close
cycle when the level is above 0 in it. The close does not change the trip or
residency counters. A close in a cycle without an open event only clears the
filters and the blanking timer.

A close in the last cycle of the merge time gives one entry, as does a close
in the decision cycle in which the level returns to 0. A close in the cycle
in which a sample would trip ignores that sample, so no event opens.

Counters
--------

Each domain has, per level l, a 16-bit trip counter and a 32-bit residency
counter, both saturating and both 0 after reset and while the domain is
inactive. They are read through ``droop_regs_counters_o[d]``, index l-1, and
change at the end of the decision cycle, so they are visible with the new
level.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Counter
     - Increments at the end of decision cycle n when
   * - ``trips[l-1]``
     - L < l and the new level is l or more
   * - ``residency_us[l-1]``
     - ``regs_all_time.us_tick`` is 1 in cycle n and L is l or more

A jump from 0 to 3 counts one trip on each level.

Settings
--------

The detector reads these fields of its domain's detector group in the
decision cycle. The other fields are read by the sense unit. The register map
gives their addresses and reset values.

.. list-table::
   :header-rows: 1
   :widths: 18 10 62

   * - Field
     - Type
     - Meaning
   * - ``filter_m1[0..2]``
     - u4
     - Counted samples to trip or release, less one
   * - ``blank_time``
     - u16
     - Decision cycles blanked by a reference step, 0 off
   * - ``merge_time``
     - u16
     - Cycles after the level returns to 0 in which a trip extends the event

Reset and enable
----------------

In reset and while a domain is inactive, its level, open flag, event record,
filters, timers, counters and log request are 0. Disabling a domain discards
an open event without a log entry.
