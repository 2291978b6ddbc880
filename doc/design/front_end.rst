Error front end
~~~~~~~~~~~~~~~

``bvr_front_end`` is small. One gap counter tells how many clocks have
passed since the last accepted strobe, and everything else hangs off it:
the spacing check at the pins, the ADC-lost level and, through the raw
stream, the boxcar decimator. Every output comes from a flop.

We register the pins straight into the raw stream. The only logic in front
of that first flop is the accept decision, which is an AND of
``err_valid_i`` with a compare of the registered gap counter, so a strobe
at the pins in clock t is on ``raw_valid_o`` in clock t + 1. The data flop
loads only on an accepted strobe, so ``raw_data_o`` keeps the last
accepted code between strobes.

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
     - ``adc_lost_clocks``
   * - ``err_valid_i``, ``err_data_i``
     - in
     - Error strobe and signed 9-bit code from the pins
   * - ``raw_valid_o``, ``raw_data_o``
     - out
     - Accepted samples, to the sequencer, the protection unit and the
       decimator
   * - ``dec_valid_o``, ``dec_data_o``
     - out
     - Decimated x, to the compensator
   * - ``adc_lost_o``
     - out
     - ADC-lost level, to the protection unit
   * - ``status_o``
     - out
     - Spacing-error count and the ADC-lost level

Registers
^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 26 14 60

   * - Register
     - Width
     - Meaning
   * - ``seen_q``
     - 1
     - A strobe has been accepted since reset
   * - ``gap_q``
     - 8
     - Clocks since the last accepted strobe, 1 in the clock after it,
       saturating at 255
   * - ``raw_valid_q``, ``raw_data_q``
     - 1, 9
     - Raw stream, the first flop at the pins
   * - ``group_q``
     - 2
     - Raw samples of the current group seen so far
   * - ``sum_q``
     - 11
     - Running sum of the current group
   * - ``dec_valid_q``, ``dec_data_q``
     - 1, 11
     - Decimated stream
   * - ``adc_lost_q``
     - 1
     - ADC-lost level
   * - ``spacing_errors_q``
     - 8
     - Dropped strobes, saturating at 255

Spacing check and ADC lost
^^^^^^^^^^^^^^^^^^^^^^^^^^

A strobe is accepted when no strobe has been seen yet or ``gap_q`` is 16
or more. In the clock of an accepted strobe ``gap_q`` is reloaded to 1, so
in clock t + k after a strobe in clock t it reads k. A dropped strobe
leaves the counter alone and bumps the saturating spacing-error count.

``adc_lost_q`` is loaded from the next value of the gap counter, so the
flop reads exactly ``gap >= adc_lost_clocks`` in every clock and no extra
clock of latency creeps in. With the reset setting of 64 and the last
strobe in clock t, it rises in clock t + 64 and falls in the clock after
the next accepted strobe. The gap counter saturates at 255, which is also
the largest setting, so the compare stays right for long gaps. Before the
first strobe ``seen_q`` keeps it low however long the ADC takes to start.

Note that a setting of 16 or less raises ADC lost in every normal sample
interval. We do not guard against it, because the setting is the
integrator's.

Decimator
^^^^^^^^^

The decimator works on the raw stream, one clock behind the pins. Each raw
strobe adds its sign-extended code to ``sum_q``. On the fourth strobe of a
group the total goes to ``dec_data_q`` instead and ``sum_q`` restarts at 0.
Four 9-bit codes sum to -1024 to 1020, which is exactly the signed 11-bit
range, so the sum needs no saturation. Read as a mean, x has 2 fraction
bits. For example the group 3, 4, 4, 5 gives x = 16, a mean of 4.0 LSB.

The groups count from reset, so after a reset in mid-traffic the first
four accepted samples form a new group and a part-filled group is lost.

Timing, with strobes every 16 clocks and the fourth sample of a group at
the pins in clock t:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Clock
     - Event
   * - t
     - Fourth strobe of the group at the pins
   * - t + 1
     - ``raw_valid_o`` with the fourth sample
   * - t + 2
     - ``dec_valid_o`` with x

The adder path is one 11-bit add and a mux, well inside a clock.

Assertions
^^^^^^^^^^

The module checks that raw strobes are at least 16 clocks apart, that a
decimated strobe comes only after exactly four raw strobes (with a small
counter that exists only in simulation), that ADC lost is never high
before the first accepted strobe, and that the outputs are never unknown
outside reset.

Synchronizer wrappers
^^^^^^^^^^^^^^^^^^^^^

``bvr_sync`` is a plain two-flop synchronizer with a ``Width`` and a
``ResetValue`` parameter, used for ``en_i``. ``bvr_rst_sync`` builds the
internal reset: both flops clear at once when ``rst_ni`` falls, and the
output rises on the second rising clock edge after ``rst_ni`` rises. We
also AND the output with ``rst_ni``. Without that, a simulation that holds
``rst_ni`` low from time zero (no falling edge) would see random flop
values until the first clock edge.

Unit tests
^^^^^^^^^^

The testbench in ``dv/unit/front_end`` drives the pins with a small
bus-functional model and compares every output in every clock against a
behavioural model that counts absolute clock numbers rather than a
saturating gap. The DUT reset comes through ``bvr_rst_sync``, as in the top
level.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Checks
   * - ``normal_spacing``
     - 16-clock strobes, no spacing error, decimated strobes 64 clocks
       apart
   * - ``spacing_edges``
     - Strobes at 15 and 16 clocks, the dropped strobe not restarting the
       spacing, exact counts
   * - ``burst``
     - Strobes in every clock and every other clock, then random gaps
   * - ``count_saturation``
     - 300 dropped strobes, count held at 255
   * - ``decimation_random``
     - 4000 random codes, -256 and 255 each one pick in sixteen,
       full-scale groups, two seeds
   * - ``adc_lost``
     - No fault before a late first strobe, low at N - 1 clocks, high at N,
       cleared by the next strobe, for N = 64, 200 and 255
   * - ``reset_mid_traffic``
     - Reset at random points inside a clock, outputs cleared at once, a
       strobe in the first clock after reset accepted and the next one
       checked for spacing
   * - ``sync_wrappers``
     - Reset assertion at once, release on the second rising edge, and the
       two-clock latency of ``bvr_sync``
