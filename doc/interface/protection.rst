Protection
----------

Fault detectors
~~~~~~~~~~~~~~~

Each detector counts consecutive samples beyond its level, and a fault
latches in the clock after the count reaches the detector's debounce
setting (a setting of 0 acts as 1). A sample inside the level resets the
count. Comparisons are strict: a sample exactly at the level is inside.

.. list-table::
   :header-rows: 1
   :widths: 18 32 50

   * - Cause
     - Beyond the level
     - Samples and arming
   * - ``oc_phase``
     - current code > ``oc_phase_level``
     - Every current strobe of a phase, one count per phase, always armed
   * - ``oc_total``
     - sum > ``oc_total_level``
     - The sum of the latest current code of every phase that is driven,
       evaluated once for every clock with at least one current strobe
   * - ``ov``
     - -e > ``ov_level``
     - Accepted raw error samples while OV is armed
   * - ``uv``
     - e > ``uv_level``
     - Accepted raw error samples while UV is armed (ON only)
   * - ``adc_lost``
     - ADC lost asserted
     - Latches at once, its timeout is its debounce

A phase's latest current code is cleared when the phase stops being driven,
so a tri-stated phase adds nothing to the total. The counts of a detector
that is disarmed are held at 0.

Latch and pins
~~~~~~~~~~~~~~

The fault latch collects every cause that latches, also while a fault is
already latched, and records the first. ``fault_o`` is the latch, one
clock later at the pin. While the fault is latched no PWM pin rises. A
pulse that is high ends at the later of now and its minimum on time. Then,
if OV is among the latched causes and no raw sample has yet shown
-e < ``ov_clear_level``, the phases are held low (driven, ``pwm_o`` 0). At
the first raw sample with -e < ``ov_clear_level`` they are tri-stated and
stay tri-stated. For every other cause they are tri-stated at once.

Clear
~~~~~

A clear is granted only when no latched cause persists:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Cause
     - Persists while
   * - ``ov``
     - the latest raw sample has -e >= ``ov_clear_level``
   * - ``adc_lost``
     - ADC lost is asserted
   * - ``oc_phase``, ``oc_total``, ``uv``
     - any phase is still driven

Overcurrent and undervoltage cannot be re-evaluated once the phases are off,
because current samples stop and the output decays, so their condition is
taken to have ended when every phase is tri-stated. A granted clear empties
the latch, the cause record and every count. A refused I2C clear sets the
``clear_refused`` status flag, which a granted clear resets.
