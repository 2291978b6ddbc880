Protection
----------

Fault detectors
~~~~~~~~~~~~~~~

Each detector counts consecutive samples beyond its level (the count
saturates at 15), and a fault latches in the clock after the sample that
brings the count to the detector's debounce setting (a setting of 0 acts
as 1). A sample inside the level resets the count. Comparisons are strict:
a sample exactly at the level is inside.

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

A per-phase, OV or UV sample in clock t latches its cause in clock t + 1,
and ADC lost asserted in clock t latches in clock t + 1. An error code of
-256 counts as -e = 256, beyond any OV level. OV and UV samples count only
when their arm is high in the strobe clock, and the count of a detector
whose arm is low is held at 0.

A current code is taken into the total only if its phase is driven in the
clock of its strobe, and a phase's latest code is cleared in the clock
after it stops being driven, so a tri-stated phase adds nothing. The total
is a three-stage adder tree. For a clock t with at least one current
strobe, the total of the latest codes as they stand after clock t is
compared in clock t + 3, and an ``oc_total`` fault latches in clock t + 4.
For example, with 240 on each of phases 0 to 5 driven and phases 6 and 7
tri-stated, the total is 1440 and is inside the default level, whatever
codes phases 6 and 7 report.

Rated range and default levels
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The rail is rated at 15 A per populated phase:

.. list-table::
   :header-rows: 1

   * - ``dpwm.populated``
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
   * - Rated current (A)
     - 15
     - 30
     - 45
     - 60
     - 75
     - 90
     - 105
     - 120

A *rated step* is a load step with a slope of up to 400 A/us between any
two loads from 0 A to the rated current, at a VID from 0.6 to 1.2 V, on
the reference plant (12 V, 150 nH per phase, 1.5 mF with 0.3 mOhm ESR) and
with every setting other than the VID and ``dpwm.populated`` at its reset
value. With fast mode enabled, no cause may latch during a rated step or
its recovery, whatever number of phases the phase manager has left active
before it. Without fast mode there is no such rule. From fewer active
phases a large step then undershoots past the UV level or drives the
active phases past their own level, and that fault is the intended
outcome.

The default levels sit above the highest current that the recovery from a
rated step reaches, and the OV level above the overshoot of a rated
release:

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Setting
     - Reset value
     - Level
   * - ``prot.oc_phase_level``
     - 240
     - 30 A per phase, twice the rated phase current
   * - ``prot.oc_total_level``
     - 1440
     - 180 A, 1.5 times the rated current of eight phases
   * - ``prot.ov_level``
     - 208
     - 130 mV above the setpoint

The largest recovery currents measured at the top level, and the headroom
that the defaults leave over them, are:

.. list-table::
   :header-rows: 1
   :widths: 28 12 15 15 15 15

   * - Rated step
     - Fast mode
     - Peak per phase (A)
     - Headroom to 30 A
     - Peak total (A)
     - Headroom to 180 A
   * - 2 to 120 A, 8 phases
     - on
     - 30.0
     - 0.0
     - 152.7
     - 27.3
   * - 2 to 120 A, 8 phases
     - off
     - 32.5
     - -2.5
     - 161.2
     - 18.8
   * - 2 to 60 A, 4 phases
     - on
     - 24.9
     - 5.1
     - 67.5
     - 112.5
   * - 2 to 60 A, 4 phases
     - off
     - 30.9
     - -0.9
     - 83.0
     - 97.0
   * - 30 to 120 A, 8 phases
     - on
     - 24.4
     - 5.6
     - 141.3
     - 38.7

The figures are the largest that the step grids at 0.6 and 1.2 V
(``top/step_grid_*``) and ``top/rated_step_8ph`` report in ``make test``. The per-phase level has no
headroom left in the largest step with fast mode on, so the rule above is
not yet met there (see the known issues).

With six or fewer populated phases the total cannot pass 1440 unless a
phase passes 240, so the per-phase level is the one that acts there.
Software that wants a total limit at a lower count writes
``prot.oc_total_level`` itself, for example 12 codes per rated ampere
(720 for 60 A at four phases). A saturated sample of 255 (31.875 A) is
beyond the per-phase level, so a sense that saturates still trips.

Latch and pins
~~~~~~~~~~~~~~

The fault latch collects every cause that latches, also while a fault is
already latched, and records the first: the causes that latched in the
clock in which the latch went from empty to set (more than one if they
latched together). ``fault_o`` is the latch, one clock later at the pin.
While the fault is latched no PWM pin rises. A pulse that is high ends at
the later of now and its minimum on time. Then, if OV is among the latched
causes and no raw sample has yet shown -e < ``ov_clear_level``, the phases
are held low (driven, ``pwm_o`` 0). The hold starts in the clock in which
OV latches, also when another cause latched before it. It ends in the
clock after the first raw sample with -e < ``ov_clear_level`` (a sample
exactly at the clear level keeps it), and the phases are then tri-stated
and stay tri-stated. For every other cause they are tri-stated at once.
The ``oc_phases`` status marks every phase whose own count tripped.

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

Persistence in clock t is judged from the latest raw sample accepted
before clock t, and from ADC lost and the driven phases in clock t. The
sequencer's clear request is a level, granted at the first clock in which
it is high and nothing persists. The I2C clear command is a one-clock
pulse, granted or refused in its own clock. A command that meets a
persisting cause is refused and sets the ``clear_refused`` status flag,
which any grant resets. A command with nothing latched is granted and only
resets that flag.

Overcurrent and undervoltage cannot be re-evaluated once the phases are off,
because current samples stop and the output decays, so their condition is
taken to have ended when every phase is tri-stated. A grant in clock t
empties the latch, the first record, ``oc_phases``, the OV hold and every
count, so the latch is clear in clock t + 1. A sample in clock t itself is
counted from the emptied counts, and a cause that it latches is kept.
