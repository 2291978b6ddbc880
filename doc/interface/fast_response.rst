Load-step detector and fast response
------------------------------------

The detector (``bvr_step_detector``) differentiates the raw error stream
after removing the error that reference motion is expected to cause, and
marks load steps and releases. The sequencer (``bvr_fast_seq``) turns those
marks into the DPWM mode: STEP drives every populated phase high, RELEASE
holds every driven phase low, and LINEAR leaves the pins to the carrier.
Every quantity below is an exact integer, and the reference model must
reproduce every bit of d, of the sample flags and of the mode.

In the formulas, ``>>>`` is an arithmetic right shift (floor), ``<<<`` a
left shift, and ``sat(v, lo, hi)`` gives hi when v > hi, lo when v < lo and
v otherwise. A sample is one accepted raw strobe
(``u_front_end.raw_valid_o`` with ``raw_data_o``), and sample n arrives in
clock T_n.

Ports
~~~~~

.. list-table:: ``bvr_step_detector``
   :header-rows: 1
   :widths: 22 6 20 52

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``cfg_i``
     - in
     - ``detect_cfg_t``
     - Detector settings
   * - ``raw_valid_i``, ``raw_data_i``
     - in
     - 1, ``err_t``
     - Raw sample e[n] from the front end
   * - ``vref_i``
     - in
     - ``vref_t``
     - Reference code (top signal ``vref``)
   * - ``armed_i``
     - in
     - 1
     - Fast response armed (see Arming)
   * - ``d_valid_o``, ``d_o``
     - out
     - 1, ``detect_t``
     - Strobe and d of each sample, d held between strobes
   * - ``sample_valid_o``, ``sample_o``
     - out
     - 1, ``detect_sample_t``
     - Strobe and flags of each sample for the sequencer, held between
       strobes
   * - ``status_o``
     - out
     - ``detect_status_t``
     - Last d and the fill flag

.. list-table:: ``bvr_fast_seq``
   :header-rows: 1
   :widths: 22 6 20 52

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``cfg_i``
     - in
     - ``fast_cfg_t``
     - Sequencer settings
   * - ``armed_i``
     - in
     - 1
     - Fast response armed
   * - ``populated_i``
     - in
     - ``phase_count_t``
     - Populated count N (``dpwm.populated``) for STEP sizing
   * - ``sample_valid_i``, ``sample_i``
     - in
     - 1, ``detect_sample_t``
     - From the detector
   * - ``mode_o``
     - out
     - ``fast_mode_e``
     - To the DPWM ``mode_i``
   * - ``hold_o``
     - out
     - 1
     - To the compensator ``hold_i`` and the balance ``freeze_i``, high
       while the mode is STEP or RELEASE
   * - ``set_all_o``
     - out
     - 1
     - High in every clock in which the mode is STEP (to the phase manager)
   * - ``freeze_o``
     - out
     - 1
     - High while the mode is STEP or RELEASE or a lockout is active (to
       the phase manager)
   * - ``status_o``
     - out
     - ``fast_status_t``
     - Mode, lockout and the event counts

The fields of ``detect_sample_t`` are:

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Field
     - Type
     - Meaning
   * - ``step_event``
     - 1
     - Confirmed step (one sample per run)
   * - ``release_event``
     - 1
     - Confirmed release (one sample per run)
   * - ``relock``
     - 1
     - Relock sample
   * - ``step_return``
     - 1
     - d < ``step_exit_level``
   * - ``release_return``
     - 1
     - -d < ``release_exit_level``
   * - ``sum``
     - signed 15 (``sum_t``)
     - S_M[n]
   * - ``past``
     - signed 15 (``sum_t``)
     - S_M[n - D]
   * - ``slope``
     - signed 16 (``slope_t``)
     - Slope estimate g after sample n

Arming
~~~~~~

In ``bvr_top``, ``armed_i`` of both units is high in every clock in which
the power sequencer state is ON and no fault is latched
(``u_power_seq.status_o.state`` is ``SEQ_ON`` and ``u_protection`` has
``fault_o`` low). Every rule below reads ``armed_i`` in the clock it names.

Predicted-response removal
~~~~~~~~~~~~~~~~~~~~~~~~~~

The detector runs on every sample from reset, whatever the arming. With
r[n] the value of ``vref_i`` in clock T_n (the pin ``vref_o`` in clock
T_n + 1), L = ``predict_latency`` (0 to 7) and k = ``predict_shift``
(0 to 15), each sample computes:

.. code-block:: text

   rd[n]  = r[n - L]                  (0 for samples before reset)
   lag[n] = lag[n-1] + (((rd[n] <<< 8) - lag[n-1]) >>> k)
   p[n]   = ((rd[n] <<< 8) - lag[n] + 128) >>> 8     if predict_en
          = 0                                        otherwise
   x[n]   = sat(e[n] - p[n], -2048, 2047)

lag is unsigned 19 bits with 8 fraction bits and is 0 after reset. It
stays between 0 and 2047 x 256, so the update never wraps. lag is updated
on every sample, also while ``predict_en`` is 0, so turning prediction on
causes no transient. p lies within plus or minus 2048. With k = 0, lag
equals rd <<< 8 and p is 0. The delay line of r and lag are not cleared by
a restart (below), only by reset.

Difference filter
~~~~~~~~~~~~~~~~~

With M = ``window`` and D = ``delay``, each clamped into 1 to 8 (0 acts as
1, 9 to 15 act as 8):

.. code-block:: text

   S_M[n] = x[n] + x[n-1] + ... + x[n-M+1]            (signed 15, exact)
   d[n]   = sat(S_M[n] - S_M[n-D], -4096, 4095)        (detect_t)

A *restart* clears the history, so that x of every sample before it counts
as 0, clears the slope estimate and the confirmation runs, and starts the
fill. Reset is a restart, and so is a sample whose clamped M or D differs
from that of the previous sample. The first M + D samples after a restart
(the restarting sample included) are *fill samples*. A fill sample reports
d = 0, is neither a step, release nor relock sample, and does not update
the slope estimate. For example, at M = 4 and D = 2 the 7th sample after
reset is the first with a real d. A setting written and then restored
between two strobes causes no restart.

Sample flags
~~~~~~~~~~~~

Every sample is classified from its reported d (0 for a fill sample):

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Kind
     - Rule
   * - Step sample
     - not fill and d >= ``step_level``
   * - Release sample
     - not fill and -d >= ``release_level``
   * - Relock sample
     - not fill and d >= ``relock_step_level``
   * - Step return
     - d < ``step_exit_level``
   * - Release return
     - -d < ``release_exit_level``

The comparisons are between d (signed 13) and the unsigned 12-bit levels,
with no wrap. A fill sample therefore flags both returns unless the exit
level is 0.

Two run counts, step and release, count consecutive step and consecutive
release samples. Each is 4 bits and saturates at 15. A sample that is not
of the kind resets its run to 0. Both runs are held at 0 in every clock in
which ``armed_i`` is low, and a sample classified in a clock with
``armed_i`` low adds nothing. With C = ``confirm`` (0 to 7), ``step_event``
is set on the sample at which the step run becomes exactly C + 1, and
``release_event`` likewise. Each event is therefore raised once per run,
never while disarmed, and never on a fill sample. If C is lowered below the
present run, that run raises no event.

Slope estimate
~~~~~~~~~~~~~~

The slope estimate g (signed 16, about 8 times the recent d) is updated on
every sample that is neither a fill sample nor a step sample:

.. code-block:: text

   g[n] = g[n-1] - (g[n-1] >>> 3) + d[n]

and is kept otherwise. It cannot overflow for any d in range. A restart
clears it to 0. ``sample_o.slope`` is g after sample n, which for a step
sample is the value from before the step run.

Detector timing
~~~~~~~~~~~~~~~

Every setting of the detector is read in clock T_n and applies to sample n
as a whole. With the sample strobe in clock T_n:

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Output
     - Clock
     - Content
   * - ``d_valid_o``, ``d_o``
     - T_n + 5
     - d[n], also in ``status_o.d`` from that clock
   * - ``sample_valid_o``, ``sample_o``
     - T_n + 6
     - Flags, sums and g of sample n

``status_o.filled`` is 0 from reset and from T_n + 5 of a fill sample, and
1 from T_n + 5 of a sample that is not a fill sample. ``armed_i`` is read
in clock T_n + 5 for the runs of sample n.

Sequencer modes
~~~~~~~~~~~~~~~

The sequencer is a register stage: its decision in clock c shows on
``mode_o``, ``hold_o``, ``set_all_o``, ``freeze_o`` and ``status_o`` in
clock c + 1. The DPWM puts the mode on the pins one clock later still. A
sample acts in its decision clock T_n + 6 (when ``sample_valid_i`` is
high), so a step confirmed by sample n shows STEP on ``mode_o`` in clock
T_n + 7 and at the pins in clock T_n + 8, nine clocks after the error
strobe at the pins.

The sequencer is *active* in clock c when ``armed_i`` and ``fast.enable``
are both high in c. While it is not active, the mode is LINEAR from the
next clock, any lockout, the re-entry block and the deferred step are
cleared, and the samples are ignored. With ``fast.enable`` 0 the detector
and the event counts still run as long as ``armed_i`` is high.

While active, the decision in clock c is the first rule that holds:

.. list-table::
   :header-rows: 1
   :widths: 12 48 40

   * - Mode
     - Condition in clock c
     - Next
   * - LINEAR
     - the result of a probe qualifies (see Follow-on STEP)
     - STEP (follow-on entry)
   * - LINEAR
     - ``step_event``, no re-entry block, no lockout
     - STEP (entry)
   * - LINEAR
     - a sample without ``step_return``, deferred step set, no re-entry
       block, no STEP lockout
     - STEP (entry)
   * - LINEAR
     - ``relock`` without ``step_return``, no re-entry block, a lockout of
       either kind active
     - STEP (entry)
   * - LINEAR
     - ``release_event``, no RELEASE lockout
     - RELEASE (entry)
   * - STEP
     - ``step_return``
     - LINEAR, RELEASE lockout
   * - STEP
     - an L that can end the STEP has landed, and t + 1 >= L
     - LINEAR, RELEASE lockout
   * - STEP
     - t + 1 >= ``step_max_clocks``
     - LINEAR, RELEASE lockout
   * - RELEASE
     - ``relock`` without ``step_return``, no re-entry block
     - STEP (entry)
   * - RELEASE
     - ``release_return``
     - LINEAR, STEP lockout
   * - RELEASE
     - t + 1 >= ``release_max_clocks``
     - LINEAR, STEP lockout
   * - any
     - otherwise
     - unchanged

A flag counts only in a clock in which ``sample_valid_i`` is high. t is the
number of clocks the present mode has already been shown (0 in the first
clock of STEP or RELEASE, saturating at 1023). So a STEP of length L is on
``mode_o`` for exactly L clocks, and a mode with a maximum of 0 or 1 lasts
one clock. The settings ``step_max_clocks``, ``release_max_clocks`` and
``lockout_clocks`` are read in the clock of the decision.

A confirmed step during STEP or RELEASE (unless it sets the deferred step
below), and a confirmed release during STEP or RELEASE, are ignored. So is
a relock sample in LINEAR without a lockout (it can only start a STEP by
confirmation, as a deferred step or as a probe).

Lockouts and re-entry
~~~~~~~~~~~~~~~~~~~~~

An exit from STEP starts a RELEASE lockout and an exit from RELEASE a STEP
lockout, both of ``lockout_clocks`` clocks: with the exit decided in clock
c, the lockout is active in clocks c + 1 to c + ``lockout_clocks`` (none
at 0). A lockout exists only in LINEAR, and any entry ends it. During
either lockout a confirmed step is ignored, but a relock sample starts
STEP, and during a RELEASE lockout a confirmed release is ignored too. A
single relock sample therefore starts STEP in RELEASE and in either
lockout, and in LINEAR without a lockout a STEP needs a confirmed step.
A confirmed step ignored in a RELEASE lockout is dropped (the deferred
step below only follows a STEP lockout or a RELEASE).

A relock sample with ``step_return`` starts nothing. It can only occur
when ``relock_step_level`` is below ``step_exit_level``, and without the
rule, noise between the two levels would start a STEP in the RELEASE
lockout of every STEP, so the STEPs would never stop. Note that in either
lockout a single sample at ``relock_step_level`` starts STEP, so that level
must sit above the noise on d.

The re-entry block is set at every STEP entry and cleared in any clock in
which a sample has ``step_return`` and no STEP entry is decided. While it
is set no STEP starts, by confirmation or by relock. So after a STEP, d
must fall below ``step_exit_level`` at least once before the next STEP.

A confirmed step that is ignored because of a STEP lockout, or because
its sample ends a RELEASE, is not lost. The *deferred step* is set in a
clock in which the sequencer is active, the re-entry block is clear, no
entry is decided, and a sample with ``step_event`` and without
``step_return`` acts in one of two ways:

- in LINEAR with a STEP lockout active, or
- in RELEASE with the exit to LINEAR decided (on ``release_return`` or at
  the maximum).

It is cleared by any entry, by any sample with ``step_return`` and in any
clock in which the sequencer is not active. While it is set and no STEP
lockout is active, the next sample without ``step_return`` starts STEP, so
d has not fallen below ``step_exit_level`` between the confirmation and
that entry. A clock without a sample starts nothing. The sample that
starts the STEP is its entering sample for every other rule, so S_ref,
g_ref and the L at entry come from its ``past``, ``slope`` and ``sum``,
not from the sample that confirmed the step. A deferred step and the
re-entry block are never set together.

For example, with the defaults, a step run confirmed at d = 21 in the last
clock of a STEP lockout sets the deferred step, and the next sample (d =
36, 16 clocks later) starts STEP, sized from its own sums. Without it, the
samples after the lockout belong to a run that has already raised its
event, and the rise would get no STEP at all. Likewise, at ``confirm`` 0 a
rise whose first step sample (d = 17) ends a RELEASE by its
``release_return`` sets the deferred step, so the rise gets its STEP at
the first relock sample in the STEP lockout or at the first sample after
it.

A rise that comes while the output is still rising after a release starts
from a negative d, so it must climb further before it is detected. Inside
either lockout the relock row starts STEP at the first relock sample.
Outside a lockout the rise needs a confirmed step, and there target 3 is
not guaranteed. Such a rise can be confirmed later than 250 ns after its
start, or not at all when d reaches ``step_level`` only once and falls
back. The case arises after a fall whose release was confirmed in the
RELEASE lockout of the STEP before it, so that it got no RELEASE and the
surplus current is still in the inductors when the load rises again. How
late such a rise can be is not bounded by this specification.

A rise in the RELEASE lockout of a STEP has a limit of its own, because
there a confirmed step is dropped and only a relock sample starts STEP.
A rise that starts from a low d, as in the trough that follows the exit,
can be confirmed without ever reaching ``relock_step_level``. It then
gets no STEP at all, also after the lockout ends, because its run has
already raised its event. For example, with the defaults, a 40 A rise at
400 A/us from d = -21 to -24 peaks at d = 21 to 23, so it is confirmed in
the lockout but never relocks. A rise that does relock gets its STEP
one sample (41.7 ns) after its confirmation when noise keeps d below
``relock_step_level`` at the confirming sample. Target 3 is therefore
not guaranteed for a rise that is confirmed in a RELEASE lockout and
stays below ``relock_step_level`` there.

Follow-on STEP
~~~~~~~~~~~~~~

A STEP exit is *sized* when the row of the landed L decides it (so no
sample with ``step_return`` is valid in that clock) and that L came from a
sample after the entering one, or from the entry of a follow-on (an L
clamped to ``step_max_clocks`` is still an L). A sized exit arms a
*follow-on*, with Q the length of the STEP that ended (t + 1 in its exit
clock). An exit whose L came from the entering sample of a STEP entered
by a sample (by ``step_event``, a deferred step or ``relock``), an exit on
the return and an exit at the maximum arm nothing. The follow-on is
disarmed by any entry, by a sample with ``step_return`` and in any clock
in which the sequencer is not active, so it only exists while the re-entry
block is set.

While the follow-on is armed, a sample whose decision clock c is in LINEAR,
with ``relock`` and without ``step_return``, and in which no entry is
decided, is a *probe*. Its size is computed as in STEP sizing against the
S_ref and g_ref held by the sequencer (those of the STEP that ended), with
``populated_i``, ``step_gain`` and ``slope_gain`` of clock c, and it is
not clamped. With F the scale of N in clock c:

.. code-block:: text

   Gm        = (follow_margin * F) >> 5
   qualifies = size > Q + Gm

The sequencer keeps the ``sum`` of the latest probe. The probe result is
known in clock c + 3. If the probe qualifies, the mode is LINEAR and the
sequencer is active in clock c + 3, and the follow-on is still armed at the
start of that clock (a sample in clock c + 3 itself does not disarm it in
time), the decision in clock c + 3 is a follow-on entry, so STEP shows on
``mode_o`` from clock c + 4. The follow-on entry comes before every other
row, and a sample in its clock then only counts toward the event counts. A
probe that does not qualify, or whose result comes in any other state, has
no effect, and the follow-on stays armed for the next probe.

A follow-on entry is a STEP entry for every other rule: t starts at 0, any
lockout ends and the re-entry block stays set. It keeps S_ref and g_ref,
so every STEP of a chain of follow-ons is sized against the reference
captured by the STEP that started the chain (by ``step_event``, a
deferred step or ``relock``). Its size at entry is computed as for a later
sample, with jump = ``sum`` of the latest probe - S_ref, and with
``populated_i`` and the settings of clock c + 3. That L takes part in the
exit test from clock c + 7 on, and it ends the follow-on as soon as
t + 1 >= L, like the L of any later sample, which replaces it. A follow-on STEP that ends by
its size (from its entry or a later sample) arms the next follow-on with
its own Q. A follow-on entry is not counted in ``step_count``.

For example, at eight phases with the defaults (``follow_margin`` 12), a
STEP that ended after 28 clocks is followed by another when a relock sample
after it, and before any sample with ``step_return``, sizes above 40
clocks against the same reference. If the probe sizes 43, the follow-on
lasts 43 clocks unless a later sample sizes it again, and a later sample
that sizes 50 makes it last 50 clocks, counted from its own entry.

The growth of the size from the sample that ended the STEP to the probe is
the deficit that the newer samples still show, so a load that is still
ramping qualifies, and a step whose ramp had ended before the STEP does
not. At four phases the same deficit is twice as many clocks, and so is Gm.

STEP sizing
~~~~~~~~~~~

The length of a STEP is estimated from the current deficit, in clocks of
all-on slew. The estimate is made at entry and again for every later
sample whose decision clock keeps the STEP going. At entry the sequencer
captures S_ref and g_ref from the entering sample e (a follow-on entry
keeps them, see Follow-on STEP). With N the value of ``populated_i``:

.. code-block:: text

   S_ref = max(past[e], 0)
   g_ref = slope[e]
   F     = 256, 256, 128, 85, 64, 51, 43, 37, 32     for N = 0, 1, ..., 8
         = 32                                        for N = 9 to 15
   Gs    = (step_gain * F) >> 5
   Gg    = (slope_gain * F) >> 5
   jump  = sum[e] - past[e]          entering sample e        (signed 16)
         = sum[m] - S_ref            later sample m
   size  = (Gs * jump + Gg * g_ref + 32) >>> 6
   L     = min(max(size, step_min_clocks), step_max_clocks)

The gains are unsigned 8-bit with 6 fraction bits, set for eight populated
phases. F is 8 / N rounded to 5 fraction bits, and Gs and Gg are the gains
scaled by it (truncated, at most 2040), so at N = 8 they equal the gains.
The products and the sum are exact, and a size at or below
``step_min_clocks`` (including any deficit at or below zero) gives
``step_min_clocks``. With the decision clock of sample m in T_m + 6, its L
is computed from ``populated_i``, ``step_gain``, ``slope_gain``,
``step_min_clocks`` and ``step_max_clocks`` of that same clock and takes
part in the exit test from clock T_m + 10 on. It replaces the earlier L of
the same STEP.

The jump of the entering sample is d before saturation, whatever the sign
of its ``past``, so whether its L may end the STEP (see below) does not
depend on S_ref. A ``past`` below zero means that the output sat above the
setpoint before the step. The surplus charge in the output capacitors then
covers part of the step, so S_ref is clamped to zero and every later
deficit is measured from the setpoint. Every later sample of the STEP,
every probe and every follow-on entry of the chain sizes against the
clamped S_ref. For example, take an entering sample with ``past`` = -96
and ``sum`` = 20, at the default gains, eight phases and g_ref = 0. It
sizes from jump = 116 to (21 x 116 + 32) >>> 6 = 38, so it cannot end the
STEP. A later sample with ``sum`` = 40 sizes from jump = 40, not 136, to
(21 x 40 + 32) >>> 6 = 13.

The scale uses the populated count, not the active count. STEP drives every
populated phase high whatever the phase manager's active count (which STEP
also sets to the populated count), so the all-on slew, and with it the
number of clocks a deficit needs, follows the populated count. The same
deficit therefore needs 8 / N times as many clocks at N phases. In
``bvr_top``, ``populated_i`` is ``dpwm.populated``.

The entering sample only sees the start of a load ramp, so its L ends the
STEP only when its size is at most ``step_min_clocks``. A larger size from
the entering sample is recorded but cannot end the STEP, which then waits
for the L of the next sample. Every later L ends the STEP as soon as
t + 1 >= L. Before the first L of a STEP lands (clocks t = 0 to 2) the STEP
cannot end by its size either. So a STEP with a deficit at or below the
minimum lasts max(L, 4) clocks, and any other STEP lasts at least until the
L of its second sample lands, unless a return or the maximum ends it first.
For example, with strobes 16 clocks apart the second L lands in the clock
with t = 19, so such a STEP is on ``mode_o`` for at least 20 clocks.
The L at the entry of a follow-on comes from a probe, which is a later
sample of the chain, so it ends the follow-on like any later L.

Outputs and status
~~~~~~~~~~~~~~~~~~

``hold_o`` is high exactly while ``mode_o`` is STEP or RELEASE, including a
STEP entered from RELEASE by relock, where it stays high throughout.
``set_all_o`` is high exactly while ``mode_o`` is STEP. ``freeze_o`` is
high while the mode is not LINEAR or a lockout is active. ``status_o``
gives the mode, the lockout flag (a lockout of either kind is active) and
two 16-bit counts saturating at 65535: ``step_count`` goes up by one for
every sample with ``step_event`` and ``release_count`` for every sample
with ``release_event``, in the clock after the sample's decision clock,
whether or not the mode changes and also with ``fast.enable`` 0. A relock
entry and the entry of a deferred step add nothing unless their sample has
``step_event``.

Reset and settings
~~~~~~~~~~~~~~~~~~

Reset is a restart of the detector (history, fill, runs and g cleared),
also clears lag and the delay line of r, sets ``d_o`` and the status to
0, puts the sequencer in LINEAR with no lockout, no re-entry block, no
deferred step, no armed follow-on, no probe in flight and no sized length,
and clears both counts. A settings write changes nothing by itself. The
detector reads its settings with each strobe, and the sequencer reads its
own in every clock as stated above.

.. list-table::
   :header-rows: 1
   :widths: 32 12 56

   * - Setting
     - Reset value
     - Meaning
   * - ``detect.window``, ``detect.delay``
     - 4, 2
     - M and D, the register file accepts 1 to 8
   * - ``detect.confirm``
     - 1
     - C, extra consecutive samples to confirm
   * - ``detect.step_level``, ``detect.step_exit_level``
     - 16, 6
     - Step threshold and its return level, units of d
   * - ``detect.release_level``, ``detect.release_exit_level``
     - 20, 0
     - Release threshold and its return level
   * - ``detect.relock_step_level``
     - 24
     - Relock threshold
   * - ``detect.predict_shift``, ``detect.predict_latency``,
       ``detect.predict_en``
     - 5, 2, 1
     - k, L and the enable of the predicted-response removal
   * - ``fast.enable``
     - 1
     - Run-time enable of the fast modes
   * - ``fast.step_min_clocks``, ``fast.step_max_clocks``
     - 8, 96
     - STEP length bounds
   * - ``fast.release_max_clocks``
     - 1023
     - RELEASE maximum
   * - ``fast.lockout_clocks``
     - 192
     - Lockout after an exit
   * - ``fast.step_gain``, ``fast.slope_gain``
     - 21, 14
     - Sizing gains, 6 fraction bits
   * - ``fast.follow_margin``
     - 12
     - Margin of a follow-on probe, clocks at eight populated phases
