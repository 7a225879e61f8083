Throttle arbiter
================

The throttle arbiter (``mrt_dpc_throttle``) drives the processor's clock
stretcher, the regulator boost requests and PROCHOT. For each domain it takes
the highest of several throttle requests every cycle, raises its output to it
at once, and lets the output fall back slowly: it holds for a programmed time
and then steps down one level per release interval. PROCHOT is shared by all
domains and has its own minimum assertion time.

Cycles are counted as given in the sense unit section, Timing conventions.
In *decision cycle n* the arbiter reads its inputs as visible in cycle n and
registers every output, visible in cycle n+1. For a sample at the port in
cycle c the droop level is visible in cycle c+3, so the throttle level can
change at the port in cycle c+4. A meter trip visible in cycle n reaches
``thr_level_o`` and ``prochot_no`` in cycle n+1.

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
   * - ``regs_thr_glb_i``
     - in
     - ``dpc_glb_cfg_t``
     - Enable, domain mask and ``prochot_min``
   * - ``regs_thr_cfg_i``
     - in
     - per domain ``dpc_thr_cfg_t``
     - Throttle group (live copy)
   * - ``regs_thr_force_i``
     - in
     - per domain 2
     - Software force level, acts directly
   * - ``droop_thr_level_i``
     - in
     - per domain 2
     - Detector level
   * - ``sense_thr_health_i``
     - in
     - per domain ``dpc_health_t``
     - Lost and stuck marks
   * - ``pwr_thr_meter_i``
     - in
     - per domain ``dpc_meter_t``
     - ``stale`` and ``cur_trip`` are used
   * - ``pwr_thr_pkg_trip_i``
     - in
     - 1
     - Package peak-power trip
   * - ``lim_thr_floor_i``
     - in
     - per domain 1
     - Limiter floor request for PROCHOT
   * - ``thr_level_o``
     - out
     - per domain 2
     - Throttle level to the clock stretcher, from a flop
   * - ``vr_boost_o``
     - out
     - per domain 1
     - Regulator boost request, from a flop
   * - ``prochot_no``
     - out
     - 1
     - PROCHOT, active low, from a flop
   * - ``thr_regs_level_o``
     - out
     - per domain 2
     - Same flop as ``thr_level_o``, the throttle group's safe point
   * - ``thr_regs_prochot_o``
     - out
     - 1
     - 1 while PROCHOT is asserted, the inverse of ``prochot_no``

Request
-------

In decision cycle n, the request of an active domain is the largest of six
2-bit levels, each 0 when its condition is false. D is the droop level, and
``action[D-1]`` is the action map entry of detector level D.

.. list-table::
   :header-rows: 1
   :widths: 22 38 40

   * - Source
     - Condition
     - Level
   * - droop
     - D is above 0
     - ``action[D-1].level``
   * - package trip
     - ``pwr_thr_pkg_trip_i``
     - ``pkg_trip_level``
   * - current trip
     - ``cur_trip`` and not ``stale``
     - ``cur_trip_level``
   * - force
     - always
     - ``regs_thr_force_i[d]``
   * - stale telemetry
     - ``stale``
     - ``stale_level``
   * - blind
     - ``health.lost`` or ``health.stuck``
     - ``blind_level``

While the sense is lost or stuck the droop detector is held at level 0 (see
the droop detector section, Levels and filters), so the blind level takes the
place of the droop request.

Hold and release
----------------

Each domain has its output level O, a 16-bit hold counter and a 16-bit release
counter, all 0 after reset. Let R be the request in decision cycle n. At the
end of the cycle:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Condition
     - Result
   * - R >= O
     - O takes R, the hold counter loads ``hold_time`` and the release
       counter clears.
   * - R < O and the hold counter is not 0
     - The hold counter decrements and the release counter clears.
   * - R < O, the hold counter is 0 and the release counter + 1 >=
       ``release_time``
     - O decrements by one and the release counter clears.
   * - otherwise
     - The release counter increments.

The output rises in the cycle after the request does, by as many levels as
needed. A request equal to the output reloads the hold counter, so the hold
time counts from the last cycle in which the request reached the output. With
H = ``hold_time`` and P = max(``release_time``, 1), if n0 is the last decision
cycle with R >= O, the output keeps its value in cycles n0+1 to n0+H+P, falls
by one in cycle n0+H+P+1, and by one more every P cycles while R stays below
it. A request that reaches the falling output in a cycle in which a step is
due stops the step and reloads the hold counter.

The force level is one request among the others. When you force a level, the
output rises to it at once. When you lower the force level, the output still
falls only as hold and release allow, and a force level of 0 is no request.

Boost
-----

``vr_boost_o[d]`` in cycle n+1 is ``action[D-1].boost`` of the droop level D
of decision cycle n, and 0 when D is 0. It follows the droop level without
hold, and no other request source drives it.

PROCHOT
-------

The PROCHOT request of decision cycle n is the OR over the active domains of:

* ``action[D-1].prochot`` when D is above 0;
* ``pkg_trip_prochot`` when ``pwr_thr_pkg_trip_i`` is 1;
* ``cur_trip_prochot`` when ``cur_trip`` is 1 and ``stale`` is 0;
* ``lim_thr_floor_i[d]``.

PROCHOT keeps an asserted flag and a 16-bit minimum-time counter, both 0
after reset. At the end of decision cycle n, with a request the flag sets and
the counter loads ``regs_thr_glb_i.prochot_min``. Without one the flag stays
set only if it is set and the counter is above 1, and the counter decrements
while not 0. With M = max(``prochot_min``, 1) read in the cycle of the last
request n0, PROCHOT is asserted (``prochot_no`` low) in cycles n0+1 to n0+M.

Settings
--------

The throttle group (``dpc_thr_cfg_t``, one per domain) is a shadow group that
applies in a cycle in which ``thr_regs_level_o[d]`` is 0, or at once with a
forced commit. Every field is read in the decision cycle. The register map
gives their addresses and reset values.

.. list-table::
   :header-rows: 1
   :widths: 22 10 54

   * - Field
     - Type
     - Meaning
   * - ``action[0..2].level``
     - u2
     - Throttle level of detector levels 1 to 3
   * - ``action[0..2].boost``
     - 1
     - Boost request of detector levels 1 to 3
   * - ``action[0..2].prochot``
     - 1
     - PROCHOT request of detector levels 1 to 3
   * - ``blind_level``
     - u2
     - Request while the sense is lost or stuck
   * - ``stale_level``
     - u2
     - Request while the telemetry is stale
   * - ``pkg_trip_level``
     - u2
     - Request on the package peak-power trip
   * - ``pkg_trip_prochot``
     - 1
     - PROCHOT on the package peak-power trip
   * - ``cur_trip_level``
     - u2
     - Request on the domain peak-current trip
   * - ``cur_trip_prochot``
     - 1
     - PROCHOT on the domain peak-current trip
   * - ``hold_time``
     - u16
     - Cycles the output holds after the request last reached it
   * - ``release_time``
     - u16
     - Cycles per one-level fall, 0 acts as 1

Two settings outside the group act directly:

.. list-table::
   :header-rows: 1
   :widths: 30 10 50

   * - Field
     - Type
     - Meaning
   * - ``regs_thr_force_i[d]`` (force level)
     - u2
     - Software request of the domain
   * - ``prochot_min`` (global group)
     - u16
     - Minimum PROCHOT assertion, cycles, 0 acts as 1

Reset and enable
----------------

In reset, and at the end of every cycle in which ``regs_all_glb.enable`` is
0, every register of the arbiter loads its reset value, so ``thr_level_o`` is
0, ``vr_boost_o`` is 0 and ``prochot_no`` is 1 from the next cycle. A domain
whose mask bit is 0 is held the same way and gives no PROCHOT request.
