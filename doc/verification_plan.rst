Verification plan
=================

Bourges-VRC is verified at two levels. The units with the most arithmetic
or timing rules (front end, compensator, DPWM, protection, sequencer,
reference generator) have testbenches of their own. The top-level
testbench closes the loop through a plant in real arithmetic, an ADC model
and a current-sense model, and every top-level test runs the reference
model scoreboard and the PWM monitor. Expected values come from the
reference model, from a model inside a unit testbench or from an
independent calculation, not from the design. The reference model of the
front end and the compensator (``bvr_ref_model_pkg``) is shared by the
compensator unit testbench and the top-level scoreboard. Random tests use
fixed seeds, and all tests run with assertions on and from a random
initial state.

Tests are named area/test below, where the area is the folder of the
``tests.txt`` that lists it (``top`` is ``dv/top``, ``model`` is
``dv/model/tb_model``, the others are under ``dv/unit``). A test marked
*planned* belongs to a unit that is not built yet and has not run.

Built units
-----------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Feature or rule
     - Tests
   * - Strobe spacing, dropped-strobe count and its saturation
     - front_end/normal_spacing, front_end/spacing_edges, front_end/burst,
       front_end/count_saturation, model/front_end
   * - Raw stream one clock after the pin strobe
     - front_end/decimation_random, the scoreboard in every top test
   * - Reset synchronizer and synchronizer wrappers
     - front_end/sync_wrappers
   * - Decimation in groups of four from reset
     - front_end/decimation_random, front_end/decimation_random_seed12,
       top/decimator_scipy, model/scoreboard_dump. The last two run
       ``check_decimator.py``, which compares the dump with ``lfilter``,
       identifies the four taps by least squares and checks their
       ``freqz`` response against the boxcar theory
   * - ADC lost from the first accepted strobe
     - front_end/adc_lost, front_end/adc_lost_200, front_end/adc_lost_255,
       top/late_adc_start, top/prot_adc_lost
   * - Compensator arithmetic, bit-exact, u and status at the ports
     - compensator/random, compensator/random_seed2, model/update_kinds,
       model/rounding, the scoreboard in every top test
   * - Output limits, conditional integration, derivative clamp
     - compensator/limits, compensator/saturation,
       compensator/integ_extreme, model/saturation
   * - Start, exit and swap preloads, held updates
     - compensator/start_preload, compensator/exit_held,
       compensator/exit_between, compensator/swap_preload,
       compensator/swap_exit, compensator/deriv_pending,
       compensator/limit_change_exit, compensator/hold_negative,
       model/update_kinds
   * - Bank swap at a cycle start, writes to the active bank refused
     - compensator/bank_swap, compensator/bank_write, compensator/bank_link,
       model/coef_bank
   * - Fixed-point response within 0.1 dB and 1 degree of the
       floating-point design from 1 kHz to 3 MHz (target 1)
     - compensator/freq_response, checked in the simulation and again by
       ``check_compensator.py`` with ``freqz`` of the design C(z)
   * - Default coefficients equal the quantized design, crossover 60 to
       100 kHz, phase margin of at least 45 degrees and gain margin of at
       least 6 dB at 0.6 and 1.2 V, 0 and 120 A
     - compensator/default_design, checked by ``comp_design.py``
   * - Reference ramps, exact rate, VID range, AVP hysteresis
     - ref_gen/soft_start_ramp, ref_gen/exact_rate, ref_gen/vid_slew,
       ref_gen/retarget_ramp, ref_gen/soft_stop, ref_gen/zero_hold,
       ref_gen/vid_range, ref_gen/avp_hysteresis, ref_gen/random,
       ref_gen/random_seed22
   * - Sequencer states, pre-bias start, fresh-sample rule
     - power_seq/prebias, power_seq/enable_drop, power_seq/reenable,
       power_seq/operation_off, power_seq/duty_latency, power_seq/random,
       power_seq/random_seed2, top/soft_start,
       top/prebias_start, top/restart_partial_stop,
       top/enable_through_reset
   * - OV armed at switch-on or at target
     - power_seq/above_target_inside, power_seq/above_target_beyond,
       top/ov_start_inside, top/ov_start_beyond
   * - Fault detectors, debounce, latch, first cause
     - protection/oc_phase, protection/oc_total, protection/ov,
       protection/uv, protection/adc_lost, protection/debounce_zero,
       protection/multi_cause, protection/random,
       protection/random_seed2, top/prot_oc_phase, top/prot_oc_total,
       top/prot_ov, top/prot_uv, top/prot_adc_lost
   * - Fault clear and the conditions that refuse it
     - protection/ov_clear, protection/oc_uv_clear, protection/i2c_clear,
       power_seq/fault_states
   * - Interleave offsets, dither over 16 cycles
     - dpwm/interleave, dpwm/dither, top/dpwm_dither
   * - Clamp after dither, minimum on and off times
     - dpwm/clamp_edges, dpwm/clamp_edges_wide, dpwm/min_times,
       dpwm/min_times_seed2
   * - Offset change without a skipped or doubled pulse
     - dpwm/count_change
   * - Fault, fast-mode and not-switching overrides
     - dpwm/fault, dpwm/fast_modes, dpwm/switching
   * - Random duty, trims and counts against the DPWM testbench model
     - dpwm/random, dpwm/random_seed2, dpwm/random_seed3
   * - Balance trims bit-exact against a cycle model from the
       specification: snapshot, weighted share errors, mean removal,
       saturation, drop weight and boost, clears, reset in mid-pass
     - current_balance/trims_fixed, current_balance/trims_random,
       current_balance/trims_random_seed7, current_balance/drop_weight,
       current_balance/reset_mid
   * - Load-line filter and AVP code bit-exact against the same model
     - current_balance/load_line_random,
       current_balance/load_line_example
   * - Balance trims in closed loop, checked in every PWM pulse
     - every top test with the balance at its reset values
   * - Phase manager rules against a clock model from the
       specification: add at each level of the latest total and drop at
       each level of the filtered total, and one code past each,
       hysteresis band, dwell counted from ON, from a cancel and from a
       completed drop, one drop per dwell, the low-sample rule (a code
       of 0 ends no drop) and the time-out, set-all at any clock and the
       phases kept after it, deferral and the dwell restarted by freeze,
       the populated bound, states other than ON, reset in mid-drop and
       inputs in the first clock after reset, random stimulus on three
       seeds
     - phase_mgr/add_drop_levels, phase_mgr/hysteresis, phase_mgr/dwell,
       phase_mgr/one_drop_per_dwell, phase_mgr/drop_zero_level,
       phase_mgr/drop_timeout, phase_mgr/set_all, phase_mgr/freeze,
       phase_mgr/populated_bound, phase_mgr/not_on,
       phase_mgr/reset_mid_drop, phase_mgr/random,
       phase_mgr/random_seed2, phase_mgr/random_seed3
   * - Latest codes, totals, trims, AVP code and active count at the top
       level, compared in every clock with the models of
       ``bvr_balance_model_pkg`` fed from the pins and observation points,
       and the mean of the active trims within plus or minus 1 duty LSB
       eight clocks after every pass without saturation or boost
     - every test below
   * - Sharing with the DCRs 20 % above and below nominal on alternate
       phases, judged 4096 cycles after the last count change: every
       active phase within 2 A of the mean over 4096 cycles
     - top/balance_share_30a, top/balance_share_120a
   * - The same at 3, 5, 6 and 7 active phases, each count reached
       through the phase manager's own drops from eight
     - top/balance_long_run_n3, top/balance_long_run_n5,
       top/balance_long_run_n6, top/balance_long_run_n7
   * - Target 2 with a 1 mOhm load line: average output over 1,000
       cycles within plus or minus 1 LSB of the VID less 1 mOhm times the
       load current, at 0.6 V and 1.2 V, 5 A and 120 A
     - top/load_line_0v6_light, top/load_line_0v6_full,
       top/load_line_1v2_light, top/load_line_1v2_full. All four miss
       the target and are known issues. The averages land 1.02 LSB
       (0.6 V) and 1.06 LSB (1.2 V) above the target at 120 A, where the
       hysteresis can hold the applied offset one code behind, and 3.2
       LSB and 3.9 LSB below it at 5 A, where the sensed total moves
       with the active count
   * - Load sweep from 2 A to 120 A and back through every add and drop
       between the two-phase floor and eight phases:
       every rise at its slot for the count before or after the latest
       change, no skipped or doubled pulse, no stretch without a rise
       longer than one spacing of each count, no phase tri-stated above
       its zero level plus half its ripple, no STEP at the pins and no
       step or release event counted by the sequencer
     - top/load_sweep
   * - AVP with plus or minus 4 LSB of sense noise on every sample at a
       constant 60 A: ``vref_o`` does not move over 2 ms
     - top/avp_noise, a known issue since the AVP code rounds to
       nearest (vref_o moves twice at 60 A)
   * - Without phase management the active count stays at the populated
       count and every phase stays driven through the same sweep
     - top/load_sweep_no_phase_mgmt
   * - Plant model against hand calculation
     - top/plant_open_loop
   * - Closed-loop regulation (target 2)
     - top/steady_state_5a, top/steady_state_120a
   * - Random events at the top level, every fault judged
     - top/random_seed1, top/random_seed2, top/random_seed3
   * - Register map: reset values, writes at the edges of every range,
       refusals, status read-back, answer timing, reset with a request in
       flight (register file in its own testbench, not yet at the top)
     - regfile/map_reset, regfile/map_write, regfile/status,
       regfile/read_timing, regfile/reset_mid, regfile/random,
       regfile/random_seed9
   * - Coefficient writes, bank swap command and fault clear through the
       register file
     - regfile/coef, regfile/fault_clear
   * - Register header generated from the package and its reset values
     - regfile/header
   * - Telemetry averaging and the latest-sample build
     - regfile/telemetry_average, regfile/telemetry_latest

Units still to come
-------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Feature or rule
     - Tests (all planned)
   * - Detector d[n] = S_M[n] - S_M[n-D], thresholds, confirmation,
       predicted-response removal, bit-exact against the model
     - detector/model_random, detector/thresholds, detector/fill_restart
   * - Fewer than one false trigger per million samples (target 4)
     - detector/false_trigger_rate, top/slew_no_trigger,
       top/phase_drop_sweep
   * - Fast mode within 250 ns of a 40 A step at 400 A/us, undershoot
       cut of 35 % or more (target 3)
     - top/step_detect_positions, top/undershoot_on_off
   * - STEP sizing, update during STEP, re-entry rule, RELEASE,
       lockouts, relock during RELEASE
     - fast_seq/step_sizing, fast_seq/step_slow_ramp,
       fast_seq/step_reentry, fast_seq/release, fast_seq/lockout,
       fast_seq/relock_in_release
   * - Active count set to every populated phase at STEP
     - top/step_from_one_phase
   * - I2C target: addressing, repeated START, clock stretching, spike
       filter, NACK of read-only, unmapped and out-of-range writes
     - i2c/protocol, i2c/stretch, i2c/spike_filter, i2c/nack
   * - Coefficient write during fast mode
     - top/bank_write_in_fast_mode
   * - Swap landing before, on and after the exit update
     - top/swap_at_exit

Invariants and corner cases
---------------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Invariant or case
     - Checked by
   * - No PWM rises while a fault is latched
     - The PWM monitor in every top test, dpwm/fault, top/prot_*
   * - Integrators saturate and never wrap
     - compensator/integ_extreme, compensator/saturation, model/saturation
   * - Minimum on and off times outside fast mode
     - The PWM monitor in every top test, dpwm/min_times, dpwm/clamp_edges
   * - u steps by at most 1 LSB at a fast-mode exit
     - compensator/exit_held, compensator/exit_between,
       compensator/swap_exit, compensator/swap_preload,
       compensator/deriv_pending. The testbench checks every exit and swap
       preload whose limits did not change and whose previous u lies
       inside them, and compensator/limit_change_exit checks the clamped
       u where a limit did change
   * - Load step during a VID slew
     - top/step_during_slew (planned)
   * - Release coinciding with a phase drop
     - top/release_at_drop
   * - Repetitive steps at 1 MHz
     - top/repetitive_steps (planned)
   * - Error ADC pinned at full scale
     - top/adc_pinned_high, top/adc_pinned_low
   * - Coefficient-bank write during fast mode
     - compensator/bank_write, top/bank_write_in_fast_mode (planned)
   * - Reset alone, in mid-traffic, and a sample in the first clock after
       reset
     - front_end/reset_mid_traffic, compensator/reset, power_seq/reset_mid,
       protection/reset_mid, ref_gen/reset_mid_ramp, dpwm/reset,
       top/reset_mid_pulse, top/reset_mid_soft_start,
       top/reset_first_clock, model/scoreboard
   * - Stripped builds
     - top/soft_start_no_phase_mgmt, top/random_no_phase_mgmt,
       top/soft_start_no_telemetry_avg, top/random_no_telemetry_avg,
       top/soft_start_stripped, top/random_stripped, and ``make lint`` on
       every build. Without phase management the phase manager is not
       built and the active count is the populated count. Until the
       telemetry unit exists, ``TELEMETRY_AVG`` changes nothing in the RTL

Reference model
---------------

The model itself is checked against hand-computed cases before it judges
the design (model/front_end, model/update_kinds, model/saturation,
model/rounding, model/coef_bank). The scoreboard is checked against a
behavioural stand-in whose duty output comes from a second implementation
of the update rules, with one injected error that it must report
(model/scoreboard, model/scoreboard_seed7, model/scoreboard_inject,
model/scoreboard_dump).

Cover points
------------

These are collected once coverage runs in CI. Line and branch coverage
must reach 90 %, with every exclusion given a reason.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Unit
     - Cover points
   * - Front end
     - Strobe at a spacing of 15 and of 16, spacing count at 255,
       ADC lost asserted and dropped again, a group cut by reset
   * - Compensator
     - Each update kind, hold falling between two entries, swap on the
       exit update, sat_high and sat_low, conditional integration on both
       sides, derivative clamp at both ends, start at ``vref`` 0 and 1920.
       The integrator clamp cannot be reached with 13-bit limits, so its
       cover point must stay empty.
   * - DPWM
     - Each clamp branch, each dither position, transition cycle with a
       positive and a negative offset change, fast-mode entry on a high
       and on a low pin, fault during a pulse shorter than ``ton_min``
   * - Protection
     - Each cause latched, a second cause while latched, clear refused,
       clear granted, OV hold-low followed by tri-state
   * - Sequencer and reference
     - Each state transition, switch-on by e >= 0 and at target, OV
       armed before switch-on, each goal reached, VID out of range
   * - Detector and fast response
     - Step and release confirmed at each confirmation setting, fill
       restart, each STEP exit reason (sized time, derivative, maximum),
       relock during RELEASE, lockout after STEP
   * - Balance, load line, phase management
     - Re-centring at a count change, trim at its limit, phase added,
       dropped and timed out, deferral during fast mode
   * - I2C and registers
     - Repeated START, clock stretching on read and write, NACK of each
       refused write kind, each register read and written
