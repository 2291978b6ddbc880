Sequencing and reference
------------------------

States
~~~~~~

The sequencer has five states. Its decisions are made every clock from the
synchronized ``en_i``, the OPERATION setting, the latched fault and the
accepted raw error samples. *Enabled* below means ``en_i`` high and
OPERATION on. A condition seen in clock t takes effect in clock t + 1: the
new state, ``comp_run``, ``switching`` and the arming flags are all
registered.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - State
     - Behaviour
   * - OFF
     - Reference at 0, compensator stopped, every phase tri-stated, OV and UV
       disarmed. Goes to SOFT_START when enabled and no fault is latched.
   * - SOFT_START
     - The reference restarts from 0 at entry and ramps toward the target
       at the soft-start rate. The phases stay tri-stated until switch-on
       (below). Goes to ON once switching has started and the reference
       is at the target. Goes to SOFT_STOP when no longer enabled after
       switch-on (``comp_run`` high), or to OFF when no longer enabled
       before it.
   * - ON
     - The reference follows the target at the slew rate. OV and UV are
       armed and ``pgood_o`` is high. Goes to SOFT_STOP when no longer
       enabled.
   * - SOFT_STOP
     - The reference ramps to 0 at the soft-stop rate while switching
       continues. When the reference status shows ``vref`` 0 the phases are
       tri-stated, the compensator is stopped and the state is OFF. Goes to
       SOFT_START (with the ramp restarting from 0, the compensator stopped,
       the phases tri-stated and OV disarmed) when enabled again, also in
       the clock in which the reference reaches 0.
   * - FAULT
     - Entered from any state in the clock after the fault latch is first
       seen set, ahead of every other transition. The reference holds its
       value, the compensator is stopped, UV is disarmed, OV keeps the
       arming it had, and the DPWM applies the fault behaviour. Goes to OFF
       in the clock after the latch is seen clear.

``pgood_o`` is high while the state is ON and the fault latch is clear,
one clock later at the pin. The latch is set one clock before the state
shows FAULT, so ``pgood_o`` falls at the pin in the same clock as
``fault_o`` rises, and the two are never high together.

Switch-on
~~~~~~~~~

At SOFT_START entry the sample-valid flag is cleared, and the first
``seq.fresh_skip`` accepted raw strobes that arrive while the state is
SOFT_START (counted from its first clock) are ignored, because they were
converted before the reference restarted. A later strobe is *fresh*. The
sequencer switches on at the first fresh sample with e >= 0 (the reference
has caught up with the output, so a pre-biased output is never
discharged), or at the first fresh sample that arrives while OV is already
armed by the target rule below, with e inside the OV level
(-e <= ``prot.ov_level``).

At switch-on the compensator is started (``comp_run`` rises in the clock
after the deciding strobe, and its next update is the start preload with
the feedforward duty) and OV is armed in the same clock. ``switching``
rises in the clock after the first ``duty_valid`` strobe that comes 9
(the compensator latency) or more clocks after ``comp_run`` rose, that is
after the output of the first update that entered with ``comp_run`` high.
Each channel then drives from its own next cycle start. With error
strobes at their nominal 16-clock spacing, ``switching`` follows
``comp_run`` within 80 clocks, and with any legal spacing within
4 x 256 + 10 clocks.

OV is also armed when the reference reaches its target before switch-on,
in the clock after the reference status shows at target. The status lags
r and can still show the previous ramp for a clock or two after entry, so
the target only counts once the status has shown ``vref`` 0 since entry.
An output held above the target then latches OV (after its debounce) if it
is beyond the OV level. The state goes to ON in the clock after both
``switching`` and the target (with the same qualification) are seen. UV is
armed only in ON. OV stays armed in ON and SOFT_STOP and is disarmed in
OFF and at SOFT_START entry.

Fault clear
~~~~~~~~~~~

While the state is FAULT and the sequencer is not enabled (``en_i`` low or
OPERATION off), the sequencer requests a fault clear in every such clock
(the request is a decode of the state and the enable, with no extra
delay). The protection unit grants it at the first clock at which no
latched cause persists. The latch is clear in the next clock and the state
is OFF one clock after that. So toggling ``en_i`` low clears a fault as
soon as its condition has ended, and the rail restarts with a soft start
from 0 when ``en_i`` rises again. The I2C clear command (when the register
file is built) is a single request that is refused outright if a cause
persists. A fault cleared over I2C while still enabled leaves FAULT for OFF
and starts a soft start one clock later.

Reference generator
~~~~~~~~~~~~~~~~~~~

The reference r is held with 16 fraction bits, and ``vref_o`` is its
integer part, two clocks after the internal value (one clock to the
generator's output and one at the pin register). Each clock r moves toward
its goal by the active rate (reference LSB per clock, 16 fraction bits)
and never passes it. Every change of the reference goes through this one
limiter, except the clear to 0 in OFF and at soft-start entry.

The sequencer selects the goal with a command that decodes its state. r is
a register, so the command of clock t decides r in clock t + 1.

.. list-table::
   :header-rows: 1
   :widths: 16 18 36 30

   * - State
     - Command
     - Goal
     - Rate
   * - OFF
     - REF_ZERO
     - r = 0 at once
     - none
   * - SOFT_START
     - REF_SOFT_START
     - target (r set to 0 at entry)
     - ``soft_start_rate``
   * - ON
     - REF_TRACK
     - target
     - ``slew_rate``
   * - SOFT_STOP
     - REF_SOFT_STOP
     - 0
     - ``soft_stop_rate``
   * - FAULT
     - REF_HOLD
     - r held
     - none

*At entry* means the first clock in which the command is REF_SOFT_START
after any other command: r is 0 in the next clock and ramps from there.
While a ramping command is held, r becomes the smaller of r + rate and the
goal when below it, and the larger of r - rate and the goal when above it.
A ramp over a distance d (in 1/65536 LSB) therefore takes ceil(d / rate)
clocks. For example the soft start from 0 to the boot VID of 1280 at the
reset rate of 683 takes 122821 clocks (320 us). A rate of 0 leaves r where
it is.

The target is the VID minus the applied AVP offset, floored at 0. The VID
is ``ref_gen.vid`` when it lies in 960 to 1920, and otherwise the last
in-range value (the boot VID after reset), with the range error flag set
in the status while the setting is out of range. The applied AVP offset
follows the AVP input only when the input differs from it by more than
``ref_gen.avp_hysteresis`` codes. The load line already holds its output
against noise with a hysteresis on the unrounded offset (see Load line), so
the reset value is 0 and every change of the input is applied. At 1, a
change of one code would be ignored and a change of two applied. The
target is
registered behind the VID and AVP stage: a setting or AVP input of clock t
is taken in clock t + 1, the target changes in clock t + 2, and r takes
its first step toward it in clock t + 3. The reference is *at target* when
r equals the target exactly (fraction 0).

The status fields come from the same output register as the generator's
``vref_o``, so in clock t + 1 they describe r and the target of clock t.
After reset r is 0, the VID is the boot VID and the applied AVP offset is
0.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Status field
     - Meaning
   * - ``vref``
     - Integer part of r of the previous clock, equal to the generator's
       ``vref_o``
   * - ``target``
     - Target of the previous clock (the boot VID during reset)
   * - ``at_target``
     - r of the previous clock equals that target exactly
   * - ``moving``
     - r of the previous clock differs from r one clock before it
   * - ``vid_range_error``
     - ``ref_gen.vid`` of the previous clock lies outside 960 to 1920

VID rise
~~~~~~~~

A VID slew up draws the charging current of the output capacitance on top
of the load, 30 A at the reset slew rate of 5461 (20 mV/us into 1.5 mF).
With phases shed, that current lands on the active phases alone until
the phase manager adds phases for it. The generator therefore tells the
phase manager while a rise of the VID is under way, on its output
``vid_rise_o``, and the phase manager keeps every populated phase active
for as long (see Phase manager). AVP moves do not raise it.

``vid_rise_o`` is a register, cleared by reset. When the VID stage takes a
higher VID in clock t + 1 (a setting of clock t above the VID in force,
and in range), a pulse marks clock t + 2, the clock in which the target
changes. ``vid_rise_o`` is then high in clock c + 1 for every clock c in
which the command is REF_TRACK or REF_SOFT_START, r is below its goal, and
either c is that marked clock or ``vid_rise_o`` is high in c. So
``vid_rise_o`` is high from the first clock in which r holds a value
stepped toward the new target to the first clock in which r equals the
goal, both included. A VID lowered again to r or below ends it in the same
way, and any other command ends it in the next clock. A rise that starts
in soft start is carried into ON (in soft start the phase manager keeps
every populated phase anyway). For example, with a slew rate of 683 and
a VID written from 1280 to 1600 in clock t in ON, r takes
ceil(320 x 65536 / 683) = 30706 steps, computed in clocks t + 2 to
t + 30707, and ``vid_rise_o`` is high from clock t + 3 to clock t + 30708
and low in t + 30709. At the reset rate of 5461 the same rise takes 3841
steps, and ``vid_rise_o`` is high from t + 3 to t + 3843. An AVP move
during the rise changes the goal and so the end of the rise.
