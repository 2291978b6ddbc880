Compensator
~~~~~~~~~~~

``bvr_compensator`` runs the PID once per decimated sample and
``bvr_coef_bank`` holds its two coefficient banks. Everything that decides
how an update behaves (its kind, its bank, the settings and the reference)
is captured in the entry clock, the clock of the ``x_valid_i`` strobe. The
arithmetic takes eight more clocks, and the output register presents the
result on ``duty_valid_o`` exactly 9 clocks after entry. The front end
spaces samples at least 16 clocks apart (64 in normal operation), so the
state that an update writes back at the end of stage 8 is always settled
before the next entry reads it, and no forwarding is needed. For the same
reason only one update is ever in flight, and a value that one stage
computes is simply held in its register until the last stage that reads
it.

``bvr_compensator`` itself holds the entry decision, the gain shift, the
update control (kind, bank, limits and a valid bit per stage) and the
output register. Three modules inside it do the arithmetic.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Module
     - Content
   * - ``bvr_comp_pid``
     - P, I and S, conditional integration, output limits, the held duty, I,
       and the multiplier for Ki x, vref kff and Kp x
   * - ``bvr_comp_derivative``
     - D and D_prev, and the multiplier for Kd dx and Kf D_prev
   * - ``bvr_comp_handback``
     - Preload target and integrator, the hand-back offset O with its
       bleed, take-out and drop
   * - ``bvr_comp_pkg``
     - Update kinds, widths and the saturation functions they share

Ports
^^^^^

.. list-table::
   :header-rows: 1
   :widths: 26 8 66

   * - Port
     - Dir
     - Use
   * - ``cfg_i``
     - in
     - u_min, u_max and kff (``comp_cfg_t``)
   * - ``bank_coef_i``, ``active_bank_i``
     - in
     - Both coefficient banks and the active bank from ``bvr_coef_bank``
   * - ``cycle_start_i``, ``active_count_i``
     - in
     - DPWM cycle start and the active phase count, for the gain shift
   * - ``x_valid_i``, ``x_data_i``
     - in
     - Decimated sample x
   * - ``run_i``, ``hold_i``
     - in
     - Run from the sequencer, hold from the fast-response sequencer
   * - ``vref_i``
     - in
     - Reference code for the start preload
   * - ``duty_valid_o``, ``duty_o``
     - out
     - u, 9 clocks after entry
   * - ``status_o``
     - out
     - Last u, saturation flags and bank (``comp_status_t``)

Pipeline
^^^^^^^^

Each stage holds at most one 16 x 16 multiply or one wide add, plus a
compare and a mux. Where a decision needs a sum that is not known yet, we
compute both candidates side by side and pick one later.

An update needs five products, but each has a deadline of its own. Ki x
must be ready first, since the integrator path is the longest. The
derivative is not read before stage 6 and the start target not before
stage 3, and P is first needed in stage 4. Two multipliers therefore do
all five in the three clocks after entry, with the latency unchanged.
Their operands sit in registers that are loaded from a small mux at entry
and in the next two clocks, so no mux lies between an operand register
and its multiplier. The widest is 17 x 16 bits for Kf D_prev, as before.

.. list-table::
   :header-rows: 1
   :widths: 16 42 42

   * - Clock
     - ``bvr_comp_pid`` multiplier
     - ``bvr_comp_derivative`` multiplier
   * - 1
     - Ki x
     - Kd dx
   * - 2
     - vref kff
     - Kf D_prev
   * - 3
     - Kp x
     - idle

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Clock
     - Work
   * - entry
     - Update kind, dx = x - X[m] from the sample history, bank mux of the
       coefficients and their gain shift, capture of the settings,
       ``vref_i`` and the gain-change flag
   * - 1
     - Products Ki x and Kd dx
   * - 2
     - Products vref kff and Kf D_prev, rounding of dI and of the Kd dx
       term, and I - B and I - O for the hand-back offset
   * - 3
     - Product Kp x, I - B + dI and I + dI, rounding of the Kf D_prev
       term, the preload target, the offset-drop test on I - O
   * - 4
     - Pick of the integrator sum, integrator clamp, the derivative sum,
       u_target << 16 - P, I - O + max(P, 0) for a hold
   * - 5
     - P + I_new and P + I_old, preload integrator clamp, derivative clamp,
       the clamped held duty
   * - 6
     - S_new and S_old (each plus D << 12), P + I for a preload, the new
       hand-back offset
   * - 7
     - Conditional integration picks S and I
   * - 8
     - Output limits, saturation flags, kind mux, state write-back
   * - 9
     - Output register

With the formats of the specification every sum fits in 32 bits (P below
2^28, I up to 2^30 and D << 12 up to 2^27 in magnitude). The datapath is
therefore 32 bits wide, except the two sums that feed the integrator clamp
and the held sum, and assertions recompute every other sum two bits wider
to show that nothing wraps.

The held sum I - O + max(P, 0) is formed in 34 bits (``wide_t``, stage
4). I and O both stay within -2^30 to 2^30 - 1, so I - O lies within
plus or minus (2^31 - 1), and P is below 2^28 in magnitude, so the sum
lies between -2^31 + 1 and 2^31 - 1 + 2^28 and needs 33 bits. It can't
wrap in 34, and stage 5 clamps it to -2^30 to 2^30 - 1 before the shift
to a duty, as the specification's inner clamp asks. The reference model
forms it in 64 bits and clamps it the same way.

Update kinds and state
^^^^^^^^^^^^^^^^^^^^^^

The kind is decided in the entry clock from the registers below, in the
order of the specification (stopped, held, exit, start, swap, normal). The
flags are updated at entry too, and the arithmetic state at stage 8.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Register
     - Reset
     - Content
   * - ``integral_q``
     - 0
     - Integrator I, 32 bits with 16 fraction bits
   * - ``offset_q``
     - 0
     - Hand-back offset O, same format as I
   * - ``derivative_prev_q``
     - 0
     - Derivative D_prev, 16 bits with 4 fraction bits
   * - ``x_history_q``
     - 0
     - The last four samples X[1] to X[4], kept through held updates and
       filled with the sample of a preload or stopped update
   * - ``u_prev_q``
     - 0
     - u of the previous update, the swap target
   * - ``prev_held_q``
     - 0
     - Previous update was held
   * - ``start_pending_q``
     - 1
     - Next update with ``run_i`` 1 is the start
   * - ``prev_bank_q``
     - 0
     - Bank of the previous update
   * - ``gain_shift_q``
     - 0
     - Gain shift g, loaded from the active count at every cycle start,
       in every clock with ``hold_i`` high and in every clock in which the
       count rises
   * - ``count_prev_q``
     - 8
     - Active count of the previous clock, for the rise test
   * - ``prev_shift_q``
     - 0
     - g of the previous update
   * - ``shift_changed_q``
     - 0
     - g of this update differs from ``prev_shift_q``, captured at entry
   * - ``hold_seen_q``
     - 0
     - ``hold_i`` was 1 since the previous entry

A preload update loads I = u_target << 16 - P, clears D and D_prev and
fills the sample history with this sample, so the derivative restarts from
it. For
example, after a STEP in which x moved from 40 to -900, the first linear
update would otherwise see dx = -940, and with the default Kd of 13 the
derivative would sit at its -2048 duty LSB limit.

The preload alone would leave the loop with I = u_target - P for good, so
every exit with e far from zero would shift the integrator by -P. Under
repeated load steps the exits mostly come with the output above the
setpoint (P < 0), and the integrator climbed by a few hundred duty LSB per
step until OV latched at 0.6 V. We therefore keep the hand-back offset O,
the part of I that the last exit preload put there, and bleed a quarter of
it back out on each normal update (``HandbackShift`` = 2 in ``bvr_pkg``).
The exit itself stays bumpless, and with a time constant of about 3.5
updates (0.58 us) the integrator returns to where the loop would have had
it. A swap preload leaves O alone. Its shift of I matches the new bank's
P, and bleeding that out would drag u away from the new loop's operating
point, by well over 100 LSB with the error pinned at full scale.
Stage 2 forms I - B and I - O from the state, beside the rounding, so
stage 3 still has one add for I - B + dI, and stage 6 forms the new offset
of a preload. With a quarter per update, repetitive 40 A steps at 1 MHz
keep the error within -56.6 to +33.8 mV at 0.6 V and -34.1 to +39.3 mV
at 1.2 V (top/repetitive_steps_0v6 and top/repetitive_steps_1v2).

The first normal update under a new gain shift takes the whole offset out
instead (B = O, so O becomes 0). The offset cancels the P of the exit
under the old g, and it does not match the P of the new one. Without
the take-out, two phases that leave a RELEASE at x = -80 and rise to eight
within the bleed would step u up by about 70 LSB while the output is still
above the reference (design review row BF). The entry clock stores whether g
differs from ``prev_shift_q`` in ``shift_changed_q``, and in stage 2 that
register selects O or O >>> 2 as B. Because the select comes from a
register, it adds one mux ahead of the subtract and no stage. The drop
test below reads the same B, so O ends at 0 after such an update in any
case, which ``a_offset_out_whole`` checks.

The bleed assumes that I - O, the integrator it heads for, lies inside the
limits. A limit written during a fast mode can break that. With the
integrator at 820 and u_max written to 700 during a STEP, the exit preloads
I = 675 and O = -145, and the bleed would carry I back to 820 while u sits
at 700, where the conditional integration can't stop it. Stage 3 therefore
compares I - O with the limits and, when the bleed heads past one, the
update drops the offset and works from I + dI instead of I - B + dI. Both
sums are formed in stage 3 and stage 4 picks one ahead of the clamp, so no
stage gains an adder in series. The test reads only the state and the
limits, so a derivative kick that briefly takes S past a limit leaves the
offset alone. The exit target is clamped to the limits as well, because
preloading an old held u of 820 against a limit of 700 would wind I up by
120 LSB on its own.

Conditional integration keeps I well inside its clamp. Growth is refused
whenever S_new >>> 16 would pass u_max with dI > 0, and P >= 0 whenever
dI > 0, so integration never lifts I above u_max + 1 + 2048 duty LSB
(10240 at most). Below, it never takes I under u_min - 2048. A preload
sets I = u_target - P, which lies between -4096 and 12287 (scaled
coefficients saturate at 65535, so P stays within 4096). The clamp at
plus or minus 16384 therefore can't be reached by any input or setting,
and we keep it only as the guard that the specification asks for. The
``integ_extreme`` test drives both ends and reaches -4092 to 12286.

A held update outputs the loop's own integrator I - O plus the P of its
own sample when that P is positive, clamped to the limits of its own entry
clock. The exit preload starts from it. We used to hold I itself, which
still carries the unbled part of the last offset, so when exits came
closer together than the bleed, as under repeated rated load steps, each
new offset stacked on the rest of the previous one and the output swung
until OV or UV latched. Starting from I - O keeps that rest out. A
positive P is kept because the load step is usually not covered yet when
a short STEP ends, and the exit should hand back at the duty the loop
asks for. A negative P is left out. With the full P, a STEP entered while
the output was still above the reference handed back well below I - O,
the uncovered load pulled the output down until a second STEP was
confirmed as the load fell, and at two phases the rail ran on the STEPs
alone with u at 0 until the phase currents drifted apart and latched
overcurrent. I - O is the stage 2 register that the drop test already
uses, the sum is formed in stage 4 and the duty clamp is registered in
stage 5, so stage 8 only selects it.

Note that this keeps the rest of the last offset out only when the fast
mode contains a held update. Updates enter every 64 clocks, so about
L / 64 of the STEPs of L clocks contain one, and only 12.5% of the
8-clock minimum STEPs do. For the others the exit hands back at the u of
the last normal update, because the DPWM kept that u through the fast
mode and any other target would make the exit bump. Its offset is then
the rest of the previous one plus P_prev + D_prev - P_exit, as the
specification works out for both cases, so close exits without a held
update can still stack. The ``exit_spacing`` test checks both formulas
with exits five updates apart.

A limit written during a hold shows
in u at the next held update, where the DPWM ignores it, and the exit
starts from a u that already honors the limit. For example, with a held
value of 1500 and u_max written to 1000 during a STEP, the held updates
after the write report 1000 and the exit gives 1000 again.

The step assertion ``a_preload_step`` checks that an exit or swap preload
moves u by at most 1 LSB. A count change alone is no preload and moves u
by the change of P and D (see Gain shift), and ``a_swap_on_bank_only``
shows that a swap preload comes from a bank change only. The step
assertion only checks an update whose u_min and u_max equal those of the
previous update and whose previous u lies inside them. ``a_exit_step``
checks every exit whose limits are ordered and equal to the previous
update's and whose previous update was not stopped (a stopped update gives
u = 0 whatever the limits), and ``a_held_in_limits`` shows that a held update never leaves
its limits, so together they cover a limit written during a hold before
the last held update. A write after the entry of the last held update, or
during a hold that falls between two entries, reaches u first at the exit,
which then clamps u like any update after a limit write. Inverted limits
also move u at every preload.

Gain shift
^^^^^^^^^^

Above the LC resonance the duty-to-output gain is proportional to the
number of phases in parallel, so the eight-phase design loses 18 dB of
loop gain on one phase. Its crossover falls to 21.5 kHz, just above the
10.6 kHz resonance of one phase, where the integrator still lags and the
derivative does not lead yet, and the loop oscillates (phase margin
-10.6 degrees at 1.2 V, no load, without winding resistance). We scale the loop by 2^g with g from
``comp_gain_shift`` in ``bvr_pkg``, which keeps N x 2^g between 5 and 8.
Kp and Ki take the whole shift, and the derivative takes it as a span and a
shift of Kd (``derivative_span_sel`` and ``derivative_shift`` in
``bvr_comp_pkg``), as described below.
Powers of two keep the scaling a shift and a saturation in the entry clock,
beside the bank mux, so the latency stays at 9 clocks. The price is a
loop gain between 5/8 and 1 of the design at three, five, six and seven
phases, where the crossover drops to 52.6 kHz at worst.

At one and two phases a phase latches u only once every eight or four
updates, and the latch samples whatever noise u carries. Most of that noise
comes from the derivative. With the ADC noise of plus or minus 2 LSB, Kd x 8
turns x into a u that varies by about 120 duty LSB (standard deviation)
from one update to the next, and the single latch folds all of it into the
band where the loop has gain. With the plain difference, the per-cycle
mean of the output spreads far more at one and two phases than at eight,
where the eight latches average the noise. The cause is the noise gain of
the derivative, not a limit cycle.

We therefore take dx over a span of m = 4 updates at g = 2 and 3 and give
Kd only the rest of the shift (2^g / m), so the derivative keeps its gain
below the update rate and gets zeros at 1.5 and 3 MHz. At two phases that
is a full average over the latch interval. At one phase a span of 8 would
cost 14 degrees of phase margin (40.7 degrees), and 4 costs 5.6. The span
needs a four-deep sample history and a three-way mux in front of the dx
subtract in the entry clock, with the latency unchanged. With the span the
per-cycle means spread over 8.69 LSB at 3.75 A and 7.89 LSB at 15 A at one
phase (top/rated_step_1ph), and over 2.26 and 2.11 LSB at two
(top/rated_step_2ph), against 3.73 and 3.65 LSB at eight
(top/rated_step_8ph). At g = 1 (three and four phases) we keep the plain
difference with Kd x 2, because a span there changes the recovery from
fast mode and drives one phase toward the per-phase level after a 60 A
step at four phases. Three phases give the largest spread of all counts,
9.16 LSB at 11.25 A and 8.24 LSB at 45 A (top/rated_step_3ph), inside the
16 LSB that the test allows.

``gain_shift_q`` loads from the active count at every cycle start, like
the active bank, in every clock with ``hold_i`` high, and in every clock
in which the count is above that of the previous clock. The first update
under a new g is a normal update. It keeps I, D_prev and the sample
history, scales P and D with the new g and takes the hand-back offset out
whole (see above). I is the duty that the loop holds in steady state,
which does not depend on the count, so u steps only by the change of P and
D. For example, when the phase manager sheds from two phases to one with
the error steady at x = 8 (2 ADC LSB) and D decayed, P goes from 10 to 20
duty LSB and u rises by about 10 LSB, from 410 to 420, while I stays where it
was apart from the integration step of the update.

A swap preload at a change of g would keep u within 1 LSB, but it folds P
and D into I for good. At an add during a load ramp D is far from zero, so
an add from two to three phases at 27 A would lose about 385 LSB of
integrator that way (design review row AT). A count change on
the update of a bank swap still gives one swap preload, under the new g,
and a change of g that reaches an exit or start update is absorbed by that
preload. Both record their g in ``prev_shift_q``, so the update after
them bleeds a quarter of O as usual.

Loading g during a hold matters for the STEP from one active phase. The
set-all raises the count to the populated count in the clock after the
STEP begins, and a STEP lasts 8 to 96 clocks at one phase, so it mostly
begins and ends between two cycle starts. With g loaded only at cycle
starts, the exit preload and up to eight updates after it ran g = 3 on
eight phases, eight times the design gain (18.1 dB) and past its 15.5 dB
gain margin, with the largest error of the transient. Every update in a
hold is held, so the new g reaches the exit preload with u exact.

A held update that enters in the first two clocks of such a STEP still
computes its P under the old g, because g takes the raised count only in
the second clock. When it is the only held update of the STEP, the exit
hands back at up to eight times the P of the new g (for example P = 240
instead of 30 LSB at one active phase), and O carries the difference,
which bleeds out a quarter per update. Only a STEP shorter than one
update spacing whose update lands in those two clocks is affected, about
1 in 32 of them, and only with a positive P, so we left the RTL as it is.

A rising count reaches g in the next clock for a similar reason. The
added phases start at their own first cycle starts under the new offsets,
within one carrier cycle, while the master cycle start can be up to 511
clocks away. A VID rise from one phase of eight raises the count in the
middle of a carrier cycle (see the phase manager), and with g waiting for
the cycle start, eight phases ran for 253 clocks at the gain of one and
the output overshot the reference by 105 mV (design review row AY). A
falling count still waits for the cycle start, because the leaving phase
runs its last pulse until then. The rise test is a 4-bit compare of
``active_count_i`` with ``count_prev_q`` that joins the cycle start and
``hold_i`` in the load enable.
``count_prev_q`` resets to 8, so a count held low through reset is no rise
and reaches g at the first cycle start. ``a_hold_loads_shift`` and
``a_rise_loads_shift`` check the loads, and ``a_shift_waits`` checks that
g holds in every other clock. After a hold, a count that falls in its
first clock reaches g at the next cycle start, and one that rises reaches
it in the next clock.

Coefficient banks
^^^^^^^^^^^^^^^^^

``bvr_coef_bank`` has one pending flag. A request sets it, and a cycle start
that finds it set toggles the active bank in the next clock and reloads the
flag with the request of that same clock, so a request on a cycle start is
kept for the next one. A write compares its bank with the registered active
bank, which still shows the old bank in the clock of the swapping cycle
start. Both banks reset to ``PidCoefDefault``. The compensator copies the
coefficients of the tagged bank into its operand registers at entry, so a
write to a bank that has just become inactive can never reach an update in
flight.

Default design
^^^^^^^^^^^^^^

The default coefficients come from ``dv/scripts/comp_design.py``, which
models the reference plant of the requirements (12 V, eight phases of
150 nH, 1.5 mF with 0.3 mOhm ESR) at 0.6 V and 1.2 V, at no load and at
120 A. The requirements give no winding resistance, while the testbench
plant has 0.5 mOhm per phase. The resistance damps the LC resonance, so
the script evaluates both and keeps the worse figure. The loop gain
includes the duty gain (12 V / 8192 per duty LSB), the ADC gain
(0.625 mV per LSB) and the sampled timing below, evaluated exactly as a
discrete system at 6 MHz.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Delay
     - Clocks (2.604 ns)
   * - ADC conversion, front end and decimator register
     - 18
   * - Compensator pipeline
     - 9
   * - Wait from the duty strobe to the phase cycle start that takes it
     - 4 to 67
   * - PWM output register
     - 1
   * - Trailing edge after the cycle start
     - 512 D (26 at 0.6 V, 51 at 1.2 V)
   * - Boxcar group delay
     - 24

The DPWM takes a duty strobe at the sampling point four clocks before a
cycle start, so the wait runs from 4 to 67 clocks with updates 64 clocks
apart. From the newest sample the delays add up to 82 to 170 clocks
(214 to 443 ns). Each update is latched by one phase and moves that
phase's trailing edge, so we model the modulator as one volt-second
impulse per update. The margins below are for the longest wait, as
``make test`` prints them in compensator/default_design, with the ripple
canceller of the DPWM in the loop (see Ripple canceller in the loop). The
shortest wait adds about 5 degrees.

.. list-table::
   :header-rows: 1
   :widths: 16 16 22 22 24

   * - Vout
     - Load
     - Crossover
     - Phase margin
     - Gain margin
   * - 0.6 V
     - 0 A
     - 91.2 kHz
     - 60.2 deg
     - 16.5 dB
   * - 0.6 V
     - 120 A
     - 83.6 kHz
     - 74.0 deg
     - 17.2 dB
   * - 1.2 V
     - 0 A
     - 91.4 kHz
     - 58.0 deg
     - 15.1 dB
   * - 1.2 V
     - 120 A
     - 88.1 kHz
     - 65.0 deg
     - 15.4 dB

With fewer phases the script scales the design by 2^g, with the derivative
span and shift of g, and evaluates every
active count N against every populated count from N to 8, at 0.6 and
1.2 V, at no load and at 15 A per populated phase, at both waits and
with and without winding resistance. The table gives the worst figures
for each N with the ripple canceller and the pair average of the DPWM
bypassed, as
compensator/default_design prints them, and the test fails
when a phase margin falls below 45 degrees, a gain margin below 6 dB or a
pole radius reaches 1. The gain margin counts the -180 degree crossings
below the crossover as well, which occur with one and two phases near the
LC resonance, and there it is the factor by which the gain may fall.

.. list-table::
   :header-rows: 1
   :widths: 12 12 26 16 16 18

   * - N
     - g
     - Crossover
     - Phase margin
     - Gain margin
     - Pole radius
   * - 1
     - 3
     - 76.9 to 84.2 kHz
     - 49.1 deg
     - 12.9 dB
     - 0.9829
   * - 2
     - 2
     - 78.1 to 85.5 kHz
     - 49.4 deg
     - 12.9 dB
     - 0.9817
   * - 3
     - 1
     - 58.1 to 65.0 kHz
     - 50.7 deg
     - 18.0 dB
     - 0.9809
   * - 4
     - 1
     - 77.1 to 84.6 kHz
     - 56.2 deg
     - 15.5 dB
     - 0.9781
   * - 5
     - 0
     - 52.6 to 59.5 kHz
     - 49.1 deg
     - 19.6 dB
     - 0.9832
   * - 6
     - 0
     - 62.2 to 69.3 kHz
     - 53.3 deg
     - 18.0 dB
     - 0.9827
   * - 7
     - 0
     - 71.9 to 79.3 kHz
     - 56.0 deg
     - 16.7 dB
     - 0.9822
   * - 8
     - 0
     - 81.6 to 89.3 kHz
     - 57.9 deg
     - 15.5 dB
     - 0.9818

Without the canceller every closed-loop pole lies inside radius 0.984, so
the rail is stable on the reset values alone. With fewer than eight
active phases a cycle starts only every 512 / N clocks and some updates
are never latched, while the model still gives every update its share of
the volt-seconds. The loop delay stays exact, but the images around
multiples of N x 750 kHz are left out of the figures. The closed-loop
measurement below puts a size on them.

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 40

   * - Coefficient
     - Design
     - Register
     - Format
   * - Kp
     - 1.25
     - 5120
     - Q4.12
   * - Ki
     - 0.0225
     - 1475
     - Q0.16
   * - Kd
     - 13.0
     - 3328
     - Q8.8
   * - Kf
     - 0.6
     - 39322
     - Q0.16

Rounding the design to the registers changes C(z) by at most 0.003 dB and
0.013 degrees between 100 Hz and 3 MHz.

Ripple canceller in the loop
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

At two to eight active phases the ripple canceller of the DPWM sits
between u and the duty register, so the loop gain there is
C(z) (1 - R(z)) P(z), where R(z) is the canceller's transfer function from
the DPWM specification (called C(z) there) and P(z) the plant above:

.. code-block:: text

   1 - R(z) = (1 + (r/8)(z^-1 + ... + z^-8) - z^-8) / (1 - (1 - r) z^-8)

with the learning rate r = 1/16 at eight phases and r = 1/4 at two to
seven.

The canceller is slot-based, but at the strobe rate it is exactly linear
and time-invariant, apart from the rounding of c and of the estimate
update. With one strobe every 64 clocks, strobe n falls in slot n mod 8.
The estimate of its slot was last updated eight strobes earlier, and F
holds the latest estimate of each of the eight strobes before it, so
every strobe sees the same filter of the u that came before. What is
periodic in the carrier cycle is the modulator, covered in the next
section. Two cases leave the model: a reseed passes u unchanged, and a
strobe out of its slot goes out uncorrected once. ``comp_design.py``
therefore checks the margins at those counts both with the canceller
engaged and with it bypassed, and both tables must meet the
specification.

At eight phases 1 - R adds 0.24 dB and a lag of 0.07 to 0.10 degree near
the crossover. The crossover rises by 1.9 to 2.1 kHz, the worst phase margin
by 0.1 degree, and the worst gain margin falls by 0.4 dB. The canceller's
poles at radius (15/16)^(1/8) = 0.9920, one next to each multiple of
750 kHz, stay in the closed loop as the slow modes in which the pattern
is learnt (about 21 us), so the largest pole radius there is 0.9923.

Below eight phases 1 - R adds 0.82 to 0.97 dB and a lead of 2.42 to
1.08 degrees at the crossovers of 56.6 to 95.0 kHz, the smaller gain and
the larger lead at the lower crossovers, and its gain peaks at +1.06 dB
near 284 kHz. compensator/default_design prints these figures for every
count. The crossover rises by 4.0 to 9.5 kHz, the worst phase margin by
1.6 to 4.0 degrees, and the worst gain margin falls by at most 1.8 dB
(two phases keep 11.4 dB). The canceller's poles lie at radius
(3/4)^(1/8) = 0.9647 there, inside those of the loop, so the pattern is
learnt in about 5 us. The notches at the multiples of 750 kHz lie where
the loop gain is below -15 dB. The table gives the worst figures with the
canceller engaged, as compensator/default_design prints them. At one
phase the DPWM passes u unchanged, and the table above applies. At four
phases the pair average below follows the canceller.

.. list-table::
   :header-rows: 1
   :widths: 12 12 26 16 16 18

   * - N
     - g
     - Crossover
     - Phase margin
     - Gain margin
     - Pole radius
   * - 2
     - 2
     - 87.0 to 95.0 kHz
     - 51.0 deg
     - 11.4 dB
     - 0.9822
   * - 3
     - 1
     - 63.6 to 70.8 kHz
     - 54.6 deg
     - 16.3 dB
     - 0.9813
   * - 5
     - 0
     - 56.6 to 63.8 kHz
     - 53.1 deg
     - 17.9 dB
     - 0.9842
   * - 6
     - 0
     - 67.7 to 75.1 kHz
     - 56.6 deg
     - 16.3 dB
     - 0.9838
   * - 7
     - 0
     - 78.7 to 86.5 kHz
     - 58.6 deg
     - 14.9 dB
     - 0.9834
   * - 8
     - 0
     - 83.5 to 91.4 kHz
     - 58.0 deg
     - 15.1 dB
     - 0.9923

Pair average in the loop
^^^^^^^^^^^^^^^^^^^^^^^^

At four active phases the phases take every second strobe between them,
one each. The DPWM writes the mean of the last two canceller outputs to
the duty register there, so that each phase sees the noise of two strobes
and no two phases share one. The loop gain there is
C(z) (1 - R(z)) A(z) P(z) with

.. code-block:: text

   A(z) = (1 + z^-1) / 2

at 6 MHz, apart from the rounding of the mean. Its gain is
cos(pi f / 6 MHz), -0.009 dB at 85 kHz, and its delay of half a strobe
(32 clocks) costs 2.6 degrees there. It notches 3 MHz, which is where the
phases that take every second strobe fold the loop back onto itself (see
the next section). The first strobe after a count change, a fast mode or
the start of switching goes out unaveraged, and a strobe out of its slot
goes out uncorrected but averaged, so ``comp_design.py`` checks four
phases with both stages, with each of them alone and with neither.

Behind the canceller the average lowers the crossover by about 0.1 kHz,
the phase margin by 2.8 degrees and the gain margin by 0.9 dB.
The worst corner stays at 1.2 V, no load, the longest wait and no winding
resistance. The table gives the worst figures at four phases, as
compensator/default_design prints them, over every populated count from
four to eight.

.. list-table::
   :header-rows: 1
   :widths: 12 12 26 16 16 18

   * - N
     - g
     - Crossover
     - Phase margin
     - Gain margin
     - Pole radius
   * - 4, both
     - 1
     - 85.4 to 93.4 kHz
     - 55.7 deg
     - 12.9 dB
     - 0.9791
   * - 4, canceller alone
     - 1
     - 85.5 to 93.5 kHz
     - 58.5 deg
     - 13.8 dB
     - 0.9792
   * - 4, average alone
     - 1
     - 77.0 to 84.5 kHz
     - 53.6 deg
     - 14.5 dB
     - 0.9781

Loop gain in closed loop
^^^^^^^^^^^^^^^^^^^^^^^^

The top-level tests ``top/loop_gain_*`` measure the crossover and the
phase margin of the running loop, to check the figures above where the
modulator is not time-invariant. The rail runs at one count N (phase
management off, N phases populated), at the VID and load of the test,
with the default settings.

The ADC model adds a sine d of 6 ADC LSB (3.75 mV) to the error it
converts. The code at the pins is then b = round(a + d) plus the ADC
noise, where a = vref - vout is the plant's own error at the conversion,
which the testbench knows. The loop acts on b, so its gain is T = -A / B,
where A and B are the correlations of a and b with the sine. We take b
from the pins rather than a + d, because the loop treats the noise and
the rounding as part of its input, so they drop out of the ratio. Each
test frequency has a whole number j of periods in a block of 3072
samples (96 carrier cycles or six dither patterns), so it is a multiple
of 7.8125 kHz, and every correlation runs over whole blocks. That rejects
the ripple, the dither pattern and their harmonics exactly. Multiples of
j = 6 fall on dither harmonics and are skipped. The test takes five
frequencies, about 12 % apart, around the design crossover of the count.
The three inner ones run 48 blocks (6.1 ms) and the outer two 16, each
after one block for settling. The sine changes frequency at phase 0, so
it never jumps.

Fast mode stays enabled. The detector's d from the sine is about 1.4 at
100 kHz, against a step level of 16, and the test fails on any step or
release event, fast-mode entry or STEP at the pins during the sweep, on
a fault, a drop of pgood or a change of the active count, and on an error
code at full scale. Each run takes about 130 CPU seconds.

``dv/scripts/check_loop_gain.py`` interpolates the crossover and the phase
there, linear in log f between the two points around a loop gain of 1, and
compares them with two models. Both use the plant at the voltage of the
run with no load, because the testbench load is a current source, which
adds no damping, and the testbench's 0.5 mOhm of winding resistance. The
design model is the one of ``comp_design.py`` at the mean latch wait
that the test measures at the pins. Note that the rated-load rows of the
tables above model the load as a resistor, which damps the LC resonance.
With a current-sink load, such as a GPU, the no-load rows apply, and they
are the lower ones.

The second model keeps the slot and the wait of each phase, which the
test records. Phase k drives the plant with 8 / N times the duty register
of its own slot, after its own wait, so u at f also drives the plant at
f + m x 750 kHz, and the loop feeds that back to f. With P_w the design
plant at wait w, H the compensator with the DPWM filter of the count (the
canceller, or the pair average at four phases), and X_m the
decimated error at f_m = f + m x 750 kHz (m = 0 to 7), the injection at f
alone gives

.. code-block:: text

   X_m + sum_n M_mn X_n = D_m         D_m = 0 for m > 0
   M_mn = (1/N) sum_k P_wk(f_m) H(f_n) exp(-2 pi i (m - n) s_k / 8)
   T = D_0 / X_0 - 1

where phase k takes slot s_k after w_k clocks and i is the imaginary
unit. With eight phases M is
diagonal and T is the design loop gain. With four, the phases take every
other strobe and T = L(f) / (1 + L(f + 3 MHz)). Without the pair average
L(f + 3 MHz) would be about 0.03 at 165 degrees near the crossover, and T
would lie 0.26 dB above the design figure. The average has its zero at
3 MHz, which leaves L(f + 3 MHz) at about 0.0014, so the two models agree
within 0.1 % and 0.1 degree.

Both models include the pair average at four phases only. The test counts
the strobes of the sweep that the pair average model of the DPWM pulse
check averaged, and the script fails unless that is every strobe at four
phases and none at the other counts. The pulse check itself compares every
driven cycle with the duty that this model gives.

The measured crossover must lie within 3 % and the phase margin within
2 degrees of this model. Against the design figures the tolerance is the
same plus the distance between the two models, which the script computes
from the slots and waits of the run. The phase margin must also be at
least 45 degrees. The 3 % and 2 degrees are made up as
follows:

* Noise. Most of it is ADC noise at N x 750 kHz plus or minus f, which
  the sampling by the phases folds onto f. The test estimates the standard
  errors of the crossover and the phase margin from the spread over the
  blocks and fails if they exceed 0.8 % and 0.5 degrees, so three
  standard errors stay within 2.4 % and 1.5 degrees.
* Interpolation over 12 % steps. The design model, interpolated between
  the same points, moves by at most 0.2 % and 0.1 degree.
* The models work on the decimated error, the test on every sample. The
  images near 6 MHz that pass the boxcar change T by about 0.1 %.
* Duty rounding, the DPWM count and dither, the rounding of the canceller
  and of the pair average, and the balance trims are in neither model. With u swinging by 20 to
  30 duty LSB they are small.

The results below come from the logs of the top/loop_gain_* tests in
``make test``. The test name gives the count, the voltage and the load
(no load where none is named). Each cell
gives the crossover and the phase margin.

.. list-table::
   :header-rows: 1
   :widths: 24 19 19 19 19

   * - Test
     - Design model
     - Slot model
     - Measured
     - Standard error
   * - top/loop_gain_3ph_1v2
     - 70.73 kHz, 57.83 deg
     - 68.59 kHz, 56.56 deg
     - 68.67 kHz, 56.41 deg
     - 0.44 %, 0.34 deg
   * - top/loop_gain_3ph_0v6_45a
     - 70.66 kHz, 59.52 deg
     - 69.37 kHz, 58.77 deg
     - 68.66 kHz, 57.72 deg
     - 0.49 %, 0.34 deg
   * - top/loop_gain_4ph_1v2
     - 93.05 kHz, 57.86 deg
     - 93.05 kHz, 57.95 deg
     - 93.14 kHz, 57.98 deg
     - 0.09 %, 0.04 deg
   * - top/loop_gain_7ph_1v2
     - 86.39 kHz, 61.33 deg
     - 86.28 kHz, 61.32 deg
     - 86.23 kHz, 61.08 deg
     - 0.23 %, 0.12 deg
   * - top/loop_gain_7ph_0v6_105a
     - 86.26 kHz, 63.42 deg
     - 86.38 kHz, 63.44 deg
     - 86.59 kHz, 63.94 deg
     - 0.22 %, 0.13 deg
   * - top/loop_gain_8ph_1v2
     - 91.10 kHz, 60.11 deg
     - 91.12 kHz, 60.11 deg
     - 91.54 kHz, 60.42 deg
     - 0.10 %, 0.08 deg

Every run stays within 1.1 % and 1.1 degrees of the slot model. At three
phases the slots put the crossover 1.8 to 3.0 % below the design figure,
while the phase margin moves by less than 1.3 degrees, so the design
figures hold within the tolerance. At four phases the two models agree,
and the run lands 0.10 % and 0.12 degree from the design figure. With
the canceller and the pair average bypassed the design model gives
84.37 kHz and 58.16 degrees there. The canceller raises the seven-phase
crossover by 9 % in the design model (79.22 to 86.39 kHz at 1.2 V), and
both seven-phase runs land within 0.4 % of the figure with the canceller
engaged. The lowest measured phase margin is 56.41 degrees, at three
phases and 1.2 V.

Verification
^^^^^^^^^^^^

The testbench in ``dv/unit/compensator`` predicts every update with the
shared reference model and compares u, every status field and the latency
at the ports, and the bank ports in every clock. It also checks that u
moves by at most 1 LSB at every exit and swap preload that the step
assertion checks.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Content
   * - ``random``, ``random_seed2``
     - Random coefficients, limits, inputs and spacing, with stops, holds
       and swaps
   * - ``limits``
     - Limits and kff changed on every update, inverted limits included
   * - ``saturation``
     - Output pinned at both limits, integrator frozen, immediate recovery
   * - ``integ_extreme``
     - Full-scale coefficients and inputs at every limit setting
   * - ``start_preload``
     - Start preload from vref and kff
   * - ``exit_held``, ``exit_between``
     - Exit after a hold over several updates and between two updates
   * - ``exit_spacing``
     - Exits five updates apart, with the hold between two entries and
       with one held update each. O after every exit is checked against
       O_rest + P_prev + D_prev - P_exit and max(P_h, 0) - P_exit, less
       the floor of u
   * - ``swap_preload``, ``swap_exit``
     - Swap preloads, a swap before, on and after the exit update
   * - ``handback_bleed``, ``swap_handback``
     - Thirty exits with a large error without integrator drift, and swaps
       that keep the hand-back offset of an earlier exit (from mid-scale,
       so that no limit drops the offset)
   * - ``deriv_pending``
     - Exit with a large derivative pending
   * - ``limit_change_exit``
     - Limits written during a hold, between the last held update and the
       exit, and before a swap
   * - ``limit_write_step``, ``limit_write_release``
     - u_max and u_min written in the middle of a STEP or RELEASE hold.
       The held updates after the write give the limit, the exit moves u
       by at most 1 LSB, and after an error that asks the loop to leave
       the limit u must lie inside the limits eight updates later
   * - ``short_step``
     - STEP from one active phase with eight populated, between two cycle
       starts, with and without a held update. The exit keeps u = 820,
       the next update at x = 40 is checked by hand against g = 0, and the
       update after the next cycle start is a normal update
   * - ``derivative_span``
     - u of six normal updates after a start preload at one, two, three,
       four and eight phases, worked from the formulas with the span and
       derivative shift of each count
   * - ``hold_count_edge``
     - Count change in the last clock of a hold (taken by the exit), a
       rise in the clock after it (taken by the exit) and a fall there
       (taken at the next cycle start, where the update is a normal one),
       with g checked at every update, and RELEASE holds with the count
       unchanged
   * - ``count_change``
     - Every count in turn with the cycle start in and after the entry
       clock. Both updates are normal, a rise reaches the first of them
       and a fall only the one after the cycle start. Then count changes
       together with a swap (one swap preload, under the new g for a rise
       and the old g for a fall, and a normal update under the new g),
       inside a hold, on the exit update and while stopped, then random
       counts, holds and swaps
   * - ``gain_change``
     - Updates worked by hand from the formulas of the specification: a
       rise from one phase to eight in mid-cycle with I kept, a fall that
       waits for the cycle start (also one in the entry clock), a rise in
       the entry clock (taken by the next update) and one clock before it
       (taken at once), the hand-back offset taken out whole at a rise and
       at a fall, a bank swap on the update of a rise (one swap preload
       under the new g that keeps O, then a quarter bleed), and the
       previous count of 8 after reset
   * - ``bank_swap``, ``bank_write``
     - Swap timing around cycle starts, merged requests, writes and refusals
   * - ``bank_link``
     - Banks driving the compensator with writes and swaps
   * - ``reset``
     - Reset in mid-traffic and a sample in the first clock after it
   * - ``hold_negative``
     - A hold while the integrator is below zero
   * - ``freq_response``
     - Target 1, then ``dv/scripts/check_compensator.py`` compares the
       measured table with ``scipy.signal.freqz`` of the design
   * - ``default_design``
     - The package registers and gain shifts equal the design, and
       ``dv/scripts/comp_design.py`` checks crossover, phase margin and
       gain margin at the four eight-phase corners and the margins at
       every active and populated count, with the ripple canceller and
       the pair average engaged and bypassed

``make formal`` proves the saturation properties of the accumulators by
k-induction (``dv/formal/compensator.sby``). The property modules are bound
into ``bvr_comp_pid``, ``bvr_comp_derivative`` and ``bvr_comp_handback``:
the integrator and the hand-back offset stay within plus or minus 2^30,
the integrator takes the clamp of the sum it picked, and no 32-bit sum or
derivative sum wraps. The two product registers are cut to free values,
the PID one limited to the 28-bit range of a 17-bit coefficient times x,
so the proof holds for every coefficient, input and derivative. The same
properties run as concurrent assertions in every unit test.

For target 1 the default registers are driven with a sine at 15 points
from 1 kHz to 3 MHz (four per decade, 3 MHz included). Each point starts
with a start preload to u = 4096 (u_min = u_max = 4096 for that update),
then opens the limits to 0 and 8191. The mean error amplitude is 250 ADC
LSB or less, chosen so that the swing of u stays within 2500 LSB of 4096
and the swing of D within 1800 of its 2048 range. The sine is switched on
over 100 updates so the first derivative step stays small too. After 200
updates we fit u and x by least squares over whole periods (about 2048
updates, 6000 at 1 kHz) and compare 4U/X with the design C(z). The test
fails if u reaches 0 or 8191, if D saturates, or if any point misses. The
worst errors are 0.0026 dB and 0.014 degrees (compensator/freq_response),
against limits of 0.1 dB and 1 degree.
