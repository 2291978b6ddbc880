Reference model and scoreboard
==============================

The reference model predicts what the error front end, the compensator,
the load-step detector and the fast-response sequencer put on their
observation points, bit for bit, from the pin strobes and the inputs of
each unit alone. It also predicts the output u' of the DPWM's ripple
canceller, which the top-level pulse check uses. It is written from the interface specification and not
from the RTL. The model lives in the package ``bvr_ref_model_pkg``
(``dv/model``). The module ``bvr_tb_scoreboard`` wraps it for the top-level
testbench, and the unit testbenches of the compensator, the detector and
the sequencer call it directly. Where the model and the design disagree, the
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
       carries I, O, D_prev, the sample history X[1] to X[4], the
       previous bank, the
       previous gain shift and the previous u between updates. The gain
       shift g is a register of its own, which ``tick_gain()`` loads from
       the active count in a cycle-start clock. It is called after that
       clock's update, so an update in the cycle-start clock still uses the
       old g. Coefficients are kept per bank and start at
       ``PidCoefDefault``, and the limits and ``kff`` start at
       ``CfgDefault.comp``. A testbench writes ``bank_coef`` and ``cfg``
       before each update.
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
   * - ``detector_model``
     - Runs the predicted-response removal, the difference filter, the
       sample flags, the confirmation runs and the slope estimate. It
       works per sample (``classify()`` in the strobe clock with the
       settings of that clock, ``confirm()`` with ``armed_i`` of clock
       T_n + 5) and per clock (``tick()``), which adds the latencies of
       ``d_o`` (T_n + 5) and ``sample_o`` (T_n + 6) and holds both between
       strobes, as the ports do. It also extends ``raw_sample_sink``.
   * - ``reg_file_model``
     - Holds every setting and both coefficient banks as the register map
       sets them. ``classify()`` judges a write by address and value
       alone (refused, setting, coefficient, swap or fault clear), and
       ``apply()`` puts an accepted one into ``cfg`` or ``bank_coef``
       (package ``bvr_reg_model_pkg``)
   * - ``i2c_monitor``
     - Passive view of the I2C bus from the target's side. It filters both
       lines exactly as the target does, tracks START, STOP, the bytes, the
       register pointer and every acknowledge, and reports each write
       request in the clock the target's SCL stretch would make it
       (same package)
   * - ``fast_seq_model``
     - Takes one call of ``tick()`` per clock with ``armed_i``, the sample
       strobe and the sample flags of that clock, and then holds what the
       sequencer shows in the next clock: the mode, the lockout, the
       re-entry block, the sized length and both event counts. It also
       reports what it decided (entry, relock entry, exit reason) for the
       tests and the coverage counts.
   * - ``canceller_model``
     - Takes one call of ``tick()`` per clock out of reset with
       ``switching_i``, the active count, whether the mode is LINEAR, the
       master carrier and the duty strobe of that clock. After a strobe it
       holds u', the correction c, the slot and what the strobe did
       (bypass, reseed, corrected, out of slot), and it counts each kind.

All arithmetic is done in ``longint``, so no intermediate result can wrap.
Each shift, rounding constant and clamp is written as the
specification gives it. Note that ``sat()`` tests the upper bound first,
so with u_min above u_max a value outside both limits gives u_max, and
that a held or stopped update reports neither saturation flag, even when
I - O + max(P, 0) lies outside limits written during the hold. For example a normal
update with x = 4 after a
start at ``vref`` 1280, with Kp = 6144, Ki = 1638, Kd = 7680 and
Kf = 32768, gives P = 98304, dI = 1638, D = 480 (30 duty LSB) and u = 577.

The gain shift scales Kp and Ki by 2^g and Kd by 2^g_d, and clamps each
at 65535, while Kf is used as the bank holds it. The derivative takes dx
against X[m], with the span m and the derivative shift g_d of the
specification's table (m = 4 at g = 2 and 3, g_d = 1 at g = 1 and 3). A
normal update shifts its x into the history one element at a time,
because a self-referencing assignment pattern gave wrong values in
Verilator 5.052. Stopped and preload updates fill all four with their x,
and held updates leave the history alone. For example, with Kd = 256,
Kf = 0 and a ramp of one code per update after a start at x = 0, D runs
8, 16, 24, 32, 32 at g = 3 and 4, 8, 12, 16, 16 at g = 2, so it settles at
4 x 2^g as at g = 0 and 1, only m updates later. The scaled Kp also sets the P of a
preload, so a swap preload after a count change puts I where the new g
gives the previous u. A normal update whose loop integrator I - O lies
past a limit while the bleed moves I towards it sets B and O to 0 and
goes on as usual. The model flags such an update in ``offset_dropped``
for the tests. Every exit and swap preload aims at the previous u clamped
to the limits of its own update. For example, with the default design and
kff = 65535, a start at vref 821 puts I at 820 LSB. When u_max drops to
700 during the hold, the exit at x = 80 (P = 25 LSB) gives I = 675 and
O = -145 LSB. The next update at x = 80 finds I - O = 820 above 700 with
B = -36.25 LSB, so it clears O, adds only dI (29500) and gives u = 700.
At x = -8 after that, u = 386.

Note that the integrator clamp at plus or minus 2^30 cannot be reached.
With 13-bit limits, conditional integration always stops I first (S is
within 4096 + 2048 duty LSB of I), and a preload needs at most 12287 duty
LSB. The clamp is modelled anyway, and a cover point on it is expected
to stay empty.

Detector and sequencer model
----------------------------

The detector model keeps the delay line of the reference code and the lag
(unsigned, 8 fraction bits) apart from the filter history, because a
restart clears only the filter. A restart is taken on the first sample
after reset and on every sample whose clamped M or D differs from the
previous sample's, so a setting that is written and restored between two
strobes causes none. The runs are cleared in every clock with ``armed_i``
low, and a sample confirms when its run becomes exactly C + 1, with C
read in its strobe clock. For example, at M = 4, D = 2 and C = 1, a step
of e from 0 to 10 gives d = 10, 20, 20, 20, 10, 0 on the samples after it,
and the step event comes on the second sample with d = 20.

The sequencer model follows the decision table of the specification in
its order. The length of a sample decided in clock c is computed and
clamped at once with the gains and bounds of clock c, and it takes part in
the exit test from clock c + 4. The entering sample's length is kept but
can end the STEP only when its size is at most ``step_min_clocks``, so at
the reset values a STEP entered with a larger size lasts until the second
sample's length lands, at least 20 clocks. The counts go up on every sample with an
event, whatever the mode, the arming and ``fast.enable``.

A STEP that ends by the length of a later sample arms a follow-on with Q,
the clocks the STEP lasted. While it is armed, a relock sample in LINEAR
without ``step_return`` is a probe, sized unclamped against the reference
of the STEP that ended. Its result is queued for three clocks, and a
probe above Q plus the scaled ``follow_margin`` enters STEP in that clock
if the follow-on is still armed at the start of it. With
``step_gain`` 64, no slope gain and eight phases, the size is the jump
itself and the margin is 12 clocks, so a STEP entered at a jump of 20 and
resized to 28 by the next sample lasts 28 clocks, and a probe that sizes
41 against the same reference starts a follow-on STEP three clocks after
the probe, where 40 would not.

Ripple canceller model
----------------------

``canceller_model`` keeps the eight slot estimates, their sum, the slot of
the previous strobe, the seeded flag and the active count of the previous
clock, all cleared by ``reset()``. In each clock it first clears seeded
when the canceller is not engaged or the count differs from the previous
clock's, so a strobe in a count-change clock reseeds. A strobe then does
exactly one of the three things of the specification. The correction is
formed from the estimates before the strobe, and only a strobe in the slot
after the previous strobe's gets one. The estimate update uses u, not u'.
Outside LINEAR a strobe is corrected but its slot does not learn. The
model flags ``range_ok`` low if an estimate or the sum ever leaves the
range that the specification proves, and the top-level testbench fails
the test then.

For example, with the estimates at 256 x 100 except slot 1 at 25747 and
slot 2 at 25605, 8 E_1 - F is 1024, exactly half an LSB, so c = 1 and a
strobe of u = 100 in slot 1 gives u' = 99. With slot 1 at 25600 and slot 2
at 26624 the difference is -1024, and c = 0.

In ``tb_top`` the model takes ``duty_valid_o`` and ``duty_o`` of the
compensator, ``u_dpwm.switching_i``, ``u_dpwm.active_count_i`` and
``u_fast_seq.mode_o`` of each clock, and a carrier that restarts at 0 in
every clock with ``u_dpwm.cycle_start_o`` high. The DPWM's duty register is
not an observation point, so u' is checked through the pulse widths at the
pins (see Top-level testbench).

Phase manager model
-------------------

``phase_mgr_model`` (package ``bvr_balance_model_pkg``) follows the rule
table of the phase manager clock by clock. The floor L is the smaller of
``phase.min_active`` and ``dpwm.populated``, both read from the inputs of
the clock. For example, with eight populated phases,
N = 2 and the floor raised to 4, the next two cycle starts take N to 3 and
4 by rule 6 and restart the dwell each time, and a drop in progress when
the floor reaches N is cancelled by rule 5.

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
   * - ``cycle_start_i``, ``active_count_i``
     - 1, 4
     - ``u_compensator.cycle_start_i``, ``active_count_i``, from which the
       scoreboard keeps the gain shift g
   * - ``scl_i``, ``sda_i``, ``scl_oe_i``
     - 1, 1, 1
     - I2C lines (wired-AND levels) and the target's ``scl_oe_o`` pin
   * - ``i2c_addr_i``
     - 7
     - Target address strap
   * - ``detect_cfg_i``, ``fast_cfg_i``
     - ``detect_cfg_t``, ``fast_cfg_t``
     - ``u_step_detector.cfg_i``, ``u_fast_seq.cfg_i``
   * - ``armed_i``
     - 1
     - ``u_fast_seq.armed_i``
   * - ``d_valid_i``, ``d_i``
     - 1, signed 13
     - ``u_step_detector.d_valid_o``, ``d_o``
   * - ``sample_valid_i`` and ``sample_*_i``
     - 1, 5 flags, signed 15, 15, 16
     - ``u_step_detector.sample_valid_o`` and each field of ``sample_o``
   * - ``status_d_i``, ``status_filled_i``
     - signed 13, 1
     - ``u_step_detector.status_o``
   * - ``mode_i``, ``fast_hold_i``
     - 2, 1
     - ``u_fast_seq.mode_o``, ``hold_o``
   * - ``lockout_i``, ``step_count_i``, ``release_count_i``
     - 1, 16, 16
     - ``u_fast_seq.status_o``

The fields of ``sample_o`` come in on ports of their own, so the
scoreboard does not depend on the layout of ``detect_sample_t``.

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
   * - detector
     - d, the fill flag and every field of ``sample_o`` predicted from the
       observed raw stream, ``vref_i`` and ``armed_i``, compared in every
       clock (d and the flags are held between strobes)
   * - fast mode
     - Mode, hold, lockout and both counts predicted from the observed
       samples and ``armed_i``, compared in every clock

The compensator is judged on its own inputs, so a front-end fault shows up
once, on the raw or decimated stream, and not again as a string of duty
mismatches. The detector and the sequencer are judged on their own inputs
in the same way.

Register traffic
~~~~~~~~~~~~~~~~

The scoreboard follows every register write from the bus pins, so no test
has to tell it what was written. Its ``i2c_monitor`` filters SCL and SDA
as the target does (two synchronizer flops and 21 equal clocks), so a
spike, a START or a STOP looks the same to both. A write request is due
in the clock after the one in which the filtered SCL falls behind the
eighth bit of a register's second byte, which is clock t of the register
file's request timing. The target's SCL stretch must start in that exact
clock (``scl_oe_i`` rising), or the scoreboard reports a mismatch.

Each request is judged as the specification says.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Write
     - Scoreboard
   * - Setting with legal fields
     - Taken into ``reg_file_model`` in clock t + 2, the clock in which the
       units see it, and must be acknowledged
   * - Coefficient
     - Judged in clock t + 2 against ``bank_i`` of that clock. A write to
       the inactive bank is taken there and must be acknowledged, and one
       to the active bank must be refused. Taking it one clock before the
       bank shows it changes no update, because an update uses only the
       active bank
   * - ``BANK_SWAP`` of 1
     - Must be acknowledged. The swap itself is seen on ``bank_i``
   * - ``FAULT_CLEAR`` of 1
     - Either answer is accepted, because the protection unit decides
   * - Anything else
     - Must be refused, and changes nothing

The acknowledge of each register is read on the ninth bit and compared
with the verdict, and an address byte must be acknowledged exactly when it
carries the strap. The compensator model takes its limits, ``kff`` and
both banks from the register shadow in every clock, and the detector and
sequencer models take their settings and the populated count from it too.
The shadow is also compared with the units' ``cfg_i`` and
``u_fast_seq.populated_i`` in every clock, and the first clock of each
difference is a mismatch. A pin reset returns the shadow to the reset
values and drops a write in progress, as it does in the design.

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
decimated, duty, d, flag and mode comparisons, the events and entries
seen, the register writes acknowledged and refused on the bus, the
mismatch count and the first mismatch, and returns ``ok`` only with no mismatch and at least one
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

Detector and sequencer testbenches
----------------------------------

Both testbenches drive their unit's ports directly and run the model on
the same rising edge with the same inputs, so every output is compared in
every clock out of reset (the detector's d, ``sample_o`` and
``status_o``, the sequencer's mode, hold, set_all, freeze and status).
Directed checks then look at what the model produced (a flag of a given
sample, an exit reason) or at lengths measured on the design's own
outputs (clocks of STEP, RELEASE and lockout on ``mode_o`` and
``status_o``). Stimulus for the detector comes as error codes and
reference codes per sample. At M = 1 and D = 1 d is one difference of e,
which is how the thresholds are hit exactly. The sequencer gets samples
with chosen flags, sums and slope, except in ``step_slow_ramp``, where a
plant in real arithmetic and the detector model close the loop through
the design's ``mode_o``.

Detector dump and SciPy check
-----------------------------

With ``+DUMP_DET=1`` the scoreboard, and the detector unit testbench in
``step_detector/filter_scipy``, write ``det.txt`` in ``+OUTDIR``. A sample
line holds ``index e vref d filled clock`` with the design's d, written
when d shows. A line ``settings M D predict_en k L`` (M and D clamped)
comes before the first sample and before every sample whose settings
differ, and ``end clock`` closes each reset segment.

``dv/scripts/check_detector.py <dir>`` works on the recording alone.

1. It computes the predicted response from the recorded reference codes
   and settings with its own implementation of the specification's
   formulas, clamps e minus it into the filter input range, and filters
   each run between restarts with ``scipy.signal.lfilter`` and the taps of
   S_M[n] - S_M[n - D] (1 on taps 0 to M - 1 and -1 on taps D to
   D + M - 1, summed where they overlap), clamped to the range of d. The
   first M + D samples of a run must report d = 0 and filled 0, and every
   later d must match exactly.
2. For every M and D with at least 1,024 filled samples, it identifies a
   24-tap FIR by least squares from the filter input and the recorded d
   and requires the difference taps within 1e-9, then compares
   ``scipy.signal.freqz`` of the identified taps with
   \|H(f)\| = 2 \|sin(pi f D / fs)\| \|sin(pi f M / fs) / sin(pi f / fs)\|
   at 33 frequencies from 0 to 12 MHz.
3. It estimates the same magnitude without a model, as \|Pxy / Pxx\| from
   ``scipy.signal.csd`` and ``welch`` on 256-sample segments, and requires
   it within 5 % of the peak gain of theory. A strong 6 MHz ripple tone in
   the input leaves a bias of about 3 % there, so the tolerance is looser
   than for the identified taps.
4. For M = 4 and 8 it requires the nulls at 6 MHz (the eight-phase ripple
   at 24 MS/s) and at 12 MHz in both measurements, and every setting must
   have zero gain at DC.

A missing file, a line that does not parse, an index gap, samples after
the last end line or no setting long enough for step 2 fail the check.
The script was tried on a synthetic recording before use, and it passes on
``step_detector/filter_scipy`` (M = 4, D = 2 with ripple, and M = 6, D = 3
with reference motion and prediction) and on ``top/detector_scipy`` (the
5 A steady state, including the soft start).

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
       hold, reset, a held value clamped at both limits, and the order of the
       rules when a hold meets a start
   * - ``derivative_span``
     - Span and derivative shift at every active count, the ramp above at
       every gain shift, a held update that leaves the history alone, the
       fill on an exit, a swap and a stopped update, reset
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
   * - ``detector_filter``
     - d of a ramp (M D s = 8) and of a step (10, 20, 20, 20, 10, 0), the
       fill of M + D samples, the slope estimate, step and release
       confirmation and returns, clamped M and D, d clamped at both ends
   * - ``detector_predict``
     - p and the lag at k = 1 and L = 1 for a reference step up and down
       (floor on the way down), prediction turned on without a transient,
       k = 0, L = 2, and the lag kept across a restart
   * - ``detector_runs``
     - Confirmation at C = 0 and 7, run saturation, a disarmed sample, C
       lowered below the run, a restart on M in mid-stream with the sums
       of the fill samples
   * - ``detector_timing``
     - d in T_n + 5, flags in T_n + 6, ``armed_i`` read in T_n + 5
   * - ``fast_seq_modes``
     - Entry and sizing, an entry length that cannot end the STEP, an
       update during STEP, exit by size, the RELEASE lockout, a release ignored but
       counted, RELEASE and its return, the STEP lockout, relock entry
   * - ``fast_seq_limits``
     - The 4-clock floor, a maximum of 2, a maximum lowered after the
       length landed, an entry length above and at the minimum, the slope
       gain, bounds read in the decision clock, the RELEASE maximum, a 1-clock
       lockout, relock from RELEASE and blocked by the re-entry block,
       disarm in mid-STEP, run-time disable, count saturation
   * - ``canceller``
     - The worked example of the specification reseeded in slot 0 and in
       slot 5 (u' = 542 in every slot after 120 carrier cycles, c = 19 in
       slot 2 and -2 in slot 0, every estimate within 8 of 256 u), one
       estimate update by hand, rounding at and next to both half LSB
       points, c clamped at 255 and -256 with u' saturated at 0 and 8191,
       an out-of-slot strobe that goes out uncorrected and still updates,
       the freeze outside LINEAR, the bypass at four phases and while not
       switching, and reseeds after a bypass, after a count change between
       strobes and in the strobe's own clock
   * - ``scoreboard``, ``scoreboard_seed7``
     - The scoreboard against a behavioural stand-in with short strobe
       gaps, random run, hold, bank and reference, a strobe in the first
       clock out of reset and a reset in mid-traffic
   * - ``scoreboard_inject``
     - One duty value off by one LSB must give one mismatch and no more
   * - ``scoreboard_fast_inject``
     - One d value off by one for one clock must give one mismatch and no
       more
   * - ``scoreboard_dump``
     - The dump files of a scoreboard run pass ``check_decimator.py``

The stand-in in the scoreboard tests computes its duty output with a
second implementation of the update rules (the class ``standin_pid`` in
the testbench), written apart from ``compensator_model``. Its bank 1 has
coefficients of its own, so swaps change P. Every duty comparison
therefore checks the model and the scoreboard together against an
independent result, and not the model against itself. The raw and
decimated streams of the stand-in are computed in the testbench as well.
Its detector and sequencer outputs come from a second copy of
``detector_model`` and ``fast_seq_model``, with ``armed_i`` toggled at
random, so these runs check the scoreboard's latencies, reset handling
and reporting for those streams but not the model's arithmetic there.
The detector and sequencer unit testbenches check that arithmetic against
the design.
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
