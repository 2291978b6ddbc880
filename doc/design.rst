Design description
==================

Bourges-VRC regulates one GPU core rail with eight interleaved buck phases.
An external windowed ADC digitizes e = setpoint - Vout, and an external DAC
turns the block's reference code into the setpoint. Everything runs on one
384 MHz clock. The error feeds the linear loop, which decimates it by four
and runs a PID once per 64 clocks to set a common duty command. At three,
five, six and seven phases a ripple canceller in the DPWM first takes out
the part of that command that the aliased output ripple puts into each
update slot, so every phase sees the same average duty. Each DPWM
channel latches the command at its own cycle start, adds its balance trim
and a dither count, clamps the result into the legal pulse range and drives
its power stage. The sequencer and the protection unit decide when the
channels switch at all.

Data flow
---------

.. code-block:: text

   err pins -> front end -> raw samples --------> protection, sequencer
                         \-> decimated x -> compensator -> u -> canceller -> u' -> DPWM -> pwm pins
                                             ^      ^             ^
                              coefficient banks    vref      fault, switching
   isense pins ---------------------------------------------> protection
               \-> balance -> trims -> DPWM
                          \-> total -> load line -> AVP -> ref_gen
                                    \-> phase manager -> active count -> DPWM
   ref_gen (slew limiter) -> vref pins

Every stream between units is a one-clock strobe with its data and no
backpressure. The frame fixes the spacing: an error sample every 16 clocks,
a decimated sample every 64, a switching cycle every 512.

Fixed-point formats
-------------------

.. list-table::
   :header-rows: 1
   :widths: 28 22 50

   * - Path
     - Format
     - Note
   * - Error sample e
     - signed 9
     - 0.625 mV per LSB, window of plus or minus 160 mV
   * - Decimated x
     - signed 11, 2 fraction bits
     - Sum of four samples, so no division
   * - PID P, I, S
     - signed 32, 16 fraction bits
     - Duty LSB, every sum saturates
   * - PID D state
     - signed 16, 4 fraction bits
     - Keeps the filter multiply at 16 x 16
   * - Duty u
     - unsigned 13, 9.4
     - 9 bits compared against the carrier, 4 dithered
   * - Canceller estimate E
     - unsigned 21, 8 fraction bits
     - One per update slot, 256 u when settled, sum exact in 24 bits
   * - Reference r
     - unsigned 27, 16 fraction bits
     - Integer part drives the DAC
   * - Current sample
     - unsigned 8
     - 0.125 A per LSB
   * - Trim accumulator
     - signed 32, 22 fraction bits
     - Duty LSB, the trim is its rounded integer part (signed 10)
   * - Load-line filter
     - unsigned 26, 15 fraction bits
     - Current codes, times R (mOhm with 6 fraction bits) gives AVP
   * - AVP offset before rounding
     - unsigned 13, 4 fraction bits
     - Reference LSB, compared with the held code plus the hysteresis

Cells per unit
--------------

``make synth-units`` runs the synthesis of ``make synth`` with every module
kept as its own hierarchy and lists the cells of each unit of ``bvr_top``
(``syn/unit_cells.py`` reads the statistics). The flat synthesis of
``make synth`` optimizes across the unit boundaries, so its total is
smaller than the sum here (46,700 cells against 54,236 for the design before the ripple canceller, which brought ``make synth`` to 48,655 cells, and the pair average, the VID rise and the gain-shift rule after it to 48,688). The first column
is the design before the balance and telemetry datapaths were shared and
the compensator's five multipliers were cut to two, the second is the
present design. The phase manager and the sequencer grew with the
multi-phase add and the follow-on STEP. Units that were not changed move by a few cells between runs
because the synthesis of the whole design is not fully repeatable.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Unit
     - Cells before
     - Cells now
   * - ``u_compensator``
     - 14,441
     - 10,134
   * - ``u_dpwm``
     - 9,103
     - 9,103
   * - ``u_current_balance``
     - 18,045
     - 8,007
   * - ``u_fast_seq``
     - 4,815
     - 5,267
   * - ``u_step_detector``
     - 4,291
     - 4,313
   * - ``u_telemetry``
     - 6,187
     - 3,685
   * - ``u_regfile``
     - 3,617
     - 3,562
   * - ``u_load_line``
     - 2,933
     - 2,810
   * - ``u_phase_mgr``
     - 1,617
     - 2,499
   * - ``u_protection``
     - 1,575
     - 1,676
   * - ``u_ref_gen``
     - 1,408
     - 1,400
   * - ``u_coef_bank``
     - 596
     - 596
   * - ``u_i2c_target``
     - 588
     - 588
   * - ``u_front_end``
     - 390
     - 390
   * - ``u_power_seq``
     - 164
     - 164
   * - ``bvr_top`` and the synchronizers
     - 42
     - 42
   * - Total
     - 69,812
     - 54,236

Units
-----

.. include:: design/front_end.rst
.. include:: design/compensator.rst
.. include:: design/ref_gen.rst
.. include:: design/sequencing.rst
.. include:: design/protection.rst
.. include:: design/dpwm.rst
.. include:: design/balance.rst
.. include:: design/fast_response.rst
.. include:: design/i2c.rst
.. include:: design/registers.rst
