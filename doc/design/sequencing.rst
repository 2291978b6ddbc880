Power sequencer
~~~~~~~~~~~~~~~

``bvr_power_seq`` is a five-state machine (OFF, SOFT_START, ON, SOFT_STOP,
FAULT) with a handful of flags beside it. Everything it drives is either a
register or a plain decode of the state register, so the other units see a
clean edge one clock after each decision. The reference generator follows
the state through ``ref_cmd_o``, the compensator through ``comp_run_o`` and
the DPWM through ``switching_o``.

Ports
^^^^^

.. list-table::
   :header-rows: 1
   :widths: 24 8 68

   * - Port
     - Dir
     - Use
   * - ``cfg_i``
     - in
     - OPERATION bit and ``fresh_skip``
   * - ``ov_level_i``
     - in
     - ``prot.ov_level``, for the at-target switch-on
   * - ``en_i``
     - in
     - Enable pin, already synchronized in the top level
   * - ``raw_valid_i``, ``raw_data_i``
     - in
     - Accepted raw error samples from the front end
   * - ``ref_status_i``
     - in
     - ``vref`` and ``at_target`` of the reference generator
   * - ``fault_i``
     - in
     - Fault latch of the protection unit
   * - ``duty_valid_i``
     - in
     - Compensator output strobe
   * - ``ref_cmd_o``
     - out
     - Decode of the state: REF_ZERO, REF_SOFT_START, REF_TRACK,
       REF_SOFT_STOP, REF_HOLD
   * - ``comp_run_o``, ``switching_o``
     - out
     - Compensator started, phases allowed to switch
   * - ``ov_arm_o``, ``uv_arm_o``
     - out
     - Detector arming for the protection unit
   * - ``fault_clear_req_o``
     - out
     - FAULT and not enabled
   * - ``pgood_o``
     - out
     - ON and fault latch clear, registered at the pin
   * - ``status_o``
     - out
     - State, switching, OV and UV arming

Registers
^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Register
     - Meaning
   * - ``state_q``
     - Current state, reset to OFF
   * - ``skip_left_q``
     - Strobes still to be ignored in this SOFT_START, loaded with
       ``fresh_skip`` at entry
   * - ``ramp_restarted_q``
     - The reference status has shown ``vref`` 0 since SOFT_START entry
   * - ``comp_run_q``
     - Set at switch-on, cleared when leaving the running states and at
       SOFT_START entry
   * - ``run_age_q``
     - Clocks since ``comp_run_q`` rose, saturating at 80
   * - ``switching_q``
     - Set by the first duty strobe at age 12 or more
   * - ``ov_armed_q``
     - OV arming, set at switch-on or at target and held through FAULT

Soft start and switch-on
^^^^^^^^^^^^^^^^^^^^^^^^

At SOFT_START entry we load ``skip_left_q`` and drop the run, switching and
OV flags. Each strobe counts the skip down, and a strobe that finds it at 0
is fresh. The first fresh sample with e >= 0 switches on. As an example,
take the output pre-biased at 100 codes (62.5 mV) and the default skip of
3. The first three strobes after entry can still read e >= 0 from the
previous ramp, and they are thrown away. The following samples read
negative until r has climbed past 100 codes, and the first one that reads
0 or more starts the compensator in the next clock. Because the start
update of the compensator is a preload to the feedforward duty for that
vref, the first pulses match the output that is already there.

When the output sits above the target, e never reaches 0. Once the
reference is at target, OV is armed, and the next fresh sample with -e at
or inside the OV level switches on. If the output is further up than that,
there is no switch-on and OV, now armed, latches in the protection unit
after its debounce.

``switching_q`` is not set at switch-on. The compensator reads ``run_i`` in
the clock its decimated sample arrives and answers 9 clocks later, so a
duty strobe that comes earlier belongs to a stopped update (u = 0). We
count the age of the run and take the first duty strobe at age 9 or more.
With the decimated stream running that is at most 64 + 9 clocks after
switch-on, and an assertion fires at 4 x 256 + 10 clocks, the bound for
any legal strobe spacing. With strobes at least 16 clocks
apart, a stopped update never lands inside those 9 clocks in the top
level, so the ``duty_latency`` test places such strobes by hand.

Hazards
^^^^^^^

The reference status lags r by a clock and the generator only zeroes r in
the clock after it sees REF_SOFT_START. On a re-enable in the first clocks
of SOFT_STOP the status can therefore still show ``at_target`` in the first
clocks of the new SOFT_START. Taking it would arm OV against an output that
is far above the restarted ramp and latch a false OV. We only accept
``at_target`` after the status has shown ``vref`` 0 since entry. The
restart always shows 0 for at least a clock, and the target is never 0, so
this costs nothing in a normal start.

The protection latch rises one clock before the state reaches FAULT, so
``pgood_o`` is gated with ``fault_i`` and the pin never shows power good
together with a fault.

Verification
^^^^^^^^^^^^

The testbench (``dv/unit/power_seq``) surrounds the sequencer with
stand-ins for the reference generator (same one-clock status lag), the
plant (the output holds its pre-bias while tri-stated and tracks vref
while switching), the ADC (one strobe every 16 clocks, 20 clocks of
conversion delay) and the compensator (an update one clock after every
fourth strobe, its duty strobe 9 clocks later). A cycle model written from
the specification is compared with every output on every clock, and each
test adds its own checks of the switch-on strobe.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - What it shows
   * - ``prebias``
     - Three stale strobes with e >= 0 are ignored, switch-on follows the
       first fresh e >= 0 sample, switching after the first running update
   * - ``above_target_inside``
     - Output 120 codes above target: OV armed at target, switch-on with
       e < 0 on the next fresh sample
   * - ``above_target_beyond``
     - Output 200 codes above target: no switch-on, OV armed, FAULT, clear
       request once ``en_i`` is low
   * - ``enable_drop``
     - Enable drop before switch-on (OFF), after switch-on (SOFT_STOP) and
       in ON (SOFT_STOP to OFF at ``vref`` 0, switching throughout)
   * - ``reenable``
     - Re-enable in SOFT_STOP restarts tri-stated from 0, and a stale
       at-target status does not arm OV
   * - ``fault_states``
     - FAULT from OFF, SOFT_START, ON and SOFT_STOP, cleared by ``en_i`` low
   * - ``operation_off``
     - OPERATION off holds OFF, stops the rail and requests the clear
   * - ``reset_mid``
     - Reset in mid soft start with ``en_i`` held high
   * - ``duty_latency``
     - Duty strobes placed by hand 5, 8 and 9 clocks after ``comp_run``
       rose, only the last one starts switching
   * - ``random``, ``random_seed2``
     - 300 random changes of enable, fault, OPERATION, pre-bias, skip and
       target, with resets, every state visited
