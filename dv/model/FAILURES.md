# Model and design disagreements

Each case gives the stimulus, the behaviour the interface specification
asks for, and what the design did. The specification decides which side
is fixed.

## Open

None.

## Settled

### Saturation flags of held and stopped updates (settled, model fixed)

Stimulus: `bvr_compensator` with `u_min` above 0 and a stopped update, or
a hold during which `u_max` is written below u_hold, so the held updates
that follow output u_hold above `u_max`.

Expected (Compensator, status table): a held or stopped update clears
`sat_high` and `sat_low`.

Seen: the model derived both flags from S on every update, so it set
`sat_low` on a stopped update whenever `u_min` was above 0 and `sat_high`
on a held update whose u_hold lay above a lowered `u_max`. The design
cleared both flags as specified. Found when the compensator unit
testbench moved to the shared model: `random` had 1,500 status mismatches,
`random_seed2` 1,270, `limits` 18 and `limit_change_exit` 10. The first
ones printed were on stopped updates, and in `limit_change_exit` on held
updates after a limit write.

Settled: the model clears both flags on held and stopped updates. The
design was not changed.

### Output clamp with inverted limits (settled, model fixed)

Stimulus: `u_min` above `u_max` and an update whose S >>> 16 lies above
`u_max` and below `u_min`.

Expected (Compensator, Formats): sat(v, lo, hi) gives hi when v > hi, so
u = u_max.

Seen: the model's `sat()` tested the lower bound first and gave u_min.
The design gave u_max. `limits` (seed 3) failed with 80 u and status
mismatches in 3,000 updates.

Settled: the model's `sat()` tests the upper bound first. The design was
not changed.

### Exit preload after a hold that fell between two entries (settled)

Stimulus: `bvr_compensator` running normal updates with `run_i` 1. `hold_i`
goes high for a few clocks strictly between two `x_valid_i` strobes, so no
update is held, and is low again at the next entry.

Expected (Compensator, Update kinds, rule 3 and the preload paragraph): the
next update is an exit preload with u_hold = sat(I >>> 16, u_min, u_max)
taken at that update, so u equals the integrator's value. The same
section also says that an exit preload moves u by at most 1 LSB from the
previous output, which cannot hold here, because the previous output was
P + I + D and the new one is I alone.

Seen: the design's u matches the model on every update (19,998 updates in
a random run of the compensator alone with random `hold_i`, `active_bank_i`,
`run_i` and `vref_i`, 1,119 of them exit preloads). The design's own
assertion `a_preload_step` (u moves by at most 1 LSB at an exit or swap
preload) fails 97 times in that run, once for each exit of this kind, for
example u going from 363 to 460 at an exit with x = -41. Exits after a
held update and swap preloads did not move u by more than 1 LSB.

The two sentences of the specification contradict each other, and the
requirement that the compensator output steps by at most 1 LSB when fast
mode exits is broken by the first one. The specification has to choose
between taking u_target from the previous output in this case and
narrowing the 1 LSB rule to exits that follow a held update. The
compensator unit test `exit_between` is listed as a known issue for the
same case.

Settled in the specification: an exit preload now takes the previous update's u
as its target, which is u_hold after a held update. The design, the model and
the compensator unit test follow it, and `exit_between` passes.

## Runs that agreed

The compensator unit testbench predicts every u and status from the
model, and all its tests agree with the design, including held, exit, swap
and stopped updates, limits written during a hold, inverted limits and
swaps on the exit update.

The scoreboard found no mismatch on the raw, decimated and duty streams in
the top-level tests `soft_start`, `steady_state` (5 A), `reset_mid_soft_start`,
`reset_first_clock`, `random` (seed 1), `prot_ov`, `prot_oc_phase` and
`adc_pinned_high`, and `check_decimator.py` passed on the dumps of all
eight. No strobe is dropped
and no update is held or swapped at the top level yet, so dropped strobes
have not been compared against the design by this scoreboard.
