Current balance, load line and phase management
-----------------------------------------------

Three units work from the per-phase current samples. The current balance
keeps the latest sample of every phase, sums the active phases once per
switching cycle and trims each phase's duty so that the active phases share
the load equally. The load line filters that total and turns it into the
AVP offset that the reference generator subtracts from the VID. The phase
manager picks the active phase count from the filtered total, sheds phases
at light load and adds them back as the load rises.

With N active phases, phases 0 to N-1 are active. N is the active count
that the DPWM uses (``u_dpwm.active_count_i``). Every rule below that says
*active* means an index below the N of the clock named.

Current samples and total
~~~~~~~~~~~~~~~~~~~~~~~~~

The balance keeps one latest code per phase. A strobe of phase k in clock
t loads its code, and the code shows on ``isense_latest_o[k]`` from clock
t + 1. In every clock in which phase k is not driven (``pwm_oe_o[k]`` low
at the pin) its latest code is cleared instead, also when a strobe comes
in the same clock, so a tri-stated phase counts as 0 A.

At every cycle start (clock t with ``cycle_start_o`` high) the balance
takes a snapshot: I_k is the latest code of phase k as it stands after
clock t (a strobe in clock t is included) when k < N(t), and 0 otherwise.
The total is S = I_0 + ... + I_7, exact in 11 bits (at most 2040).
``total_o`` shows S from clock t + 4 and ``total_valid_o`` is high in
clock t + 4 only, so there is exactly one total strobe per switching cycle,
in every sequencer state.

Balance trims
~~~~~~~~~~~~~

Every phase k has a signed 32-bit trim accumulator a_k with 22 fraction
bits, in duty LSB, and a share term q_k (signed 10 bits, duty LSB, see
Share term). The trim that goes to the DPWM is the accumulator
rounded to nearest with halves upward plus the share term,
trim_k = sat(((a_k + 2^21) >>> 22) + q_k, -511, 511), a signed 10-bit
value in duty LSB. It is registered, so ``trims_o`` shows in clock c + 1
the trim formed from a_k and q_k of clock c. Rounding
matters here because one duty LSB moves several amperes (see Sharing
accuracy), and a floor would turn the smallest negative accumulator into
a full -1. The DPWM adds the trim to its duty register d (see Multiphase DPWM) at the phase's sampling point (see
Multiphase DPWM).

A *pass* updates the accumulators once per switching cycle. A pass starts
in a cycle-start clock t when the sequencer state is ON, ``balance.enable``
is 1 and the fast-response mode is LINEAR, all in clock t. The balance
sees the mode on its ``freeze_i`` input, which is ``u_fast_seq.hold_o``
(high exactly while ``mode_o`` is STEP or RELEASE). The lockout that
follows a fast mode is LINEAR, so it does not stop a pass. It uses the
snapshot of clock
t, N = N(t), the settings of clock t (g = ``balance.gain_shift``,
T = ``balance.trim_limit``, negative values acting as 0) and, for the
mean, the accumulators of clock t. The increments and the mean are added
to the accumulators of clock t, the new accumulators hold from clock
t + 19 and the new trims show in clock t + 20. Every trim changes in that
one clock. A pass that has started writes nothing if a clear of every
accumulator or a count change (below) comes in any clock from t + 1 to
t + 18, so the accumulators cannot change under a pass.

.. code-block:: text

   w      = leave weight after its step in clock t (below)
   w_k    = 8 for k < N - 1,  w for k = N - 1
   W      = 8 * (N - 1) + w
   e_k    = w_k * S - W * I_k                        for k < N
   e_k    = w * S + 8 * W     instead, for k = N - 1 while dropping with I_k = 0
   A      = a_0 + ... + a_(N-1)                      (35 bits, exact)
   m      = ((A >>> 19) * R_N) <<< 4                  (A >>> 19 fits 16 bits)
   h_k    = 15 - g,  or min(19 - g, 15) for k = N - 1 while dropping
   a_k    = sat(a_k + e_k * 2^h_k - m,
                -T * 2^22, T * 2^22)                 for k < N

R_N is the reciprocal table round(32768 / N):

.. list-table::
   :header-rows: 1

   * - N
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
   * - R_N
     - 32768
     - 16384
     - 10923
     - 8192
     - 6554
     - 5461
     - 4681
     - 4096

When every weight is 8 the error is e_k = 8 (S - N I_k), which is zero
exactly when phase k carries the mean and positive when it carries less,
so its trim rises. The errors always sum to zero
(the sum of W I_k is W S, and the sum of w_k S is W S too), and the shift
is a left shift, so the increments sum to zero exactly and no division or
rounding enters them. The trims can therefore only drift together through
the saturation and the drop boost below. The mean removal m takes out the
common part of the accumulators on every pass. It is computed before the
increments are added, which is the same thing because they sum to zero.
After a pass without saturation or boost the mean of the active
accumulators is within plus or minus 1/8 duty LSB (A >>> 19 floors, and
R_N is rounded).

The step per pass in duty LSB is (S - N I_k) * 2^-(g + 4) with all weights
at 8. The reset value g = 10 gives 2^-14, and g = 0 to 15 covers
2^-4 to 2^-19. For example, at N = 8 with phase 3 carrying 1 A (8 codes)
more than each of the other seven, N I_3 - S is 56, and its trim falls by
56 / 16384 duty LSB per cycle at first.

Phases that are not active, and phases not yet written by a pass, hold
an accumulator of 0. Clears override a pass that would write in the same
clock:

* every accumulator is cleared in each clock in which the sequencer state
  is OFF, SOFT_START or FAULT, or ``balance.enable`` is 0,
* every accumulator is cleared in each clock in which N differs from N of
  the previous clock,
* the accumulator of phase k is cleared in each clock in which k >= N.

The trims do not run in SOFT_START. Early in a soft start the output is
near zero and every pulse sits at ``ton_min`` or is skipped, so a trim
does not reach the pins, a pass sees no effect of its own trim and the
accumulators wind up toward the trim limit (at g = 4 a 1.5 A mismatch at
a 15 A share winds a trim to about 41 LSB in 290 cycles), to land on the
pins when the clamp lets go. Until the first pass in ON the phases share
by their resistances alone. Every phase gets the same average duty (the
ripple canceller sees to that from two phases on), so
phase k carries the load in inverse proportion to its resistance, and with
resistances within 20 % of each other a phase carries at most about 20 %
more than the mean (3 A at a 15 A share). A soft start at the reset rate
reaches 0.8 V in about 320 us.

In SOFT_STOP the trims hold unless N changes, which it does in the
first SOFT_STOP clock whenever phases were shed (N returns to the
populated count, so every accumulator is cleared then). In ON between
passes (and while the mode is STEP or RELEASE) they hold too. A pass does
not start in a clock in
which N differs from N of the previous clock, and a pass that has started
writes nothing if such a clock, or a clock with every accumulator cleared,
comes before its write clock t + 18.

Every trim restarts from 0 at a count change because what the trims
cancel belongs to the old interleave. Part of every static offset is the
ripple in u that each phase samples at its own point of the carrier, and
those points move when N changes. At eight, four and two phases every
phase samples u at the same point of its ripple, so the right trims there
are near 0. Trims kept from three phases can leave one of the two
remaining phases sinking current for hundreds of cycles after a drop, and
the sense shows that phase as 0 A, so the total reads high.

Share term
~~~~~~~~~~

The integral step moves a trim by a small fraction of a duty LSB per pass
and needs hundreds of cycles to move a phase by a few amperes. That is
too slow in two cases. A phase that is added starts from 0 A with the same
duty as the phases that already carry the load, and the inductor's own
time constant (300 us) does not help. A load that repeats in step with
the carrier drives a walk of the phase currents through the duty of each
interleave slot, and the integral cannot hold it. So every pass also
writes a proportional share term q_k that pulls every phase toward the
mean at once.

A pass that starts in cycle-start clock t writes, together with the
accumulators,

.. code-block:: text

   X_k = (S - N I_0) + (S - N I_1) + ... + (S - N I_k)
   F_k = (X_k * R_N + 2^13) >>> 14,     F_(-1) = 0
   q_k = sat(F_k - F_(k-1), -511, 511)                 for k < N

when ``dropping`` is low in clock t and ``freeze_i`` was low in every
clock from the previous cycle-start clock to clock t (from the first
clock after reset if there was no earlier cycle start). Otherwise it
writes q_k = 0. S, I_k and N are those of the pass and R_N is the
reciprocal table above. The new q_k hold from clock t + 19 like the
accumulators, so they reach ``trims_o`` in clock t + 20 together with
them, and a pass that writes nothing (a clear or a count change before
its write clock) writes no q_k either. Every q_k is cleared in each clock
in which its accumulator is cleared (the three clear rules of Balance
trims). Between passes, and so through every STEP and RELEASE, q_k holds.

For example, a RELEASE that ends in the middle of a cycle leaves the
pass at the next cycle start with q_k = 0, and the pass one cycle later
writes the term again. A pass whose previous cycle held a STEP or RELEASE
is left out because its samples show what the fast mode did to each
phase, not the balance, and a full-gain answer to them can drive a single
phase to the sense limit (code 255). The on-time credit of the DPWM
takes care of what a fast mode leaves behind. While dropping, the term
is 0 so that it does not fight the drop steering.

Each term is (S - N I_k) R_N / 2^14 to within one duty LSB, that is
2 (S / N - I_k) to within the rounding of R_N, or two duty LSB per
current code (0.125 A) that phase k lies below the mean. The terms are
the steps of a rounded running sum, and X_(N-1) = N S - N S = 0, so the
terms of a pass add up to exactly zero and the mean of the trims is that
of the rounded accumulators. Rounding every term on its own would not
give this. At N = 8 the exact terms (S - 8 I_k) / 4 all have the same
fraction, and with S = 4 m + 2 every one of them would round up by half
an LSB. For example, at N = 2 with I_0 = 240 (30 A) and I_1 = 0, X_0 =
-240 and X_1 = 0, so q_0 = -240 and q_1 = 240. At N = 8 with I_0 = 255
and the rest at 0, the sums X_k round to -446, -382, -319, -255, -191,
-127, -64 and 0, so q_0 = -446 and the other seven get 64, except phases
2 and 6, which get 63. Codes stop at 255, so the magnitude of q_k is at
most 2 x 255 x (N - 1) / N + 1, that is 447 at eight phases, and the
saturation of q_k at plus or minus 511 never acts. The term follows the sense noise of each sample at
the same two duty LSB per code, and the inductor averages that noise as
it averages the toggling of the trims.

A trim of one duty LSB changes a phase current by 1.465 mV / 150 nH over
one switching cycle (1.333 us), 0.104 current codes per cycle on the
reference plant. With trims that sum to zero the mean does not move, so
a phase d codes from the mean moves back by 0.104 x 2 d = 0.21 d per
cycle. The loop gain per cycle is therefore 0.21 at N = 2, 4 and 8 alike,
because R_N takes out the factor N of S - N I_k. The snapshot is up to
one cycle old and the new trim reaches the phase at its next sampling
point, so the loop has one to two cycles of delay. Its poles then lie
inside a radius of 0.73, and a difference falls to 1 % within about 15
passes. The largest term, 446 duty LSB at eight phases, puts 0.65 V
across 150 nH, so a large difference closes at no more than about
4.4 A/us. A phase above 31.875 A reads 255, and from there on its term no
longer grows with its current, so the loop gain falls while its code is
saturated.

Drop steering
~~~~~~~~~~~~~

While the phase manager drops a phase (``dropping`` high) the share target
of the leaving phase, N - 1, ramps to zero through the leave weight w
(0 to 8, reset 8). In a pass clock w first steps by one toward 0 when
``dropping`` is high in that clock, and toward 8 when it is low, and the
pass uses the stepped value. In every clock in which N differs from N of
the previous clock, and in every clock in which the state is not ON, w is
set to 8 instead (this overrides a step). The first pass of a drop uses
w = 7 and the eighth uses 0.

With w = 0 the leaving phase's error is e = -W I_(N-1), which only rises
to zero with its current, and every other active phase aims at S / (N - 1),
so the load moves to the phases that stay. The errors keep the zero sum
for every w.

The normal gain is far too slow to empty a phase within a drop time-out,
so while ``dropping`` is high in the pass clock the leaving phase's
increment is shifted four places further (h = min(19 - g, 15), sixteen
times the step for g >= 4). Its loop then rings. The drop ends at the
first positive sample under ``zero_level``, so the ringing matters only
where it overshoots below zero (next paragraph). The boost breaks the
zero sum, and the mean removal of the next pass takes the common part
out again, which moves the load to the other phases as wanted.

The current sense cannot show a negative current, so a code of 0 from
the leaving phase may hide a phase that the steering has pushed below
zero. While dropping, a snapshot code of 0 of the leaving phase therefore
gives the error w S + 8 W, as if it carried -1 A (-8 codes) with the rest
of the total unchanged, and its trim is steered back up. The phase
manager does not end a drop on a code of 0 either.

Passes under repeated fast modes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The trims are the only closed loop on the phase currents. The ripple
canceller and the on-time credit of the DPWM work open loop, so a small
bias that they leave integrates in the inductors, 2.93 A per duty LSB on
the reference plant. Under rated load steps at 1 MHz the fast modes and
their lockouts cover nearly every clock, so trims that held through
lockouts would take almost no pass for as long as the steps go on. Passes
therefore run in every cycle whose start is in LINEAR, lockouts included,
and hold only where the cycle start falls inside a STEP or a RELEASE. A
pass whose previous cycle held a STEP or RELEASE moves the accumulators
only, with q_k = 0 (see Share term).

The snapshot of such a pass may hold samples of pulses that a fast mode
lengthened or cut, and a load that repeats in step with the carrier puts
every phase's sample at the same point of the load cycle every time. The
trims then equalize the sampled currents rather than their averages.
Each phase's share of the load swing is the swing divided by N, and its
sample lies somewhere on that swing, so the averages can stay apart by up
to that share (5 A for steps of 40 A at eight phases, 13 A at three).
Steps at 1 MHz behave the same way at eight phases. The load period is
384 clocks, so the even phases sample at only three positions of the load
cycle and the odd phases at three others, 64 clocks later, and a cycle
start that falls in a STEP or RELEASE falls there in every pattern. Only a
load whose period drifts against the carrier moves the sampling points
through the load cycle, so that this bias averages out. Under periodic
loads the criterion of Phase current band applies. Where a STEP or
RELEASE falls in nearly every cycle, most passes write q_k = 0 and the
gain is the integral one (Sharing accuracy), so a bias that the DPWM
leaves comes out with the time constant given there.

Sharing accuracy
~~~~~~~~~~~~~~~~

The trim resolution is one duty LSB, that is 12 V / 8192 = 1.465 mV of
average switch-node voltage. Through the phase resistance this is a
current step of 1.465 mV / R, or 2.93 A at the reference plant's
0.5 mOhm. The accumulator keeps 22 fraction bits, so the trim toggles
between two neighbouring codes in the proportion that makes the average
sensed error zero, and the inductor with its resistance (150 nH /
0.5 mOhm = 300 us, 225 cycles) averages the toggling. Static offsets
(resistance mismatch, and ripple that aliases into u at a fixed carrier
position) are therefore removed down to the current sense resolution
(0.125 A). Sense offsets cannot be seen by the balance and stay.

Noise in u is another matter. Every phase takes u at its own sampling
point, so the noise in u reaches the phases as independent duty errors
of the same 2.93 A per LSB, and the inductor integrates them. With about
10 duty LSB of noise in u (the default compensator at plus or minus 2 LSB
of ADC noise), each phase current wanders around its share with a
standard deviation near 0.138 A x 10 = 1.4 A, correlated over about 225
cycles. The share term pulls a phase back by about a fifth of its
distance from the mean on every pass after a cycle without a fast mode
(see Share term), so between fast modes the wander stays well below that
figure. Where a fast mode falls in nearly every cycle the term is mostly
0, and the integral alone is too slow to remove the wander. It then
averages down with the window, to about 0.46 A over 4096 cycles.

Without the share term the loop is an integrator around the first-order
lag. Its gain per cycle is about 23.4 (N - 1) current codes per duty LSB
times the step 2^-(g + 4). At the reset value g = 10 and N = 8 the
damping is about 0.33 by calculation, and at N = 3 about 0.6 with a time
constant near 450 cycles. We accept the low damping at eight phases because the static
offsets at two to four phases must be gone well within a dwell.

Phase current band
~~~~~~~~~~~~~~~~~~

Here a phase current is the inductor current averaged over one master
carrier cycle (from one ``cycle_start_o`` to the next), the active phases
are those below the DPWM's active count N of that cycle, and the mean is
the mean over the active phases. Outside the settling windows below, every
active phase stays within B_N of the mean, with B_N = 10 A for N of 3 or
more and B_2 = 14 A (at one phase the band is met trivially).

The band comes from the phase resistance of the reference plant (0.5 mOhm,
2.93 A per duty LSB) and the per-phase overcurrent level. A static duty
offset x between one phase and the others moves that phase by (N - 1) / N
x 2.93 A from the mean, so at N = 3 any offset above 5.1 duty LSB that the
trims have not removed leaves the band, while the trims can remove every
offset up to the trim limit T. A phase inside the band at a 15 A share
stays at least 6 A below the default per-phase overcurrent level of
31.25 A (2 A at two phases). The noise in u moves each phase by about
0.14 A per duty LSB of noise (Noise in u above), and the gain shift
multiplies the noise in u by the gain factor of the active count. The
worst case is at two phases, where the factor is 4, so about 40 LSB of
noise in u gives about 5.5 A per phase and 3.9 A standard deviation
between a phase and the mean of two, before the canceller's high-pass
cuts it. B_2 sits 3.6 standard deviations out even without that cut. At
three and four phases the factor is 2 and the deviation about 2.4 A
before the cut, so B = 10 A sits more than four standard deviations out
with equal resistances. With resistances spread by plus or minus 20 % the
walk is larger, because it grows as one over the square root of R and
the one-LSB toggling of the trims adds to it. With every phase taking a
single update of u, a phase at four phases and 30 A can leave the band
(design review rows AS and AZ). So at four phases each phase takes the
mean of two updates (the pair average of the DPWM). With it, in the run
at 30 A that drops from eight phases to four with the resistances spread,
no phase is more than 1.15 A from the mean in any judged cycle, and the
largest distance is at eight phases (top/balance_share_30a, ``make
test``).

The band is a property of steady operation. It applies in ON while the
phases switch, in LINEAR, and not

* within 512 master cycles after switching starts or N changes (the
  trims restart from 0 and remove a static offset with a time constant of
  about 450 cycles at N = 3, so within 512 cycles two thirds of an offset
  is gone),
* within 384 master cycles after the later of the end of a fast mode and
  the end of its lockout (a STEP or RELEASE adds the same on or off time
  to every phase except where it overlaps a phase's own on-window, which
  can leave one phase 7 A from the mean until the DPWM's on-time credit
  has paid the difference back over the next few pulses),
* within 384 master cycles after the load current changes (a step, a
  release or a ramp, with or without fast mode). While u moves fast, each
  phase takes it at its own sampling point, so the phases take up a load
  change unequally, and the difference decays with the time constant of
  the phase,
* while the phase manager is dropping a phase (its current is steered to
  zero on purpose),
* while a fault is latched.

A looser bound catches a fault that builds a circulating current before
the per-phase overcurrent latches. In SOFT_START while the phases switch,
and within the windows after switching starts or after N falls, as long as
the load is steady, every active phase stays within 20 A of the mean. It
does not apply after N rises, after a load change or after a fast mode,
because there a phase that was just added starts from 0 A while the others
carry the load, and the phases differ by up to the current that the change
moved (a 40 A step taken up by two of five phases leaves them 20 A or more
from the mean for a few hundred cycles). An overcurrent latch in a test
that did not set out to cause one is a failure of the band in every case.

Under a periodic load the windows above never close, so a separate
criterion applies, which the repetitive-load tests check. With load steps
of 40 A (or up to the rated current of the populated count, whichever is
less) at 400 A/us that repeat with any period from 0.5 to 2.7 us, every
active phase's inductor current averaged over the last 50 load periods of
a run of 300 lies within B_N of the mean of the active phases, and no
current sample reaches the per-phase overcurrent level (code 250 by
default). The limit of the on-time credit under a locked RELEASE (see
Multiphase DPWM, On-time credit) is an exception to this criterion.

A balance test can expect, once 4096 cycles have passed since the last
count change with the load and resistances steady (DCRs within 20 % of
each other), that every active phase's current averaged over 4096 cycles
is within 2 A of the mean of the active phases. Averages over 64 cycles
can differ by several amperes and say little about the balance. A test
must also find the mean of the active trims inside plus or minus 1 duty
LSB after every pass that did not saturate.

Load line
~~~~~~~~~

The load line filters the total, multiplies it by the load-line
resistance and applies the result with hysteresis. The filter state y is
26 bits unsigned with 15 fraction bits in current codes (reset 0). A total
strobe in clock s updates it, and the result passes a pipeline of one
multiply or one add per stage:

.. code-block:: text

   y   = y + ((S * 2^15 - y) >>> f)        f = load_line.filter_shift
   i_f = y >> 11                           current, 4 fraction bits
   p   = i_f * R                           R = load_line.resistance
   q   = (p >> 7) * 52429
   v   = min(q >> 17, 8176)                offset, 4 fraction bits
   c   = (v + 8) >> 4                      only if |v - 16 c| > 8 + h

Here h is ``load_line.hysteresis`` in sixteenths of a code, and c is the
output register ``avp_offset_o`` (reset 0). When v lies within half a code
plus h/16 of c, c is held. Otherwise it takes v rounded to nearest.

The new y, with f of clock s, holds from clock s + 2, p is formed in clock s + 2 with R of that
clock, the comparison uses c and h of clock s + 4, and ``avp_offset_o``
shows the result from clock s + 5. The filter runs in every state and
whatever the enable. In every clock in which ``load_line.enable`` is 0 the
output register is loaded with 0 instead, so the offset is 0 from the
clock after the enable is seen low, and after it rises the output stays 0
until the next result moves it.

R is in mOhm with 6 fraction bits, so 64 is 1 mOhm and the range is 0 to
3.98 mOhm in steps of 15.6 uOhm. The output is in reference LSB (0.625 mV).
The product of a current code (0.125 A) and R is 1/512 mV, so the exact
offset is i_f R / 320, and 52429 / 2^21 is 1/40 to within 4 ppm. The
result is rounded to nearest, because a floor would cost up to one
reference LSB of static error against the load line. For example, 100 A steady (S = 800) at R = 64 gives
y = 800 x 2^15, i_f = 12800, p = 819200, q = 6400 x 52429 and an offset
of 160 (100 mV). The filter time constant is 2^f cycles (512 cycles,
683 us, at the reset value 9), so after a load change of D codes of offset
v is within a quarter code of its final value after 2^f ln(4 D) cycles
(3047 cycles, 4.1 ms, for 96 codes at f = 9). The reference generator
slews every change of the offset (see Reference generator).

The hysteresis sets two figures. In steady state c lies within 1/2 + h/16
codes of v, and v itself is up to 1/16 code below the exact offset because
of its floors, so the load line adds at most 0.825 code of static error at
the reset value h = 4 (for example 0.80 code at R = 64 and a steady S =
804, where v = 2572 and c holds at 160). And c stays put while v keeps inside the band of
1 + h/8 codes centred on c, 1.5 codes at reset.

At the reset resistance (R = 64, 1 mOhm) the reset values of f and h keep
c from chattering under sense noise at any offset. Sense noise spread evenly over plus or minus 4 codes on every
sample of eight active phases gives the total a standard deviation of
7.3 codes, 1.46 AVP codes at 1 mOhm, and the filter divides the variance
by 2^(f+1) - 1, which leaves 0.046 code at f = 9 (0.050 code with the
floors of v). After a load change c
follows v and comes to rest anywhere within 1/2 + h/16 codes of the mean
of v. Where the mean lies within half a code of c, the nearer band edge is
at least h/16 = 0.25 code from it, 5 standard deviations, and c holds.
Where c came to rest further from the mean, noise can move it once more,
to the code nearest the mean, and it holds from then on. For example, a
load rise that ends with the mean of v exactly half a code above a code
leaves c on that code, 0.25 code inside the band. With R = 64, the reset
f and h, a constant load and that noise, a test can expect
``avp_offset_o`` (and so ``vref_o``) not to move over 2 ms, counted from
8 x 2^f cycles after the load arrived, when the mean of v lies within half
a code of the code that c holds, as at a code centre or exactly half a
code above a code after a load rise. At f = 6 the same noise leaves
0.13 code, and with the mean of v half a code from c the offset moves
several hundred times a second. The noise of v grows in proportion to R,
so a larger load-line resistance needs a larger f: with the same noise and
the mean of v 0.45 code from c, f = 9 holds c still up to R = 97 but lets
it move about twice a second at R = 129 and 76 times a second at R = 193,
while f = 11 up to R = 192 and f = 12 up to R = 255 held it for 5 s. Note
that at f = 12 and above y stops short of S x 2^15 on a rising load by up
to (2^f - 2^11) / 2^15 current code, because the filter step floors. Target
2 with the load line compares the output with the setpoint minus the AVP
offset in force (``avp_offset_o``), not minus R times the exact current.
A wider h would cost static error, and a
one-code hysteresis on the rounded code lets c lag v by up to 1.5 codes.

The offset is only as good as the sensed total. A sense error of 0.05 A
on each of eight phases is 0.64 code at 1 mOhm. While a phase sinks
current the sense reads 0 for it, so the total reads high by that
current.

Phase manager
~~~~~~~~~~~~~

The phase manager keeps its own filter of the total with a fixed shift of
4 and 8 fraction bits (19 bits unsigned, reset 0). A total strobe in clock
s sets z = z + ((S * 256 - z) >>> 4) from clock s + 1, and the filtered
current is I_p = z >> 8 in current codes. It runs in every state.

For adds the unit keeps its own latest code c_k of every phase and the
rise r_k of that code (signed). A strobe of phase k in clock t sets
c_k to the code and r_k to the code minus c_k of clock t, both from clock
t + 1. In every clock t in which the state is not ON, ``phase.enable`` is
0 or k >= N(t), c_k and r_k are cleared from clock t + 1 instead, also
when a strobe comes in clock t. From the values of every clock t the unit
forms the predicted total

.. code-block:: text

   L = c_0 + ... + c_(N-1)                     N = N(t)
   E = (r_0 - 8) + ... + (r_(N-1) - 8)
   A = L + 2 * max(E, 0)                       (at most 5992)

and A shows in clock t + 2, where rules 5 and 6 use it. L is the current
that the active phases carried at their latest samples, and E is the rise
since the sample before, less one ampere (8 codes) per phase. On a rising
load A is therefore about the current at the sample after next, which is
when a phase added now has started and taken its first sample. Sense noise of
plus or minus 4 codes moves each r_k by at most 8 codes, so at a steady
load E stays at or below 0 and A is L.

The unit also watches the duty command u of the compensator, which moves
within a few updates of a load change where a phase current sample may be
a whole switching cycle away. It keeps a short filter of u with a shift of
2 and 8 fraction bits (21 bits unsigned, reset 0). A duty strobe in clock
t (``duty_valid_i`` high, u = ``duty_i``) sets
y = y + ((u * 256 - y) >>> 2) from clock t + 1, and the filter runs in
every state. It also keeps a fall count h (12 bits, reset 0), which is
set to 4095 in every clock in which ``vref_i`` is below ``vref_i`` of the
previous clock and otherwise counts down by one to 0. Before the first
clock after reset ``vref_i`` counts as 0. From the values of every clock t
the unit forms the demand flag

.. code-block:: text

   F = (vref * kff) >> 16                       vref_i and comp.kff
   G = (y >> 8) - F                             (signed)
   D = G > 256, fast.enable is 1, vref_i is not below vref_i of
       clock t - 1, and h = 0

and D shows in clock t + 2, where rules 5 and 6 use it. F is the
feedforward duty of the soft start (see Compensator), the duty that holds
the output at the reference while the phase currents stay put, so G is the
duty that the loop asks of every active phase on top of that to raise its
current. On the reference plant one duty LSB ramps a phase at
12 V / 8192 / 150 nH = 9.8 mA/us, so D says that the loop wants more than
2.5 A/us from each active phase. A load ramp of 15 A/us at one active
phase raises D within about 0.9 us of its start. At steady load G stays
near 0 (the resistive drop of a phase at 15 A is about 5 duty LSB), and
the filter keeps the noise of u at one and two active phases under the
level. With the default compensator and plus or minus 2 LSB of ADC noise
the filtered u strayed at most 138 and 164 duty LSB above a slow average
of itself at 1.2 V. F and D assume that ``comp.kff`` matches the input
voltage, as the soft start does. A ``comp.kff`` well below that (0, for
example) makes G the duty itself, so D stays high at any duty above 256
and holds every populated phase active. A ``comp.u_max`` at or below
F + 256 keeps G at or below 256, so D never rises and adds come from the
samples alone (at VID 1920 with the reset kff, F is 819 and any u_max up
to 1075 does this).

The demand is part of the transient response, so ``fast.enable`` switches
it along with the fast modes. With fast mode disabled the rated-step rule
of the protection does not apply (see Rated range and default levels),
and the phase manager adds from its samples alone.

A fall of the reference holds the demand off for 4096 clocks (10.7 us)
after the last clock in which the reference fell. During a VID slew down
the loop drives the inductors negative to discharge the output
capacitors (30 A at 20 mV/us), and at the end of the slew it asks for a
steep rise back to the load, well past the demand level, although the
phases never carry more than the load. The sense shows those phases at
0 A, so the samples cannot tell this apart from a load ramp. For example,
a slew from VID 1600 to 1280 at the reset rate with one active phase at
5 A leaves phase 0 at -35 A when the reference arrives, and G passes the
level within 0.5 us. An AVP move down holds the demand in the same way.
It comes through the load-line filter (512 switching cycles at reset), so
it lags a load ramp by several cycles and the demand of a fast ramp has
acted before it.

The unit holds the active count N (a register, reset 8, the reset value
of ``dpwm.populated``), a ``dropping`` flag, a dwell count and a drop
time-out count. With P = ``dpwm.populated`` and the floor
L = min(``phase.min_active``, P), the rules are checked in every clock in
this order, and the first that applies decides the clock. A change of N
shows in the next clock.

.. list-table::
   :header-rows: 1
   :widths: 6 34 60

   * - Rule
     - Condition
     - Action
   * - 1
     - ``set_all_i`` or ``vid_rise_i`` high
     - N = P, dropping cleared, dwell restarts
   * - 2
     - state not ON, or ``phase.enable`` 0
     - N = P, dropping cleared, dwell restarts
   * - 3
     - N > P
     - N = P, dropping cleared, dwell restarts
   * - 4
     - ``freeze_i`` high
     - N held, dropping cleared, dwell restarts
   * - 5
     - dropping, and either A > N x ``add_level``, D, or cycle start and
       N <= L
     - The drop is cancelled and N held, dwell restarts
   * - 6
     - not dropping, N < P, and either A > N x ``add_level``, D, or cycle
       start and N < L
     - N = P with D, otherwise N = min(P, max(N + 1, M)), dwell restarts
   * - 7
     - cycle start, dropping, and the leaving phase is ready
     - N = N - 1, dropping cleared, dwell restarts
   * - 8
     - cycle start, not dropping, N > L, I_p < (N - 1) x ``drop_level``
       and the dwell has passed
     - dropping set, the time-out count starts
   * - 9
     - otherwise
     - N held

Adds use the predicted total A rather than the filter, because the filter
lags a load ramp of 2 A/us by about 40 A, and in any clock rather than at
a cycle start, because at one active phase a new sample comes once per
switching cycle (1.333 us, 20 A of a 15 A/us ramp). M is the smallest
count from 1 to 8 with A <= M x ``add_level``, and 8 if there is none, so
an add brings the count at once to where no active phase is expected to
carry more than ``add_level``. For example, at N = 1 with phase 0 sampled
at 112 (14 A) after 30 (3.75 A) in its previous cycle, r_0 = 82, E = 74
and A = 260, so with the reset level of 96 M is 3, and for a strobe in
clock t N is 3 from clock t + 4. The added phases hold
c_k = r_k = 0 until their first samples, so A does not rise with N and
the same sample cannot add twice. Under the floor alone (A not above
N x ``add_level``) M is at most N and the count rises by one. Drops use
the filtered I_p. The products use N and the settings
of the same clock.

The demand adds every populated phase at once. A demand above the level
means that the load rises faster than the samples of the active phases can
follow, and every added phase starts from 0 A while the phases that were
active keep what they carry, so the added phases need every cycle of
head start that they can get. For example, at VID 970 (0.606 V) F is
(970 x 27962) >> 16 = 413, and D rises once y >> 8 reaches 670. A ramp slow
enough that the loop asks less than 2.5 A/us of each active phase leaves
D low and is added by A alone. The levels are per
phase: a phase is added when the active phases carry more than
``add_level`` each, and one is dropped when the phases that stay would
carry less than ``drop_level`` each. The gap between the two is the
hysteresis, so ``drop_level`` must be below ``add_level``.

The floor L is the smallest count that drops reach. Rule 8 starts a drop
only while N > L, and the phase that leaves takes N to N - 1 >= L. When
``phase.min_active`` is written above the active count, rule 6 raises N
by one at every cycle start, with no dwell and whatever the load, until
N = L. A drop in progress when N <= L is cancelled at the next cycle start
(rule 5), so a drop never takes N below the floor that is in force when
the phase leaves. A floor at or above P keeps N at P in ON. A floor
lowered below N changes nothing by itself. Drops then resume under rule 8,
and because a setting write does not restart the dwell, the first of them
can start at the next cycle start when the dwell has already passed. For
example, with P = 8, N = 2 and the floor written from 1 to 4 in clock t,
the register file presents it in clock t + 2, N becomes 3 at the first cycle start after that and 4 at the
next one, and the dwell restarts at both.

The ``active_count_o`` output is N in ON with ``phase.enable`` 1, and
``dpwm.populated`` in the same clock otherwise, so outside ON the DPWM
sees exactly what a build without phase management gives it.

The dwell count is set to 0 in every clock in which the dwell restarts, and
otherwise counts one up (saturating at 65535) in every cycle-start clock.
The dwell has passed in a cycle-start clock when the count including that
cycle start (the registered count plus 1) is at least
``phase.dwell_cycles``. For example, after a count change at a cycle start
C0 with ``dwell_cycles`` = 3, the earliest drop can start at C3. While
``freeze_i`` is high the dwell restarts every clock, so it starts afresh at
every exit from fast mode or lockout.

The leaving phase is N - 1. It is *ready* in a cycle-start clock when a
strobe of that phase with a code from 1 to ``zero_level`` - 1 came in an
earlier clock while dropping was set, or when the number of cycle starts since
the drop started (counting this one and not the start) is at least
``drop_timeout_cycles``. A time-out of 0 or 1 ends the drop at the first
cycle start after it begins, and a time-out lowered during a drop below
the count already reached ends it at the next cycle start. The count
saturates at 255. The phase is then removed at that cycle start and
the DPWM finishes its pulse and tri-states it at its own next cycle start.

Phases are added in any clock by the add level (at a cycle start when
only the floor calls for them), and the DPWM starts each of them at its
own first cycle start under the new offsets (see Multiphase DPWM). An
add can take several phases at once with no dwell, drops take at most
one per dwell, and there is never a drop and an add in the same clock. ``set_all_i`` is high in every clock in which
the fast response is in STEP, so every populated phase is active from the
clock after STEP begins and stays active afterwards until a drop takes it
out. ``vid_rise_i`` is the reference generator's ``vid_rise_o``, so
every populated phase is active from the clock after a VID rise starts
until it ends, and the dwell starts afresh when it ends (see VID rise).
The charging current of a rise is then shared by every phase, and a load
step during the rise finds them all carrying it (design review row AU).
The cost at light load is one dwell at the populated count and the drops
back after it, about 7 ms from eight phases back to one with the reset
dwell, and a slow rise keeps every phase for all of its length (at a rate
of 1, a rise of 320 codes takes 55 ms). The rule keys on the rise and not
on its charging current, because the block does not know the output
capacitance. A VID slew down
keeps the count, because at u = 0 every added phase would sink current
instead. ``freeze_i`` is high while a fast mode or a lockout is active. Until
the fast-response sequencer is built both are held low.

The ``dropping`` output is the flag. ``status_o.active`` is the active count
output and ``status_o.dropping`` the flag. In the
``PHASE_MGMT = 0`` build the phase manager is not built, N is
``dpwm.populated`` in every clock and ``dropping`` is 0.

Default levels
~~~~~~~~~~~~~~

The reset values aim at a GPU rail with its efficiency peak near 10 to 15
A per phase: ``add_level`` 96 (12 A) and ``drop_level`` 64 (8 A). That
gives these total currents (filtered):

.. list-table::
   :header-rows: 1

   * - N
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
   * - add above (A)
     - 12
     - 24
     - 36
     - 48
     - 60
     - 72
     - 84
     - none
   * - drop below (A)
     - none
     - 8
     - 16
     - 24
     - 32
     - 40
     - 48
     - 56

So at 120 A all eight phases stay on, and at 5 A the rail sheds down to
one phase, one phase per dwell (750 cycles, 1 ms) plus its steering time.
With fast mode enabled, a load ramp from one or two phases of more than
about 2.5 A/us per active phase raises the demand and adds every
populated phase, long before the next sample of the active phases. A
slower ramp is added by the samples. The first sample whose predicted
total is above 12 A per active phase adds as many phases as that total
needs at 12 A each, and each further add follows in the same way as the
next samples arrive. The added phases start from 0 A, and the share term
of the balance (see Share term) moves the surplus of the phases that were
already active to them within a few cycles. A single phase must be stable with the
compensator in force (see Compensator). Software that runs a compensator
which is not stable at low counts can raise ``phase.min_active``.

Settings
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - Setting
     - Reset value
     - Meaning
   * - ``balance.enable``
     - 1
     - Trims run. At 0 every accumulator is held at 0.
   * - ``balance.gain_shift``
     - 10
     - g, step per pass (S - N I_k) x 2^-(g + 4) duty LSB
   * - ``balance.trim_limit``
     - 64
     - T, trim bound in duty LSB (plus or minus), 0 to 511
   * - ``load_line.enable``
     - 0
     - AVP offset applied
   * - ``load_line.resistance``
     - 64
     - Load-line resistance, mOhm with 6 fraction bits (1 mOhm)
   * - ``load_line.filter_shift``
     - 9
     - Filter time constant 2^f switching cycles
   * - ``load_line.hysteresis``
     - 4
     - h, the offset moves once the filtered value is more than
       1/2 + h/16 codes from it
   * - ``phase.enable``
     - 1
     - Phase management runs. At 0 N is ``dpwm.populated``.
   * - ``phase.add_level``
     - 96
     - Per-phase add level, current codes (12 A)
   * - ``phase.drop_level``
     - 64
     - Per-phase drop level, current codes (8 A)
   * - ``phase.dwell_cycles``
     - 750
     - Switching cycles between count changes before a drop (1 ms)
   * - ``phase.drop_timeout_cycles``
     - 255
     - Switching cycles a drop may steer before the phase is removed
       anyway (340 us)
   * - ``phase.zero_level``
     - 8
     - A sample of the leaving phase from 1 to this value minus 1 (under
       1 A) ends the drop
   * - ``phase.min_active``
     - 1
     - Fewest active phases that drops reach, 1 to 8 (a write of 0 is
       refused). The floor is the smaller of this value and
       ``dpwm.populated``.

Settings take effect in the clock named in each rule, and no setting
write resets any state except through those rules (``enable`` low clears
the trims and returns N to ``dpwm.populated``). A reset clears every
accumulator, trim, share term, latest code, rise, filter, demand, total
and count, sets w to 8, N to 8 and dropping to 0. For the rules that compare
N with N of the previous clock, N before the first clock after reset is
8. The active count follows ``dpwm.populated`` from the
first clock after reset because the state is then OFF.

Phase manager ports
~~~~~~~~~~~~~~~~~~~

``bvr_phase_mgr`` has its own testbench, which drives these ports.

.. list-table::
   :header-rows: 1
   :widths: 24 8 18 50

   * - Port
     - Dir
     - Type
     - Use
   * - ``clk_i``, ``rst_ni``
     - in
     - logic
     - Clock and active-low reset
   * - ``cfg_i``
     - in
     - ``phase_cfg_t``
     - Settings
   * - ``populated_i``
     - in
     - ``phase_count_t``
     - ``dpwm.populated``
   * - ``seq_state_i``
     - in
     - ``seq_state_e``
     - Sequencer state
   * - ``cycle_start_i``
     - in
     - logic
     - Master cycle start
   * - ``total_valid_i``, ``total_i``
     - in
     - logic, ``isense_sum_t``
     - Total strobe from the balance
   * - ``isense_valid_i``, ``isense_data_i``
     - in
     - ``phase_mask_t``, ``isense_array_t``
     - Current sample strobes and codes
   * - ``set_all_i``
     - in
     - logic
     - STEP in progress
   * - ``freeze_i``
     - in
     - logic
     - Fast mode or lockout in progress
   * - ``vid_rise_i``
     - in
     - logic
     - VID slew up in progress, from the reference generator
   * - ``duty_valid_i``, ``duty_i``
     - in
     - logic, ``duty_t``
     - Duty command strobe and u, from the compensator
   * - ``vref_i``
     - in
     - ``vref_t``
     - Reference code, from the reference generator
   * - ``kff_i``
     - in
     - ``coef_t``
     - ``comp.kff``
   * - ``fast_enable_i``
     - in
     - logic
     - ``fast.enable``
   * - ``active_count_o``
     - out
     - ``phase_count_t``
     - N
   * - ``dropping_o``
     - out
     - logic
     - Drop in progress, the leaving phase is N - 1
   * - ``status_o``
     - out
     - ``phase_status_t``
     - N and the dropping flag

Observation points
~~~~~~~~~~~~~~~~~~

These signals join the list of observation points. They exist in every
build.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Signal
     - Meaning
   * - ``u_current_balance.isense_latest_o``
     - Latest code per phase
   * - ``u_current_balance.total_o``, ``total_valid_o``
     - Snapshot total and its strobe
   * - ``u_current_balance.trims_o``
     - Trim per phase, duty LSB
   * - ``u_current_balance.dropping_i``
     - Drop in progress
   * - ``u_load_line.avp_offset_o``
     - AVP offset to the reference generator
   * - ``u_dpwm.active_count_i``
     - Active count N
