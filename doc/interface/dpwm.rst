Multiphase DPWM
---------------

Carrier and phases
~~~~~~~~~~~~~~~~~~

A master carrier counts 0 to 511 and wraps, starting at 0 in the first clock
after reset. The cycle-start strobe is high in every clock in which the
carrier is 0. With N active phases, phases 0 to N-1 are active and phase k
runs its own counter p_k = (carrier - o_k) mod 512 with the offset
o_k = round(k * 512 / N) from the table below. Phase k's own cycle starts
in the clock in which p_k is 0. A phase that is not switching follows the
offset of the present active count (0 for a phase outside it), except
that one whose sampling point has committed it to drive the next cycle
keeps that sampling point's offset until the cycle starts (STEP excepted,
see Driving, fault and fast modes). Every phase counter is thus defined
in every clock.

.. list-table::
   :header-rows: 1

   * - N
     - offsets of phases 0 to N-1
   * - 1
     - 0
   * - 2
     - 0 256
   * - 3
     - 0 171 341
   * - 4
     - 0 128 256 384
   * - 5
     - 0 102 205 307 410
   * - 6
     - 0 85 171 256 341 427
   * - 7
     - 0 73 146 219 293 366 439
   * - 8
     - 0 64 128 192 256 320 384 448

Sampling point
~~~~~~~~~~~~~~

Everything that decides a cycle of phase k is taken at its *sampling
point*, the clock in which p_k = L_k - 4, four clocks before the cycle
start (L_k is the length of the cycle that is ending). These are the duty
register d (the output of the ripple canceller below, or at four phases
its pair average), the
phase's trim, the active count, ``switching_i`` and ``fault_i``. The
settings ``dither_en`` and ``toff_min`` are read two clocks later and
``ton_min`` three clocks later, so a settings write applies in full to every
cycle that starts at least four clocks after it. The guards below use the
settings of the present clock.

In steady state phase k rises in the clock o_k + 1 after the cycle-start
strobe, and its pulse of n counts ends n clocks later:

.. list-table::
   :header-rows: 1

   * - Clock (strobe at 0)
     - Event for phase k
   * - o_k - 4
     - sampling point (a ``duty_valid`` strobe in this clock is used)
   * - o_k
     - cycle start, p_k = 0
   * - o_k + 1
     - pin rises (``pwm_o`` and ``pwm_oe_o`` at the pins)
   * - o_k + 1 + n
     - pin falls

A ``duty_valid`` strobe in clock t is therefore used by every cycle that
starts in clock t + 4 or later, and the earliest pin edge it moves is in
clock t + 5.

Ripple canceller
~~~~~~~~~~~~~~~~

The compensator updates u once every 64 clocks, eight times per carrier
cycle, and each phase takes u from the update interval (*slot*) that holds
its sampling point. Anything in u that repeats in step with the carrier
therefore reaches the phases as a different static duty offset for each
slot, and one duty LSB of offset drives about 2.9 A between phases in the
reference plant. The output ripple of three, five, six or seven phases
gives such a pattern, and a load that repeats in step with the carrier
gives one at every count. For example, load steps at 1 MHz give a pattern
of six updates (four load periods in three carrier cycles). At eight
phases phase k then takes updates k, k + 8, k + 16 and so on, which are
positions k, k + 2 and k + 4 of the pattern, so the even phases see one
half of it and the odd phases the other. At two and four phases this
pattern happens to reach every phase alike, but a load at another period
does not (steps at 500 kHz at four phases, or at 750 kHz at two).

The canceller removes every such pattern. It keeps a slow estimate of u
for each of the eight slots of the carrier and subtracts from every new u
its slot's deviation from the mean of the eight. A constant u passes
unchanged, and each phase sees the mean of the pattern. The canceller is
engaged at every count from two to eight phases. A single phase has no
other phase to differ from, so it takes u directly.

A ``duty_valid`` strobe in clock t falls in slot s = floor(carrier(t) / 64),
0 to 7, where carrier(t) is the master carrier in clock t. The canceller is
*engaged* in clock t when ``switching_i`` is high and the active count N(t)
is 2 or more. Its state, all of it cleared by reset, is:

* eight estimates E_0 to E_7, unsigned 21 bits in units of 1/256 duty LSB
  (E_s is within 8 of 256 u for a steady u),
* their sum F = E_0 + ... + E_7, exact in 24 bits,
* the slot s_p of the previous strobe, and a flag *seeded*.

In every clock in which the canceller is not engaged, or N differs from N
of the previous clock, seeded is cleared, and a strobe in that clock sees it
cleared. Every strobe in clock t, with u from ``duty_i`` and slot s, does
exactly one of the following. E and F are the values before the strobe.

1. Not engaged: u' = u, and the estimates hold.
2. Engaged with seeded cleared: u' = u, and the strobe reseeds. Every E_i
   becomes 256 u, F becomes 2048 u, and seeded is set.
3. Engaged with seeded set: the correction is

   .. code-block:: text

      c  = clamp((8 * E_s - F + 1024) >>> 11, -1024, 1023)   if s = (s_p + 1) mod 8
         = 0                                                 otherwise
      u' = sat(u - c, 0, 8191)

   where 8 E_s - F + 1024 is formed exactly (25 bits signed), so c is the
   deviation of E_s from the mean in duty LSB, rounded to nearest with
   halves upward. The slot's estimate then moves toward the new u, in
   every mode of ``mode_i``, by 1/16 of the distance when N(t), the count
   in the strobe clock, is 8 and by 1/4 of it when N(t) is 2 to 7,

   .. code-block:: text

      E_s = E_s - ((E_s + 8) >> 4) + 16 * u     if N(t) = 8
          = E_s - ((E_s + 2) >> 2) + 64 * u     if N(t) = 2 to 7

   and F changes by the same amount. A strobe in an unexpected slot (a
   late, early or missing strobe before it) thus goes out uncorrected once
   but still updates its own slot.

In every case s_p becomes s. The new estimates and the correction for the
next slot are in place eight clocks after the strobe. The compensator
strobes once per decimated sample, at least 64 clocks apart, and the DPWM
asserts that spacing. No estimate wraps. E_s stays within 0 to
256 x 8191 + 7, because neither update can leave that range for any u
from 0 to 8191, and F stays below 2^24.

The duty register d holds u', or at four phases the pair average below,
and every rule below (and the sampling point above) reads d. The
correction of a strobe depends only on state that was in place before it,
so the canceller adds no clock between a strobe and the cycles that use
it. A count change, a stop or a fault that stops switching restarts the
estimates from the present u, and at one phase the canceller is bypassed,
so a single phase sees exactly the u of the compensator.

For example, at N = 3 with a steady pattern of u = 540, 552, 561, 548,
536, 528, 532, 536 in slots 0 to 7, the mean is 541.625. The estimates
settle within 8 of 256 times those values, slot 2 gets c = 19 (561 -
541.625 = 19.375) and slot 0 gets c = -2 (-1.625), so u' = 542 in every
slot once the estimates have settled, whichever slot the reseed fell in.
At three phases the estimates move by 1/4 of the remaining error per
carrier cycle, so a pattern is learnt with a time constant of about four
carrier cycles (5 us). At eight phases the rate is 1/16 and the time
constant about 16 carrier cycles (21 us).

We learn faster below eight phases to keep the phase currents together
under a load that repeats in step with the carrier. Until the estimates
have settled, each phase drives the part of the pattern that its slot
holds, and its current walks away from the others by the sum of those
offsets. At two to four phases the compensator's gain shift doubles or
quadruples u (see Compensator), and with it the pattern. At five to seven
phases there is no gain shift, but the walk at 1/16 still reached the
per-phase overcurrent level in the tests below. At eight phases the rate
stays at 1/16.

The table gives the repetitive load tests at 750 kHz (256 clocks at each
load, 1.0 V) at both rates. A run that ends its 300 periods gives its
largest deviation of a phase's mean current over the last 50 load periods
from the mean of the phases, and a run that a fault ended gives that
fault. The column at 1/4 comes from ``make test`` on the present RTL, and
the one at 1/16 from the same tests on the RTL before the rate changed.

.. list-table::
   :header-rows: 1
   :widths: 46 12 21 21

   * - Test
     - Fast mode
     - Rate 1/16
     - Rate 1/4
   * - top/repetitive_load_750k_1v0_2ph_10a30a_no_fast
     - off
     - oc_phase after 20 periods
     - 0.95 A
   * - top/repetitive_load_750k_1v0_4ph_20a60a_no_fast
     - off
     - oc_phase after 10 periods
     - 0.65 A
   * - top/repetitive_load_750k_1v0_2ph_10a30a
     - on
     - 4.74 A
     - 0.64 A
   * - top/repetitive_load_750k_1v0_5ph_20a60a
     - on
     - oc_phase after 184 periods
     - 1.38 A
   * - top/repetitive_load_750k_1v0_7ph_20a60a
     - on
     - oc_phase in the last period
     - 1.97 A
   * - top/repetitive_load_750k_1v0_3ph_15a45a
     - on
     - oc_phase after 14 periods
     - 1.18 A
   * - top/repetitive_load_750k_1v0_4ph_20a60a
     - on
     - oc_phase after 38 periods
     - 3.00 A
   * - top/repetitive_load_750k_1v0_6ph_20a60a
     - on
     - oc_phase after 51 periods
     - oc_phase in period 45

Note that 1/4 is the rate that passed these runs, not a rate shown to be
enough for every load. On another initial state, a rate of 1/8 still
lost the four-phase row with fast mode off (oc_phase in period 13), and
1/2 passed the same rows but let the output error of the two-phase row
with fast mode on reach -147 mV against -94 mV at 1/4 on that initial
state. On the present RTL that row passes at 1/4 and ends closer together
than it did at 1/16. Nothing removes the pattern
while the estimates settle, about four carrier cycles. A count change
and the start of switching reseed flat estimates, so the pattern reaches
the phases uncorrected, and at the end of a locked load the learnt
corrections act on a flat u. The row with fast mode on at six phases
still fails and is a known issue.

The learning also runs while a fast mode holds u. A phase whose sampling
point falls in STEP or RELEASE takes the held value for its whole next
cycle, so those strobes belong to the pattern as much as any other. Under
a load that repeats in step with the carrier the fast modes fall in the
same slots every time (steps at 1 MHz put every STEP in an even slot and
every RELEASE in an odd one), and estimates that skipped them would leave
those slots with a standing offset of several duty LSB, which the phases
sampling there would carry as a lasting difference in current. A fast
mode moves the estimates of the slots whose strobes it covers toward the
held value at the rate of the count (1/16 or 1/4 of the distance per
strobe), and that decays over the next 16 or 4 cycles. A STEP covers one
or two strobes, and a long RELEASE can cover every slot, some of them
twice. Note that the compensator's hand-back after a fast mode is
bumpless at u, not at d. The duty register differs from u by the
correction of each slot, which comes from estimates that the fast mode
has moved, so d can step by more than 1 LSB at the exit.

The correction is clamped to -1024 and 1023 duty LSB, which keeps c in
11 bits and bounds how far d can stray from u if the estimates are
wrong. None of the runs below comes near it. The table gives the
largest magnitude of c that the testbench's canceller model reports in
the locked load tests at two and four phases (``make test``). Over every
750 kHz row the largest is 372, at four phases and 0.6 V with fast mode
off.

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Test
     - Largest magnitude of c (duty LSB)
   * - top/repetitive_load_750k_0v6_2ph_10a30a_no_fast
     - 335
   * - top/repetitive_load_750k_1v0_2ph_10a30a_no_fast
     - 338
   * - top/repetitive_load_750k_1v2_2ph_10a30a_no_fast
     - 338
   * - top/repetitive_load_750k_0v6_2ph_10a30a (until oc_phase latches)
     - 192
   * - top/repetitive_load_750k_1v0_2ph_10a30a
     - 272
   * - top/repetitive_load_750k_1v2_2ph_10a30a
     - 259
   * - top/repetitive_load_750k_0v6_4ph_20a60a_no_fast
     - 372
   * - top/repetitive_load_750k_1v0_4ph_20a60a_no_fast
     - 366
   * - top/repetitive_load_750k_1v2_4ph_20a60a_no_fast
     - 365
   * - top/repetitive_load_750k_0v6_4ph_20a60a
     - 307
   * - top/repetitive_load_750k_1v0_4ph_20a60a
     - 295
   * - top/repetitive_load_750k_1v2_4ph_20a60a
     - 283

Note that ``comp.u_min`` and ``comp.u_max`` bound u, not d. Through the
correction d can lie up to 1024 LSB above u_max and up to 1023 below
u_min, within 0 to 8191, and the clamp under Duty latch, dither and clamp
still keeps every pulse within ``ton_min`` and L_k - ``toff_min``. At a
low output voltage u is small (about 410 at 0.6 V), so when a locked load
stops, the corrections left in the estimates can exceed u, and u' then
saturates at 0 in those slots until the estimates settle.

Seen from the loop, the canceller is linear and time-invariant at the
strobe rate while it is engaged, with u' = (1 - C) u and

.. code-block:: text

   C(z) = r (z^-8 - (1/8)(z^-1 + ... + z^-8)) / (1 - (1 - r) z^-8)

at 6 MHz, where r is the learning rate (1/16 at N = 8, 1/4 at N = 2 to 7).
It notches every multiple of 750 kHz (within about 7.5 kHz at r = 1/16
and 30 kHz at r = 1/4) and passes DC unchanged. Well below the notch
width it adds a lead of 3.5 strobes, so a ramp of a duty LSB per strobe
reaches the phases as u + 3.5 a, which is the mean of the carrier cycle.
The lead is within 0.1 strobe of 3.5 below about 1 kHz at r = 1/16 and
4 kHz at r = 1/4, and it falls to about half at the notch width. Target 1
is measured at u, before the canceller. Its gain and phase near the loop
crossover, and the loop margins at two to eight phases with it, are given
under Compensator.

Pair average at four phases
~~~~~~~~~~~~~~~~~~~~~~~~~~~

At four active phases the sampling points lie 128 clocks apart, so each
phase takes one of the eight updates of u in a carrier cycle, the four
phases take every second update, and the other four reach no phase. The ADC noise of the
four taken updates is independent, so each phase gets its own noise in
its duty, and the phase currents walk apart by several amperes at steady
load (design review row AS). At four phases the duty register therefore
holds the mean of the last two canceller outputs, and each phase sees the
noise of two updates, which are shared by no other phase.

The average is *engaged* in clock t when ``switching_i`` is high, the
active count N(t) is 4 and ``mode_i`` is LINEAR (which includes the
lockout after a fast mode). Its state, cleared by reset, is the previous
canceller output u'_p (13 bits unsigned) and a flag *paired*. In every
clock in which the average is not engaged, or N differs from N of the
previous clock, paired is cleared, and a strobe in that clock sees it
cleared. Every strobe, with u' the canceller output of that strobe, writes
the duty register with d = w, where

.. code-block:: text

   w = (u' + u'_p + 1) >> 1     if engaged and paired set
     = u'                       otherwise

where the sum is formed exactly in 14 bits, so w is the mean rounded to
nearest with halves upward and lies in 0 to 8191. In every case u'_p
becomes u', and paired is set when the average is engaged. So the first
strobe at four phases, the first after a fast mode and the first after
switching starts go out unaveraged, and the average adds no clock between
a strobe and the cycles that use it. The canceller is engaged at N = 4 as
at every other count from two, so the average takes its output u'.

Seen from the loop, the average is w = ((1 + z^-1) / 2) u' at 6 MHz while
it is engaged. Its gain is cos(pi f / 6 MHz), so -0.009 dB at 85 kHz, and its
delay is half a strobe (32 clocks), 2.55 degrees of phase at 85 kHz. It
passes DC unchanged and notches 3 MHz. The loop margins at four phases
include it behind the canceller (see Compensator). At the other counts d
is u', because the phase current band holds there in the tests that run
with spread phase resistances (three to eight phases), and the shorter
delay is kept.

For example, when switching starts at N = 4 in LINEAR with strobes
u = 1001, 1000, 1003, 998 in consecutive slots, the canceller reseeds on
the first strobe and its corrections for the next three are still 0, so
u' = u. The duty register holds 1001 (the first strobe goes out
unaveraged), then 1001 ((1001 + 1000 + 1) >> 1), 1002 and 1001.

Duty latch, dither and clamp
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The duty register d takes every ``duty_valid`` strobe as above. At its
sampling point phase k computes its count for the next cycle:

.. code-block:: text

   v      = sat(d + trim_k, 0, 8191)
   dither = 1 if dither_en and (v mod 16) > bitrev4(c_k) else 0
   r      = (v >>> 4) + dither - a
   n      = 0                    if r <= 0
          = ton_min              if 0 < r < ton_min
          = L_k - toff_min       if r > L_k - toff_min   (0 if negative)
          = r                    otherwise

where c_k is the phase's 4-bit cycle count, bitrev4 reverses its bits,
L_k is the length of the cycle being computed (512 except in a transition
cycle), and a is the repayment of the phase's on-time credit (0 unless On-time
credit below gives the cycle one). c_k is 0 after reset and counts one up at each of the phase's
cycle starts (every clock with p_k = 0, also while it is tri-stated,
except the cycle start at which the phase is tri-stated after its sampling
point saw it inactive), after its use. With a steady active count, the
cycle of phase k that starts in
clock o_k + 512 m after reset therefore uses c_k = m mod 16. Over any 16
consecutive cycles the dither adds exactly (v mod 16) counts, so the
average duty has 13 bits. Clamping comes after the dither, so dither can never produce a pulse
shorter than ``ton_min`` or an off time shorter than ``toff_min``.

Pulses and guards
~~~~~~~~~~~~~~~~~

In normal operation phase k wants its pin high while p_k < n and low
otherwise (trailing-edge modulation, the pulse starts at the cycle start).
The pin follows that wish under two guards: it rises only after it has been
low for at least ``toff_min`` clocks, and it falls only after it has been
high for at least ``ton_min`` clocks. A phase coming out of tri-state
counts as having been low long enough.

Offset changes
~~~~~~~~~~~~~~

When the active count seen at a phase's sampling point gives it a new
offset, the cycle that starts next is its transition cycle. It has length
L = 512 + delta, where delta = o_new - o_old wrapped into -256 to 255, so
it never skips or doubles a pulse, and from its end the phase runs at
o_new. A count change applied at a master cycle start therefore moves
every phase at its own next cycle start. A phase that becomes active stays
tri-stated until its first cycle start under the new offset whose sampling
point sees it active, and starts there. A phase whose sampling point sees
it inactive finishes the pulse of its present cycle and is tri-stated at
the cycle start that follows (the pins show it one clock later). A RELEASE
in progress at that cycle start takes priority (rule 4 below), so the
phase stays driven low and is tri-stated when RELEASE ends. A release that
meets a drop therefore blanks first and drops afterwards.

Driving, fault and fast modes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In priority order, each clock:

1. Fault latched (``fault_i``): no rising edge. A high pin falls once it
   has been high for ``ton_min`` clocks (at once if it already has). Every
   other populated phase, including one that was tri-stated, is driven low
   while ``hold_low_i`` is high (OV hold), and every phase that is not high
   is tri-stated otherwise. A high pin that falls goes straight to that
   state (low under the hold, tri-stated without it).
2. Not switching (``switching_i`` low in OFF, SOFT_START before
   switch-on, FAULT, and after SOFT_STOP): a high pin falls to tri-state
   under the on-time guard, and every other phase is tri-stated at once.
   When switching starts, each active phase drives from its first cycle
   start whose sampling point sees ``switching_i`` high and ``fault_i``
   low. A fault or a stop also ends the present cycle's drive, so a phase
   restarts the same way after either.
3. STEP: every populated phase is driven high in the next clock, whatever
   its carrier position. The guards do not apply. A populated phase that
   was tri-stated keeps following the offset of the present active count
   while STEP lasts, so it resumes at the offset of the count in force when
   STEP ends. Phases that are not populated follow the rules below.
4. RELEASE: every driven phase is driven low in the next clock, and a
   tri-stated phase stays tri-stated. The guards do not apply.
5. LINEAR: the pulses and guards above.

When a fast mode ends, each phase resumes its carrier. A phase that is high
and inside its on-window (p_k < n) stays high. A pulse that STEP began falls
at p_k = n without the on-time guard, and at once if it is already outside
its window. A pulse that began in LINEAR keeps its guard, counted from its
rise, also when a STEP crossed it. For example, with n = ``ton_min`` = 100,
a pulse that rose late at p_k = 38 and that a STEP crossed falls at
p_k = 138, not at 100. A phase that STEP did not drive in its last clock
keeps its pulse and guards. The off-time count starts from the fall. A phase
that STEP drove without being active keeps switching until its next
sampling point, where the active count decides as in Offset changes.

On-time credit
~~~~~~~~~~~~~~

STEP and RELEASE drive every phase alike, but the LINEAR pulses they
replace lie at a different carrier position in each phase. A RELEASE blanks
the pulses whose on-windows it covers, and a STEP adds less on-time to a
phase that was high anyway. When the load repeats in step with the carrier
the same phases lose or gain at every event, and their currents walk apart.
So each active phase keeps a credit h_k, the on-time that it got beyond
what LINEAR would have given it. When a fast mode ends the mean of the
credits is taken out, because that common part is what the fast mode meant
to add or remove and the loop owns it. Each phase then pays its own
deviation back over its next pulses, at most 64 counts per pulse,
by shortening or lengthening the pulse before the clamp. The deviations sum
to zero over the phases, so the total on-time and the loop see only the
rounding of the mean.

The state, cleared by reset, is a signed credit h_k for each phase, in
clock counts and saturated to -2048 to 2047 at every change. In a clock t
that *clears* phase k, h_k becomes 0 and nothing else below changes it.
Clock t clears every phase when ``switching_i`` is low, ``fault_i`` is
high, N(t) differs from N(t - 1) or N(t) is below 2, and clears phase k
also when k >= N(t). A single phase has nothing to balance.

Counting. Phase k *drives* its present cycle when the sampling point of
that cycle saw it active with ``switching_i`` high and ``fault_i`` low and
no stop or fault came since. A cycle that STEP began in a phase that was
not driving is not driven, so a phase that joins during STEP counts
nothing until its first driven cycle. For every clock t in which phase k
drives its present cycle and that does not clear it, h_k changes by
P - W in clock t + 1, where P is 1 if phase k's pin is high in clock
t + 1 and W is 1 if p_k < n in clock t. In LINEAR the pin follows
p_k < n, so the count moves only while a fast mode drives the pin and
where a guard delays a rise or a fall, for example the rise of a phase
whose on-window starts within ``toff_min`` of the fall that a STEP exit
forced.

Pending flag. Each phase also keeps a flag f_k, cleared by reset, which
marks a credit that holds counts of a fast mode whose mean removal has not
yet reached it. It changes in the same clocks as h_k, in this order of
priority:

1. in a clock that clears phase k, f_k becomes 0,
2. in clock t + 1, after a clock t in which phase k was counted with P
   different from W and ``mode_i`` was STEP or RELEASE, f_k becomes 1,
3. in the clock x + 6 of a mean removal (below) that changes the credit of
   phase k, f_k becomes 0, also when m is 0,
4. otherwise f_k holds.

Repayment. At a sampling point of phase k in clock s, with the phase
driving the next cycle (active, ``switching_i`` high and ``fault_i`` low
in clock s) and f_k clear at the start of clock s (after clock s - 1),
the repayment of the next cycle is a = clamp(h_k, -64, 64), with h_k as
it stands at the start of clock s. At every other sampling point a = 0.
The mode in clock s does not matter. Let n_0 be the count that the clamp
of Duty latch, dither and clamp gives with a = 0 in the same clock. If a
clock from s to s + 3 clears phase k, the cycle gets n = n_0 and is booked
with nothing. Otherwise, unless the cycle start clock s + 4 clears the
phase, the credit changes by n - n_0 in clock s + 5. The clamp thus
decides what a pulse pays, and a pulse cut by the clamp leaves the rest
for the next one.

A phase whose sampling point lies inside a RELEASE repays too. Before its
own on-window P and W are both 0 there, so its flag stays clear. Under STEP
the pin is high before the window, so a phase that samples two or more
clocks after the STEP began finds its flag set and repays nothing, and the
other phases repay instead. Under a load locked to the carrier the same
RELEASE can cover the sampling point and the on-window of the same phase in
every cycle (a RELEASE from carrier 230 to 330 and phase 4 at carrier 252
to 306, at steps of exactly 750 kHz). That phase loses its pulse every
time, and only a repayment at that sampling point stretches its pulse past
the end of the RELEASE.

This works only while the RELEASE ends less than n_0 + 64 counts after the
start of that phase's on-window, because a repayment adds at most 64
counts. A longer RELEASE blanks the repaid pulse as well. The credit of
that phase then saturates, the other phases pay their positive credits
back with pulses down to 0, and no phase gets LINEAR on-time for any u up
to about 64 counts. Once the loop has raised u past that, the starved
phase stays short by several counts in every cycle. The credit cannot
repay such a load, and the phases then do not share it. For example, a
40 A release at 0.8 V takes about 360 clocks of RELEASE at eight phases,
so steps of 40 A at exactly 750 kHz end their RELEASE near the next load
rise, well past n_0 + 64 counts after the window of the phase that samples
inside it.

Mean removal. In a clock x whose mode is LINEAR and whose previous clock
was STEP or RELEASE, the phases that drive their present cycle in clock
x + 1 form the set D, and the sum H of the eight credits after clock x
is taken (a phase outside D holds 0). Then

.. code-block:: text

   m = (H * R_M + 16384) >>> 15

with M the number of phases in D and R_M the reciprocal table of the
current balance (Current balance, load line and phase management, Balance
trims), and R_0 = 0. H is formed exactly in 15 bits signed. Because R_M
is itself rounded, m is only close to H / M, and the formula decides its
value and the direction of every tie. In clock x + 6 every phase of D that
the clock does not clear changes its credit by -m, together with that
clock's other changes. A clock from x + 1 to x + 6 that clears every phase
cancels the removal. A later return to LINEAR in a clock from x + 1 to
x + 5 also cancels it, because the H of that return is taken before the
removal of x lands and already holds the credits that it would remove. The
later return then takes out the mean of both fast modes at once.

A repayment therefore never sees a credit whose mean removal is still
pending, with one exception. When a fast mode begins in a clock from
x + 1 to x + 4 after an exit in clock x, the removal of x clears the flag
in clock x + 6, after the counts of clocks x + 1 to x + 4 have set it. A
count of clock x + 5 lands in x + 6 and sets the flag again. So at most
four counts can reach a repayment before their own removal. It may fall in a cycle
that a later fast mode overrides, and the counting then books back what
the pin did not get. A clock can carry a
count, a booking and a removal at once, and they add before the
saturation. No credit is kept through a fault, a stop or a
count change, and a phase outside the active count holds 0. The clamp
keeps every repaid pulse within ``ton_min`` and L_k - ``toff_min``, so
the guards and the invariants are unchanged. The dither and the balance
trims act on v ahead of the credit and are not affected by it.

For example, take eight phases at n = 50 with ``ton_min`` = 8 and a RELEASE
in the clocks from carrier 120 to 379 of one carrier cycle. It covers the
whole on-window of phases 2 to 5 and none of the others. Phases 2 to 5 end
with h_k = -50 and the others with 0, so H = -200, M = 8 and m = -25. After
the removal phases 2 to 5 hold -25 and the others hold +25. Phase 7 repays
in the same carrier cycle with a pulse of 25. Phases 0 to 5 repay in the
next one, with pulses of 25 for phases 0 and 1 and of 75 for phases 2 to 5.
Phase 6, whose sampling point at carrier 380 comes before the removal
lands at carrier 386, repays one cycle later with 25. Phases 2 to 5 sample
inside the RELEASE, before their own windows are counted, so their flags
are clear there and they repay their credits of 0. Over those cycles every
phase gets the on-time of its pulses of 50 less 25, and every credit ends
at 0. With
``ton_min`` = 30 instead, the repaying pulses of 25 are clamped to 30.
Those phases book -20, keep +5, and pay it back with a pulse of 45 in their
following cycle.

Outputs
~~~~~~~

``pwm_o`` and ``pwm_oe_o`` come from flops inside each channel. ``pwm_o`` is
0 whenever ``pwm_oe_o`` is 0. The channel's decision in clock t reaches the
pins in clock t + 1.

.. list-table::
   :header-rows: 1

   * - Output
     - Meaning
   * - ``cycle_start_o``
     - High in every clock in which the master carrier is 0
   * - ``phase_start_o[k]``
     - High in the clock in which p_k = 0 when phase k drives the cycle
       that starts there
   * - ``driven_o[k]``
     - Equal to ``pwm_oe_o[k]`` at the pin
