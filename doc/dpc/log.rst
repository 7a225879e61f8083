Event log
=========

The event log (``mrt_dpc_log``) keeps the block's events in a 16-entry FIFO
built from flops. Every source of events gives one request per event, with
its entry already filled in, and the log writes it in the cycle after the
request. Software reads the oldest entry through the registers unit and
removes it with LOG_POP. A request that finds the FIFO full is dropped and
counted.

As in the section "Registers", a value registered at edge n is visible in
cycle n.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 28 8 64

   * - Port
     - Dir
     - Meaning
   * - ``clk_i``, ``rst_ni``
     - in
     - clock, synchronized active-low reset
   * - ``all_log_req_i[NumSources]``
     - in
     - one request per source, valid for one cycle per event
   * - ``regs_log_pop_i``
     - in
     - remove the oldest entry
   * - ``log_regs_head_o``
     - out
     - oldest entry, all zero while the log is empty
   * - ``log_regs_count_o``
     - out
     - entries held, 0 to 16
   * - ``log_regs_drops_o``
     - out
     - dropped requests, 16 bits, saturating
   * - ``log_regs_pushed_o``
     - out
     - at least one entry was written at the previous edge
   * - ``log_regs_dropped_o``
     - out
     - at least one request was dropped at the previous edge

Every output comes from a flop or from a multiplexer of flops (the head).
The log has no enable input. It keeps its entries while the block is
disabled, and only reset clears it.

Sources
-------

``NumSources`` is ``NumDomains`` x 7 + 1. Source index ``7 x d + s`` belongs
to domain d, and the last index is the package power trip.

.. list-table::
   :header-rows: 1
   :widths: 12 38 50

   * - s
     - Source
     - Cause
   * - 0
     - droop event
     - CAUSE_DROOP
   * - 1
     - sense lost
     - CAUSE_SENSE_LOST
   * - 2
     - sense stuck
     - CAUSE_SENSE_STUCK
   * - 3
     - telemetry lost
     - CAUSE_TELEM_LOST
   * - 4
     - telemetry returned
     - CAUSE_TELEM_RETURNED
   * - 5
     - domain peak-current trip
     - CAUSE_DOM_CURRENT
   * - 6
     - cap at floor
     - CAUSE_CAP_FLOOR
   * - last
     - package peak-power trip
     - CAUSE_PKG_POWER

Each source's own section says what its entry holds. The log does not store
every request field as given. It relies on these rules of its inputs, which
hold for every valid request:

* The cause and the domain follow from the source index, as in the table
  above. The package power trip has domain 0.
* A request of any source other than a droop event has a duration, level and
  deficit of 0, and its time stamp is the time base's ``now`` in the cycle of
  the request. Every such request in one cycle therefore has the same time
  stamp.

The log stores the fields of each entry as follows. The entry of a request
that is not valid is ignored.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Field
     - Droop event
     - Other sources
   * - ``time_stamp``
     - from the request
     - from any valid request of the cycle that is not a droop event
   * - ``duration``, ``level``, ``deficit``
     - from the request
     - 0
   * - ``cause``, ``domain``
     - from the source index
     - from the source index

If a request breaks these rules, the stored entry can differ from it. The
log's bound checker asserts the rules on every valid request.

Writes
------

In every cycle, the log takes every request whose ``valid`` is high. It
writes them at the next edge, in the order of their source index, lowest
first, behind the entries already held. A pop in the same cycle is done first
and frees its entry for the writes. The room in a cycle is therefore 16 less
the count, plus 1 if ``regs_log_pop_i`` is high and the count is not 0.

If k requests are valid and the room is r, the first min(k, r) of them in
source order are written and the other k - min(k, r) are dropped. As an
example, with 15 entries held, no pop and requests from sources 3, 9 and 28
in one cycle, source 3 is written as the sixteenth entry and the requests of
sources 9 and 28 are dropped, which adds 2 to the drop count.

For requests in cycle c:

* the count and the head change at edge c+1, and the count is the old count
  less the pop plus the number written;
* ``log_regs_pushed_o`` is high in cycle c+1 if at least one entry was
  written, and ``log_regs_dropped_o`` is high in cycle c+1 if at least one
  request was dropped;
* the drop count adds the number dropped at edge c+1 and stays at 65535 once
  it gets there.

The head is the oldest entry. It changes only at a pop, or when an entry is
written into an empty log. A pop with the log empty does nothing.

Reading over APB
----------------

The registers unit shows the head and the counts in these words (see the
section "Registers", register map):

.. list-table::
   :header-rows: 1
   :widths: 18 10 14 58

   * - Register
     - Bits
     - Field
     - Entry field
   * - LOG_STATUS
     - 4:0
     - COUNT
     - entries held
   * - LOG_STATUS
     - 31:16
     - DROPS
     - drop count
   * - LOG_TIME
     - 31:0
     - TIME_STAMP
     - ``time_stamp``, the value of the time base's ``now``
   * - LOG_INFO
     - 3:0
     - CAUSE
     - ``cause`` (``dpc_cause_e``)
   * - LOG_INFO
     - 5:4
     - DOMAIN
     - ``domain``
   * - LOG_INFO
     - 9:8
     - LEVEL
     - ``level``
   * - LOG_INFO
     - 29:16
     - DEFICIT
     - ``deficit``, two's complement, 0.5 mV per LSB
   * - LOG_INFO
     - 31
     - VALID
     - the log holds an entry
   * - LOG_DURATION
     - 23:0
     - DURATION
     - ``duration``

Every word reads the state in the first access cycle of its read. While the
log is empty, LOG_TIME, LOG_INFO and LOG_DURATION read as 0. Because only a
pop changes a head that is present, the words of one entry can be read in any
order as long as no pop comes in between. To read the log, read LOG_INFO and
stop if VALID is 0, then read LOG_TIME and LOG_DURATION, then write 1 to
LOG_POP.POP.

Pop
---

A write of 1 to LOG_POP.POP (byte lane 0 enabled) that ends at edge n makes
``regs_log_pop_o`` high in cycle n, and the log removes the head at edge n+1.
A read whose first access cycle is cycle n+1 or later sees the next entry.
Because a transfer takes three cycles, a read that starts right after the pop
write already sees the result.

Interrupt sources
-----------------

``log_regs_pushed_o`` sets IRQ_STATUS.LOG_PUSH and ``log_regs_dropped_o``
sets IRQ_STATUS.LOG_DROP, one edge after the strobe. For a request in cycle c
the status bit and ``irq_o`` (if enabled and the block is enabled) are high
from cycle c+2. A drop sets LOG_DROP again on every later drop, so the
interrupt stays raised while requests keep finding the log full.
