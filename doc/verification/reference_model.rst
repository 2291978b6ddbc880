Reference model and scoreboard
==============================

The reference model predicts what the error front end and the compensator
put on their observation points, bit for bit, from the pin strobes and the
compensator inputs alone. It is written from the interface specification
and not from the RTL. The model lives in the package
``bvr_ref_model_pkg`` (``dv/model``). The module ``bvr_tb_scoreboard``
wraps it for the top-level testbench, and the compensator unit testbench
calls it directly. Where the model and the design disagree, the
specification decides which one is fixed. An open case is listed with its
test in the known issues of the README.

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
       start at ``PidCoefDefault``, and the limits and ``kff`` start at
       ``CfgDefault.comp``. ``set_coef()`` changes one coefficient, for
       the register tests to come. A testbench that drives the
       coefficients or the settings itself writes ``bank_coef`` and
       ``cfg`` before each update.
   * - ``coef_bank_model``
     - Takes one call of ``tick()`` per clock out of reset with the swap
       request, the cycle-start strobe and the coefficient write of that
       clock, and then holds what ``bvr_coef_bank`` shows in the next
       clock: the active bank, both banks and the done and refused
       pulses. A write is judged against the bank active before the tick.
   * - ``raw_sample_sink``
     - Abstract consumer of the accepted raw stream, with ``reset()`` and
       ``raw_sample()``. Each sample carries its index since reset, the
       clock it was accepted in, its code and the reference code seen in
       that clock.

All arithmetic is done in ``longint``, so no intermediate result can wrap.
Each shift, rounding constant and clamp is written as the
specification gives it. Note that ``sat()`` tests the upper bound first,
so with u_min above u_max a value outside both limits gives u_max, and
that a held or stopped update reports neither saturation flag, even when
u_hold lies outside limits written during the hold. For example a normal
update with x = 4 after a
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

The compensator unit testbench uses the model in the same way. In the
entry clock it copies the limits, ``kff`` and the coefficients at the
compensator's ports into the model and runs one update, and in the 12th
clock it compares ``duty_o`` and every field of ``status_o`` with the
result. ``coef_bank_model`` predicts the ports of ``bvr_coef_bank`` in
every clock. The testbench reads nothing inside either unit. Checks on the
integrator and the derivative (frozen while the output is pinned, range reached, a
derivative pending before an exit) use the model's own state, because the
model's integrator is the expected one. A design whose state drifts from
it shows up as a u or status mismatch on a later update, and the RTL's
own assertions guard its internal registers.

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
``+OUTDIR``. A sample line holds ``index value clock``, where the index
restarts at 1 after every reset and the clock is counted from the end of
that reset. Each reset segment is closed in both files by a line
``end clock`` with the first clock that was not observed, written when
the logic enters reset or when the simulation finishes.

``dv/scripts/check_decimator.py <dir>`` reads both files and checks each
segment in three ways.

1. It filters the raw stream with ``scipy.signal.lfilter`` and a
   four-tap boxcar, takes every fourth output starting with the fourth,
   and requires an exact match with the decimated stream, each x in the
   clock after its fourth raw sample.
2. It identifies the taps by least squares from the recorded samples
   alone, with x[n] = h0 raw[4n+3] + h1 raw[4n+2] + h2 raw[4n+1] +
   h3 raw[4n] (indices from 0 within the segment), and requires
   h = [1, 1, 1, 1] within 1e-9. The raw stream must excite all four taps,
   so a constant or four-periodic input fails.
3. It runs ``scipy.signal.freqz`` on the identified taps and compares
   the result with \|H(f)\| = \|sin(4 pi f / fs) / sin(pi f / fs)\| at
   fs = 24 MHz, including a DC gain of 4 and the nulls at 6 and 12 MHz.

A missing file, a line that does not parse, an index gap, samples after
the last end line or segments that do not pair up fail the check. Because
x is due one clock after its last raw sample, a group may lack its
decimated sample only when that raw sample came in the last observed
clock of its segment (the clock before a reset or the end of the run).
The script says so when it happens, and any other missing x fails.

Compensator checks
------------------

Two scripts check the compensator against its floating-point design in
``dv/scripts/comp_design.py``, which is imported and not copied.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Script and test
     - Check
   * - ``check_compensator.py`` after ``compensator/freq_response``
     - Reads ``freq_response.txt`` (frequency, amplitude, measured gain
       4U/X in dB and its phase in degrees), computes C(z) with
       ``scipy.signal.freqz`` from the design's Kp, Ki, Kd and Kf at the
       same frequencies, and fails if any point is off by more than
       0.1 dB or 1 degree, or if the points do not cover 1 kHz to 3 MHz
       at four per decade
   * - ``comp_design.py <dir>`` after ``compensator/default_design``
     - Reads ``default_design.txt`` (the reset values of ``PidCoefDefault``
       and ``CfgDefault.comp`` written by the simulation), requires Kp,
       Ki, Kd, Kf and ``kff`` to equal the quantized design, requires the
       limits to hold the steady-state duty of every corner, and evaluates
       the loop with the package coefficients on the reference plant

The loop must reach a crossover of 60 to 100 kHz, a phase margin of at
least 45 degrees and a gain margin of at least 6 dB at 0.6 V and 1.2 V,
at 0 A and 120 A, with both the shortest and the longest latch wait, and
every closed-loop pole must lie inside the unit circle.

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
   * - ``coef_bank``
     - Swap at the first cycle start after the request, a request on a
       cycle start kept for the next one, merged requests, a second swap
       from a request on the swapping cycle start, writes refused and
       accepted, a write in the swap clock judged against the old bank
   * - ``scoreboard``, ``scoreboard_seed7``
     - The scoreboard against a behavioural stand-in with short strobe
       gaps, random run, hold, bank and reference, a strobe in the first
       clock out of reset and a reset in mid-traffic
   * - ``scoreboard_inject``
     - One duty value off by one LSB must give one mismatch and no more
   * - ``scoreboard_dump``
     - The dump files of a scoreboard run pass ``check_decimator.py``

The stand-in in the scoreboard tests computes its duty output with a
second implementation of the update rules (the class ``standin_pid`` in
the testbench), written apart from ``compensator_model``. Its bank 1 has
coefficients of its own, so swaps change P. Every duty comparison
therefore checks the model and the scoreboard together against an
independent result, and not the model against itself. The raw and
decimated streams of the stand-in are computed in the testbench as well.
Note that a rounding fault that moves I by a fraction of a duty LSB
rarely changes u in these short runs, so it can pass them. The
hand-computed cases above catch such faults.

The decimator script itself was tried on synthetic dumps (a good stream,
two reset segments, a group cut in the last clock before the end, a
group cut two clocks before it, a value off by one, a decimated sample a
clock late, a group missing in mid-segment, shifted grouping, constant
and four-periodic input, a missing file, empty files, a bad line, an
index gap and samples after the last end line), and it passed or failed
as intended in all of them. That check is not part of the test suite.
