Reference generator
~~~~~~~~~~~~~~~~~~~

``bvr_ref_gen`` owns the reference r and moves it with one slew limiter.
Soft start, VID slews, AVP moves and soft stop all go through that
limiter, so the detector only ever sees reference motion at a known rate.
The module is three register stages deep: the target stage, the limiter
itself and an output register that feeds ``vref_o`` and the status.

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
     - VID, the three rates and the AVP hysteresis (``ref_cfg_t``)
   * - ``cmd_i``
     - in
     - ``ref_cmd_e`` from the sequencer, a decode of its state
   * - ``avp_offset_i``
     - in
     - AVP offset in reference codes, from the load line
   * - ``vref_o``
     - out
     - Integer part of r, to the compensator and the pin register
   * - ``status_o``
     - out
     - ``vref``, ``target``, ``at_target``, ``moving``,
       ``vid_range_error``
   * - ``vid_rise_o``
     - out
     - VID rise under way, to the phase manager

Fixed-point format
^^^^^^^^^^^^^^^^^^

r is unsigned 27 bits, 11 integer bits in reference codes and 16 fraction
bits. The rates are unsigned 16-bit fractions of a code per clock, so
every rate is below one code per clock. For example the reset slew rate of
5461 is 5461 / 65536 = 0.0833 codes per clock, which at 384 MHz and
0.625 mV per code is 20 mV/us. The target and the DAC code are whole codes,
and a goal is the target with 16 zero fraction bits.

Registers
^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 26 10 64

   * - Register
     - Width
     - Meaning
   * - ``vid_q``
     - 11
     - Last in-range VID, reset to the boot VID
   * - ``vid_range_error_q``
     - 1
     - The VID setting was out of range in the previous clock
   * - ``avp_q``
     - 9
     - Applied AVP offset, reset to 0
   * - ``target_q``
     - 11
     - ``vid_q`` minus ``avp_q``, floored at 0
   * - ``r_q``
     - 27
     - The reference, reset to 0
   * - ``cmd_q``
     - 3
     - Command of the previous clock, to spot a new soft start
   * - ``moving_q``
     - 1
     - ``r_q`` changed at the last edge
   * - ``vref_q``, ``status_target_q``, ``at_target_q``,
       ``status_moving_q``
     - 11, 11, 1, 1
     - Output register, all describing the same clock of r
   * - ``vid_up_q``
     - 1
     - ``vid_q`` took a higher VID at the last edge
   * - ``rise_mark_q``
     - 1
     - ``vid_up_q`` one clock later, when ``target_q`` shows the new VID
   * - ``vid_rise_q``
     - 1
     - VID rise under way, drives ``vid_rise_o``

Target stage
^^^^^^^^^^^^

The VID setting is range checked every clock. An in-range value is taken
into ``vid_q``, and an out-of-range value is ignored and raises the range
flag for as long as it stays. The AVP input is compared with the applied
offset. Only a difference of more than ``avp_hysteresis`` codes loads it.
The reset value is 0, because the load line already holds its code
against sense noise with a finer hysteresis on the unrounded offset, and
a second dead band of whole codes here would let the applied offset stop
up to 1.5 codes short of the load line. The target
is then registered one stage later from ``vid_q`` and ``avp_q``, so that
neither compare sits in front of the limiter's carry chain. A VID change
in clock t reaches ``target_q`` in clock t + 2, and r takes its first step
in clock t + 3.

The floor at 0 is kept for safety, but it cannot act with the current
widths, because the largest AVP offset (511) is below the smallest VID
(960).

Slew limiter
^^^^^^^^^^^^

The command picks a goal and a rate:

.. list-table::
   :header-rows: 1
   :widths: 24 38 38

   * - Command
     - Goal
     - Rate
   * - REF_ZERO
     - r = 0 in the next clock
     - none
   * - REF_SOFT_START
     - target, after r = 0 in the first clock of the command
     - ``soft_start_rate``
   * - REF_TRACK
     - target
     - ``slew_rate``
   * - REF_SOFT_STOP
     - 0
     - ``soft_stop_rate``
   * - REF_HOLD
     - r held
     - none

Below the goal, r steps up by the rate unless the step would reach or pass
the goal, in which case r takes the goal. Above the goal it steps down the
same way. The first REF_SOFT_START clock after any other command clears r
instead, which is why a soft start after a soft stop, a hold or a reset
always begins from 0.

Timing is the reason for the shape of this logic. The obvious version adds
the rate and then compares the sum with the goal, which is two carry
chains in series. We compute the step sums r + rate and r - rate side by
side with the reach tests r + rate - goal and goal + rate - r, each a
three-input sum that synthesis turns into a carry-save row and one 29-bit
carry chain. The sign bits of the reach tests then select between the step
and the goal. The path from ``cmd_i`` is the command decode, one carry
chain and a three-way select, which fits the one-add-per-stage rule.
``make synth`` times this path with the rest of the block, and the worst
path of the block lies elsewhere (see the README).

Here is a short example at a slew rate of 0.5 code per clock (32768) from
r = 1280.0 to a target of 1281:

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 40

   * - Clock
     - r
     - ``vref_o``
     - Note
   * - c
     - 1280.0
     - 1280
     - ``target_q`` shows 1281
   * - c + 1
     - 1280.5
     - 1280
     - first step
   * - c + 2
     - 1281.0
     - 1280
     - the second step lands exactly on the goal
   * - c + 3
     - 1281.0
     - 1281
     - ``at_target`` and ``vref`` in the status

Output register
^^^^^^^^^^^^^^^

``vref_o`` and the status come from one register stage behind ``r_q``, so
they all describe the same r. The pin register in the top level adds one
more clock, which puts the pin two clocks behind r. ``moving`` is worked
out from the limiter's own decision (a step that was taken and a rate that
is not 0, or a clear of a nonzero r) instead of a 27-bit compare of the old
and new r, and then delayed to line up with ``vref``.

The sequencer relies on two facts here. A new soft start shows ``vref`` 0
two clocks after the command, and ``at_target`` can still show the
previous ramp in those two clocks.

VID rise
^^^^^^^^

A VID slew up draws the charging current of the output capacitance on top
of the load, about 30 A at the reset slew rate, and with phases shed it
lands on the active phases alone. The generator therefore tells the phase
manager while a rise is under way, and the phase manager keeps every
populated phase active for as long (rule 1, see the phase manager).

Three registers carry the rise. ``vid_up_q`` is set at the edge at which
``vid_q`` takes an in-range VID above the one in force, so a setting of
clock t shows in it at t + 1. ``rise_mark_q`` delays it to t + 2, the
clock in which ``target_q`` first shows the new VID. ``vid_rise_q`` is set
from the mark, then holds itself, for as long as the command is REF_TRACK
or REF_SOFT_START and r is below the target, and it drives ``vid_rise_o``
directly. So ``vid_rise_o`` rises in t + 3, the first clock in which
``r_q`` holds a stepped value, and falls in the clock after the one in
which ``r_q`` reaches the goal. The specification gives a worked example.

Under both commands the goal is the target with a zero fraction, so r lies
below the goal exactly when the integer part of ``r_q`` lies below
``target_q``. We compare those 11 bits instead of r with the selected
goal, which keeps the goal mux out of the path. The path into
``vid_rise_q`` is then the command decode, that compare and an AND-OR.

The other ways a rise ends follow from the same terms. A VID lowered to r
or below, or an AVP move that takes the target below r, ends it in the
clock after ``target_q`` changes, while one that leaves the target above r
only moves its end. Any other command clears it in the next clock, and a
return to REF_TRACK does not bring it back, because only the one-clock
mark can set it. An AVP move never sets it, since only ``vid_q`` feeds the
mark. The soft-start ramp from 0 raises no rise of its own, but a VID
raised during soft start does, and that rise runs on into ON when the
command changes to REF_TRACK. In the top level ``vid_rise_o`` goes straight
to ``vid_rise_i`` of the phase manager, and the build without phase
management leaves it unused.

Assertions
^^^^^^^^^^

The module checks that r never passes the goal in the direction it was
moving, that the accepted VID is always in range, that ``vid_rise_o`` is
high only after a clock with REF_TRACK or REF_SOFT_START and r below the
target (``a_vid_rise_climbs``), and that the command, ``vref_o`` and
``vid_rise_o`` are never unknown outside reset.

Unit tests
^^^^^^^^^^

The testbench in ``dv/unit/ref_gen`` runs a behavioural model of the
three stages in 64-bit integer arithmetic and compares every output in
every clock, ``vid_rise_o`` included. The directed tests also check clock counts against
ceil(d / rate), worked out in the testbench, and watch that ``vref_o``
never moves backwards or past its goal during a ramp.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Checks
   * - ``soft_start_ramp``
     - Ramp from 0 to the boot VID at the reset rate, 122821 clocks plus
       two of latency
   * - ``exact_rate``
     - Arrival clock counts for rates from 1 to 65535 and distances of 1 to
       100 codes, up and down
   * - ``vid_slew``
     - Slews to 1920, 960 and 1500 at the reset slew rate
   * - ``retarget_ramp``
     - A reversed ramp mid-slew, and a target behind the ramp position
   * - ``soft_stop``
     - Soft stop to exactly 0, and the clock count at the reset rate
   * - ``zero_hold``
     - REF_HOLD mid-ramp, a soft start after a hold restarting from 0,
       REF_ZERO taking effect at once, REF_TRACK resuming from the held
       value
   * - ``vid_range``
     - VIDs of 959, 1921, 0, 2047, 100 and 1930 ignored and flagged, 960
       and 1920 taken
   * - ``avp_hysteresis``
     - One-code changes ignored and two-code changes applied at hysteresis
       1, hysteresis 0 and 15, the largest offset
   * - ``vid_rise_example``
     - The example of the specification (1280 to 1600 at a rate of 683,
       high from t + 3 to t + 30708), the same rise at the reset rate, no
       rise on a slew down or a VID written to its own value, one code at
       rate 65535
   * - ``vid_rise_avp``
     - AVP moves raise no rise, an out-of-range VID neither, and AVP moves
       during a rise lower its goal, raise it, or take it below r, which
       ends the rise in the clock after the target changes
   * - ``vid_rise_lowered``
     - A VID lowered below r during a rise (ends it) and above r (the rise
       runs to the lower goal), a new rise after the slew down, a VID
       raised again and out-of-range VIDs during a rise
   * - ``vid_rise_command``
     - REF_HOLD ends a rise and REF_TRACK after it does not bring it back,
       REF_TRACK from the marked clock starts one and a clock later
       misses it, a VID raised in soft start rises into ON, none in soft
       stop, and a rise cut by each other command (carried through
       REF_SOFT_START)
   * - ``reset_mid_ramp``
     - Reset at random points, outputs cleared at once, a soft start in
       the first clock after reset
   * - ``random``
     - 3000 random changes of command, VID (in and out of range), AVP,
       hysteresis and rates (including 0), two seeds
