Load-step detector and fast response
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The transient path is two modules. ``bvr_step_detector`` takes every raw
error sample, subtracts the error that reference motion is expected to
cause, and runs the moving-sum difference filter that gives d. It also
classifies d against the thresholds and counts the confirmation runs.
``bvr_fast_seq`` turns the confirmed events into the DPWM mode and the
compensator hold, sizes each STEP from the deficit estimate, and starts a
follow-on STEP when a ramp outlasts the first one. The top
level feeds both with one arming signal, high in ON with no fault latched.

Everything between the raw strobe and ``mode_o`` is a seven-stage pipeline
with at most one carry chain per stage. A sample that confirms a step shows
STEP on ``mode_o`` seven clocks after its raw strobe, so the pins go high
nine clocks after the ADC strobe at the pins (one clock in the front end,
seven here, one in the DPWM), inside the 12-clock budget.

Ports
^^^^^

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Port
     - Dir
     - Use
   * - ``bvr_step_detector.cfg_i``
     - in
     - ``detect_cfg_t``, captured with each strobe
   * - ``raw_valid_i``, ``raw_data_i``
     - in
     - Raw stream from the front end
   * - ``vref_i``
     - in
     - Reference code from ``bvr_ref_gen``
   * - ``armed_i``
     - in
     - Clears the confirmation runs while low
   * - ``d_valid_o``, ``d_o``, ``status_o``
     - out
     - d of each sample, for the status and the testbench
   * - ``sample_valid_o``, ``sample_o``
     - out
     - ``detect_sample_t`` to the sequencer
   * - ``bvr_fast_seq.cfg_i``
     - in
     - ``fast_cfg_t``
   * - ``mode_o``, ``hold_o``
     - out
     - DPWM mode and compensator hold
   * - ``set_all_o``, ``freeze_o``
     - out
     - For the phase manager and the balance trims (not connected yet)
   * - ``status_o``
     - out
     - Mode, lockout flag and the two event counts

Detector pipeline
^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 10 40 50

   * - Stage
     - Work
     - Registers
   * - 1 (T)
     - Pick rd from the reference delay line, diff = (rd <<< 8) - lag
     - ``s1_diff_q``, ``s1_err_q``, ``cfg_q``, clamped taps
   * - 2
     - lag += diff >>> k, and beside it diff - (diff >>> k) + 128
     - ``lag_q``, ``s2_predict_q``
   * - 3
     - x = sat(e - p, -2048, 2047)
     - ``s3_x_q``
   * - 4
     - S += x - x[n - M], shift the x history
     - ``sum_q``, ``x_history_q``, fill count
   * - 5
     - d = sat(S - S[n - D]), or 0 in the fill
     - ``d_q``, ``sum_history_q``, ``past_q``
   * - 6
     - Compare d with the five levels, runs, events, slope estimate g
     - ``sample_q``, runs, ``slope_q``

The prediction needs rd <<< 8 - lag[n], which the obvious order would
compute after the lag update. We use the identity rd <<< 8 - lag[n] =
diff - (diff >>> k) instead, so stage 2 runs the lag update and the
prediction side by side from the same difference. The arithmetic is
exactly the one the specification states.

Every setting is captured in ``cfg_q`` with the strobe and used from there
by every later stage. The next strobe is at least 16 clocks away, so one
copy serves the whole pipeline and a write lands on a sample boundary.
Only the tap selects and the reference latency are read from ``cfg_i``
directly, in the strobe clock itself.

The moving sum is a running sum, S[n] = S[n-1] + x[n] - x[n-M], over an
eight-entry history of x. It is exact because the history holds zeros after
a restart, so no stale x can leave the sum. The sum history for the
D-sample difference is another eight entries. Both are shift registers with
an 8:1 read mux, about 220 flops together. A restart is flagged in stage 1
when the clamped taps differ from those of the previous sample, and it
clears both histories as the sample enters them.

Sequencer
^^^^^^^^^

The mode register, the elapsed-clock count, the lockout count and the
re-entry block are updated every clock. A sample acts in the clock in which
``sample_valid_i`` is high, six clocks after its raw strobe. Timer exits
(the sized length and the maxima) can happen in any clock.

The elapsed count is 0 in the first clock of a mode, and an exit is
decided when elapsed + 1 reaches the limit, so a limit of L gives exactly L
clocks on ``mode_o``. The lockout count is loaded at an exit and counts
down in LINEAR. Any entry clears it, which is how a relock during the STEP
lockout ends that lockout.

STEP sizing
^^^^^^^^^^^

At entry we capture the ``past`` sum of the entering sample (S_M[n - D],
the level of e before the step) and its slope estimate g. From then on the
jump is the present sum minus that captured level, so it keeps growing
while e rises through a slow load ramp, and the STEP grows with it. A
sample that keeps the STEP going is sized again. The decision clock scales
both gains by the populated count (an 8 x 9 multiply by a table entry,
beside the mode logic), and sizing then takes three stages (one 16 x 12
multiply, one three-input add with the rounding constant, and the clamp),
so the new length lands four clocks after the sample acts.
The first length of a STEP lands in its fourth clock, which is why a STEP
lasts at least four clocks whatever the settings.

The entering sample is a poor judge of the deficit. A 40 A step at
400 A/us is confirmed about 190 ns after it starts, but the sample that
confirms it was converted one sample period earlier, in the middle of the
ramp, so its jump is only part of the final one. When the length from that
sample could end the STEP, most 40 A steps got 12 to 19 clocks and the
STEP was over before the next sample could resize it. The re-entry block
then kept it from starting again, and a second dip followed. So a
positive deficit from the entering sample only records a length, and the
STEP waits for the next sample. A deficit at or below the minimum still
ends it at the minimum, because that is the case of inductors that
already carry surplus current (repetitive steps), where a long STEP would
ratchet the surplus up.

A long ramp is the hard case for this scheme. The samples lag the pins by
the ADC conversion, the pipeline and half the moving-sum window, so the L
that ends a STEP was computed from data taken while the load was still
rising, and once the all-on slew has outrun the ramp the estimate stops
growing. On a 120 A ramp at 400 A/us the STEP therefore ends after 23 to
33 clocks with the load still climbing, and the re-entry block keeps a
second STEP out until d comes back down. The linear loop, held to its slow
slew by ``u_max``, then has to carry the rest of the ramp.

The follow-on STEP fixes this. After a STEP that ended by the L of a later
sample, we keep sizing the samples that follow against the same reference,
and a relock sample whose size exceeds the STEP's length Q by more than
the margin Gm starts a new STEP right away, with no lockout. The growth of
the size from the sample that ended the STEP to the probe is the deficit
that the newer data still shows, and it is what separates the cases:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Case (8 phases, 0.6 and 1.2 V)
     - Growth at the first probe
     - d at the probe
   * - 40 A, 16 positions
     - 2 to 6 clocks
     - 28 to 43
   * - 80 A and 120 A ramps
     - 11 to 16 clocks
     - 43 to 73

These figures come from a debug print in the top-level step grids and are
not part of ``make test``. We took a margin of 12 clocks at eight phases.
It keeps every 40 A step at one STEP, and a ramp whose first probe falls
just short is caught by the next probe one sample later, because the
follow-on stays armed until a sample returns below ``step_exit_level``. The
margin is scaled by 8 / N like the gains, because at four phases a deficit
takes twice as many clocks. With a fixed margin of 8, a 40 A step at four
phases that was detected early (153.6 ns) grew by 18 clocks and got a
second STEP.

Two details keep the follow-on out of the repetitive-step case. A STEP
ended by the entering sample's size arms nothing, because an entering size
at or below the minimum means the inductors already carry surplus, and the
samples after such a STEP sized 13 to 17 clocks against an 8-clock STEP in
40 A steps at 1 MHz at 1.2 V, which gave a second STEP in 17 of 50
periods. And the probe needs the relock level, so it only fires while the
output is still falling fast.

The follow-on is an ordinary entry for the rest of the sequencer. It takes
the probe's ``past`` and slope as its reference and is sized from the
probe like an entering sample, so its own later samples can re-arm the
next follow-on. The probe's size goes through the same three sizing stages
as any other sample, and the entry is decided in the clock the size comes
out, three clocks after the probe, so the decision sees one 13-bit compare
more than before. Samples are 16 clocks apart, so at most one probe is in
flight and one register set (sum, past and slope of the latest probe)
serves the entry.

With the follow-on, the step grids of ``make test`` (top/step_grid_8ph_0v6
and top/step_grid_8ph_1v2) gave these undershoot cuts against the same
build with ``fast.enable`` at 0:

.. list-table::
   :header-rows: 1
   :widths: 16 14 14 14 42

   * - Step
     - Position
     - 0.6 V
     - 1.2 V
     - STEP entries and clocks (0.6 V, 1.2 V)
   * - 80 A
     - 3
     - 64.5 %
     - 63.5 %
     - 2 and 45, 2 and 51
   * - 80 A
     - 11
     - 59.1 %
     - 59.4 %
     - 2 and 50, 2 and 53
   * - 120 A
     - 7
     - 65.5 %
     - 57.6 %
     - 3 and 69, 2 and 58
   * - 120 A
     - 15
     - 69.7 %
     - 67.3 %
     - 2 and 62, 2 and 67

The 120 A figures at position 15 come from a run of the same grids with a
debug print in the sequencer, which gave the same undershoot with fast
mode. In the committed run, the overvoltage fault that follows the 120 A
case at position 7 (also seen with the rule before the follow-on) left the
rail unsettled for the case without fast mode. Every
40 A step kept one STEP of 20 to 27 clocks at eight phases.

Before this rule we tried two other ways, in top-level runs with the
scoreboard comparison off. Adding half the clocks elapsed at a later
sample's decision to its size lifted the 80 A cut from about 34 % to 60 %,
but left 120 A at 18 to 20 % at one position and grew some 40 A STEPs to
47 clocks. Letting a STEP that ended by its length restart on any relock
sample met 35 % on every 80 A and 120 A case, but under 40 A steps at
1 MHz it started a second STEP in most periods at 1.2 V and latched OV at
0.6 V. The follow-on is that restart, gated by the growth of the deficit.

The physics behind the gains is the following. One all-on clock adds about
8 x (12 V - Vout) / 150 nH x 2.604 ns, which is 1.56 A at 0.8 V. A jump of
e by one LSB through the 0.3 mOhm ESR is 2.08 A, and the sum over M = 4
samples counts it four times, so one unit of jump is 0.52 A or 0.335
all-on clocks. A slope of one LSB per sample is 22.5 A into 1.5 mF. It
makes d = M x D = 8 and g about 64, so one unit of g is 0.35 A or 0.226
clocks. With 6 fraction bits those ratios give gains of 21 and 14. The
all-on slew scales with the populated count and with 12 V - Vout. The
gains are set for 8 populated phases, and the sequencer scales them by
8 / N from a table in ``bvr_pkg`` (``slew_scale``, 5 fraction bits). We
take the populated count rather than the active count at entry, because
STEP drives every populated phase, and a rail shed to two active phases
still slews with all eight. The 12 V - Vout dependence is left out, since
it moves the slew by less than 4 % over 0.6 to 1.2 V.

The slope estimate g is a first-order low-pass of d with a gain of 8 that
stops on step samples, so at entry it still holds the slope from before
the step run. It is 16 bits and cannot overflow, because its fixed point
for the largest d (8 x 4095 + 7) is 32767.

Defaults
^^^^^^^^

The reset values were chosen in closed-loop runs of the top-level
testbench (plant, ADC noise of plus or minus 2 LSB, 8 phases, 0.6, 0.8 and
1.2 V, 40 A steps at 400 A/us at each of the 16 positions in a sample
period). Those runs are scratch work and are not part of ``make test``,
so the figures below only explain the choice. The committed measurement of
target 3 belongs to the top-level transient tests.

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - Setting
     - Value
     - Reason
   * - ``window``, ``delay``
     - 4, 2
     - A 4-sample window spans one period of the 8-phase ripple, and D = 2
       keeps the noise bound of d at plus or minus 8
   * - ``confirm``
     - 1
     - One extra sample keeps a single noisy d from firing, and the pins
       still went high 166 to 216 ns after the start of a 40 A step
   * - ``step_level``
     - 16
     - The largest d seen in steady state was 9 at 8 phases and 14 at 4
       phases, so 16 keeps a margin while a 40 A ramp still crosses it
       early
   * - ``release_level``
     - 20
     - Above the 1-phase ripple residue and the 4-phase noise (-14)
   * - ``step_exit_level``
     - 6
     - STEP normally ends by its size, so the return is only a backstop.
       Values from 2 to 12 made no difference.
   * - ``release_exit_level``
     - 0
     - RELEASE should end when the inductor current has come down to the
       load, which is when d turns positive. Each code of exit level ends
       RELEASE about 3 A early, and the compensator then restarts from a
       duty that was right for the old load. For a 40 A release the
       overshoot grew from about 30 mV at 0 to about 42 mV at 8.
   * - ``relock_step_level``
     - 24
     - Well above the noise, so only a real step cuts a RELEASE short
   * - ``predict_shift``, ``predict_latency``
     - 5, 2
     - The DAC register and the ADC conversion put the error two samples
       behind the code. With k = 5 the extremes of d during 0.8 to 1.2 V
       slews at 20 mV/us stayed at the noise level (-10 to 11), and at
       50 mV/us they were -12 to 15 against -30 to 31 without prediction.
       k = 3 and k = 7 both left more of the slew in d.
   * - ``step_gain``, ``slope_gain``
     - 21, 14
     - The physical values worked out above. With them the worst
       undershoot of a 40 A step was 16.9 mV at 0.8 V against 36.6 mV with
       fast mode disabled. Larger step gains made the resized STEPs
       overshoot, and in repetitive 40 A steps at 1.2 V (compensator hold
       masked) a step gain of 26 tripped the per-phase overcurrent where 21
       did not.
   * - ``step_min_clocks``, ``step_max_clocks``
     - 8, 96
     - A short STEP for a surplus, and 96 clocks (about 150 A of all-on
       slew) as the bound
   * - ``release_max_clocks``
     - 1023
     - The current falls at only 32 A/us at 0.6 V, so an 80 A release
       needs most of the 2.7 us that 1023 clocks give. At 384 clocks an
       80 A release ended with current still to remove.
   * - ``lockout_clocks``
     - 192
     - Half a microsecond, enough for the overshoot after a STEP to show in
       d and pass
   * - ``follow_margin``
     - 12
     - Between the growth of 40 A steps (at most 6 clocks at eight phases,
       9 when scaled from four) and that of 80 A and 120 A ramps (11 and
       more), on the high side, because a probe that misses is followed by
       another

Assertions
^^^^^^^^^^

The detector checks that the lag stays in range, that the running sum and
the slope estimate never wrap, that d, the fill count and both runs
saturate, that d is 0 during the fill and that a sample never carries both
events. The sequencer checks that the mode is LINEAR in the clock after
arming or the enable drops, that a lockout only exists in LINEAR, that
STEP never goes straight to RELEASE, and that the hold follows the mode.
It also checks that the elapsed count, the lockout count and both event
counts never wrap, that the sizing sum is exact, that a follow-on is only
armed with the re-entry block set and in LINEAR, and that a probe result
only starts a STEP from LINEAR.
