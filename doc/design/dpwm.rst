Multiphase DPWM
~~~~~~~~~~~~~~~

``bvr_dpwm`` holds the master carrier, the ripple canceller
(``bvr_dpwm_ripple``, instance ``u_ripple``), the duty register and the
offset lookup, and hands everything else to eight ``bvr_dpwm_channel``
instances (``g_channel[k].u_channel``). A channel is self-contained. It has
its own phase counter, its own four-stage pipeline that computes the
on-count of the next cycle, and its own pin flops, so the only shared logic
is a 9-bit counter, the canceller, a 13-bit register and a row select of a
constant table.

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
     - ``ton_min``, ``toff_min``, ``dither_en``, ``populated`` (``dpwm_cfg_t``)
   * - ``duty_valid_i``, ``duty_i``
     - in
     - Compensator output u, unsigned 9.4
   * - ``trim_i``
     - in
     - Signed balance trim per phase, duty LSB
   * - ``active_count_i``
     - in
     - Number of active phases N, 0 to 8
   * - ``mode_i``
     - in
     - LINEAR, STEP or RELEASE from the fast-response sequencer
   * - ``switching_i``
     - in
     - The sequencer lets the phases switch
   * - ``fault_i``, ``hold_low_i``
     - in
     - Fault latched, and OV hold from the protection unit
   * - ``pwm_o``, ``pwm_oe_o``
     - out
     - Pin level and drive enable per phase, from flops
   * - ``cycle_start_o``
     - out
     - Carrier at 0, registered
   * - ``phase_start_o``
     - out
     - Per phase, the clock in which it starts a cycle that it drives
   * - ``driven_o``
     - out
     - Same as ``pwm_oe_o``, for the protection unit

Carrier, duty register and offsets
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The carrier is a 9-bit counter that wraps on its own. ``cycle_start_o`` is
a flop loaded with ``carrier_d == 0``, and it resets high because the
carrier is 0 in the first clock after reset.

The duty register takes every ``duty_valid_i`` strobe and holds u', the
canceller's output. The channels read its next value (``duty_d``) rather
than the flop, so a strobe that lands exactly on a sampling point is used.
This costs the canceller's subtract and one mux in front of the first
pipeline adder.

The active count selects a row of ``PhaseOffsetTable`` with one equality
compare per row, so a count of 0 or above 8 just gives all-zero offsets and
never indexes outside the table. The same count gives the active mask
(k < N) and ``cfg_i.populated`` gives the populated mask.

Ripple canceller
^^^^^^^^^^^^^^^^

``bvr_dpwm_ripple`` sits between ``duty_i`` and the duty register. It keeps
the eight slot estimates, their sum, the slot expected for the next strobe
and the seeded flag, and it holds the correction c of the expected slot
ready in ``correction_q``. A strobe clock therefore does only this:

.. code-block:: text

   u' = sat(u - correction_q, 0, 8191)   if seeded, engaged, N steady and slot = expected
      = u                                otherwise

The subtract is 15 bits and the saturation a compare on the sign and the
top bits, so the path from ``duty_i`` through the canceller, the duty mux
and the channel's trim add and saturation (``level_sum``) into
``level_q`` holds two 15-bit adds, two saturations and four muxes (the
fourth is the pair average's, below). The engagement decode
(``switching_i`` and N of at least 2, N equal to ``count_q``) and the
3-bit slot compare run beside the subtract and only steer the canceller's
output mux.

Everything else runs behind the strobe, T being the strobe clock.

.. list-table::
   :header-rows: 1
   :widths: 12 58 30

   * - Clock
     - Work
     - Registers loaded
   * - T
     - u', reseed or learn decision, expected slot = s + 1
     - ``sample_q``, ``eight_q``, ``strobe_slot_q``, ``expected_q``,
       ``seeded_q``, ``reseed_q``, ``learn_q[0]``
   * - T + 1
     - Reseed: every estimate to 256 u, the sum to 2048 u. Learn:
       (E_s + 8) >> 4 at eight phases, (E_s + 2) >> 2 below
     - ``estimate_q``, ``sum_q`` or ``shrink_q``
   * - T + 2
     - 16 u or 64 u less ``shrink_q`` (20 bits signed)
     - ``step_q``
   * - T + 3
     - E_s and F both add ``step_q``
     - ``estimate_q[s]``, ``sum_q``
   * - T + 4
     - Estimate of the expected slot
     - ``next_estimate_q``
   * - T + 5
     - 8 E - F + 1024 (25 bits signed)
     - ``deviation_q``
   * - T + 6
     - Shift by 11 and clamp to -1024 to 1023
     - ``correction_q``

The last three stages run every clock from the held state, so the
correction is in place from T + 7, one clock inside the eight that the
specification allows. The pair average's ``pair_offset_q`` follows it
from T + 8. Each stage holds one add of at most 25 bits or an
8-way mux and a compare. Because the estimate and the sum are written in
the same clock, F equals the sum of the estimates in every clock, which
``a_sum_matches`` checks. Nothing of the pipeline is visible before the
next strobe, which comes at least 64 clocks later.

The estimates take 168 of the unit's flops. The unit has not been
synthesized on its own.

The pair average at four phases is the last stage of ``bvr_dpwm_ripple``.
It keeps the previous output u'_p in ``previous_q`` and the flag in
``paired_q``. Adding u' itself would put a second add behind the
canceller's subtract, so we hold u'_p - c in ``pair_offset_q`` (loaded
every clock from ``previous_q`` and ``correction_q``, so it is ready one
clock after the correction) and form u + ``pair_offset_q`` + 1 beside the
subtract, together with u + u'_p + 1 for an uncorrected strobe. Where the
subtract saturates, u' is 0 or 8191 and the sum is u'_p + 1 or
u'_p + 8192, which need only ``previous_q``. The sign and the top bits of
the subtract then pick one of the four sums, so only that mux and the
average's output mux are added in series. ``a_pair_exact`` checks the
chosen sum against u' + u'_p + 1. ``paired_q`` needs no separate test for
a count change, because only a count of four sets it, and a clock at any
other count clears it (``a_paired_at_four`` checks this).

Phase counter
^^^^^^^^^^^^^

Each channel keeps ``position_q`` (p_k, 10 bits because a transition cycle
can be up to 767 counts long), ``last_q`` and ``decide_q`` (the positions
of the cycle end and of the sampling point in the present cycle) and
``end_offset_q`` (the carrier position at which the present cycle ends).

A phase that is neither switching nor committed to its next cycle
*tracks*: its position is computed as carrier minus the offset of the
present active count, with a nominal length of 512. That lets an idle
phase join at its new slot straight away, without a transition cycle, and
it means an idle phase still passes its sampling point every cycle. As
soon as the phase commits at a sampling point (or STEP forces it on), the
counter runs on its own and only changes offset through a transition
cycle. A phase that STEP pulls out of tracking (``step_join_q``) keeps tracking
until STEP ends. The phase manager raises the active count at STEP entry,
but possibly a clock or two after the mode, and the phase must leave STEP
at the new count's offset. The dither count steps at every p_k = 0 of this
counter, tracking or not, so the count that a phase starts with depends only on the clock and
the active count, never on when switching began.

On-count pipeline
^^^^^^^^^^^^^^^^^

We compute the on-count of each cycle in the four clocks before it starts,
so no stage holds more than one add or compare of at most 15 bits and a
mux. T is the clock of the cycle start (p_k = 0) and L the length of the
cycle that is ending.

.. list-table::
   :header-rows: 1
   :widths: 10 10 50 30

   * - Clock
     - p_k
     - Work
     - Registers loaded
   * - T - 4
     - L - 4
     - Sampling point: v = sat(u + trim), serve = active and switching and
       no fault, delta = o_new - end offset (0 while tracking)
     - ``level_q``, ``serve_next_q``, ``offset_next_q``, ``delta_q``
   * - T - 3
     - L - 3
     - Dither compare against bitrev4(c) and add to v >> 4, the same plus
       the repayment, next length 512 + delta
     - ``count_raw_q``, ``count_adjusted_q``, ``length_next_q``
   * - T - 2
     - L - 2
     - limit = length - ``toff_min`` (0 if negative), next cycle's last
       and sampling positions
     - ``limit_q``, ``last_next_q``, ``decide_next_q``
   * - T - 1
     - L - 1
     - Both counts clamped into {0} or [``ton_min``, limit] side by side,
       cycle end
     - ``on_count_q``, ``linear_count_q``, counter, ``in_service_q``
   * - T
     - 0
     - Pin decision p_k < n, dither count c steps
     - ``pwm_q``, ``oe_q``, ``dither_cycle_q``
   * - T + 1
     - 1
     - Pin rises
     -

The middle two stages run every clock from the held registers, and only
the sampling point and the cycle end are enabled loads. The clamp at T - 1
therefore sees the dither and limit computed at T - 2, with
``dither_en`` and ``toff_min`` of that clock. A sampling point
lies at least 252 clocks after the previous cycle start, so the pipeline
never overlaps itself.

Pin logic
^^^^^^^^^

The pin state is the pair ``oe_q``/``pwm_q`` (tri-state, low or high), and
the next state follows the priority of the specification: fault, not
switching, STEP (populated phases only), RELEASE, a phase not in service,
then the normal p_k < n rule. Two small registers carry the guards.

* ``guard_q`` counts the clocks that the pin has held its present level,
  saturating at 511. A tri-stated pin holds it saturated, which is how a
  phase out of tri-state counts as having been low long enough.
* ``fast_pulse_q`` marks a high pin whose pulse STEP raised. When STEP
  ends, such a pulse falls at p = n without the on-time guard, and at once
  if it is already outside its on-window. A pin that was already high when
  STEP came is not marked, so its LINEAR pulse keeps the guard that
  ``guard_q`` counts from its rise.

``in_service_q`` says that the phase drives its present cycle. It is set at
a cycle end from the sampling-point decision or at once by STEP for a
populated phase, and it is cleared at once by a fault or a stop. A cleared
phase therefore restarts only at a cycle start whose sampling point saw
``switching_i`` high and ``fault_i`` low.

On-time credit
^^^^^^^^^^^^^^

Each channel keeps its credit in ``credit_q`` (12 bits signed). The count
compares two flops, the pin ``pwm_q`` and ``wish_high_q``, which holds
``driving_q`` and p < n of the clock before, so the credit adder never sits
behind the pin decision. ``driving_q`` is ``in_service_q`` without the STEP
override. It is loaded from ``serve_next_q`` at the cycle end and cleared
by a stop or fault, and only a driving phase counts. In LINEAR the two
flops agree except where a guard holds the pin. A phase that is not driving
always holds a credit of 0, because it stops driving only through a clear.

The repayment is taken at the sampling point unless ``pending_q`` is set.
That flag rises behind any count made in STEP or RELEASE (the mode of the
counted clock waits in ``fast_count_q`` next to ``wish_high_q``), and it
falls with the mean removal that reaches the channel or with a clear, so a
phase never repays the common part of a fast mode that the removal is
about to take out. The mode at the sampling point does not matter. Under
steps locked to the carrier a RELEASE can cover a phase's sampling point
and its window in every cycle, and that phase must repay exactly there or
it never gets its on-time back. We store it in ``repay_q`` already negated
and clamped to plus or minus 64, so the dither stage can form
``count_adjusted_q`` = (v >> 4) + ``repay_q`` + dither in one adder with
the dither bit as a carry, next to ``count_raw_q``. The clamp stage clamps
both counts in parallel. ``on_count_q`` takes the adjusted one only while
``repay_live_q`` is set, which a clear drops. In the cycle-start clock
``booking_q`` takes ``on_count_q - linear_count_q``, so what the credit
books is exactly what the pin got, clamp included.

The credit adder sums four registered terms (the credit, the booking, the
count of plus or minus 1 and the removal) in 14 bits and saturates the
result. That is a carry-save level in front of a 14-bit add, shorter than
the 32-bit add of the budget.

``bvr_dpwm`` forms the mean. It registers the mode, to find the return to
LINEAR, and the active count, to find a count change. The clock x of a
return to LINEAR sets ``remove_q[0]``. In clock x + 1 the credits enter a
pipeline of four pair adds, two quad adds, the total, the product with R_M
and the rounding shift, one per clock, and the channels' driving flags
enter ``member_q``, whose count selects R_M two clocks later. So
``mean_q``, ``remove_q[5]`` and ``member_q[5]`` meet the channels in clock
x + 6. A stop, a fault or a count change in any of those clocks, or a count
below two, drops the valid bit. The product of the 15-bit signed total and
the 16-bit unsigned R_M fits the 16 by 16 multiply of the budget.

Exits can follow each other closer than six clocks (a one-clock RELEASE
right after a STEP, for example). The later exit then takes its sum before
the earlier removal lands, so applying both would take the first mean out
twice. We clear ``remove_q[1]`` to ``remove_q[5]`` in the clock of every
return to LINEAR, and the later removal takes out the mean of both fast
modes. The alternative of netting the pending removal out of the later
sum needs the earlier mean, which is ready only in clock x + 5, and a
multiply by the member count and another add in front of the pair adds.
That would lengthen the pipeline, while the clear is one gate on the
valid bits and at most one removal is ever in flight.

Transition cycle example
^^^^^^^^^^^^^^^^^^^^^^^^

Take eight phases at n = 150 and a change to four, applied one clock after
the master cycle start at clock 2048 (carrier 0). Phase 1 moves from 64 to
128.

.. list-table::
   :header-rows: 1

   * - Clock
     - Phase 1
   * - 2049
     - ``active_count_i`` becomes 4
   * - 2108
     - Sampling point (p = 508), sees offset 128, delta = +64
   * - 2112
     - Transition cycle starts, L = 576
   * - 2113 to 2262
     - Pulse of 150 clocks
   * - 2688
     - Next cycle start, carrier 128, phase 1 now runs at 128

Phase 3 moves from 192 to 384 with L = 704 in the same way. Phase 4 has its
sampling point at 2300, sees itself inactive, and is tri-stated at its
cycle start at 2304 (pins at 2305). Its last pulse was the one that rose at
1793. Going back from four to eight shortens the cycles instead. Phase 3
moves from 384 to 192 with L = 320, and at n = 440 the clamp cuts that one
pulse to 320 - 16 = 304, which keeps the 16-clock off time before the next
rise.

With the present table no phase ever moves by more than 192 counts, so the
wrap of delta into -256 to 255 is never exercised by the offset table. It
is kept because it is what the specification asks for.

Assertions
^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Checks
   * - ``a_min_on_time``
     - Every pulse whose rise was decided in LINEAR lasts at least
       ``ton_min`` clocks, also when a STEP held it high, unless RELEASE
       cut it
   * - ``a_min_off_time``
     - The same for every driven low gap and ``toff_min``
   * - ``a_no_rise_in_fault``
     - No rise of ``pwm_o`` after a clock with ``fault_i`` high
   * - ``a_pwm_needs_oe``, ``a_pwm_within_oe``
     - ``pwm_o`` is 0 whenever ``pwm_oe_o`` is 0
   * - ``a_cycle_start_at_zero``
     - The strobe matches the carrier
   * - ``a_active_in_range``, ``a_populated_in_range``
     - Counts of at most 8
   * - ``a_*_known``
     - Outputs and control inputs are never X
   * - ``a_strobe_spacing``
     - ``duty_valid_i`` strobes are at least 64 clocks apart
   * - ``a_estimate_range``, ``a_sum_range``
     - Every estimate within 0 to 256 x 8191 + 7, the sum within eight
       times that
   * - ``a_sum_matches``
     - The sum equals the sum of the eight estimates
   * - ``a_correction_range``, ``a_corrected_range``
     - c within -1024 to 1023 after the clamp, u' within 0 to 8191 after the
       saturation
   * - ``a_bypass_exact``
     - A strobe that is not corrected passes u unchanged
   * - ``a_repay_bounded``
     - The repayment of a cycle is within plus or minus 64
   * - ``a_booking_sign``
     - A cycle that repays a positive credit books no more on-time, and
       one that repays a negative credit books no less
   * - ``a_credit_cleared``
     - The credit is 0 after a clock that clears it
   * - ``a_pending_not_repaid``, ``a_pending_cleared``
     - A sampling point with the flag set takes no repayment, and a clear
       drops the flag
   * - ``a_credit_quiet``
     - Without a count, booking or removal the credit holds
   * - ``a_mean_in_range``
     - The rounded mean fits the credit's 12 bits
   * - ``a_one_removal``
     - At most one mean removal is in the pipeline

Verification
^^^^^^^^^^^^

The unit testbench (``dv/unit/dpwm``) runs ``bvr_dpwm`` next to a
behavioural model of the pins and of the ripple canceller written from the
specification (``tb_dpwm_model``). Every clock of every test compares
``pwm_o``, ``pwm_oe_o`` and ``phase_start_o`` with the model, the duty
register with the model's u', and ``cycle_start_o`` with the clock count, and a monitor checks the minimum times and the fault
rule on every edge. On top of that each directed test computes its own
expectation from the spec formulas (offsets by rounding, widths by the
clamp formula, transition lengths from delta) and checks the logged edges
against it.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Checks
   * - ``interleave``
     - Every N from 1 to 8, rises of phase k at round(k * 512 / N) + 1
       after the strobe, inactive phases never driven
   * - ``dither``
     - 40 settings of u and trims (320 levels), on-time over 16 cycles is
       16 * (v >> 4) + (v mod 16), and 16 * (v >> 4) with dither off
   * - ``clamp_edges``, ``clamp_edges_wide``
     - Every v mod 16 near ``ton_min`` * 16 and from
       (512 - ``toff_min`` - 2) * 16 to 8191, plus saturated levels, every
       pulse width against the formula with its own c (8/16 and 20/40)
   * - ``min_times``
     - Random duty, trims and counts with random guard settings
   * - ``count_change``
     - 8 to 4, 4 to 8, 3 to 5, 6 to 2, 2 to 7, 5 to 1, 1 to 8, 7 to 3 at
       n = 150 and 440: exact rise list, transition length, clamped width,
       join and leave clocks
   * - ``fault``
     - Fault 3 and 20 clocks into a pulse, OV hold of every populated phase
       (also the tri-stated ones) then release to tri-state, restart, fault
       over every rise of a cycle
   * - ``fast_modes``
     - STEP entry and exit from four of eight phases with the count raised
       at entry and five clocks later, exit falls and the delayed rise, RELEASE with tri-stated phases, STEP under fault and
       while stopped, STEP straight into RELEASE
   * - ``step_guard``
     - At ``ton_min`` 100 and ``toff_min`` 60, a STEP over a LINEAR pulse
       that rose late keeps it high for ``ton_min`` from its rise, and a
       pulse that STEP raised falls at once outside its window and at
       p = n inside it
   * - ``switching``
     - Start at each phase's own cycle start, stop mid-pulse, restart with
       a duty strobe in the same clock, two-clock stop
   * - ``reset``
     - Reset in the middle of a pulse, duty strobe in the first clock
       after reset
   * - ``random``
     - Three seeds of 500,000 clocks of everything at once, with resets and
       duty strobes at least 64 clocks apart
   * - ``ripple_example``
     - The example of the specification at N = 3 from a reseed in each of
       the eight slots, u' = 542 in 16 strobes after 130 carrier cycles
   * - ``ripple_reseed``
     - A strobe while stopped passes, engagement, 3 to 5 between strobes,
       5 to 6 and back and 5 to 4 and back within a slot, 7 to 3 in the
       strobe clock, each followed by a flat u that must pass exactly
   * - ``ripple_stop``
     - A stop with a strobe during it, restart, and restart with a strobe
       in the switching clock
   * - ``ripple_freeze``
     - STEP and RELEASE apply the settled corrections to a new u and move
       the estimates of their slots toward it at 1/4, the example after
       them is corrected from the moved estimates, and LINEAR after a fast
       mode learns the new u
   * - ``ripple_slot``
     - A missing strobe (uncorrected, and its own slot moved by exactly
       40 LSB at five phases), a late strobe in the following slot,
       strobes at the first and last clock of their slots
   * - ``ripple_saturation``
     - Patterns of 0 and 8191 that clamp c at both ends, u' saturated at 0
       and 8191
   * - ``ripple_bypass``
     - N = 1, 2, 4 and 8 with a slot pattern, u' = u at every strobe, and
       the pair average of u at four phases
   * - ``ripple_rate``
     - One raised strobe from a flat u at N = 2 to 8, which moves its slot
       by 1/16 at eight phases and by 1/4 below (through the pair average
       at four)
   * - ``ripple_rate_fast``
     - The same strobe in STEP and in RELEASE at N = 3, 6 and 8
   * - ``ripple_rate_change``
     - 8 to 7 between strobes and 7 to 8 in the strobe clock in the middle
       of a pattern, each followed by the raised strobe as the first learn
       after the reseed
   * - ``average_example``
     - The example of the specification (1001, 1001, 1002, 1001) and the
       pulse width it gives
   * - ``average_count``
     - Count changes 4 to 8 to 4 and 4 to 3 to 4 for one clock, also in
       the strobe clock
   * - ``average_fast``
     - STEP and RELEASE entered and left, also in the strobe clock
   * - ``average_switching``
     - Stops, a one-clock stop, a restart in the strobe clock, and reset
   * - ``average_bounds``
     - Sums at 0 and 8191 and halves rounded upward
   * - ``average_random``
     - The random run with half its counts at four phases
   * - ``ripple_random``
     - Two seeds of 300,000 clocks of strobe streams with late and missing
       strobes, count changes, stops, fast modes and resets
   * - ``credit_repay``
     - The on-time credit example of the specification at ``ton_min`` 8
       and 30, pulse by pulse, and a stop, a fault and a one-clock count
       change around the mean removal, after which every pulse is n
   * - ``credit_zero_sum``
     - 80 single STEP and RELEASE events and STEP into RELEASE and back,
       at eight carrier positions and lengths from 10 to 260 clocks. Over
       nine cycles every phase gets exactly the same on-time
   * - ``credit_exits``
     - A STEP or RELEASE and then the other, whose exit comes two, five or
       six clocks after the first, at four carrier positions. Every phase
       gets its LINEAR on-time plus the removals that the specification
       lands, which the test forms from the pins and the on-windows

The testbench monitor checks pulses and gaps against ``ton_min`` and
``toff_min`` wherever the specification applies the guards, and each test
prints how many clocks it ran and how many pulses and gaps it checked. ``make test`` runs them all,
and ``make synth`` times the unit with the rest of the block.
