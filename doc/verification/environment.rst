Top-level testbench
===================

The top-level testbench ``tb_top`` (``dv/top``) closes the loop around
``bvr_top``. A power stage in real arithmetic turns the PWM pins into
inductor currents and an output voltage, an ADC model turns the DAC code
and that voltage into error samples, and a current-sense model returns
one sample per pulse of each phase. Checks run on every clock of every
test: a PWM pin monitor, a few sequencer and protection watches, and the
reference-model scoreboard on the front end and compensator streams. The
tests themselves are tasks in the same module, picked with ``+TEST``.

Everything is module-based SystemVerilog with tasks, built by Verilator
with ``--timing``. The clock runs at 384 MHz (2.604 ns, delays in ps), and
every model steps once per clock.

Files
-----

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - File
     - Contents
   * - ``tb_top.sv``
     - Clock, DUT, models, monitor, scoreboard, test selection
   * - ``tb_top_checks.svh``
     - Helpers, watchdog, always-on checks, end-of-test report
   * - ``tb_top_tests.svh``
     - One task per test of the main path and the ``run_test`` dispatch
   * - ``tb_top_regs.svh``
     - Register access tasks, the transfer server and the register tests
   * - ``tb_top_fast.svh``
     - Load-step, slew, relock, repetitive-step and false-trigger tests
   * - ``tb_top_balance.svh``
     - Balance, load-line and phase-management tests with their models
   * - ``tb_top_release.svh``
     - Rated-release test
   * - ``tb_top_loop.svh``
     - Loop-gain tests
   * - ``tb_top_rise.svh``
     - Load rises that meet a release, its lockout or its recovery
   * - ``tb_top_band.sv``
     - Phase current band and unplanned overcurrent latches
   * - ``../common/bvr_tb_i2c_ctrl.sv``
     - I2C controller on a wired-AND bus with a modeled pull-up. It honours
       clock stretching and checks the target's SDA set-up, hold and
       data-valid times
   * - ``bvr_tb_plant.sv``
     - Power stage and output filter
   * - ``bvr_tb_adc.sv``
     - Reference DAC and error ADC
   * - ``bvr_tb_isense.sv``
     - Per-phase current sense
   * - ``bvr_tb_pwm_monitor.sv``
     - Pin rules of ``pwm_o`` and ``pwm_oe_o``
   * - ``tb.f``, ``tests.txt``
     - File list and test list for the runner

Plant
-----

Each phase k has an inductor current i_k, and the output node has the
capacitor voltage v_c. With the switch-node voltage v_sw,k of the clock
that just ended, one step of dt = 2.604 ns is

.. code-block:: text

   i_k  += (v_sw,k - R_dcr,k * i_k - v_out) * dt / L
   i_c   = sum(i_k) - i_load
   v_c  += i_c * dt / C
   v_out = v_c + R_esr * i_c

The currents are updated first with the old v_out, then the capacitor with
the new currents (semi-implicit Euler). The fastest motion of this system is
the resonance of the eight inductors in parallel (18.75 nH) with the output
capacitor, at 1 / sqrt(L C / 8), about 1.9e5 rad/s. That gives
omega dt of about 5e-4, far inside the stable range of the method, so the
step is accurate and the switching ripple comes straight out of the
integration. The damping terms are slower still (8 R_esr / L is 16,000 per
second and R_dcr / L is 3,300 per second).

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Quantity
     - Default
     - Notes
   * - Input voltage
     - 12 V
     - ``vin``
   * - Inductance per phase
     - 150 nH
     - ``inductance``
   * - DCR per phase
     - 0.5 mOhm
     - ``dcr[k]``, settable per phase for mismatch
   * - Output capacitance
     - 1.5 mF
     - ``capacitance``
   * - ESR
     - 0.3 mOhm
     - ``esr``
   * - Body-diode drop
     - 0.7 V
     - ``diode_drop``

The switch node follows the pins. A driven phase (``pwm_oe_o`` 1) sits at
12 V with ``pwm_o`` high and at 0 V with it low, so negative current flows
through the low side as in a synchronous stage. A tri-stated phase
freewheels through a body diode: the node is at -0.7 V while the current
is positive and at 12.7 V while it is negative, and the current stops at
zero and stays there.

The load is a current source that moves to a new value at once or at a
given slew (``set_load(amps, amps_per_us)``), plus an optional resistor
(``set_resistor``). The source part fades out below 50 mV, so an output
left without drive decays to zero instead of going negative.
``step_load(amps, amps_per_us)`` is ``set_load`` with a time stamp: the
plant records ``step_start_time`` at the posedge that ends the first clock
carrying the new load, so a load-step test can time the pins against it.
``set_output`` sets a pre-bias, ``set_phase_current`` an initial inductor
current, and ``force_output(1, volts)`` makes an external source hold the
output (the back-feed cases). ``override_on`` lets the testbench drive the
switch nodes itself instead of the DUT pins.

The plant keeps an energy ledger: input energy, load energy, DCR, ESR and
diode losses, the energy taken by a forcing source and the stored energy
of the inductors and the capacitor. The inductor terms use the mean of the
old and new current of each step, which makes them exact for this update.

Error ADC and DAC
-----------------

The DAC output is ``vref_o`` times 0.625 mV with no delay. Every 16 clocks,
at the clock given by ``strobe_phase`` (0 to 15), the ADC takes the DAC
voltage minus v_out at mid-clock, rounds it to 0.625 mV, adds uniform
integer noise of -2 to +2 LSB and clamps the result to -256..255. The code
comes out on ``err_valid_i``/``err_data_i`` 16 clocks later. The noise
comes from its own xorshift generator, seeded from ``+SEED``
(``seed_noise``), and ``noise_on`` switches it off. ``strobe_phase`` is 0
unless a test sets it or ``+ADC_PHASE`` gives it.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Control
     - Effect
   * - ``late_start_clocks``
     - No strobe for this many clocks after ``rst_ni`` rises
   * - ``pin(1, code)``
     - Every strobe carries ``code`` until ``pin(0)``
   * - ``override_next(code, n)``
     - The next n strobes carry ``code`` (queued)
   * - ``cancel_overrides()``
     - Drops the codes still queued by ``override_next``
   * - ``perturb_next_amplitude``, ``perturb_next_period``,
       ``perturb_next_origin``, ``perturb_switch``
     - A sine of that amplitude (volts) and period (clocks), at phase 0 in
       the origin clock, is added to the error before rounding from the
       origin clock on. ``last_error`` gives the error without the sine at
       the conversion of the last strobe
   * - ``strobes_stopped``
     - Conversions go on, strobes are not sent
   * - ``inject(code)``
     - One extra strobe in the next clock

For samples in one exact clock, ``tb_top`` can also take the error and
current pins over with ``direct_err`` and ``direct_isense``.

Current sense
-------------

The model returns the inductor current at the middle of each pulse, which
for a ramp is the phase's average current over the switching cycle. The
plant steps each phase at the rising edge with the pin level of the clock
before, so the current seen at mid-clock j of a pulse (counting from 0 at
the first high clock) is the current after j on-clocks, and the one seen in
the first clock after the pulse is the current after all n. For an even n
the sample is the current after n / 2 on-clocks, and for an odd n it is the
mean of the currents after (n - 1) / 2 and (n + 1) / 2. Taking the lower of
the two for an odd n would read half a clock early, about 0.1 A low per
phase at full duty slope, and that bias alone moves the AVP code at 1 mOhm
by more than half a code at eight phases. The model keeps only the second
half of the record, so a pulse of any length is handled, which matters for
the long pulses of STEP. The current is converted at 0.125 A per LSB,
rounded to nearest and clamped to 0..255.

The sample is reported 4 clocks after the pulse ends. If f is the first
clock in which the pin is low or tri-stated again, ``isense_valid_i[k]`` is
high in clock f + 4 with the code on ``isense_data_i[k]``. A phase that
does not pulse gets no sample, and a pulse cut by a reset is still reported
(the strobe is lost if the logic is still in reset).
``add_offset(phase, amount, n)`` adds an offset to the next n samples of
one phase, which is how the overcurrent tests reach their levels.

Checks on every clock
---------------------

The PWM monitor takes ``ton_min`` (8), ``toff_min`` (16) and the populated
count from ``CfgDefault``.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Rule
     - Detail
   * - Minimum on time
     - Every high pulse lasts at least ``ton_min`` clocks, except a pulse
       cut by reset or one that overlaps fast mode
   * - Minimum off time
     - Every low gap between two pulses lasts at least ``toff_min`` clocks,
       except a gap that contains tri-state or reset, or ends in a rise
       that STEP forces
   * - Fast mode
     - Seen at the pins as every populated phase high at once, which never
       happens in interleaved operation, and read from
       ``u_fast_seq.mode_o`` (which leads the pins by one clock), so that
       RELEASE and one-phase STEP are seen too
   * - Fault
     - No rising edge of ``pwm_o`` while ``fault_o`` is high
   * - Tri-state
     - ``pwm_o`` is 0 whenever ``pwm_oe_o`` is 0
   * - Reset
     - Every output at its reset value right after ``rst_ni`` falls and
       during reset. The first reset of a run falls 1 ps after time 0,
       and the monitor and the scoreboard see it one clock later. The
       synchronized reset starts from a random value, and Verilator applies
       an asynchronous reset only on an edge, so when the synchronizer
       already reads 0 the flops keep their random values until the first
       clock edge. Every later reset is judged from the clock in which the
       pin falls
   * - Known values
     - No X or Z on any output from the third clock after ``rst_ni`` rises.
       Verilator is two-state, so this rule can only fire in a four-state
       simulator. Under Verilator the build randomizes initial values
       instead (``--x-initial unique`` with ``+verilator+rand+reset+2``)
   * - Other pins
     - ``pgood_o`` and ``fault_o`` never high together

``tb_top`` adds its own watches:

* Error strobes. A copy of the front-end acceptance rule works from the
  pins alone. A strobe is accepted when it is the first one out of reset or
  comes 16 or more clocks after the last accepted one, and it reaches the
  logic one clock later. The copy counts dropped strobes and notes every
  clock in which ADC lost is due (64 or more clocks since the last accepted
  strobe).
* Switch-on. From SOFT_START entry (``u_power_seq.status_o``) the watch
  counts the accepted samples that reach the sequencer. The first
  ``seq.fresh_skip`` (3) are stale. No phase may start to drive until a
  later sample, also converted after the DAC took the restarted reference,
  shows e >= 0, or shows -e within the OV level once ``vref_o`` is at the
  boot VID. Phases still driven at entry must be off within ``ton_min``
  plus 4 clocks. The watch records the codes of the skipped samples, the
  first fresh code and the reference at switch-on, which the restart tests
  check.
* Faults. By default a rise of ``fault_o`` fails the test unless the test
  expects a fault, and every rise is logged with its first cause. The
  random tests set ``fault_judged`` instead, and each rise is then judged
  against the plant and the stimulus, as listed below. A fault that is not
  explained fails the test.
* Compensator range. Every ``duty_o`` strobe is known and inside
  ``u_min``..``u_max``.
* Overcurrent shadow. From the pins, the testbench keeps the latest code of
  every driven phase and counts consecutive current samples above the
  per-phase level and consecutive evaluations of the total above its level.
  The protection tests use it to prove that their stimulus gave exactly the
  intended count.
* PWM cycles. Every fully driven cycle of an active phase must start at
  its own cycle start (its offset from the carrier, which starts in
  the first clock out of reset) and last exactly n clocks, with n computed
  from the dither and the final clamp of the DPWM section. The duty used is
  u' of the latest ``duty_o`` strobe up to and including the phase's
  sampling point, four clocks before its cycle start, as the ripple
  canceller model gives it, plus the phase's trim. By default either dither bit
  is accepted, which still checks the interleave, the integer part and
  both clamp edges. With ``dpwm_strict`` set the dither bit must follow the
  phase's cycle count exactly.
* Scoreboard. ``u_scoreboard`` (``bvr_tb_scoreboard``) predicts the raw,
  decimated, duty, detector and fast-mode streams bit for bit, and
  ``report`` at the end of each test must return ok. It reads the I2C
  lines too and follows every register write that the block acknowledges,
  so the limits, ``kff``, both coefficient banks and the detector and
  sequencer settings reach the model in the clock they reach the units.
  A test writes settings over I2C only and never hands them to the
  scoreboard.
* Watchdog. Each test sets a clock limit, and passing it ends the test
  with ``TEST FAILED``.

* Phase current band. ``u_band`` (``tb_top_band``) averages each
  inductor current of the plant over every master carrier cycle and
  judges it against the mean of the active phases (below).

A judged fault is explained when its first cause matches what the plant
or the stimulus did within the last 512 to 1,024 clocks:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - First cause
     - Allowed when
   * - ``uv``
     - The plant error (DAC voltage minus v_out) exceeded the UV level less
       4 LSB
   * - ``ov``
     - The plant error went below minus the OV level plus 4 LSB
   * - ``oc_phase``
     - A phase current exceeded 29 A
   * - ``oc_total``
     - The sum of the inductor currents exceeded 145 A
   * - ``adc_lost``
     - The strobe copy had ADC lost due within the 8 clocks before the rise

The 4 LSB margin covers the ADC noise and rounding, and the current
margins cover the ripple between the mid-pulse sample and the peak.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - What it does
   * - ``plant_open_loop``
     - Drives the plant from the testbench with 35-clock pulses at 60 A
       and checks the average output, the output and phase ripple and the
       energy ledger against hand calculation, then the current-sense codes
   * - ``soft_start``
     - Soft start from 0 V to the boot VID and soft stop. Checks the clock
       of every reference code against the rate (r moves by the rate each
       clock from 0, or from the target), output tracking, ``pgood_o``
       timing and the tri-state at the end
   * - ``dpwm_dither``
     - ``soft_start`` with the exact dither check, which sweeps u through
       the low clamp edge where the dither bit alone decides each pulse
   * - ``steady_state_5a``, ``steady_state_120a``
     - Target 2. Average of v_out minus the DAC voltage over 1,000
       switching cycles, written to ``steady_state.txt``
   * - ``steady_state_5ph_light`` and ``_rated``, ``steady_state_7ph_light``
       and ``_rated``
     - The same with phase management off and five or seven populated
       phases, at a tenth of rated and at rated load (15 A per phase).
       Rated load is reached by a 2 A/us ramp from 5 A. They run the five
       and seven phase interleave with the canceller engaged long enough
       for the band to apply
   * - ``prebias_start``
     - Start into 0.5 V. No drive before the reference reaches the output,
       no discharge beyond 5 mV
   * - ``restart_partial_stop``
     - ``en_i`` falls, the reference falls to 0.5 V, ``en_i`` rises. Every
       strobe up to the third one in SOFT_START reads 0 or +1 (stale
       codes, below). Checks that those were the skipped samples, that the
       first fresh one reads the real error, that switch-on comes only when
       the reference is within 5 mV of the output, and no collapse or
       reverse current dump
   * - ``enable_through_reset``
     - Reset in ON with ``en_i`` high, with the same stale codes. Same
       switch-on checks, output kept, clean restart
   * - ``late_adc_start``
     - First ADC strobe 5 us after reset. No fault, normal start
   * - ``ov_start_beyond``
     - Output held at 1.0 V. OV latches at target, phases held low, a clear
       is refused while the output is held and granted after release
   * - ``ov_start_inside``
     - Output held at 0.85 V. Switching starts at target with no fault
   * - ``adc_pinned_high``, ``adc_pinned_low``
     - ADC pinned at 255 or -256 in ON. UV or OV latches, the fault state
       shows at the pins, ``duty_o`` stays in range
   * - ``prot_oc_phase``, ``prot_oc_total``, ``prot_ov``, ``prot_uv``,
       ``prot_adc_lost``
     - Each cause at one below its debounce (no fault) and at it (fault),
       with the exact clock of ``fault_o``, then a clear and a restart
   * - ``reset_mid_pulse``, ``reset_mid_soft_start``
     - Reset inside a pulse in ON and in mid soft start
   * - ``reset_first_clock``
     - Error and current samples in the first clock out of reset
   * - ``random_seed1`` to ``random_seed3``
     - Random pre-bias, inductor currents, DCRs and ADC strobe phase, then
       3.4 ms of random events (below). Every fault is judged
   * - ``decimator_scipy``
     - ``soft_start`` with the sample dump, checked by
       ``dv/scripts/check_decimator.py``
   * - ``loop_gain_*``
     - Crossover and phase margin in closed loop at three, four, seven and
       eight phases, measured with a sine through the ADC model and
       checked by ``dv/scripts/check_loop_gain.py`` (method and tolerance
       in the compensator design notes)

The stripped builds (``-GPHASE_MGMT=0``, ``-GTELEMETRY_AVG=0`` and both
together) each run ``soft_start`` and one random seed, as the tests
``*_no_phase_mgmt``, ``*_no_telemetry_avg`` and ``*_stripped`` with seeds
4, 5 and 6.
With ``PHASE_MGMT`` = 0 every populated phase stays active, and with
``TELEMETRY_AVG`` = 0 each telemetry register holds the latest sample of
its channel. The register tests run in these builds too
(``regs_reset_no_phase_mgmt``, ``regs_telemetry_no_avg``).

A few numbers in these tests come from the design rules rather than from
the plant. The DPWM clamp gives the same ``ton_min`` pulse for every u from
16 to 128 duty LSB, so near 0.19 V the loop stalls while the integrator
crosses that flat zone. The soft-start and soft-stop tests allow 15 mV of
tracking error above 0.3 V and 50 mV below. When switching starts with
the reference already at the output (after a reset in ON), every inductor
starts from zero at its own cycle start and the output rises about 25 mV,
so the first 100 us of ON are allowed 60 mV.

Stale codes
~~~~~~~~~~~

Our DAC model follows ``vref_o`` at once, so after a reset or a restart
every real conversion already sees the restarted reference and reads about
-256 against a charged output. To reach the hazard of a sample converted
against the old reference, ``send_stale_codes`` queues the codes 0 and +1
in turn in the ADC. They replace the real code of every strobe until
the switch-on watch has counted ``seq.fresh_skip`` samples in SOFT_START,
and the rest of the queue is then dropped, so from the first fresh sample
on the ADC converts again. A design that switched on at a stale sample
would start the phases with the reference near 0 and discharge the output.

Random events
~~~~~~~~~~~~~

After a hold of 20 to 200 us the random test draws one event:

.. list-table::
   :header-rows: 1
   :widths: 28 12 60

   * - Event
     - Weight
     - What it does
   * - ``en_i`` toggle
     - 2/16
     - ``en_i`` low for 5 to 105 us, in one case of three with a pin reset
       at a random point of it, then stale codes and ``en_i`` high
   * - Load step
     - 3/16
     - Up to 40 A at once, within 0 to 120 A
   * - Load ramp
     - 3/16
     - To 0 to 120 A at 0.5 to 20 A/us
   * - Pin reset
     - 2/16
     - At a random point of the switching cycle, held 1 to 41 clocks, with
       stale codes. ``en_i`` stays high, and the rail must reach
       ``pgood_o`` again (or a judged fault) within the soft-start time
       plus 20,000 clocks
   * - Spacing errors
     - 3/16
     - In 1 to 4 sample intervals, one or two extra strobes 1 to 15 clocks
       after an accepted one, with random codes. Each must be dropped
   * - Short ADC stall
     - 3/16
     - One or two strobes are not sent, a gap of 32 or 48 clocks, below
       the 64-clock lost time. No fault may follow

At a random clock between 150,000 and 1,000,000 the next event is instead
the planned fault of the run. On even seeds the load ramps at 10 A/us to
190 to 210 A, beyond the 180 A total OC level, and the first cause must be
``oc_total`` or ``oc_phase``. On odd seeds the ADC stops long enough for a
gap of 80 to 128 clocks, and ``fault_o`` must rise with ``adc_lost``
exactly 66 clocks after the last strobe. After any fault the test takes
``en_i`` low, waits for the clear (at most 300 us), brings a load above
120 A back to 0 to 40 A, and restarts with stale codes. At the end the
test prints the number of events, resets, stalls, injected and dropped
strobes and faults by first cause. It fails if the planned fault did not
happen, if no fault was judged, or if the pin copy and the scoreboard did
not both drop exactly the injected strobes.

Telemetry replay
~~~~~~~~~~~~~~~~

``regs_telemetry`` reads the telemetry registers through the pins and
judges every read against a replay of the samples that each channel takes.
The recorder keeps each sample with its strobe clock and also replays the
shared adder of the averaging unit. One sample enters the adder per clock,
from the clock after its strobe, and waiting samples go in this order:
output voltage, duty, then the total and phases 0 to 7 of one total
strobe. A block's mean is due two clocks after its last sample enters the
adder. With no other strobe nearby, ``TELEM_IOUT`` therefore shows a new
mean 3 clocks after the total strobe and ``TELEM_IPHASE7`` 11 clocks after
it. A one-sample block (k = 0) shows 3 clocks after its strobe, and the
``TELEMETRY_AVG`` = 0 build shows each sample 2 clocks after its strobe.

Load steps
~~~~~~~~~~

The load-step tests in ``tb_top_fast.svh`` share one case. The output is
first settled within 2 LSB of the setpoint, averaged over a switching
period, and that mean is the baseline. The step then starts a random number
of sample periods into the carrier and a set number of clocks (the
*position*, 0 to 15) after an ADC conversion, and ramps at 400 A/us. Over
the next 20 us the case records:

* the detection time, from the first clock that carries the new load to
  the first clock with every populated phase high at the pins,
* the undershoot, the baseline less the lowest output,
* the number of STEP entries and the clocks spent in STEP,
* the peak current of any one phase and of all phases together, from the
  plant.

The load then returns at 40 A/us, slow enough not to start a RELEASE, and
the output settles again before the next case. A fault ends the case at
once. The grids run every case with fast mode on and then with
``fast.enable`` written to 0, both with phase management off so that the
populated count is the active count. The cut is 1 minus the undershoot with
fast mode over the one without.

A run without fast mode can end in a fault (UV, or an overcurrent when few
phases are active). Its undershoot up to the fault is then a lower bound of
the real one, so a cut computed against it errs low, and a UV fault raises
it to the UV level (125 mV), the least the output must have reached. The
rail restarts through ``en_i`` and the grid goes on. With fast mode on any
fault fails the case.

Each test prints its table, writes it to ``step_grid.txt`` and puts the
worst figures in ``step_worst.txt``. Every case also gets a line starting
with ``peak current`` with the largest phase and total current for fast
mode on and off.

From the start of the ramp to the end of the settling after the return,
the case also keeps the largest current sample of any phase as it reaches
the pins (``isense_data_i`` with its strobe). The grids and
``step_from_shed`` read the per-phase level in force from ``OC_PHASE``
after start-up, and with fast mode on every case must keep its largest
sample below that level. A sample equal to the level fails too, although
the protection counts only samples beyond it, because a rated recovery
should not use any of the debounce. The largest sample of each test, with
fast mode on and off, is printed on a line starting with ``largest current
sample`` and goes into the ``sample_on`` and ``sample_off`` columns of the
table.

The grids take their cases from plusargs: ``+PHASES``, ``+VID``, ``+AMPS``
(a comma-separated list) and ``+POSITIONS`` (how many positions, spread
evenly over the sample period, so 4 gives 3, 7, 11 and 15).
``step_from_shed`` sheds the rail to ``+ACTIVE`` phases at 3 A with a
16-cycle dwell and drop time-out, puts the dwell back and steps by 40 A
from there.

Rated releases
~~~~~~~~~~~~~~

``release_rated`` (``tb_top_release.svh``) takes the load from rated
(15 A per populated phase) to 0 A at 400 A/us, with phase management off,
at ``+PHASES`` and ``+VID``. Before each release the load climbs back to
rated at 2 A/us and the output settles. The release then starts at one of
the positions 3, 7, 11 and 15 after a conversion, as in the load steps.
The four positions run with fast mode on and then again with
``fast.enable`` written to 0. Over the 20 us after the release and the
settling that follows, the case records the highest output above the
setpoint (in mV and ADC LSB), the lowest inductor current of any populated
phase, and the RELEASE and STEP entries. With fast mode on no cause may
latch and the overshoot must stay at or below the OV level read from
``OV``. With fast mode off a fault is allowed, the rail restarts, and an
overshoot up to an OV trip is a lower bound of what the linear loop alone
would give, because the OV hold pulls the phases low at least as hard.
No fast mode may be seen with ``fast.enable`` at 0. The table goes to the
log and ``release.txt``, and the worst figures to ``release_worst.txt``.

``rated_step`` runs one populated count with phase management off. Rated
load is 15 A per populated phase. The output is measured over 1,000
switching cycles at a quarter of rated load, the load steps to rated at
400 A/us, and the output is measured again. Each window must give an
average within 1 LSB of the setpoint, and the means of its single
switching periods must stay within 16 LSB (10 mV) of each other, which a
loop that rings or limit-cycles at that count breaks. ``+BALANCE_OFF``
writes ``balance.enable`` to 0 before the rail starts, to tell a fault of
the trims from one of the loop or the interleave.

False triggers
~~~~~~~~~~~~~~

``false_trigger`` runs laps at 0.6 and 1.2 V with phase management on, a
64-cycle dwell and the load line on. At light load (a tenth of rated) the
VID slews to the lap's voltage at the full rate and makes two 32-code
moves. The load then ramps at 0.5 A/us to rated, to 70 % of rated and back,
so the AVP offset moves the reference and the phase manager adds and drops
phases. Every confirmed step or release, every entry into STEP or RELEASE
and every STEP at the pins is a false trigger. The test counts the samples
taken while fast mode is armed and stops after the lap in which the count
reaches ``+SAMPLES``. Where the light load sheds the rail to one phase (at
one and four populated phases) the slews run at 5 mV/us, because one phase
cannot carry the 30 A that charges the output capacitor at 20 mV/us.

Limit writes in a fast mode
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``limit_in_fast_mode`` writes ``COMP_U_MAX`` so that the new value reaches
the compensator during a STEP, and ``COMP_U_MIN`` during a RELEASE. A write
reaches the compensator two clocks after its register request, and the
request leaves the I2C target in the clock in which SCL starts its one
stretch of the write. That clock is a fixed time after the SCL rise one
bit earlier, so the test fires the load change from that rise and retries
until the limit lands in the wanted mode. The invariant checker takes the
new limit in the same clock.

The limit lies 48 duty LSB past the duty the rail needed before the step
(below it for ``u_max``, above it for ``u_min``), so u sits at the limit
after the exit while the error pushes against it. The OV and UV levels are
raised to 255 for the test, because the output then stands about 75 mV off
the setpoint. A VID move puts the duty the load needs 12 LSB inside the
limit, clear of the noise in u, and the error turns. The test counts
updates with u at the limit and the decimated error x at least 4 ADC LSB
the other way, and fails if more than 8 such updates come in a row. It also checks that u did sit at the limit, and restores the limit
and the VID afterwards.

Results
-------

The figures below were read from the logs of ``make test``. Of the 247
top-level tests, every one passed except the 24 that the test list marks
as known issues. The steady-state tests run without a load line, so the
setpoint of target 2 is the DAC voltage there.

.. list-table::
   :header-rows: 1
   :widths: 30 24 26 20

   * - Measurement
     - Test
     - Result
     - Target
   * - Average error at 5 A
     - ``steady_state_5a``
     - -0.0068 mV (-0.011 LSB)
     - within 1 LSB
   * - Average error at 120 A
     - ``steady_state_120a``
     - -0.0126 mV (-0.020 LSB)
     - within 1 LSB
   * - Plant energy residual
     - ``plant_open_loop``
     - -0.0001 %
     - below 0.2 %

In both restart tests the three skipped samples read 1, 0 and 1 (the first
queued 0 went to a strobe before SOFT_START entry), the first fresh sample
read -256, and the phases started at ``vref_o`` 814 (0.509 V against an
output of 0.507 V) in ``restart_partial_stop`` and 1273 (0.796 V against
0.795 V) in ``enable_through_reset``.

The random runs gave:

.. list-table::
   :header-rows: 1
   :widths: 26 8 8 8 10 10 30

   * - Test
     - Events
     - Resets
     - Short stalls
     - Strobes injected
     - Strobes dropped
     - Faults
   * - ``random_seed1``
     - 25
     - 3
     - 6
     - 26
     - 26
     - 1, ``adc_lost`` (96-clock gap)
   * - ``random_seed2``
     - 17
     - 4
     - 1
     - 9
     - 9
     - 1, ``oc_total`` (overload to 203 A)
   * - ``random_seed3``
     - 26
     - 2
     - 3
     - 16
     - 16
     - 1, ``adc_lost`` (112-clock gap)
   * - ``random_no_phase_mgmt``
     - 24
     - 4
     - 4
     - 24
     - 24
     - 1, ``oc_total`` (overload to 191 A)
   * - ``random_no_telemetry_avg``
     - 19
     - 5
     - 3
     - 13
     - 13
     - 1, ``adc_lost`` (80-clock gap)
   * - ``random_stripped``
     - 20
     - 5
     - 4
     - 9
     - 9
     - 1, ``oc_total`` (overload to 199 A)

The resets fell in ON, SOFT_START, SOFT_STOP and OFF. In every run the
only fault was the planned one, and no step, ramp, reset or short stall
caused a fault.

Phase current band
------------------

The checker takes each cycle from one ``u_dpwm.cycle_start_o`` to the
next, 512 clocks, and sums every inductor current of the plant at
mid-clock. The active phases are those below ``u_dpwm.active_count_i`` in
the last clock of the cycle, and each of them must stay within a limit of
the mean of their averages. A cycle gets exactly one verdict.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Cycle
     - Verdict
   * - Cut by a reset, or not 512 clocks long
     - Not judged
   * - A fault latched in any clock (``fault_o`` or any latched cause)
     - Not judged
   * - ``dropping_i`` high in any clock
     - Not judged
   * - ``switching_i`` low in any clock
     - Not judged
   * - One active phase
     - Not judged (the band is met trivially)
   * - Any clock outside SOFT_START and ON (SOFT_STOP)
     - Not judged
   * - A fast mode or lockout in any clock, or at most 384 cycles after
       the cycle in which the last one ended, or in which the load last
       changed while the phases switched, or at most 512 cycles after the
       cycle in which N last rose
     - Not judged
   * - ON in every clock and more than 512 cycles after the cycle in which
       ``switching_i`` last rose or N last changed
     - The band, 10 A (14 A at two phases)
   * - Any other, in ON or SOFT_START (soft start, and the windows after
       switch-on or a fall of N)
     - 20 A

A load change is any move of the plant's load source, its resistor or its
forcing source, and it counts only while ``switching_i`` is high, because a
load set before the rail starts is not taken up by the phases. A window
after a rise of N lasts 512 cycles, as long as the one after any count
change.

The checker also fails the test on every rise of the ``oc_phase`` or
``oc_total`` bit of ``u_protection.status_o`` unless the test has set
``overcurrent_expected``. Only ``prot_oc_phase``, ``prot_oc_total``,
``reset_first_clock``, the overload of the random tests and the runs
without fast mode of the step grids and ``step_from_shed`` set it. At the end of every test the checker
prints the cycles judged under each limit with the largest deviation seen,
the cycles not judged by reason and the overcurrent latches, and it says
so when the band never applied.

Observation points added
------------------------

The top-level testbench also reads two ports of the DPWM that the
specification names, for the canceller model and the band checker.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Signal
     - Use
   * - ``u_dpwm.switching_i``
     - Engagement of the ripple canceller model, cycles judged by the band
   * - ``u_dpwm.cycle_start_o``
     - Master carrier of the canceller model, cycles of the band

Adding a test
-------------

Write a task ``test_<name>`` in ``tb_top_tests.svh``, start it with
``begin_test(<clock limit>)``, add a line to ``run_test``, and add a line to
``tests.txt`` with ``+TEST=<name>`` and any plusargs. Use ``check`` for
every expected value and compute that value from the plant or the
specification, never from the design. A test that expects a fault sets
``fault_expected`` before the fault can rise, and a test whose faults come
from random stimulus sets ``fault_judged`` instead. ``finish_test`` prints the
single ``TEST PASSED`` or ``TEST FAILED`` line after the scoreboard and
monitor reports.
