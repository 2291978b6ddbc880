Compensator
-----------

The compensator is a parallel PID with a first-order filter on the
derivative,

.. math::

   C(z) = K_p + \frac{K_i}{1 - z^{-1}} + K_d \frac{1 - z^{-1}}{1 - K_f z^{-1}}

run once per decimated sample x (one *update*). Its output is the duty
command u that every DPWM channel latches. With the gain shift g of the
active count (see Phase-count gain) the loop runs

.. math::

   C_g(z) = 2^g K_p + \frac{2^g K_i}{1 - z^{-1}}
            + 2^{g_d} K_d \frac{1 - z^{-m}}{1 - K_f z^{-1}}

with the span m and the derivative shift g_d of that g, so C_0 is C. Each
coefficient is clamped as below. Target 1 compares the fixed-point
response at g = 0 with the floating-point C(z). At g = 2 and 3 the span
adds derivative lag (5.4, 7.2 and 9.0 degrees at 60, 80 and 100 kHz) and
removes the derivative gain at multiples of 6 MHz / m, and the margins
below are computed with C_g. The arithmetic below is exact:
the reference model must reproduce every bit of u.

Formats
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Quantity
     - Format
     - Meaning
   * - x
     - signed 11, 2 fraction bits
     - Decimated error, ADC LSB
   * - Kp
     - unsigned 16, 12 fraction bits
     - Duty LSB per ADC LSB
   * - Ki
     - unsigned 16, 16 fraction bits
     - Duty LSB per ADC LSB per update
   * - Kd
     - unsigned 16, 8 fraction bits
     - Duty LSB per ADC LSB
   * - Kf
     - unsigned 16, 16 fraction bits
     - Derivative filter pole, 0 to 0.99998
   * - P, I, O, S
     - signed 32, 16 fraction bits
     - Duty LSB
   * - D
     - signed 16, 4 fraction bits
     - Duty LSB
   * - u
     - unsigned 13, integer
     - Duty LSB

In the formulas below every quantity is the integer that its bits hold.
``>>>`` is an arithmetic right shift (floor), and rounding adds half an LSB
of the result before the shift. ``sat(v, lo, hi)`` gives hi when v > hi,
else lo when v < lo, else v. With u_min above u_max the output is therefore
u_max or u_min, never anything between.

Normal update
~~~~~~~~~~~~~

For an update with input x, the coefficients of the bank that the update
carries and the gain shift g of the update (see Phase-count gain below):

.. code-block:: text

   Kp    = min(Kp_bank <<< g, 65535), and Ki alike
   Kd    = min(Kd_bank <<< g_d, 65535)
   P     = (Kp * x) <<< 2
   dI    = (Ki * x + 2) >>> 2
   dx    = x - X[m]                                 (X before this update)
   D     = sat(((Kf * D_prev + 2^15) >>> 16) + ((Kd * dx + 2^5) >>> 6),
               -2^15, 2^15 - 1)
   B     = O                  if g differs from the previous update's g
         = O >>> 2            otherwise
   T     = (I - O) >>> 16
   if (T > u_max and B < 0) or (T < u_min and B > 0):
       B = 0, O = 0                                 (offset dropped)
   I_new = sat(I - B + dI, -2^30, 2^30 - 1)
   S_new = P + I_new + (D <<< 12)
   if (S_new >>> 16 > u_max and dI > 0) or (S_new >>> 16 < u_min and dI < 0):
       I_new = sat(I - B, -2^30, 2^30 - 1)          (conditional integration)
   S     = P + I_new + (D <<< 12)
   u     = sat(S >>> 16, u_min, u_max)
   I <- I_new, O <- O - B, D_prev <- D,
   X[4] <- X[3], X[3] <- X[2], X[2] <- X[1], X[1] <- x

Kf is used as the bank holds it. With g = 0 the three scaled coefficients
equal the bank's. X[1] to X[4] is the sample history of the derivative,
each in the format of x. A normal update shifts its own x in as above, a
stopped or preload update fills all four with its own x, and a held update
leaves them alone. The span m and the derivative shift g_d follow from g
(see Phase-count gain). With g = 0, m is 1 and g_d is 0, so dx = x - X[1]
and Kd is the bank's.

O is the hand-back offset, the part of I that the last exit preload put
there (below). Every normal update bleeds a quarter of it out
of the integrator again (B), so it fades with a time constant of
1 / ln(4/3), about 3.5 updates (0.58 us), held updates leave it alone, and
I - O is the integrator the loop would have without the hand-back. The
1 LSB bound of an exit holds for the exit update itself. Each normal update
after it moves u by up to a quarter of the magnitude of O on top of its own P, I and D terms,
which is how the integrator returns to the loop's own value. The integrator range
of plus or minus 16384 duty LSB is wider than any preload needs (u_target -
P with u_target at most 8191 and P at most 4096 in magnitude), so a preload
never clamps.

The bleed must not lead I past a limit. When a limit is written during a
fast mode, the loop's own integrator I - O can lie beyond the new limit,
and bleeding towards it would wind I up while u sits at the limit. A
normal update that finds I - O past a limit, with the bleed moving I
towards that limit, therefore drops the offset. It sets B and O to 0, so
I itself becomes the loop's integrator from then on, and the update goes
on as usual. The test looks at I - O only, so a transient of P or D that
takes S past a limit does not drop the offset. For example, with the
integrator at 820 before a STEP, u_max lowered from 820 to 700 during it
and an exit at x = 80 (P = 25 with the default Kp), the exit preloads
I = 675 and O = -145. The first normal update finds T = 820 above 700 with
B = -36.25 and drops the offset, so u stays at 700 while the error is
positive and follows the loop as soon as it turns negative, instead of
waiting for the integrator to come down from 820. The exit update itself
is not affected, so the hand-back stays within 1 LSB.

Update kinds
~~~~~~~~~~~~

Each update takes the values of ``run_i``, ``hold_i``, ``active_bank_i``,
``vref_i``, the gain shift g and the settings u_min, u_max and kff in the
clock in which its
``x_valid_i`` strobe arrives (the *entry* clock), together with the
coefficients that its bank holds in that clock. ``hold_seen`` is
true when ``hold_i`` was 1 in any clock after the previous update's entry
clock (after reset, for the first update), up to and including this entry
clock. The kind of update is decided
in this order:

1. ``run_i`` is 0 (stopped): I = 0, O = 0, D_prev = 0, X[1] to X[4] = x,
   u = 0,
   and the next update with ``run_i`` 1 is the start update. The update
   does not count as held for rule 3.
2. ``hold_i`` is 1 (held): u = sat(sat(I - O + max(P, 0), -2^30,
   2^30 - 1) >>> 16, u_min, u_max), with P = (Kp * x) <<< 2 from this
   update's own x, where Kp is the bank's Kp scaled by the g of this
   update as in a normal update, and the limits of its own entry clock.
   I, O, D_prev and X[1] to X[4] are unchanged.
3. The previous update was held, or ``hold_seen`` is true (exit): a preload
   with u_target = sat(u_prev, u_min, u_max), where u_prev is the previous
   update's u. That is the u of the last held update when the previous
   update was held. When the hold fell between two entries, no
   held update came before it, and the DPWM kept the previous u through
   the fast mode, so the hand-back is bumpless either way.
4. The first update with ``run_i`` 1 after a stopped update or reset
   (start): a preload with u_target = sat((vref_i * kff) >>> 16, u_min,
   u_max), with ``vref_i`` from the entry clock. A held or exit update that
   comes first uses up the start, so no start preload follows it.
5. The bank differs from the previous update's (swap): a preload with
   u_target = sat(u_prev, u_min, u_max). A change of the gain shift alone
   is no swap (see Phase-count gain).
6. Otherwise a normal update.

A preload update sets D = 0, D_prev = 0, X[1] to X[4] = x, I = sat((u_target
<<< 16) - P, -2^30, 2^30 - 1) with P from this update, and u = sat((P + I)
>>> 16, u_min, u_max), which equals u_target when u_min is at most u_max.
A start preload sets O = 0. An exit preload sets O = sat(I_preload -
(I - O), -2^30, 2^30 - 1) with I and O from before the update, so the
offset counts from the integrator the loop had before the fast mode, also
when an earlier offset has not faded yet. Without the bleed every exit
would shift the integrator by -P for good, and with e far from zero at
each exit, as under repeated load steps, the integrator would walk away.

The held value starts from the loop's own integrator I - O, not I, so an
offset left by one exit does not stack on the next. This works only when
the fast mode contains a held update, and the offset after the exit
depends on which of two cases applies. With J the held sum I - O +
max(P_h, 0) of the last held update, u_h its u and c = J - (u_h <<< 16)
what the limits and the floor of the shift took off J, an exit at P_exit
leaves

.. code-block:: text

   O = max(P_h, 0) - P_exit - c                    (held update in the hold)
   O = O_rest + P_prev + (D_prev <<< 12) - P_exit - c
                                                   (hold between two entries)

In the second case no held update came before the exit, which hands back
at the u of the normal update before it, so P_prev and D_prev are the
terms of that update, O_rest is the offset it left and c is what the
limits and the floor took off its S. The floor alone accounts for less
than 1 LSB of c, so c is below 1 LSB whenever the held or previous u
lies inside the limits. In the second case the rest of the previous
offset carries over whole and bleeds out together with the new one.
Updates enter every 64 clocks, so a STEP of L clocks contains an update
entry with a probability of about L / 64. Only 12.5% of the STEPs that
end at the 8-clock minimum have a held update, and for the others an
exit that comes before the last offset has faded still adds its offset
to the rest of the last one.

For example, with I at 730 LSB and O = 30 LSB left from an earlier exit,
a last held update at P = 20 LSB gives u = 720, and an exit at P = 18 LSB
preloads I = 702 and leaves O = 2 LSB. At P = -20 LSB the held update
gives u = 700 instead. A held value of I would have given u = 730 and,
at P = 18 LSB, O = 12 LSB, the 30 LSB still to bleed plus the -18 LSB of
this exit. With the limits in play, J = 820, u_max lowered to 700 during
the STEP and P_exit = 25 leave O = 0 - 25 - 120 = -145 LSB. Under rated
load steps that repeat within a microsecond the rests of close exits add
up until the output swings into OV or UV, which is why the held update
no longer starts from I. A negative P is left out because a STEP that
ends early leaves part of the load step to the linear loop, and handing
back below I - O there lets the output sag until a second STEP is
confirmed.

A swap preload leaves O unchanged. Its shift of I belongs to the P of the
new bank or gain shift and happens once per swap, so it cannot walk, and
bleeding it out would move u away from the new loop's own operating point
(with the error pinned at full scale and u at u_max, a swap to a smaller
Kp would pull u down by well over 100 LSB).

The target of an exit or swap preload is clamped to the limits of the
update. A limit written during a fast mode would otherwise be preloaded
into I as a windup of u_prev minus the limit, and u would sit at the
limit until the integrator had worked it off. An exit or swap preload
moves u by at most 1 LSB from the previous output (exactly 0 with these
formats) whenever u_prev lies between u_min and u_max of the update, and
the derivative restarts from the preload sample.

A limit written during a hold therefore reaches u through the held
updates that follow it, where the DPWM ignores u, and not at the exit.
For example, with a held value of 820 and u_max lowered to 700 during a STEP, the
held updates after the write give u = 700, and the exit preloads I = 700 -
P and gives u = 700 again. A limit written after the entry clock of the
last held update (or during a hold that falls between two entries, with
no held update at all) is seen first by the exit update. That update
clamps u to the new limit as any update does after a limit write, and it
is the only case in which an exit moves u by more than 1 LSB.

The previous bank for rule 5 and the previous g of a normal update are
those of the previous update of any kind, and before the first update
after reset they are bank 0 and g = 0.

Every update produces one ``duty_valid_o`` strobe with u on ``duty_o``,
exactly 9 clocks after its ``x_valid_i`` strobe. ``duty_o`` keeps u until
the next strobe. The status changes with the same strobe:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Meaning
   * - ``duty``
     - u of the last update
   * - ``sat_high``, ``sat_low``
     - S >>> 16 of the last update was above u_max or below u_min. A
       preload update reports (P + I) >>> 16 the same way, and a held or
       stopped update clears both.
   * - ``bank``
     - Bank of the last update

Reset clears I, O, D_prev, X[1] to X[4] and g, sets u and the status to
0 and makes the first update with ``run_i`` 1 a start update.

Phase-count gain
~~~~~~~~~~~~~~~~

Above the LC resonance the gain from duty to output grows with the number
of phases in parallel (the inductance is L / N). The default design is
made for eight phases, and with one phase its crossover falls to about
21 kHz, right above the 10.6 kHz resonance of one 150 nH phase with
1.5 mF, where the loop has no phase margin left and oscillates. The
compensator therefore scales Kp and Ki by 2^g, with g chosen from the
active count N so that N x 2^g lies between 5 and 8, and the derivative by
the same 2^g in two parts: dx is taken over a span of m updates, and Kd is
scaled by 2^g_d.

.. list-table::
   :header-rows: 1
   :widths: 25 25 25 25

   * - Active count N
     - Gain shift g
     - Span m
     - Derivative shift g_d
   * - 0 or 1
     - 3
     - 4
     - 1
   * - 2
     - 2
     - 4
     - 0
   * - 3 or 4
     - 1
     - 1
     - 1
   * - 5 to 8
     - 0
     - 1
     - 0

Since m x 2^g_d = 2^g and, well below the update rate, a difference over
m updates is m times the difference over one, the derivative keeps its
gain of 2^g there. With one or two phases a phase latches u only once in
every eight or four updates, so derivative noise near the multiples of
750 kHz or 1.5 MHz folds into the duty at the loop's own frequencies. The
span of four puts zeros at the multiples of 1.5 MHz. At two phases that
nulls every alias centre. At one phase it nulls every second one and
leaves the odd multiples of 750 kHz, where the folded derivative noise
still falls by a factor of about 2.7 (at the default Kf) to 4, so the
per-cycle spread of the output at one phase is reduced rather than
removed (the design description gives the measured figures). Its phase lag is
included in the margins below.

g is a register. In every clock with ``cycle_start_i`` or ``hold_i`` high,
and in every clock in which ``active_count_i`` is above its value of the
previous clock (8 before the first clock after reset), it takes the value for ``active_count_i`` of that clock,
and the new value is used from the next clock on, so an update whose entry
clock is such a clock still uses the old g. In other clocks g holds,
whatever the count does. So a drop reaches g at the next cycle start,
after the leaving phase has ended its last pulse, and an add reaches it at
once, because the added phases start at their own first cycle starts
under the new offsets, within one carrier cycle. Waiting for the master
cycle start there would run up to 511 clocks of the added phases under
the gain of the old count (at a VID rise from one phase of eight, all
eight phases under g = 3). The first update after a change of g is a
normal update under the new g, with I, O, D_prev and X[1] to X[4] as they are. I is the duty the
loop holds in steady state, which does not depend on the count, while P
and D are the correction of the moment, and a duty deviation drives a
current slope that grows with the number of phases that take it. So
scaling P and D with the new g and keeping I keeps the current that the
loop asks for continuous across the count change, and u steps by the
change of P and D (for example, from one phase to eight, with g from 3 to
0, P = 370 and D = 370 give a step of about -650 LSB with Kf = 0, and
eight phases
each 46 LSB above the steady duty drive the same total current slope as
one phase 370 LSB above it). A preload there would keep u within 1 LSB
instead and hand P and D over to I for good. At an add during a load ramp
D is far from zero, and an add from two to three phases would lose about
385 LSB of integrator that way (design review row AT). D_prev keeps the scale of the
old g, so the filtered derivative finds the new scale within a few
updates. That update also takes the whole hand-back offset out (B = O,
and O becomes 0), so I returns to the loop's own integrator I - O at once. The
offset cancels the P of the exit under the old g and does not match
the new one, and for example two phases that leave a RELEASE at x = -80
and rise to eight would otherwise step u up by 70 LSB while the output
is still above the reference. A count change and a bank swap that reach the same update give
one swap preload under the new g. A change of g that reaches an exit or
start update is absorbed by that preload, since rules 3 and 4 come first.
In ``bvr_top``, ``active_count_i`` is the active count that the DPWM uses
and ``cycle_start_i`` is the DPWM's ``cycle_start_o``. The testbench may
read ``u_compensator.cycle_start_i`` and ``u_compensator.active_count_i``
like the other compensator inputs in the table of observation points, so
that the scoreboard can follow g.

The STEP set-all raises the active count to the populated count in the
clock after the STEP begins, in the middle of a cycle, and the count stays
there after the STEP until the phase manager drops phases again. g follows
in the next clock, because ``hold_i`` is high through the STEP. Every
update in a hold is held and leaves the state alone, so the exit preload
runs under the new g with u exact. A held update whose entry clock is
the first or second clock of the STEP still uses the old g for its P,
because g takes the new count only in the second clock and uses it from
the third. When the count was shed before the STEP and that update is
the last held one, the exit hands back at the larger P of the old g. For
example, from one active phase (g = 3) a P of 30 LSB at g = 0 is held as
240 LSB, so u after the exit lies 210 LSB above the value of the new g.
With the exit at the same x, O = 240 - 30 = 210 LSB, which bleeds out a
quarter per update. A STEP with a later held update, and a P at or below
0, are not affected. The exit preload itself stays exact. This also
holds for a short STEP that begins and ends between two cycle starts. For
example, with one phase active and eight populated, a 40-clock STEP that
begins 100 clocks after a cycle start ends with an exit preload under
g = 0, and the cycle start after it leaves g at 0. A RELEASE leaves the
count alone, so g keeps its value through it, and a count change that
does fall in a RELEASE (a phase drop ending in it) is taken in the same
way as in a STEP.

When the count falls in the first clock after the hold (``hold_i`` low
and no cycle start), g keeps the value of the last hold clock. The exit
preload uses the g of its entry clock, which is that value unless a cycle
start came between, and otherwise the change reaches g at the next cycle
start,
where the next update runs under the new g as at any count change. A
count that rises in that clock reaches g at once. A count change in the
last clock of the hold is taken by g and absorbed by the exit preload.

Coefficient banks
~~~~~~~~~~~~~~~~~

There are two banks of (Kp, Ki, Kd, Kf), both reset to the default design,
with bank 0 active. A swap request is taken at the first cycle start
strictly after the request clock: ``active_bank_o`` toggles in the clock
after that cycle-start strobe. A request in the same clock as a cycle start
waits for the next one, and further requests while one is pending are
merged into it. A request in the clock of the cycle start that takes a
pending swap is not merged, so the bank toggles again at the following
cycle start. Swaps are taken in any fast-response mode.

A coefficient write names a bank, a coefficient and a 16-bit value. It is
refused when the named bank is the active bank in the clock of the write,
and accepted otherwise, with ``coef_wr_refused_o`` or ``coef_wr_done_o``
pulsing in the next clock. An accepted write shows on ``bank_coef_o`` in
the next clock. A write in the clock of the cycle start that takes a swap
is judged against the bank that was active before the swap (the one that
``active_bank_o`` still shows), and a write in the clock after it against
the new active bank.

The default design must give a crossover between 60 and 100 kHz, a phase
margin of at least 45 degrees and a gain margin of at least 6 dB on the
reference plant of the requirements with eight phases, at 0.6 and 1.2 V and
at 0 and 120 A. At every active count N from 1 to 8 and every populated
count from N to 8, at 0.6 and 1.2 V, at no load and at the rated current
of 15 A per populated phase, the loop with the gain shift, span and
derivative shift of N must have
a phase margin of at least 45 degrees, a gain margin of at least 6 dB and
every closed-loop pole inside the unit circle, with the ripple canceller
of the DPWM at two to eight phases and its pair average at four phases in
the loop (see Multiphase DPWM). Where the phase crosses
-180 degrees below the crossover (with one or two phases, near the LC
resonance), the gain margin there is the factor by which the gain may
fall, and it must be at least 6 dB too. The design description states the
exact figures and coefficients.
