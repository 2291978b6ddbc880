Load-step detector and fast response (not built yet)
----------------------------------------------------

These units are not built yet. The rules below are fixed now because other
units and the tests plan around them, and the settings already exist in
``bvr_pkg`` (``detect_cfg_t``, ``fast_cfg_t``).

Detector
~~~~~~~~

On every accepted raw sample the detector forms d[n] = S_M[n] - S_M[n-D],
where S_M is the sum of the last M samples of e minus the predicted error
response to reference motion. A step is confirmed when d stays above
``step_level`` for C + 1 consecutive samples, and a release when -d stays
above ``release_level`` for C + 1 samples. A write to M or D restarts the
fill, and no event is raised until M + D samples have arrived.

STEP sizing and re-entry
~~~~~~~~~~~~~~~~~~~~~~~~

STEP is sized at entry from the deficit estimate and its length is updated
on every raw sample that arrives during STEP. The deficit is re-estimated
from the newest d, the current already delivered since entry (all-on slew
times the elapsed clocks) is subtracted, and the end time moves to match,
bounded by ``step_min_clocks`` and ``step_max_clocks``. A slow ramp (a
120 A step at 400 A/us takes 300 ns) is therefore served in full by one
STEP. After a STEP ends, no new STEP starts until d has fallen below
``step_exit_level`` at least once, so a 40 A step never fires twice.

Steps during RELEASE
~~~~~~~~~~~~~~~~~~~~

During RELEASE and during the lockout that follows a RELEASE, a step is
accepted without confirmation when d exceeds ``relock_step_level``
(default 24), and the sequencer goes straight to STEP. The full lockout
applies only to a RELEASE after a STEP, where the current overshoot that
ends a STEP would otherwise trigger a RELEASE and the two would chatter.
This keeps the fast response for repetitive steps at 1 MHz, where the load
returns about 0.5 us after it fell.
