# Open questions on the droop and power controller specification

The reference model follows the specification. Where the text is silent,
ambiguous or contradicts itself, the model takes the reading given under each
case, and the case stays here until the specification settles it. Sections
are named by their titles.

## Q1. Reset values differ between the fast-path sections and the register map

The settings tables of the sense unit and the throttle arbiter give reset
values that the register map in the section "Registers" contradicts. The
power meter and limiter sections now repeat the register map's values and
name the registers section as the reference.

| Field | Unit section | Register map |
|---|---|---|
| `threshold[2]` (DET_LEVEL3) | 160 | 120 |
| `hysteresis[0..2]` | 8 | 10 |
| `slope_floor` | 0 | 20 |
| `blank_step` | 8 | 20 |
| `stuck_count` | 16 | 64 |
| `release_time` | 400 | 200 |

The model takes the register map, as the power meter and limiter sections do.

## Q2. PRDATA in the last cycle of a write

The section "Registers", Transfers, says that PRDATA is valid while PREADY is
high. It does not say what a write returns on PRDATA. The model drives 0 on
PRDATA for every write and for every refused transfer.

## Q3. Sense-lost compare when the timeout changes

The sense unit section sets the lost mark when the port register "has held no
counted sample for T cycles in a row". It does not say whether a
`sense_timeout` lowered below the current silence count sets the mark (at or
above) or never does (equal). The model sets it at or above, as the power
meter's telemetry watchdog does.

## Q4. Droop counters in a forced-close cycle

The droop detector section says "The close does not change the trip or
residency counters". Its counter table defines the increments by the level
visible in the decision cycle, the new level and `us_tick`. In a close cycle
with the level above 0 and `us_tick` high, the table adds one microsecond of
residency while the sentence can be read as no change. The model follows the
table (no trip can count, because the new level is 0).

## Q5. Log requests in the cycle in which the unit is disabled

The sense unit and the droop detector make a request only if the domain is
active in the request cycle. The section "Reset and enable" says that a
request a unit raised in cycle n still reaches the log when the enable is
cleared in cycle n. The limiter section says that a clear by the enable or
the mask "drops the request without an entry". The model gates the sense and
droop requests with the domain being active in the request cycle, as their
sections say, and passes the power meter's and limiter's requests, which come
from flops, whatever the enable is in that cycle.

## Q6. APB transfers that break the protocol

The registers section describes a setup cycle and two access cycles. It does
not say what the slave does with an access cycle that has no setup cycle (for
example after a reset in mid-transfer, if the master keeps PENABLE high). The
model takes the first cycle with PSEL and PENABLE high and PREADY low as the
first access cycle, with the address and direction of the latest setup cycle
(0 and a read after reset).

## Q7. A domain unmasked during a limiter pass

The limiter section takes `domain_mask[d]` as it was in the control tick
cycle T for the domain caps and floor detection. It does not say whether a
current loop whose domain was masked in cycle T writes its integrator in
cycle T + C + 6 + i when the domain is unmasked by then. The model skips the
write, so that loop keeps its cleared integrator until the next pass.
