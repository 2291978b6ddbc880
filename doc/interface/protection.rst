Protection
----------

Fault detectors
~~~~~~~~~~~~~~~

Each detector counts consecutive samples beyond its level (the count
saturates at 15), and a fault latches in the clock after the sample that
brings the count to or past the detector's debounce setting (a setting of 0 acts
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
outcome. A load beyond the levels below must still latch its cause.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Setting
     - Reset value
     - Level
   * - ``prot.oc_phase_level``
     - 250
     - 31.25 A per phase
   * - ``prot.oc_phase_debounce``
     - 6
     - Six samples of one phase in a row, six switching cycles (8 us)
   * - ``prot.oc_total_level``
     - 1440
     - 180 A, 1.5 times the rated current of eight phases
   * - ``prot.oc_total_debounce``
     - 4
     - Four evaluations in a row
   * - ``prot.ov_level``
     - 250
     - 156.25 mV above the setpoint
   * - ``prot.ov_debounce``
     - 2
     - Two raw samples in a row

Recovery currents
~~~~~~~~~~~~~~~~~

After a step the inductors carry the new load and also recharge the output
capacitors, so the current overshoots the load for a few microseconds. The
table gives the highest currents that the recovery reached in the step
grids of ``make test`` with the defaults above, and the headroom that the
levels leave over them. Each figure is the largest over every case of the
named test. The grids step from 0 A with every populated phase active
(phase management off) at four sample positions, to 80 and 120 A at eight
phases and to 40 and 60 A at four, and take the load back at 40 A/us. The
currents are the averaged inductor currents of the plant, which the sense
samples at mid on-time.

.. list-table::
   :header-rows: 1
   :widths: 22 7 7 11 11 11 11 20

   * - Rated step
     - VID (V)
     - Fast mode
     - Peak per phase (A)
     - Headroom to 31.25 A
     - Peak total (A)
     - Headroom to 180 A
     - Test
   * - 0 to 120 A, 8 phases
     - 0.6
     - on
     - 21.0
     - 10.25
     - 143.1
     - 36.9
     - ``top/step_grid_8ph_0v6_large``
   * - 0 to 120 A, 8 phases
     - 0.6
     - off
     - 28.0
     - 3.25
     - 159.5
     - 20.5
     - ``top/step_grid_8ph_0v6_large``
   * - 0 to 120 A, 8 phases
     - 1.2
     - on
     - 23.4
     - 7.85
     - 142.0
     - 38.0
     - ``top/step_grid_8ph_1v2_large``
   * - 0 to 120 A, 8 phases
     - 1.2
     - off
     - 28.1
     - 3.15
     - 159.5
     - 20.5
     - ``top/step_grid_8ph_1v2_large``
   * - 0 to 60 A, 4 phases
     - 0.6
     - on
     - 20.7
     - 10.55
     - 68.1
     - 111.9
     - ``top/step_grid_4ph_0v6``
   * - 0 to 60 A, 4 phases
     - 0.6
     - off
     - 24.3
     - 6.95
     - 79.8
     - 100.2
     - ``top/step_grid_4ph_0v6``
   * - 0 to 60 A, 4 phases
     - 1.2
     - on
     - 22.6
     - 8.65
     - 69.1
     - 110.9
     - ``top/step_grid_4ph_1v2``
   * - 0 to 60 A, 4 phases
     - 1.2
     - off
     - 27.3
     - 3.95
     - 81.3
     - 98.7
     - ``top/step_grid_4ph_1v2``
   * - 30 to 120 A, 8 phases
     - 0.8
     - on
     - 22.4
     - 8.85
     - 137.1
     - 42.9
     - ``top/rated_step_8ph``

No cause latched in any of these cases, with fast mode on or off. The
total stays at least 36.9 A under its level with fast mode on and at least
20.5 A under it with fast mode off. The per-phase peaks of the table include
the ripple of the inductor current. The sense does not see those peaks,
because it takes each phase at mid on-time, where the current is at its
cycle mean.

The rule for the sense is stricter. In the recovery of every rated step
with fast mode on (the step grids at four and eight phases, 0.6 and
1.2 V, every position, and the steps from one and two active phases), no
sensed sample of any phase reaches the per-phase level, so no rated step
depends on the debounce. The cycle mean of a phase in the recovery is its
share of the new load (15 A at rated load), its share of the surplus that
sizes the STEP to end with (about 8.5 A in all at 120 A, so 1 A a phase at
eight phases), and the extra on-time that STEP gives the phases whose own
on-window it does not overlap (at most one on-window, about 9.5 A at 1.2 V
and 120 A). From phases that share equally that is at most about 25.5 A
(code 204), and a phase that carried more than the mean before the step
carries that excess on top, which the phase current band of the balance
limits at steady load. The step tests assert the rule and print the
largest sample of each test. The largest is 151 (18.875 A), in
``top/step_grid_8ph_0v6_large`` and ``top/step_grid_4ph_1v2``, and no other
grid passes 147.

We cannot buy headroom with the level, because the sense saturates at 255
(31.875 A) and a level of 255 would turn the check off. At 250 a saturated
sample is still beyond the level, and the margin comes from the debounce.
A phase has to stay past 31.25 A at mid on-time for six switching cycles
(8 us) to latch, which a recovery does not do and a real overload does.
Anything faster than that is left to the cycle-by-cycle limit of the power
stage. The total level of 1.5 times the rated current leaves 35.6 A over the
highest total of a rated recovery with fast mode on (144.4 A in
``top/step_grid_8ph_0v6_large``) and 19.3 A over the highest with it off
(160.7 A in ``top/step_grid_8ph_1v2_large``), and it still latches a steady
overload of that size after four evaluations. With six or fewer populated phases the
total cannot pass 1440 unless a phase passes 250, so the per-phase level
is the one that acts there. Software that wants a total limit at a lower
count writes ``prot.oc_total_level`` itself, for example 12 codes per
rated ampere (720 for 60 A at four phases).

That an overload past the levels still latches is shown at the unit by
``protection/oc_phase`` (the sixth sample of 251 latches, five do not),
``protection/oc_total`` and ``protection/ov`` (the second sample of -251),
and through the pins by ``top/prot_oc_phase`` and ``top/prot_oc_total``.

A step from phases that the phase manager has shed is judged the same way.
With fast mode on, the largest sample is 91 (11.375 A) from two active phases
(``top/step_from_shed``) and 84 (10.5 A) from one
(``top/step_from_shed_1ph``). The ramps of 5 to 40 A/us from one and two
active phases (``top/ramp_from_shed_*``) are judged the same way. Their
largest sample is 246 (30.75 A), in the 40 A/us ramp to 120 A from one
phase over 16 start positions (``top/ramp_from_shed_1ph_120a_40aus``).

Release overshoot
~~~~~~~~~~~~~~~~~

A rated release ends with the surplus charge of the inductors on the
output capacitors. The worst case is a release of 120 A at 0.6 V with
eight phases, where RELEASE lets the inductor total fall at only
8 x 0.6 V / 150 nH = 32 A/us. If the whole 120 A falls at that rate, the
surplus is about 120 A x 3.75 us / 2 = 225 uC, which raises 1.5 mF by
150 mV. The detection delay adds to that charge and the linear loop, which
cuts the duty before detection, takes from it. The OV level of 156.25 mV
sits above that bound, while a pinned ADC (an error code of -256) is
still beyond it.

The table gives the measured peaks, the worst of four step positions
within a sample period, for releases at 400 A/us with fast mode on and
then off at run time (``top/release_rated_*``).

.. list-table::
   :header-rows: 1
   :widths: 28 10 16 16 16 14

   * - Rated release
     - VID (V)
     - Peak, fast on (mV)
     - Peak, fast off (mV)
     - Headroom to 156.25 mV, fast on
     - Lowest phase current, fast on (A)
   * - 120 to 0 A, 8 phases
     - 0.6
     - 140.1
     - 157.7 (OV latched)
     - 16.1
     - -8.7
   * - 120 to 0 A, 8 phases
     - 1.2
     - 96.8
     - 109.7
     - 59.4
     - -10.7
   * - 60 to 0 A, 4 phases
     - 0.6
     - 80.7
     - 92.6
     - 75.5
     - -10.7
   * - 60 to 0 A, 4 phases
     - 1.2
     - 57.7
     - 59.2
     - 98.5
     - -11.7

No release latched a fault with fast mode on. With fast mode off, one
release at eight phases and 0.6 V reached the OV level and OV latched, so
its peak is a lower bound. With fast mode on the 0.6 V case at
eight phases comes within 16.1 mV of the OV level. There RELEASE ends at its
maximum time (1023 clocks, 2.66 us) while the inductors need about 3.75 us
to lose 120 A at 32 A/us, and the linear loop carries the rest. At eight
phases fast mode cuts the peak by 11 to 25 % at 1.2 V but only by 4 to
12 % at 0.6 V. At four phases it cuts 2 to 30 % at 1.2 V and 3 to 18 % at
0.6 V, where the release falls at only 16 A/us per four phases and
RELEASE adds little to what the linear loop already does.

Latch and pins
~~~~~~~~~~~~~~

The fault latch collects every cause that latches, also while a fault is
already latched, and records the first: the causes that latched in the
clock in which the latch went from empty to set (more than one if they
latched together). ``fault_o`` is the latch, one clock later at the pin.
While the fault is latched no PWM pin rises. A pulse that is high ends at
the later of now and its minimum on time. Then, if OV is among the latched
causes and no raw sample has yet shown -e < ``ov_clear_level``, the phases
are held low (driven, ``pwm_o`` 0). The hold starts only in the clock in
which OV enters the latch, also when another cause latched before it. An
OV run while OV is already latched starts no new hold. It ends in the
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
