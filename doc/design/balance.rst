Current balance, load line and phase manager
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These three units sit on the current-sample side of the block.
``bvr_current_balance`` turns the per-phase samples into a total and into
one duty trim per phase, ``bvr_load_line`` turns the total into the AVP
offset, and ``bvr_phase_mgr`` turns the total into the active phase count.
Everything here moves once per switching cycle, so depth costs us only
latency, and we spend it freely to keep one multiply or one wide add per
stage.

Ports
^^^^^

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Port
     - Dir
     - Use
   * - ``cfg_i``
     - in
     - ``balance_cfg_t`` (balance) or ``load_line_cfg_t`` (load line)
   * - ``seq_state_i``
     - in
     - Sequencer state, passes run in ON and trims hold in SOFT_STOP
   * - ``cycle_start_i``
     - in
     - Master cycle start from the DPWM
   * - ``isense_valid_i``, ``isense_data_i``
     - in
     - Current sample strobes and codes from the pins
   * - ``driven_i``
     - in
     - ``pwm_oe_o`` of each phase, clears its latest code when low
   * - ``active_count_i``, ``dropping_i``
     - in
     - From the phase manager (or the populated count and 0)
   * - ``freeze_i``
     - in
     - STEP or RELEASE in progress (``hold_o`` of the sequencer), no pass
       starts and the next pass writes no share term
   * - ``isense_latest_o``
     - out
     - Latest code per phase, for telemetry
   * - ``total_o``, ``total_valid_o``
     - out
     - Snapshot total, one strobe per cycle, to the load line, the phase
       manager and telemetry
   * - ``trims_o``
     - out
     - Trim per phase to the DPWM
   * - ``total_valid_i``, ``total_i``
     - in
     - Load line input
   * - ``avp_offset_o``
     - out
     - AVP offset to the reference generator

The phase manager's ports are in the specification.

Current balance
^^^^^^^^^^^^^^^

The balance keeps the latest code of every phase in ``latest_q``, cleared
while the phase is not driven, exactly as the protection unit does. At each
master cycle start it copies the codes of the active phases into
``snap_q`` and captures the pass settings (count, gain shift, trim limit,
boost, leave weight), so a pass never mixes two cycles' inputs or
settings. A step counter ``step_q`` then runs the pass. The total still
comes from a three-stage adder tree, because the load line, the phase
manager and telemetry want it early, but everything per phase goes
through one datapath that serves one phase per clock:

.. list-table::
   :header-rows: 1
   :widths: 16 42 42

   * - Clock
     - Total and per-pass terms
     - Per phase k
   * - t
     - Snapshot into ``snap_q``
     -
   * - t + 1 to t + 3
     - Pair sums, quad sums, total S
     - Sum A of the accumulators, phase k in clock t + 1 + k
   * - t + 4
     - ``total_valid_o``, w S into ``leave_term_q``
     -
   * - t + 5
     - w S + 8 W into ``empty_term_q``
     -
   * - t + 9
     - (A >>> 19) x R_N into ``mean_q``
     - Share error of phase k, and the running sum X_k, in clock t + 9 + k
   * - t + 10 to t + 17
     -
     - Shift by h_k and subtract the mean, and X_k x R_N, in clock
       t + 10 + k
   * - t + 11 to t + 18
     -
     - Add to accumulator k and saturate, and round X_k x R_N and
       write its step from phase k - 1 as q_k, in clock t + 11 + k
   * - t + 19
     - Round the accumulators, add the share terms and saturate into
       ``trim_q``
     -

The trims then reach the DPWM at t + 20. The earliest sampling point after
a cycle start belongs to phase 1 at eight phases (clock t + 60), so every
phase takes the trims of the pass of its own cycle.

Each accumulator is written in place in its own clock, so the register
that feeds ``trims_o`` holds from t + 12 to t + 19 and every trim still
moves in one clock. One read port serves both the mean sum (clocks t + 1
to t + 8) and the write (clocks t + 11 to t + 18). This only works if the
accumulators cannot change while a pass is in flight, so a clear of every
accumulator cancels the pass, as a count change does.
Outside the block the difference cannot be seen, because a clear comes
from a state or enable change that lasts far longer than a pass. The
cycle starts come 512 clocks apart, so a pass always ends long before the
next one starts, and ``a_pass_alone`` and ``a_pass_ends`` check it.

A pass starts at every cycle start in ON unless ``freeze_i`` is high, and
the top level drives ``freeze_i`` from the sequencer's ``hold_o`` rather
than from its ``freeze_o``. So the trims run through the lockouts and hold
only while STEP or RELEASE drives the pins. Under load steps at 1 MHz a
fast mode or its lockout covers almost every cycle start, and trims held
through the lockouts would take almost no pass, although they are the only
closed loop on the phase currents. The phase manager keeps ``freeze_o``.

The per-phase datapath is one 7 x 8 multiply and a 16-bit subtract for
the share error, one variable left shift and a 36-bit subtract, and one
37-bit add with the clamp against the trim limit, each in its own stage.
The eight phases share that one copy in turn.

The reason for the weighted form is R4 of the design review. Any error
that uses a truncated or reciprocal-scaled mean current sums to a small
nonzero value every cycle, the compensator hides the common mode, and all
trims walk to the limit together. With w_k S - W I_k the errors are exact
integers that sum to zero for any weights, so that cannot happen. The
mean removal is there for the two things that do break the sum, the clamp
and the drop boost. It uses a 16-bit slice of the 35-bit sum and the
reciprocal table, so it leaves up to about 1/8 duty LSB of common mode
behind, which does not accumulate because the next pass removes the mean
again.

The accumulators carry 22 fraction bits, so the smallest step (gain shift
15) is 2^-22 duty LSB and every shift is a left shift, which keeps the
increments exact. The reset gain shift of 10 gives (S - N I_k) x 2^-14
duty LSB per cycle. One duty LSB is 12 V / 8192 = 1.465 mV, which
through the 0.5 mOhm DCR of the reference plant is 2.93 A, and the phase
current answers a trim with the L/R time constant of 300 us (225
cycles). The balance is an integrator around that lag, and its gain
grows with N - 1. A shift of 12 would give a damping of 0.67 at N = 8,
but at two to four phases the ripple that aliases into u at each phase's
sampling point leaves static offsets of several amperes, and at that
shift they take thousands of cycles to clear at 5 A. So we took 10, which gives about 0.33 at N = 8 by calculation and clears
those offsets within a dwell.

Every accumulator is cleared when the active count changes, and a pass
in flight then writes nothing. What the trims learn is partly the ripple
in u that each phase samples at its own carrier position, and those
positions move with N. Re-centring the remaining trims instead would
keep, after a drop from three to two phases, trims of about 3 and -3 duty
LSB from the three-phase interleave, where two phases need about 0. One
of the two phases would then sink current for hundreds of cycles, which
the sense reads as 0 A, so the total would read high.

The share term rides along the same serial datapath, with a 4 x 8
multiply for N I_k and an add into the running sum, a 16 x 17 multiply by
R_N, and the rounding, the step from the previous phase and the clamp in
the write clock. It costs one multiplier, one flag, the running sum, the
previous rounded sum and eight 10-bit registers. We round the running sum
rather than each term so that the terms of a pass sum to zero. Rounded
one by one they can all round the same way (at eight phases with
S = 4 m + 2 every term is half an LSB high), and with the 5/8 LSB that
the rounded accumulators can leave, the mean of the trims could reach
1.125 duty LSB, past the 1 LSB that Phase current band lets a test
expect.

We chose a proportional term rather than a larger integral
step because the trim to current path is already an integrator with one
to two cycles of delay. An integral term fast enough to move 20 A within
the overcurrent debounce rings, while the proportional term at
2 (S / N - I_k) gives a loop gain of 0.21 per cycle at every N, which
keeps the poles within a radius of 0.73 for a delay of two cycles (0.70
for one). A higher gain cannot lower the peak phase current of the ramps
from one phase, because that peak comes before the first pass after the
add, so we keep the better damped value. Dividing by N through R_N keeps
the gain the same at every count, where S - N I_k alone would give 0.10
at N = 2 and 0.42 at N = 8.

Adds are not the only reason for the term. A load locked to the carrier
drives a walk of the phase currents through the duty of each interleave
slot, and the integral alone is far too slow to hold it. With fast mode
off at eight phases such a load latched a per-phase overcurrent. So every
pass writes the term, with two exceptions. ``fast_seen_q`` is set in
every clock with ``freeze_i`` high and cleared at each cycle start, and
the pass captures ``!dropping_i && !fast_seen_q`` into ``pass_share_q``
at its cycle start. A pass with ``pass_share_q`` low writes 0 into every
q_k that it writes. We leave out the pass after a STEP or RELEASE because
its samples show what the fast mode did to each phase. A full-gain answer
to them drove single phases to the sense limit at four phases under
locked loads, and the DPWM's on-time credit already pays back what a fast
mode leaves. A pass that starts while dropping writes 0 too, so the term
never fights the drop steering.

The trim is the accumulator rounded to nearest, not its integer part. With
a floor, two large samples on one phase push its accumulator a few
hundredths of an LSB negative, the trim becomes -1, and at 20 A the phase
loses most of its 2.5 A (with truncation the top-level per-phase
overcurrent test would fail this way). Rounding keeps small accumulators at a trim of 0.

The leave weight ``weight_q`` only matters for phase N - 1. It steps down
by one per pass while the phase manager drops that phase and up by one
otherwise, and any count change resets it to 8. So eight passes after a
drop starts, the leaving phase aims at zero current and the others at
S / (N - 1). Its increment is also shifted four places further while
dropping, because the normal gain needs thousands of cycles to empty a
phase. For example, a leaving phase carrying 6 A (48 codes) at N = 6 with
w = 0 has e = -40 x 48 = -1920, and with the boost its trim moves by 1920 x
2^9 / 2^22, about 0.23 duty LSB, per cycle instead of 0.015. The loop
rings at that gain. A ring below zero is the hazard, because the sense
clamps a negative current to a code of 0. So a code of 0 never ends a
drop, and while dropping the balance counts it as -1 A and steers the
phase back up.

Load line
^^^^^^^^^

The load line is a four-stage pipeline behind each total strobe: the
filter difference, the filter add, the multiply by the resistance and the
multiply by the constant 52429, followed by the output register with its
hysteresis. The filter state keeps 15 fraction bits so that shifts up to 15
still move it. The conversion from current code times resistance to
reference codes is a division by 320, which we do as a shift by 7 and a
multiply by 52429 / 2^21 (1/40 to within 4 ppm). The slice after the shift
is at most 65248, so the second multiply stays 16 x 16.

The hysteresis works on the offset before rounding (four fraction bits)
rather than on the rounded code. With a one-code hysteresis on the
rounded code, the code can stop 1.5 codes short of the offset after a
ramp, which alone uses up the 1 LSB of target 2. On the unrounded offset
the held code is never more than 1/2 + h/16 from it, 0.75 code at the
reset value (0.825 code from the exact offset once the floors of v are
counted), and noise moves it only when it carries the offset further
than that. The last
stage tests the offset against the held code plus the band, the held
code minus the band and the 511-code ceiling as three sums side by side,
each a carry chain of 17 bits, and picks the rounded offset or 511.

The filter shift resets to 9 (512 cycles, 683 us). The hysteresis alone
holds the code only near a code centre. With sense noise of plus or minus
4 codes on every sample of eight phases and R = 64, the filtered offset
keeps 0.13 code of noise at f = 6, and with its mean half a code from the
held code the nearer band edge is only 1.9 standard deviations away, so
``vref_o`` would move several hundred times a second. At f = 9 the noise is
0.046 code and the edge 5.5 standard deviations away. The hysteresis still
lets the code come to rest up to 0.75 code from the mean after a load
change, and from there noise can move it once more, to the nearest code,
after which it holds. We paid for the quiet offset with a slower one
(4.1 ms instead of 0.5 ms to within a quarter code after a 96-code change),
which the fast response and the linear loop do not notice, and the
target-2 tests simply wait longer. Widening h instead would
have cost static error that target 2 can't spare.

The output register is cleared whenever the enable is low, and the filter
keeps running, so enabling the load line gives a settled offset at the
next total strobe. Slewing of the offset belongs to the reference
generator, whose own integer hysteresis resets to 0.

Phase manager
^^^^^^^^^^^^^

The phase manager has its own filter of the total with a fixed shift of 4
(16 cycles, about 21 us). It is much faster than the load-line filter, and
the levels, the dwell and the drop time-out keep it from chattering. The
rules run every clock in one priority chain:

1. ``set_all_i``, ``vid_rise_i``, outside ON, or a populated count below
   N: N takes the populated count.
2. ``freeze_i``: N holds, a drop in progress is cancelled and the dwell
   restarts.
3. In any clock, the cancel of a drop and an add by the add level. At a
   cycle start also the cancel of a drop and an add by the floor, then
   the end of a drop, then the start of a drop.

The levels are per phase, so the thresholds are N x ``add_level`` and
(N - 1) x ``drop_level``. Both are 4 x 11-bit products that we compute
combinationally from registers, next to the compare of the registered
prediction, so the path is one product and one 15-bit compare. The
output mux hands the DPWM the populated count directly outside ON, which
keeps OFF, soft start and soft stop exactly as in the build without phase
management.

Adds compare a predicted total rather than the filtered one, because the
filter lags a 2 A/us ramp by about 40 A, which at four phases is enough to
reach the per-phase overcurrent level. The unit keeps its own copy of the
latest code of every active phase and its rise since the previous sample,
and sums both over the active phases in one clock (two 8-input adder
trees of 11 and 13 bits). The prediction L + 2 max(E, 0) is formed in the
next clock and registered, and the levels compare it in the clock after
that, so an add follows a strobe by four clocks. Twice the rise looks two
samples ahead, which is when an added phase has started at its own cycle
start and been sampled once. A larger factor would add phases on slow
load moves at one phase that must stay off. At six times the rise, a
change of 2 A/us at one phase and 2 A (21 codes a cycle) already predicts
more than the add level. The 8 codes that each phase's rise loses keep
sense noise of plus or minus 4 codes out of the prediction entirely, so a steady load adds exactly as it did on the
latest total. The adds come in any clock, because the DPWM already takes
a count change at any clock for the set-all and starts each added phase
at its own next cycle start, and the compensator's gain shift follows a
rise at once. Drops stay at cycle starts. An add takes the count at once
to the smallest M that carries the prediction at ``add_level`` per phase
(at least N + 1, at most the populated count), with no dwell, because
one add per cycle start falls behind a slow ramp from one phase (design
review row AD). M comes from seven compares of the prediction against N x
``add_level``, formed combinationally next to the levels. A GPU load rises much faster
than the dwell, and the STEP path covers real steps anyway by setting
every populated phase at once. A drop needs the dwell since the
last count change and then steers first. It ends at the first sample of
the leaving phase from 1 to ``zero_level`` - 1 (under 1 A) or at the
time-out. At the
default levels the leaving phase carries at most 8 A when the drop starts,
so even a time-out dumps little current into the output.

The samples alone are too late at one and two phases. At one phase a
sample comes once per switching cycle, a ramp of 15 A/us moves 20 A
between two samples, and the first sample after the ramp starts may see
only a sliver of it. Then the add waits for the second sample, when phase
0 already carries about 31 A, and the added phases start from 0 A while
the load keeps rising. Swept over 16 start positions at VID 970, ramps of
15.6 and 20 A/us to 118 A drove phase 0 to samples of 255 and 252. The
duty command shows a ramp much sooner, because the compensator, with the
gain shift of one phase, raises u within a few updates. So we filter u
with a shift of 2 (about four updates) and compare it with the
feedforward duty (vref kff) >> 16, the product that the compensator
forms for the soft-start preload. The 11 x 16 product has a stage of its
own, registered next to the filtered u, and the 14-bit compare follows in
the next stage, so the demand reaches the rules two clocks after the
values it comes from. The level of 256 duty LSB is 1.6 to 1.9 times the
largest excursion of the filtered u that we measured at steady load with
one and two active phases (138 and 164 duty LSB at 1.2 V). A demand takes
the count straight to the populated count, as a STEP does. Phases that
start from 0 A under a rising load need every cycle of head start, and
adding in smaller steps would cost a sample each time.

Two cases raise u without a load that needs more phases. At the end of a
VID slew down the loop brings the phase currents back from the negative
current that discharged the capacitors (about 30 A out of the capacitor
at the reset slew rate), and a demand there would add every phase at a
light load. So a 12-bit down counter, reloaded
whenever vref is below its value of the previous clock, holds the demand
for 4096 clocks after every fall of the reference. The other case is a
step with fast mode disabled at run time. The demand would act as a
second fast response there, and target 3 compares fast mode with the
loop that has none, so ``fast.enable`` gates the demand too.

With the defaults a rail at 5 A sheds one phase per dwell from eight down
to one, and at 120 A all eight stay on. The floor is
min(``phase.min_active``, populated), a 4-bit compare that we form
combinationally next to the levels. Clamping to the populated count in the
unit, rather than refusing a floor above it in the register file, lets
software program the floor once and move the populated count freely. The
floor acts on both sides. It gates the start of a drop (N above the floor),
cancels a drop in progress once N is at or below it, and raises N by one
per cycle start while N is below it. The cancel sits ahead of the drop's
end in the chain, so a floor raised in the cycle in which the leaving phase
becomes ready still keeps the phase.

During a VID rise, rule 1 keeps every populated phase active, so the
charging current of the output capacitance is shared by all of them and a
load step during the rise finds them all carrying it (design review row
AU). ``vid_rise_i`` is the registered ``vid_rise_o`` of the reference
generator, wired straight across in the top level, and it joins
``set_all_i`` at the head of the chain, so it costs one more input on an
OR. Like the set-all, it cancels a drop in progress and restarts the
dwell in every clock in which it is high, so the dwell starts afresh when
the rise ends. The count follows in the clock after ``vid_rise_o`` rises,
which is t + 4 for a VID setting of clock t. A rise from one phase of
eight therefore takes the count to eight in the middle of a carrier cycle,
the added phases start at their own first cycle starts under the
eight-phase offsets, and the compensator's gain shift follows in the next
clock (see the compensator). ``a_vid_rise`` checks that the count is the
populated count, with no drop, in the clock after every clock with
``vid_rise_i`` high. A VID slew down and AVP moves leave the count alone,
because at u = 0 every added phase would sink current.

The default floor of one relies on a compensator that is stable at every
active count, although a single phase has eight times the inductance of
the design point (see the compensator section). ``MinActivePhases`` in
``bvr_pkg`` is only the lowest legal floor. A board whose compensator is not stable at low counts keeps its
rail there by writing a higher floor.

Verification
^^^^^^^^^^^^

``dv/unit/current_balance`` runs both the balance and the load line against a
cycle model written from the specification. It compares every latest
code, trim, total strobe and AVP offset at the ports on every clock. The
testbench moves the write clock of each pass in the model to the latency
of the specification and drops the model's passes in flight at a clear,
as the specification says. Its cycles are at least 24 clocks long, so that
one pass ends before the next cycle start. The ``share_*`` tests after
``share_counts`` run at gain shift 15, where a few dozen passes keep every
accumulator within half a duty LSB, so the trims there show the share
terms alone and are checked against the formula as well as the model.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - What it shows
   * - ``trims_fixed``
     - A fixed imbalance at gain shift 2 drives trims to the limit
   * - ``trims_random``, ``trims_random_seed7``
     - About 130,000 clocks of random samples, counts, drops, freezes,
       driven masks, states, enables, gain shifts and limits, with
       saturation, the drop boost and a nonzero mean removal reached
   * - ``drop_weight``
     - A drop at N = 5 ramps the leave weight down and back to 8
   * - ``reset_mid``
     - Reset in the middle of a pass, every output cleared, and the
       model restarted from reset
   * - ``clear_in_pass``
     - A clear of one clock at 1, 5, 12 and 18 clocks into a pass, by the
       enable and by the state, cancels the pass
   * - ``share_counts``
     - Trims after one and two passes at N = 3, 5, 6 and 7 against the
       share error and the share term worked by hand, and a jump from
       three phases to eight and back that cancels the pass in flight,
       with the five new phases still at 0 A in the first pass after the
       jump
   * - ``share_every_pass``
     - The share term of 40 passes in a row at N = 4, and the largest
       term (446 duty LSB) with one phase at 255 of eight
   * - ``share_after_fast``
     - One clock of STEP or RELEASE in clock 0, 1, 12 or 23 of the cycle
       before a pass gives q_k = 0, a fast mode across a cycle start
       holds the terms and zeroes the next pass, and the following clean
       pass writes the term again
   * - ``share_dropping``
     - q_k = 0 while dropping, with ``dropping`` read in the cycle-start
       clock alone
   * - ``share_after_rise``
     - Terms cleared at a rise, the first pass at the new count with the
       added phases at 0 A, 40 passes after it, a fall, and a rise in a
       cycle-start clock
   * - ``share_random``
     - Random clocks of STEP or RELEASE, drops, counts and gain shifts
       against the model, with passes that write the term and passes
       after a fast mode reached
   * - ``load_line_random``
     - Random totals, resistances, filter shifts and enables
   * - ``load_line_example``
     - 100 A at 1 mOhm gives code 160

Saturation is asserted on every accumulator of the three units, next to
the logic. Every accumulator write stays inside the limit of its pass
(``a_write_saturates``), the accumulators stay inside the 511 duty LSB
bound (``a_acc_in_range``) and are zero after a count change
(``a_count_change_clears``). Both filters of
the total stay below 2040 codes (``a_filter_in_range`` in the load line
and the phase manager), the held AVP code does not move inside its band
(``a_held_in_band``), and the dwell and drop time-out counts only rise
between restarts (``a_dwell_saturates``, ``a_timeout_saturates``). The
balance's mean sum and share errors are exact by their widths and need no
check.

The phase manager has its own testbench on the verification side, written
from the specification. The floor is exercised by ``phase_mgr/shed_to_one``
(two phases to one and back up under a rising load),
``phase_mgr/min_active`` (a floor written above and below the count, during
a drop, above the populated count and during a freeze) and
``phase_mgr/random_floor``. Rule 1 under a VID rise is exercised by
``phase_mgr/vid_rise`` (a rise into a drop in progress, held over twelve
cycle starts with no load, the first drop at the dwell-th cycle start
after it, a one-clock rise in a cycle-start clock, and rises during a
freeze and above the populated count), ``phase_mgr/vid_rise_floor`` (rises
from the floor and back down to it, a rise in the cycle-start clock of an
add to a raised floor, a floor above the populated count and a floor of
one) and ``phase_mgr/random_rise`` (random rises of any length at any
clock, with random floors). The demand is exercised by
``phase_mgr/demand_add`` (a filter settled exactly at the level, one strobe
past it and the add four clocks later, and an add bounded by four
populated phases), ``phase_mgr/demand_hold`` (a freeze, a higher
reference, kff and fast mode disabled), ``phase_mgr/demand_drop`` (a drop
cancelled by the demand and the add in the next clock) and
``phase_mgr/demand_fall`` (the 4096-clock hold after a fall of the
reference, and a fall in the clock that raises the demand). Besides the
comparison with the model in every clock, they check the count at the
clocks that a demand flag of the testbench, formed from the
specification, predicts. The testbench model takes a VID rise as it
takes a set-all. At the top level, top/vid_rise_shed, top/vid_fall_shed
and top/avp_move_shed run a rise, a slew down and AVP moves from one
active phase. The testbench dispatches its tests in groups,
each in a process of its own, so that no generated C++ file grows past a
few megabytes. The top-level tests run with the balance and the
phase manager at their reset values, and the PWM pulse check there adds
each phase's trim and skips the cycles around an active count change.
