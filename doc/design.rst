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
smaller than the sum of the units. Note that the synthesis of the whole
design is not fully repeatable, so a unit that did not change can move by
a few cells between runs. The last ``make synth-units`` ran on the
present RTL and gave the counts below, 69,945 in all against 61,293
cells for the flat netlist of ``make synth``. The DPWM is the largest unit,
because each of its eight channels holds its own on-time credit and pulse
counters.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Unit
     - Cells
   * - ``u_dpwm``
     - 19,349
   * - ``u_compensator``
     - 10,619
   * - ``u_current_balance``
     - 9,773
   * - ``u_fast_seq``
     - 5,402
   * - ``u_phase_mgr``
     - 5,385
   * - ``u_step_detector``
     - 4,224
   * - ``u_telemetry``
     - 3,920
   * - ``u_regfile``
     - 3,562
   * - ``u_load_line``
     - 2,810
   * - ``u_protection``
     - 1,676
   * - ``u_ref_gen``
     - 1,445
   * - ``u_coef_bank``
     - 596
   * - ``u_i2c_target``
     - 588
   * - ``u_front_end``
     - 390
   * - ``u_power_seq``
     - 164
   * - ``bvr_top`` and the synchronizers
     - 42
   * - Total
     - 69,945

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
