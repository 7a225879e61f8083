# Open questions on the droop and power controller specification

The reference model follows the specification. Where the text is silent,
ambiguous or contradicts itself, the model takes the reading given under each
case, and the case stays here until the specification settles it. Sections
are named by their titles.

## Q1. PRDATA in the last cycle of a write

The section "Registers", Transfers, says that PRDATA is valid while PREADY is
high. It does not say what a write returns on PRDATA. The model drives 0 on
PRDATA for every write and for every refused transfer.

## Q2. Sense-lost compare when the timeout changes

The sense unit section sets the lost mark when the port register "has held no
counted sample for T cycles in a row". It does not say whether a
`sense_timeout` lowered below the current silence count sets the mark (at or
above) or never does (equal). The model sets it at or above, as the power
meter's telemetry watchdog does.

## Q3. Droop counters in a forced-close cycle

The droop detector section says "The close does not change the trip or
residency counters". Its counter table defines the increments by the level
visible in the decision cycle, the new level and `us_tick`. In a close cycle
with the level above 0 and `us_tick` high, the table adds one microsecond of
residency while the sentence can be read as no change. The model follows the
table (no trip can count, because the new level is 0).

## Q4. Log requests in the cycle in which the unit is disabled

The sense unit and the droop detector make a request only if the domain is
active in the request cycle. The section "Reset and enable" says that a
request a unit raised in cycle n still reaches the log when the enable is
cleared in cycle n. The limiter section says that a clear by the enable or
the mask "drops the request without an entry". The model gates the sense and
droop requests with the domain being active in the request cycle, as their
sections say, and passes the power meter's and limiter's requests, which come
from flops, whatever the enable is in that cycle.

## Q5. An access cycle with no setup cycle out of reset

The section "Reset and enable" settles a transfer whose setup cycle falls
before cycle 0: it is not decoded and ends with PSLVERR. The registers section
does not say what the slave does with an access cycle that has no setup cycle
at other times (a master that raises PSEL and PENABLE together). The model
then reuses the address and direction of the latest setup cycle since reset.

## Q6. A domain unmasked during a limiter pass

The limiter section takes `domain_mask[d]` as it was in the control tick
cycle T for the domain caps and floor detection. It does not say whether a
current loop whose domain was masked in cycle T writes its integrator in
cycle T + C + 6 + i when the domain is unmasked by then. The model skips the
write, so that loop keeps its cleared integrator until the next pass.
