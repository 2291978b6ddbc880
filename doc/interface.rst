Interface specification
=======================

This is what an integrator and a testbench can see of Bourges-VRC: the pins,
the behaviour at them, and the internal observation points that the
testbench is allowed to probe. The unit rules that decide the pin behaviour
follow in their own sections. Where a rule here and the design description
differ, this document governs and the design is changed.

Units and conventions
---------------------

There is one clock, ``clk_i`` at 384 MHz. A *clock* below means one period of
it (2.604 ns). Error codes are in ADC LSB (0.625 mV) with
e = setpoint - Vout, so a positive error means the output is low. Current
codes are 0.125 A per LSB. Duty commands are unsigned 9.4 fixed point, so
one *duty LSB* is 1/16 of a carrier count and the 13-bit range 0 to 8191
covers 0 to 511.9375 counts. Reference codes are 0.625 mV per LSB.

A *strobe* is a one-clock pulse of a ``_valid`` signal. No interface has
backpressure.

Pins
----

.. list-table::
   :header-rows: 1
   :widths: 18 6 10 66

   * - Pin
     - Dir
     - Width
     - Function
   * - ``clk_i``
     - in
     - 1
     - 384 MHz clock
   * - ``rst_ni``
     - in
     - 1
     - Asynchronous reset, active low. Assertion takes effect at once,
       release is synchronized (two flops), so the logic leaves reset on the
       second rising edge of ``clk_i`` after ``rst_ni`` rises.
   * - ``en_i``
     - in
     - 1
     - Rail enable, asynchronous, passed through a two-flop synchronizer
   * - ``err_valid_i``
     - in
     - 1
     - Error sample strobe, nominally one every 16 clocks
   * - ``err_data_i``
     - in
     - 9
     - Signed error code, valid with ``err_valid_i``
   * - ``isense_valid_i``
     - in
     - 8
     - Per-phase current sample strobe, one per switching cycle of that phase
   * - ``isense_data_i``
     - in
     - 8 x 8
     - Unsigned current code of each phase, valid with its strobe
   * - ``vref_o``
     - out
     - 11
     - Reference DAC code
   * - ``pwm_o``
     - out
     - 8
     - PWM level of each phase, 0 whenever its ``pwm_oe_o`` is 0
   * - ``pwm_oe_o``
     - out
     - 8
     - Drive enable of each phase, 0 means tri-state (both power-stage
       switches off)
   * - ``scl_i``, ``sda_i``
     - in
     - 1, 1
     - I2C lines
   * - ``scl_oe_o``, ``sda_oe_o``
     - out
     - 1, 1
     - Pull the I2C line low while 1
   * - ``i2c_addr_i``
     - in
     - 7
     - I2C target address strap, static
   * - ``pgood_o``
     - out
     - 1
     - Power good
   * - ``fault_o``
     - out
     - 1
     - A fault is latched

Every output comes from a flop. The build parameters ``PHASE_MGMT`` and
``TELEMETRY_AVG`` default to 1.

The I2C lines are open drain. The block only ever pulls them low, and
the pull-ups are on the board.

Reset
-----

While the synchronized reset is asserted every output is at its reset
value: ``pwm_oe_o`` and ``pwm_o`` all 0 (tri-state), ``vref_o`` 0,
``pgood_o`` 0, ``fault_o`` 0, ``scl_oe_o`` and ``sda_oe_o`` 0. No error or
current sample is taken, and strobes that arrive during reset are lost.
Every setting returns to its reset value, every count and latch is
cleared, and the sequencer is in OFF. The first clock after reset is
released accepts samples normally. There is only one clock domain, so there
is no partial reset.

Settings
--------

Every setting is written and read through the register file. The reset
values bring the rail up from ``en_i`` alone at the boot VID with the
default compensator.

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - Setting
     - Reset value
     - Meaning
   * - ``front_end.adc_lost_clocks``
     - 64
     - Clocks without an accepted error strobe that make ADC lost. Values
       of 16 or less flag normal traffic, so the register file will refuse
       them.
   * - ``comp.u_min``, ``comp.u_max``
     - 0, 2047
     - Compensator output limits, duty LSB
   * - ``comp.kff``
     - 27962
     - Feedforward gain, duty LSB per reference LSB, 16 fraction bits
       (0.4267, that is 0.625 mV / (12 V / 8192))
   * - bank coefficients ``kp``, ``ki``, ``kd``, ``kf``
     - see compensator
     - Both banks reset to the default design; bank 0 is active
   * - ``ref_gen.vid``
     - 1280
     - VID target code (0.8 V), in range 960 to 1920
   * - ``ref_gen.soft_start_rate``
     - 683
     - Reference LSB per clock, 16 fraction bits (2.5 mV/us)
   * - ``ref_gen.slew_rate``
     - 5461
     - Same format (20 mV/us)
   * - ``ref_gen.soft_stop_rate``
     - 683
     - Same format (2.5 mV/us)
   * - ``ref_gen.avp_hysteresis``
     - 0
     - AVP codes of change ignored
   * - ``seq.operation``
     - 1
     - OPERATION on
   * - ``seq.fresh_skip``
     - 3
     - Error strobes skipped after SOFT_START entry
   * - ``prot.oc_phase_level``, ``prot.oc_phase_debounce``
     - 250, 6
     - Per-phase overcurrent above 31.25 A for 6 samples
   * - ``prot.oc_total_level``, ``prot.oc_total_debounce``
     - 1440, 4
     - Total overcurrent above 180 A for 4 evaluations
   * - ``prot.ov_level``, ``prot.ov_clear_level``, ``prot.ov_debounce``
     - 250, 80, 2
     - Overvoltage beyond 156.25 mV above the setpoint for 2 samples, clear
       below 50 mV
   * - ``prot.uv_level``, ``prot.uv_debounce``
     - 200, 8
     - Undervoltage beyond 125 mV below the setpoint for 8 samples
   * - ``dpwm.ton_min``, ``dpwm.toff_min``
     - 8, 16
     - Minimum on and off times, clocks
   * - ``dpwm.dither_en``
     - 1
     - Dither on
   * - ``dpwm.populated``
     - 8
     - Populated phases

The settings of the detector and fast response, of the balance, load line
and phase manager, and of the telemetry are given in their own sections.
The register map gives the register and field of every setting.

Observation points
------------------

The testbench may read these signals of the instance hierarchy below
``bvr_top`` and no others. They are part of this specification.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Signal
     - Meaning
   * - ``u_front_end.raw_valid_o``, ``raw_data_o``
     - Accepted error sample, one clock after its pin strobe
   * - ``u_front_end.dec_valid_o``, ``dec_data_o``
     - Decimated sample x
   * - ``u_front_end.status_o``
     - Spacing-error count and ADC-lost level
   * - ``u_compensator.x_valid_i``, ``x_data_i``, ``run_i``, ``hold_i``,
       ``active_bank_i``, ``vref_i``
     - Compensator inputs
   * - ``u_compensator.duty_valid_o``, ``duty_o``
     - Compensator output u, one strobe per input sample
   * - ``u_power_seq.status_o``
     - Sequencer state and arming flags
   * - ``u_protection.status_o``
     - Latched fault causes
   * - ``u_step_detector.d_valid_o``, ``d_o``
     - Detector output d of each raw sample
   * - ``u_step_detector.sample_valid_o``, ``sample_o``
     - Sample flags, confirmed step and release events
   * - ``u_step_detector.status_o``
     - Last d and the fill flag
   * - ``u_fast_seq.armed_i``
     - Fast response armed (state ON, no fault latched)
   * - ``u_fast_seq.mode_o``, ``hold_o``
     - Fast-response mode (DPWM mode input) and compensator hold
   * - ``u_fast_seq.status_o``
     - Mode, lockout and the step and release counts
   * - ``u_step_detector.cfg_i``, ``u_fast_seq.cfg_i``
     - Detector and sequencer settings as the units read them, so that the
       scoreboard follows a register write in the clock it takes effect
   * - ``u_fast_seq.populated_i``
     - Populated count as the sequencer reads it for STEP sizing, for the
       same reason
   * - ``u_compensator.cycle_start_i``, ``active_count_i``
     - Cycle start and active count as the compensator reads them for its
       gain shift
   * - ``u_dpwm.active_count_i``
     - Active phase count at the DPWM
   * - ``u_current_balance.total_valid_o``, ``total_o``,
       ``isense_latest_o``, ``trims_o``, ``dropping_i``
     - Total current, latest phase samples, trims and the drop flag of the
       balance, for the balance, telemetry and phase-count checks
   * - ``u_load_line.avp_offset_o``
     - AVP offset, for the load-line check

.. include:: interface/front_end.rst
.. include:: interface/compensator.rst
.. include:: interface/sequencing.rst
.. include:: interface/protection.rst
.. include:: interface/dpwm.rst
.. include:: interface/balance.rst
.. include:: interface/fast_response.rst
.. include:: interface/i2c.rst
.. include:: interface/registers.rst
