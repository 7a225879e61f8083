# Failures found by the droop and power controller's top-level tests

Each case gives the stimulus, what the specification or the reference model
expects, what was seen, and which side is judged wrong. The tests are in
`dv/dpc/tests/tests.txt` and run with `mrt_dpc_sim`.

## 1. A transfer whose setup cycle falls before cycle 0 (model)

Test: `dpc_reset_early_access` (listed as a known issue).

Stimulus: reset for 16 cycles, then a transfer whose setup cycle is one or two
cycles before cycle 0, while the core is still held by the reset synchronizer
(`reset 16c 1` and `reset 16c 0` in the script): a read of ID, and writes of
0xF01 to CTRL.

Expected: the section "Reset and enable" (Leaving reset), since its revision
that followed this case, says that such a transfer is not decoded: the slave
treats its first access cycle out of reset as an access without a setup
cycle, `apb_pready_o` and `apb_pslverr_o` are high in the next cycle, the read
data is 0 and a write has no effect. The first version of the section did not
say what such a transfer does.

Seen: the RTL ends the transfer in cycle 1 with PSLVERR and read data 0, and
CTRL still reads 0xF00 afterwards, as the section says. The model ends it in
the same cycle without PSLVERR and returns 0x44500101, the ID word, for the
read and for the writes alike; it leaves CTRL unchanged.

Judged: the model is wrong.

## 2. Reset values that differ between the unit sections and the register map (specification)

Test: `dpc_register_map` reads every register after reset. It passes, because
the RTL and the model both follow the register map of the section
"Registers" (and `sw/mrt_dpc_regs.csv`).

The settings tables of the unit sections give other reset values:

| Field | Unit section | Register map |
|---|---|---|
| `threshold[2]` | 160 (Sense unit) | 120 |
| `hysteresis[0..2]` | 8 (Sense unit) | 10 |
| `slope_floor` | 0 (Sense unit) | 20 |
| `blank_step` | 8 (Sense unit) | 20 |
| `stuck_count` | 16 (Sense unit) | 64 |
| `release_time` | 400 (Throttle arbiter) | 200 |
| `telem_timeout` | 0 (Power meter) | 400 |
| `cur_avg_k` | 8 (Power meter) | 10 |
| `long_avg_k` | 16 (Power meter) | 14 |
| `long_gains`, `short_gains`, `cur_gains` (kp, ki) | 0, 0 (Limiter) | 256, 16 |
| `long_gains.err_shift`, `short_gains.err_shift` | 0 (Limiter) | 8 |
| `failsafe_cap` | 255 (Limiter) | 128 |
| `cap_floor` | 0 (Limiter) | 16 |

Judged: the specification is inconsistent. One set of values must be chosen
and the other tables corrected. The Limiter section also says that with the
reset values every gain is 0 and the loops output 255, which does not hold for
the register map's values.

## 3. The register checker's reset assertion fires on a transient (bound checker)

Tests: `dpc_d1_enable`, `dpc_reset_traffic`, `dpc_random_seed1` to
`dpc_random_seed4_d1`, `dpc_rand_init_droop` and `dpc_rand_init_random`.

Status: fixed in the checker, which now checks the outputs one edge after
the reset falls. The eight tests pass again and are off the known issues.

Stimulus: `rst_ni` falls in the second access cycle of a write, while
`apb_pready_o` is high (`reset_during THR_FORCE[0] 3 2` in
`dpc_d1_enable.apb`, and the resets in mid-transfer of `random`). With
`--rand-init`, the first evaluation at time zero, before any clock edge.

Expected: the section "Reset and enable" requires every output to be idle
while the core is in reset. The model's outputs are idle from the evaluation
in which `rst_ni` falls.

Seen: `a_reset_quiet` in `mrt_dpc_regs_chk` (an immediate assertion in an
`always_comb` block) fails in the evaluation in which `rst_ni` falls and the
run stops. In the VCD, `apb_pready_o` falls at that same time step, 2,946,250
ps in `dpc_d1_enable`, and the bench's comparison after the evaluation finds
every output idle and equal to the model (the same tests pass with 0
mismatches in a build without checkers). The assertion sees the flop before
its asynchronous reset has been applied within the time step. At time zero
with a random initial state, the synchronized reset is already low, so the
flops take their reset only at the first clock edge, and the assertion fires
before it.

Judged: the checker is wrong, not the RTL. A deferred assertion (`assert
final`) or a check sampled on the clock would avoid the race, and the check
at time zero needs to wait for the first clock edge in reset.

## 4. A domain masked in the control tick cycle still gets its cap registered (RTL)

Test: `dpc_sweep_enable`.

Status: the RTL now registers caps and integrators only of domains unmasked in
cycle T. The current average of a domain masked during the microsecond update
is now cancelled as the section "Power meter" (Clear during an update) says,
and the test passes against the model. The model now drops a masked domain's
job at the clear as well, and its self-test checks a mask pulse that falls
inside domain 1's job, between its first and its last stage. The power
meter's unit testbench (`mask_pulse`) covers the other phases against its own
model.

Stimulus: four domains, TICK.DIV 39, LIM_CTL.PERIOD_M1 0, a long limit of
3,000,000 under the package power of the forced telemetry, so the caps sit at
their floor. CTRL is written to 0xD01 (domain 1 masked) and back to 0xF01 at
every phase of the control pass. In the first failing phase the writes end at
edges 8706 and 8709, so DOMAIN_MASK bit 1 is 0 in cycles 8706 to 8708, and the
pass whose caps change in cycle 8719 has its control tick in cycle T = 8707
(caps change in cycle T + C + 6 with C = 6).

Expected: the section "Limiter" (Domain cap) registers the cap only of each
enabled and unmasked domain, with `domain_mask[d]` as it was in cycle T.
Domain 1 is masked in cycle T, so its cap keeps the 255 of the mask's clear,
with no `cap_update_o`. The model gives this.

Seen: `cap_value_o[1]` goes from 255 to 16 (its cap floor) in cycle 8719 with
`cap_update_o[1]` high, so the RTL takes the mask of a later cycle of the
pass. 218 output differences follow over the sweep (`cap_value_o[1]` in 200
cycles, `cap_update_o[1]` in 10, and 8 reads).

Judged: the RTL is wrong against the current text. The sentence that fixes
the mask to cycle T was added to the section after the RTL was integrated, so
the designer should confirm which cycle is meant and change the RTL or the
section.

## Weaknesses found on the way (not failures of the RTL or the model)

### A non-binding loop limits the rise of a cap (limiter anti-windup)

Test: `dpc_rate_limit`, in its first form with the reset gains, and now
`dpc_rate_limit_reset_gains`.

Status: the section "Limiter" (Anti-windup) was revised and the RTL follows
it. A loop with a positive error that does not set its cap is kept one raise
step above it, so the caps of `dpc_rate_limit_reset_gains` climb from the floor
to 255 within the script's 7 us. The reference model follows the revised
rule too, so `dpc_cap_120`, `dpc_cap_150`, `dpc_cap_d1`, `dpc_cur_limited`,
`dpc_rate_limit` and `dpc_rate_limit_reset_gains` pass their model check and
are off the known issues. A first form of the revision, which kept every loop above the
cap one raise step over it whatever its error, held the package average about
4 % over its limit in `dpc_cap_120`, `dpc_cap_150`, `dpc_cap_d1` and
`dpc_cur_limited`, because a slow loop whose output fell by less than the
raise step per tick could never take the cap.

Stimulus: a long limit under the package power pulls the caps down to the
floor, then the limit is lifted, with RAISE_STEP 6 and the current loops at
their reset gains (KP 256, KI 16, ERR_SHIFT 0).

Seen: the caps rise by about 6 codes per microsecond, one code for each of
about ten control ticks, not by RAISE_STEP per tick. The section "Limiter"
(Anti-windup) sets the integrator of every loop whose output is not the
applied cap so that its output equals the applied cap. Each such loop can then
rise only by its own integral step, ki x e / 65536 per tick, which for a
current loop with an error of 2,495 codes is 0.6 codes. The RTL and the model
agree with this rule. The plan's rule that an increase is limited to a
programmed step per tick only holds when every loop's integral step exceeds
RAISE_STEP. The test now gives the other loops KI 30000.

### Throttle release that re-trips at high load (bench configuration)

Tests: `dpc_droop` (seven droop events after one step) and the D2 cases (many
droop entries of the domain at 120 A).

Seen: with levels at 20, 40 and 60 mV and the bench's processor, each
one-level release of the throttle at 120 A of demand is a 30 A step within
about 1 ns. Its droop, measured against a load line that uses the telemetry
current of before the step, reaches level 1 again, so the output keeps
returning to level 1 or higher while the load stays high. This follows from
the bench's thresholds, release interval and plant, not from a fault of the
RTL or the model, but it means that the default release settings do not let
the output settle at this load.
