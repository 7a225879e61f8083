=============================================
Murter-DPC interface specification
=============================================

Murter-DPC (``mrt_dpc_top``) is a droop-response and power-capping controller
for up to four processor voltage domains. It is a block of its own beside the
buck controller and shares only the synchronizer wrappers with it.

The fast path compares each domain's die-voltage sample, every core cycle,
against the domain's reference less its load-line drop. Three detector levels
with filters and hysteresis, and a slope trip, feed a throttle arbiter that
drives the processor's clock stretcher, a boost request to the domain's
regulator and PROCHOT. With a filter of one sample the throttle level changes
at the port four cycles after the sample. The slow path corrects each domain's
regulator telemetry, computes its power, keeps a 64-bit energy counter and
running averages, and runs PI loops that set a performance cap per domain so
that package power and domain currents stay under their limits. Instant
limits on package power and domain current reach the throttle and PROCHOT
within ten cycles of the telemetry sample.

This document gives what is seen at the ports and registers. A cycle-level
reference model written from it predicts every output, every register read
and every log entry. Each unit has its own section below, after reset and the
register map. The sections count cycles of ``clk_i``, and a value registered
at the end of cycle n is visible in cycle n+1.

Parameters
==========

.. list-table::
   :header-rows: 1
   :widths: 20 15 65

   * - Parameter
     - Default
     - Meaning
   * - ``NumDomains``
     - 4
     - Number of voltage domains, 1 to 4. Per-domain ports and registers of
       domains at or above ``NumDomains`` do not exist, and their addresses
       answer with PSLVERR.

Ports
=====

Every input is synchronous to ``clk_i``. The sense and telemetry ADC
interfaces retime their samples, so the block has no clock crossing. Every
output comes straight from a flop.

.. list-table::
   :header-rows: 1
   :widths: 24 8 14 54

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk_i``
     - in
     - 1
     - Core clock, 400 MHz, also APB's PCLK
   * - ``rst_ni``
     - in
     - 1
     - Asynchronous reset, active low
   * - ``apb_psel_i``, ``apb_penable_i``, ``apb_pwrite_i``
     - in
     - 1 each
     - APB4 control
   * - ``apb_paddr_i``
     - in
     - 12
     - Byte address
   * - ``apb_pwdata_i``
     - in
     - 32
     - Write data
   * - ``apb_pstrb_i``
     - in
     - 4
     - Byte strobes
   * - ``apb_pprot_i``
     - in
     - 3
     - Ignored
   * - ``apb_prdata_o``
     - out
     - 32
     - Read data
   * - ``apb_pready_o``, ``apb_pslverr_o``
     - out
     - 1 each
     - Transfer end and error
   * - ``sns_valid_i``
     - in
     - per domain 1
     - Fast sense sample valid, up to one per cycle
   * - ``sns_volt_i``
     - in
     - per domain 12
     - Die voltage, 0.5 mV per LSB
   * - ``vr_ref_i``
     - in
     - per domain 12
     - Regulator's slew-limited reference, 0.5 mV per LSB
   * - ``tel_valid_i``
     - in
     - per domain 1
     - Telemetry sample valid, at least 16 cycles apart
   * - ``tel_volt_i``
     - in
     - per domain 12
     - Regulator output voltage, 0.5 mV per LSB
   * - ``tel_cur_i``
     - in
     - per domain 12
     - Regulator output current, 0.125 A per LSB
   * - ``thr_level_o``
     - out
     - per domain 2
     - Throttle level to the clock stretcher, 0 (none) to 3
   * - ``vr_boost_o``
     - out
     - per domain 1
     - Boost request to the domain's regulator
   * - ``cap_value_o``
     - out
     - per domain 8
     - Performance cap, 255 for none
   * - ``cap_update_o``
     - out
     - per domain 1
     - One-cycle strobe when the cap changes
   * - ``prochot_no``
     - out
     - 1
     - PROCHOT, active low
   * - ``irq_o``
     - out
     - 1
     - Interrupt, active high

Formats
=======

.. list-table::
   :header-rows: 1
   :widths: 25 20 55

   * - Quantity
     - LSB
     - Width
   * - Voltage
     - 0.5 mV
     - 12 bits unsigned
   * - Current
     - 0.125 A
     - 12 bits unsigned
   * - Domain power
     - 62.5 uW
     - 24 bits unsigned (V x I)
   * - Package power
     - 62.5 uW
     - 26 bits unsigned
   * - Energy
     - 62.5 pJ
     - 64 bits, wraps
   * - Load-line resistance
     - 1/256 mOhm
     - 12 bits, drop in voltage codes = (rll x current) >> 10
   * - Telemetry gain
     - 2^-11
     - 12 bits, 2048 is 1.0

.. include:: dpc/reset.rst

.. include:: dpc/registers.rst

.. include:: dpc/sense.rst

.. include:: dpc/droop.rst

.. include:: dpc/throttle.rst

.. include:: dpc/power.rst

.. include:: dpc/limit.rst

.. include:: dpc/log.rst
