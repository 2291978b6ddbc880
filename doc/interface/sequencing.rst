Sequencing and reference
------------------------

States
~~~~~~

The sequencer has five states. Its decisions are made every clock from the
synchronized ``en_i``, the OPERATION setting, the latched fault and the
accepted raw error samples. *Enabled* below means ``en_i`` high and
OPERATION on.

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
       switch-on, or to OFF when no longer enabled before it.
   * - ON
     - The reference follows the target at the slew rate. OV and UV are
       armed and ``pgood_o`` is high. Goes to SOFT_STOP when no longer
       enabled.
   * - SOFT_STOP
     - The reference ramps to 0 at the soft-stop rate while switching
       continues. When it reaches 0 the phases are tri-stated and the state
       is OFF. Goes to SOFT_START (with the ramp restarting from 0 and the
       phases tri-stated) when enabled again.
   * - FAULT
     - Entered from any state in the clock after a fault latches. The
       reference holds its value, the compensator is stopped and the DPWM
       applies the fault behaviour. Goes to OFF in the clock after the
       fault is cleared.

``pgood_o`` is high exactly while the state is ON, one clock later at the
pin. It never is high together with ``fault_o``.

Switch-on
~~~~~~~~~

At SOFT_START entry the sample-valid flag is cleared and the next
``seq.fresh_skip`` accepted raw strobes are ignored, because they were
converted before the reference restarted. A later strobe is *fresh*. The
sequencer switches on at the first fresh sample with e >= 0 (the reference
has caught up with the output, so a pre-biased output is never
discharged), or at the first fresh sample after the reference reached its
target with e inside the OV level (-e <= ``prot.ov_level``).

At switch-on the compensator is started (its next update is the start
preload with the feedforward duty), OV is armed, and the phases start to
switch with the first compensator output after that: each channel drives
from its own next cycle start. OV is also armed when the reference reaches
its target before switch-on. An output held above the target then latches
OV (after its debounce) if it is beyond the OV level. UV is armed only in
ON. OV stays armed in ON and SOFT_STOP and is disarmed in OFF.

Fault clear
~~~~~~~~~~~

While the state is FAULT and the sequencer is not enabled (``en_i`` low or
OPERATION off), the sequencer requests a fault clear every clock. The
protection unit grants it at the first clock at which no latched cause
persists. So toggling ``en_i`` low clears a fault as soon as its condition
has ended, and the rail restarts with a soft start from 0 when ``en_i``
rises again. The I2C clear command (when the register file is built) is a
single request that is refused outright if a cause persists.

Reference generator
~~~~~~~~~~~~~~~~~~~

The reference r is held with 16 fraction bits, and ``vref_o`` is its
integer part, two clocks after the internal value (one clock to the
generator's output and one at the pin register). Each clock r moves toward
its goal by the active rate (reference LSB per clock, 16 fraction bits)
and never passes it. Every change of the reference goes through this one
limiter.

.. list-table::
   :header-rows: 1
   :widths: 20 30 50

   * - State
     - Goal
     - Rate
   * - OFF
     - r = 0 at once
     - none
   * - SOFT_START
     - target (r set to 0 at entry)
     - ``soft_start_rate``
   * - ON
     - target
     - ``slew_rate``
   * - SOFT_STOP
     - 0
     - ``soft_stop_rate``
   * - FAULT
     - r held
     - none

The target is the VID minus the applied AVP offset, floored at 0. The VID
is ``ref_gen.vid`` when it lies in 960 to 1920, and otherwise the last
in-range value (the boot VID after reset), with the range error flag set
in the status while the setting is out of range. The applied AVP offset
follows the AVP input only when the input differs from it by more than
``ref_gen.avp_hysteresis`` codes. The reference is *at target* when r
equals the target exactly.
