Reference model and scoreboard
==============================

The reference model predicts what the error front end and the compensator
put on their observation points, bit for bit, from the pin strobes and the
compensator inputs alone. It is written from the interface specification
and not from the RTL. The model lives in the package
``bvr_ref_model_pkg`` (``dv/model``), and the module ``bvr_tb_scoreboard``
wraps it for the top-level testbench. Where the model and the design
disagree, the specification decides which one is fixed, and the case is
written down in ``dv/model/FAILURES.md``.

Model classes
-------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Class
     - Job
   * - ``front_end_model``
     - Takes one call of ``tick()`` per clock out of reset with the pin
       strobe of that clock. It applies the 16-clock spacing rule against
       the last accepted strobe, counts dropped strobes (the count
       saturates at 255), sums accepted samples in groups of four counted
       from reset and reports ADC lost from ``adc_lost_clocks``. Each
       accepted sample is handed to the registered raw-sample consumers.
   * - ``compensator_model``
     - Runs one update per decimated sample. It picks the update kind in
       the specified order (stopped, held, exit, start, swap, normal) and
       carries I, D_prev, x_prev, u_hold, the previous bank and the
       previous u between updates. Coefficients are kept per bank and
       start at ``PidCoefDefault``; limits and ``kff`` start at
       ``CfgDefault.comp``. ``set_coef()`` changes one coefficient, for
       the register tests to come.
   * - ``raw_sample_sink``
     - Abstract consumer of the accepted raw stream, with ``reset()`` and
       ``raw_sample()``. Each sample carries its index since reset, the
       clock it was accepted in, its code and the reference code seen in
       that clock.

All arithmetic is done in ``longint``, so no intermediate result can wrap.
Each shift, rounding constant and clamp is written as the
specification gives it. For example a normal update with x = 4 after a
start at ``vref`` 1280, with Kp = 6144, Ki = 1638, Kd = 7680 and
Kf = 32768, gives P = 98304, dI = 1638, D = 480 (30 duty LSB) and u = 577.

Note that the integrator clamp at plus or minus 2^30 cannot be reached.
With 13-bit limits, conditional integration always stops I first (S is
within 4096 + 2048 duty LSB of I), and a preload needs at most 12287 duty
LSB. The clamp is modelled anyway, and a cover point on it is expected
to stay empty.

Adding the load-step detector
-----------------------------

The detector model will be a class in the same package that extends
``raw_sample_sink``. The scoreboard creates it and registers it with
``front_end.add_sink()``. It then gets each accepted sample, with the
reference code it needs for the predicted-response removal, in the same
clock order as the decimator, and ``reset()`` at each logic reset. The
detector's settings come from ``CfgDefault.detect`` in the same way as
the compensator limits.

Scoreboard
----------

``bvr_tb_scoreboard`` has only inputs. The testbench connects the pins and
the observation points of the specification.

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - Port
     - Width
     - Connection
   * - ``clk_i``, ``rst_ni``
     - 1, 1
     - Clock and pin reset
   * - ``err_valid_i``, ``err_data_i``
     - 1, signed 9
     - Error strobe and code at the pins
   * - ``raw_valid_i``, ``raw_data_i``
     - 1, signed 9
     - ``u_front_end.raw_valid_o``, ``raw_data_o``
   * - ``dec_valid_i``, ``dec_data_i``
     - 1, signed 11
     - ``u_front_end.dec_valid_o``, ``dec_data_o``
   * - ``x_valid_i``, ``x_data_i``
     - 1, signed 11
     - ``u_compensator.x_valid_i``, ``x_data_i``
   * - ``run_i``, ``hold_i``, ``bank_i``, ``vref_i``
     - 1, 1, 1, 11
     - ``u_compensator.run_i``, ``hold_i``, ``active_bank_i``, ``vref_i``
   * - ``duty_valid_i``, ``duty_i``
     - 1, 13
     - ``u_compensator.duty_valid_o``, ``duty_o``

It reads its inputs just before the rising edge, as the design's flops
do, and checks each stream in the clock it is due.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Stream
     - Expected
   * - raw
     - Every accepted pin strobe of clock t, with the same code, in clock
       t + 1, and no other strobe
   * - decimated
     - The sum of each group of four predicted raw samples, in the clock
       after the group's fourth raw sample
   * - duty
     - u predicted from the observed x and from ``run_i``, ``hold_i``,
       ``bank_i`` and ``vref_i`` in the entry clock, in the 12th
       clock after entry. ``hold_seen`` is collected from all clocks.

The compensator is judged on its own inputs, so a front-end fault shows up
once, on the raw or decimated stream, and not again as a string of duty
mismatches.

The scoreboard keeps its own copy of the two-flop reset synchronizer. The
logic is taken as out of reset from the third rising edge after
``rst_ni`` rises, which is the first edge at which the design's flops
sample. While the copy is in reset, the model is reset, pending
predictions are dropped and any strobe on an observed stream is a
mismatch. Nothing is judged before the first fall of ``rst_ni``, because
the synchronizer flops start from random values.

A test calls ``report(ok)`` at its end. It prints the number of raw,
decimated and duty comparisons, the mismatch count and the first
mismatch, and returns ``ok`` only with no mismatch and at least one
comparison. A test that expects no traffic calls
``set_expect_comparisons(0)`` first. ``compared_count()`` returns the
total. The first ten mismatches are also printed as they happen, with the
time, the stimulus, the expected and the seen value.

Decimator dump and SciPy check
------------------------------

With ``+DUMP_DEC=1`` the scoreboard writes each raw and decimated sample
seen at the observation points to ``raw.txt`` and ``dec.txt`` in
``+OUTDIR``, one ``index value`` pair per line. The index restarts at 1
after every reset. ``dv/scripts/check_decimator.py <dir>`` reads both
files, filters each reset segment of the raw stream with
``scipy.signal.lfilter`` and a four-tap boxcar, takes every fourth output
starting with the fourth, and requires an exact match. It also checks the
boxcar with ``scipy.signal.freqz`` against
\|H(f)\| = \|sin(4 pi f / fs) / sin(pi f / fs)\| at fs = 24 MHz, with a
DC gain of 4 and nulls at 6 and 12 MHz. A missing or empty file, an
unreadable line or an index gap fails the check. Only a last group that
ends within a clock of the end of the run (or of a reset) may lack its
decimated sample, and the script says so when it happens.

Self-check
----------

The ``model`` test area (``dv/model/tb_model``) checks the model against
cases worked out by hand from the specification before it is used to
judge the design. Those cases use a fixed coefficient set of their own, so
a change of the default design does not move them.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - What it checks
   * - ``front_end``
     - Spacing against the last accepted strobe, dropped-strobe count and
       its saturation, groups from reset, full-scale sums (1020 and
       -1024), ADC-lost timing, sample indices given to a consumer
   * - ``update_kinds``
     - Start, normal, held, exit after held, exit on a hold between two
       entries, swap with the new bank's P, stopped with and without
       hold, reset, u_hold clamped at both limits, and the order of the
       rules when a hold meets a start
   * - ``saturation``
     - Output limits with conditional integration on both sides,
       derivative clamp at both ends with Kd and Kf at 65535
   * - ``rounding``
     - Half-LSB rounding of dI and of the derivative filter on both
       signs, floor of S to u
   * - ``scoreboard``, ``scoreboard_seed7``
     - The scoreboard against a behavioural stand-in with short strobe
       gaps, random run, hold, bank and reference, a strobe in the first
       clock out of reset and a reset in mid-traffic
   * - ``scoreboard_inject``
     - One duty value off by one LSB must give one mismatch and no more
   * - ``scoreboard_dump``
     - The dump files of a scoreboard run pass ``check_decimator.py``

The script itself was tried on synthetic dumps (a good stream, two reset
segments, full scale, a value off by one, shifted grouping, missing
groups, a missing file, empty files, a bad line and an index gap), and it
passed or failed as intended in all of them. That check is not part of the
test suite.
