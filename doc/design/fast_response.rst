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
down in LINEAR. Any entry clears it, which is how a relock during a
lockout ends that lockout.

The lockouts keep the two modes from chattering, and the relock level is
what lets a real step through them. It needs no confirmation, so a single
sample at ``relock_step_level`` starts STEP in RELEASE and in either
lockout. We let it act in the RELEASE lockout too, because a rise that
comes after a STEP and its overshoot starts from a negative d, and its
relock sample often comes one sample before its confirmation. A relock
sample that also has ``step_return`` is not taken. That only happens with
the relock level set below the step exit level, and there the noise on d
would otherwise clear the re-entry block and start a new STEP in the
RELEASE lockout of every STEP, without end.

In the RELEASE lockout a confirmed step is refused, and only relock starts
a new STEP. A STEP that ends at its minimum leaves the linear loop to
carry the rest of the load step, so the output keeps sagging for a few
hundred nanoseconds after the exit. With 5 to 45 A steps at 1 MHz
(``top/repetitive_steps_rated_*_5a45a``), d then climbed past
``step_level`` once more (to about 17 to 19), and when a confirmed step
was still allowed there it started a second STEP 136 to 152 clocks after
the exit of the first, just as the load fell again. The rule therefore
relies on ``lockout_clocks`` of at least about 170 clocks, and the
default is 192. A real new step at 400 A/us usually reaches
``relock_step_level`` within two or three samples, so it still gets its
STEP in the lockout. The ``top/rise_after_step_*`` rows start 40 A rises
100 to 150 clocks after a STEP exit, and every one of them gets its STEP
within 250 ns. A rise that starts from the trough of d after the exit
(about -21 to -24) can peak below ``relock_step_level`` and get no STEP
at all, which the specification states as a limit of target 3, and the
``fast_seq/rise_in_release_lockout`` test keeps that behaviour.

A step whose run is confirmed just before a STEP lockout ends would
otherwise be lost. The detector raises ``step_event`` once per run, so if
that sample falls in the lockout and d stays between ``step_level`` and
``relock_step_level``, no later sample of the run can start a STEP. The
ignored event therefore sets ``deferred_q``, and the first sample after
the lockout without ``step_return`` starts the STEP, sized from that
sample like any entry. A clock without a sample starts nothing, so the
entry always has a sample to capture S_ref and g_ref from. The same flag
catches a step event on the sample that ends a RELEASE. At ``confirm`` 0
the first step sample of a rise can be that sample, and it would otherwise
be dropped with the RELEASE exit. A return, any entry or disarming clears
the flag. It can only be set with the re-entry block clear and it is
cleared by any entry, so it never meets the block or an armed follow-on.
The deferral is rare, because it needs the event in the last few clocks
of a lockout with d still below the relock level (fast_seq/deferred_step,
fast_seq/deferred_entry, fast_seq/deferred_after_release and
fast_seq/release_recovery build the cases from detector samples).

A rise that comes after a lockout has ended, while the output is still
rising from a release, still needs a confirmed step from a negative d, and
this is where target 3 is not guaranteed. The case follows a fall whose
release was confirmed in the RELEASE lockout of the STEP before it. That
release gets no RELEASE, the surplus current stays in the inductors, and
d is still well below zero when the load rises again. We tried three
changes in local runs, and none is in the design:

- Starting STEP from any relock sample in LINEAR catches most such rises,
  whose relock sample comes one sample before the confirmation. But it
  moves the entry of many ordinary steps one sample earlier, ahead of the
  sample that the sizing was tuned on, and it cannot catch a rise whose d
  never reaches ``relock_step_level``.
- Letting relock act outside a lockout only when the slope estimate shows
  a surplus (g at or below -64) made the rail reach the UV level more
  often when the rise came soon after the fall.
- A deferred release, the mirror of the deferred step, removes the surplus
  at its source, but it made the repetitive loads latch OV or UV.

STEP sizing
^^^^^^^^^^^

At entry we capture the ``past`` sum of the entering sample (S_M[n - D],
the level of e before the step), clamped at zero, and its slope estimate
g. The entering sample itself is sized from its own ``sum`` minus its own
``past``, which is d before saturation. From then on the jump is the
present sum minus the captured level, so it keeps growing while e rises
through a slow load ramp, and the STEP grows with it. A sample that keeps
the STEP going is sized again. The decision clock scales both gains by the
populated count (an 8 x 9 multiply by a table entry, beside the mode
logic), and sizing then takes three stages (one 16 x 12 multiply, one
three-input add with the rounding constant, and the length limits), so the
new length lands four clocks after the sample acts. The first length of a
STEP lands in its fourth clock, which is why a STEP lasts at least four
clocks whatever the settings.

The entering sample is a poor judge of the deficit. A 40 A step at
400 A/us is confirmed about 190 ns after it starts, but the sample that
confirms it was converted one sample period earlier, in the middle of the
ramp, so its jump is only part of the final one. If the length from that
sample could end the STEP, a 40 A step would be over before the next
sample could resize it, the re-entry block would keep it from starting
again, and a second dip would follow. So a positive deficit from the
entering sample only records a length, and the STEP waits for the next
sample. A deficit at or below the minimum still ends it at the minimum,
because that is the case of inductors that already carry surplus current
(repetitive steps), where a long STEP would ratchet the surplus up.

The clamp at zero matters when a step comes while the output still sits
above the setpoint, so that ``past`` is below zero. The surplus charge in
the output capacitors already covers part of the step, and a jump measured
from below zero would size the STEP for a deficit that is not there. We
clamp the captured reference but not the jump of the entering sample.
That sample decides whether the STEP may end at the minimum, and sized
from zero a real rise that comes while the output is high can fall to the
minimum. Its STEP would then end after max(L, 4) clocks, before the next
sample could resize it, and the undershoot cut of target 3 can be lost.

Take ``past`` = -96 and ``sum`` = 20 at entry. The entering sample sizes
from 116, which at the default gains gives 38 clocks, so the STEP waits
for the next sample. If that sample has ``sum`` = 40, it sizes from 40
(not 136) and gives 13 clocks, so the STEP ends when that length lands.
Short rated pulses at two populated phases (4 A, then 26 A for 96 clocks
and 4 A for 439 clocks, repeating) are the case that needs the clamp. With
the later samples sized from below zero, each pulse gets a STEP for its
whole rise, the surplus cannot be taken out within a period, and OV
latches partway through the row. Sized from the setpoint, the row passes
(top/repetitive_load_pulse_1v0_2ph_4a26a). The clamp is one compare and a
mux in front of the reference register. The probes and the follow-ons of a
chain size against the clamped reference too (fast_seq/step_reference,
fast_seq/follow_on_reference).

A long ramp is the hard case for this scheme. The samples lag the pins by
the ADC conversion, the pipeline and half the moving-sum window, so the L
that ends a STEP was computed from data taken while the load was still
rising, and once the all-on slew has outrun the ramp the estimate stops
growing. On a 120 A ramp at 400 A/us a single STEP therefore ends with
the load still climbing, and the re-entry block keeps a second STEP out
until d comes back down. The linear loop, held to its slow
slew by ``u_max``, then has to carry the rest of the ramp.

The follow-on STEP fixes this. After a STEP that ended by the L of a later
sample, we keep sizing the samples that follow against the same reference,
and a relock sample whose size exceeds the STEP's length Q by more than
the margin Gm starts a new STEP right away, with no lockout. The growth of
the size from the sample that ended the STEP to the probe is the deficit
that the newer data still shows, and it is what separates the cases. A
40 A step shows little growth at its first probe, while an 80 A or 120 A
ramp shows much more. We took a margin of 12 clocks at eight phases, on
the high side, because a ramp whose first probe falls just short is caught
by the next probe one sample later (the follow-on stays armed until a
sample returns below ``step_exit_level``). The margin is scaled by 8 / N
like the gains, because at four phases a deficit takes twice as many
clocks. In the step grids of ``make test`` every 40 A step at eight phases
gets one STEP and every 80 A and 120 A step two (top/step_grid_8ph_* and
their ``_large`` variants), and every 40 A and 60 A step at four phases
gets one (top/step_grid_4ph_*). The one exception is the 80 A step at
position 7 and 1.2 V, which gets a single STEP of 46 clocks.

Two details keep the follow-on out of the repetitive-step case. A STEP
ended by the entering sample's size arms nothing, because an entering size
at or below the minimum means the inductors already carry surplus, and in
repetitive steps the samples after such a STEP size it longer than its
8 clocks. And the probe needs the relock level, so it only fires while the
output is still falling fast. Repetitive 40 A steps at 1 MHz get exactly
one STEP a period (top/repetitive_steps_0v6 and top/repetitive_steps_1v2),
and so do rated loads of eight phases at 0.6, 1.0 and 1.2 V
(top/repetitive_steps_rated_*).

The follow-on is an ordinary entry for the rest of the sequencer, except
that it keeps the reference of the STEP that started the chain. Its first
L is the probe's size against that reference, and that L can end it like
any later one, so its own later samples can re-arm the next follow-on.
The probe comes one or two samples after the STEP, so its own ``past``
already holds the sag of the deficit that is left, and a follow-on sized
against it would cover only the growth since the probe. Against the first
reference, a 2 to 122 A ramp gets two entries and 68 clocks of STEP, which
deliver 105.8 A of the 120 A (fast_seq/ramp_122a).

The probe's size goes through the same three sizing stages as any other
sample, and the entry is decided in the clock the size comes out, three
clocks after the probe, so the decision sees one more 13-bit compare. At entry the kept ``sum`` of the probe goes through the stages
again against the held reference. Samples are 16 clocks apart, so at most
one probe is in flight and one register serves the entry.

Steps of 60 to 80 A can fall between the two rules. A probe made after
the STEP shows only the deficit that is left, yet it is compared with
Q + Gm, which counts the delivered current twice. On a 2 to 82 A ramp the
probes stay under Q + Gm and d settles above the return level, so neither
a follow-on nor a return comes, and one STEP of 25 clocks delivers 38.9 A
of the 80 A (fast_seq/ramp_82a, a known issue). Comparing the probe with
Gm alone, after taking off the sag since the reference, would start
follow-ons that overshoot, because the follow-on itself is sized against
the sagged reference.

In the step grids at eight phases the two STEPs of an 80 A or 120 A step
last 54 to 93 clocks in all, and every 40 A step keeps one STEP of 20 to
27 clocks. The inductors peak at up to 143.1 A on the 120 A steps
(top/step_grid_8ph_0v6_large), because the later samples of a follow-on
still see the sag since the first reference. The undershoot cuts are
tabled in the verification plan. A plain restart on any relock sample
after a STEP that ended by its length would serve the ramps as well, but
under repetitive steps it would start a second STEP in most periods. The
follow-on is that restart, gated by the growth of the deficit.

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

The reset values suit the reference plant with ADC noise of plus or minus
2 LSB at 0.6 to 1.2 V. The figures below come from the tests named with
them, and the full measurement of target 3 is in the verification plan.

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
     - One extra sample keeps a single noisy d from firing, and fast mode
       still reaches the pins within 208.3 ns of the start of a 40 A step
       (top/step_grid_8ph_1v2)
   * - ``step_level``
     - 16
     - Above the steady-state d of ripple and noise with a margin, while a
       40 A ramp still crosses it early. The false-trigger tests see no
       event in over 100,000 armed samples at one, four and eight phases
       (top/false_trigger_*)
   * - ``release_level``
     - 20
     - Above the 1-phase ripple residue and the 4-phase noise
   * - ``step_exit_level``
     - 6
     - STEP normally ends by its size, so the return is only a backstop
   * - ``release_exit_level``
     - 0
     - RELEASE should end when the inductor current has come down to the
       load, which is when d turns positive. Each code of exit level ends
       RELEASE about 3 A early, and the compensator then restarts from a
       duty that was right for the old load
   * - ``relock_step_level``
     - 24
     - Well above the noise, so only a real step cuts a RELEASE short
   * - ``predict_shift``, ``predict_latency``
     - 5, 2
     - The DAC register and the ADC conversion put the error two samples
       behind the code. With k = 5 a reference ramp at 20 or 50 mV/us
       gives no event (step_detector/predict_ramp), and VID slews at the
       full rate give no fast mode (top/slew_no_trigger_*)
   * - ``step_gain``, ``slope_gain``
     - 21, 14
     - The physical values worked out above. With them a 40 A step at
       eight phases dips at most 16.2 mV at 0.6 V and 16.4 mV at 1.2 V,
       against 35.8 and 35.5 mV at the same positions with fast mode off
       (top/step_grid_8ph_0v6, top/step_grid_8ph_1v2). Larger step gains
       make the resized STEPs overshoot
   * - ``step_min_clocks``, ``step_max_clocks``
     - 8, 96
     - A short STEP for a surplus, and 96 clocks (about 150 A of all-on
       slew) as the bound
   * - ``release_max_clocks``
     - 1023
     - The current falls at only 32 A/us at 0.6 V, so an 80 A release
       needs most of the 2.7 us that 1023 clocks give. A 120 A release at
       0.6 V and eight phases runs to the maximum
       (top/release_rated_8ph_0v6)
   * - ``lockout_clocks``
     - 192
     - Half a microsecond, enough for the overshoot after a STEP to show in
       d and pass
   * - ``follow_margin``
     - 12
     - Between the growth of 40 A steps and that of 80 A and 120 A ramps,
       on the high side, because a probe that misses is followed by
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
armed with the re-entry block set and in LINEAR, that a deferred step is
only held with the block clear and in LINEAR, and that a probe result
only starts a STEP from LINEAR.
