Verification plan
=================

Bourges-VRC is verified at two levels. The units with the most arithmetic
or timing rules (front end, compensator, DPWM, protection, sequencer,
reference generator, load-step detector, fast-response sequencer) have
testbenches of their own. The top-level
testbench closes the loop through a plant in real arithmetic, an ADC model
and a current-sense model, and every top-level test runs the reference
model scoreboard and the PWM monitor. Expected values come from the
reference model, from a model inside a unit testbench or from an
independent calculation, not from the design. The reference model of the
front end, the compensator, the detector and the fast-response sequencer
(``bvr_ref_model_pkg``) is shared by the unit testbenches of the last
three and the top-level scoreboard. Random tests use
fixed seeds, and all tests run with assertions on and from a random
initial state.

Tests are named area/test below, where the area is the folder of the
``tests.txt`` that lists it (``top`` is ``dv/top``, ``model`` is
``dv/model/tb_model``, the others are under ``dv/unit``). A test marked
``known_issue`` in its list is a known issue. It runs with the others but
does not pass.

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
   * - Derivative over a span of four updates with the reduced derivative
       shift at one and two active phases, the plain difference at three
       and more, the history filled by stopped and preload updates and
       left alone by held ones
     - compensator/derivative_span, model/derivative_span, the scoreboard
       in every top test that runs at one or two phases
   * - Output limits, conditional integration, derivative clamp
     - compensator/limits, compensator/saturation,
       compensator/integ_extreme, model/saturation
   * - Start, exit and swap preloads, held updates at sat(I - O +
       max(P, 0)) with the P of their own x
     - compensator/start_preload, compensator/exit_held,
       compensator/exit_between, compensator/exit_spacing,
       compensator/swap_preload,
       compensator/swap_exit, compensator/deriv_pending,
       compensator/limit_change_exit, compensator/hold_negative,
       model/update_kinds
   * - Hand-back offset of exit preloads bled out a quarter per update,
       also under conditional integration, kept by held updates and swap
       preloads and counted from the integrator before the fast mode, so
       thirty exits with a large error leave the integrator where it was.
       Exits five updates apart leave max(P_h, 0) - P_exit after a held
       update and carry the rest of the last offset over when the hold
       fell between two entries
     - compensator/handback_bleed, compensator/swap_handback,
       compensator/exit_spacing, compensator/random,
       compensator/random_seed2, model/update_kinds
   * - Gain shift loaded at every cycle start, in every hold clock and in
       the clock after a rise of the active count (the previous count 8
       after reset). The first update under a new gain shift is a normal
       update that keeps I, D_prev and the sample history and takes the
       hand-back offset out whole (B = O), a count change on the update
       of a bank swap gives one swap preload under the new gain shift,
       and one on an exit or start update is absorbed by its preload
     - compensator/gain_change (worked by hand), compensator/count_change,
       compensator/hold_count_edge, compensator/short_step,
       model/gain_shift, the scoreboard in every top test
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
   * - Margins at every active count with the ripple canceller and the
       pair average engaged and bypassed, and crossover and phase margin
       measured in closed loop within 3 % and 2 degrees of the model with
       the phases' own slots (plus that model's distance from the design
       figures) at three, four, seven and eight phases, with every strobe
       of the sweep averaged at four phases and none at the other counts
     - compensator/default_design, top/loop_gain_3ph_1v2,
       top/loop_gain_3ph_0v6_45a, top/loop_gain_7ph_1v2,
       top/loop_gain_7ph_0v6_105a, top/loop_gain_4ph_1v2,
       top/loop_gain_8ph_1v2, checked by ``check_loop_gain.py``
   * - Reference ramps, exact rate, VID range, AVP hysteresis
     - ref_gen/soft_start_ramp, ref_gen/exact_rate, ref_gen/vid_slew,
       ref_gen/retarget_ramp, ref_gen/soft_stop, ref_gen/zero_hold,
       ref_gen/vid_range, ref_gen/avp_hysteresis, ref_gen/random,
       ref_gen/random_seed22
   * - ``vid_rise_o`` in every clock against the testbench model: high
       from t + 3 for a higher in-range VID set in clock t, low again in
       the clock after r reaches the goal, the example of the
       specification, no rise from a slew down, an AVP move or an
       out-of-range VID, the end moved by AVP moves and by a VID lowered
       above r, the rise ended by a VID or AVP move below r and by any
       command other than REF_TRACK and REF_SOFT_START, and a rise from
       soft start carried into ON
     - ref_gen/vid_rise_example, ref_gen/vid_rise_avp,
       ref_gen/vid_rise_lowered, ref_gen/vid_rise_command, and every
       other ref_gen test through the model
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
     - dpwm/fault, dpwm/fast_modes, dpwm/step_guard, dpwm/switching
   * - Random duty, trims and counts against the DPWM testbench model
     - dpwm/random, dpwm/random_seed2, dpwm/random_seed3
   * - Balance trims bit-exact in every clock against
       ``bvr_balance_model_pkg``: snapshot, weighted share errors, mean
       removal, saturation, drop weight and boost, clears, every trim
       cleared at a count change and the pass in flight dropped, reset in
       mid-pass and samples in the first clock after it
     - current_balance/trims_fixed, current_balance/trims_random,
       current_balance/trims_random_seed7, current_balance/drop_weight,
       current_balance/count_change, current_balance/reset_mid,
       model/balance_pass_clear, model/balance_count_change
   * - Share term on every pass after a cycle without STEP or RELEASE,
       against the model and worked by hand: 40 passes at a steady count,
       terms that sum to zero, the largest term, q_k = 0 after one clock of a fast mode at the
       start, in the middle and at the end of the previous cycle and after
       a fast mode across a cycle start, q_k = 0 while dropping, passes
       after a rise and a fall of the count, and random fast-mode clocks
     - current_balance/share_counts, current_balance/share_every_pass,
       current_balance/share_after_fast, current_balance/share_dropping,
       current_balance/share_after_rise, current_balance/share_random,
       model/balance_share
   * - Load-line filter and AVP code bit-exact against the same model,
       hysteresis on the unrounded offset at both edges of the band
     - current_balance/load_line_random,
       current_balance/load_line_example,
       current_balance/load_line_hysteresis, model/load_line_hysteresis
   * - Balance trims in closed loop, checked in every PWM pulse
     - every top test with the balance at its reset values
   * - Ripple canceller of the DPWM: slots, engagement, reseeds, the
       correction only in the slot after the previous strobe's, rounding
       and clamps, the estimates learning in every mode at 1/16 at eight
       phases and 1/4 below (the count of the strobe clock, also in the
       first learn after a count change), bypass at one phase and the
       worked example settled at two, three, four and
       eight phases. The model is checked against hand cases, and its u'
       decides the predicted width of every fully driven PWM cycle at the
       top level
     - model/canceller, dpwm/ripple_rate, dpwm/ripple_rate_fast,
       dpwm/ripple_rate_change, and every top test through the pulse check
   * - Pair average of the DPWM at four phases: engaged only while
       switching at N = 4 in LINEAR, the first strobe unaveraged after a
       count change (also one clock long or in the strobe clock), a fast
       mode, a stop and a reset, the mean of the canceller outputs
       rounded with halves upward within 0 to 8191, also with u'
       saturated at 0 and 8191 inside a pair, the example of the
       specification and its widths at the pins, u passed exactly at one
       phase. The
       model is checked against hand cases, and its duty register decides
       the predicted width of every fully driven PWM cycle at the top
       level
     - dpwm/average_example, dpwm/average_count, dpwm/average_fast,
       dpwm/average_switching, dpwm/average_bounds, dpwm/average_random,
       dpwm/ripple_bypass, model/pair_average, and every top test through
       the pulse check
   * - Phase current band: per master carrier cycle every active phase
       within 10 A (14 A at two phases) of the mean in steady operation,
       within 20 A in SOFT_START and in the windows after switch-on or a
       fall of N with the load steady, no limit after a load change, a
       rise of N or a fast mode, and no overcurrent latch in a test that
       did not set out to cause one
     - every top test (``tb_top_band``)
   * - Closed-loop steady state at five and seven active phases at the
       boot VID, populated with phase management off (a tenth of rated,
       a quarter of rated and rated load) and shed from eight, each under
       the phase current band
     - top/steady_state_5ph_light, top/steady_state_5ph_rated,
       top/steady_state_7ph_light, top/steady_state_7ph_rated,
       top/rated_step_5ph, top/rated_step_7ph, top/balance_long_run_n5,
       top/balance_long_run_n7
   * - Phase manager rules against a clock model from the
       specification: add in any clock at each level of the total
       predicted from the phase samples and their rise, and drop at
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
   * - Rule 1 under a VID rise: every populated phase from the clock after
       ``vid_rise_i`` rises, a drop in progress cancelled, no drop during
       the rise, the dwell restarted at its end, rises in a cycle-start
       clock, during a freeze, above the populated count and against the
       floor, and random rises of any length
     - phase_mgr/vid_rise, phase_mgr/vid_rise_floor,
       phase_mgr/random_rise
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
   * - The same at 2, 3, 5, 6 and 7 active phases, each count reached
       through the phase manager's own drops from eight
     - top/balance_long_run_n2, top/balance_long_run_n3,
       top/balance_long_run_n5, top/balance_long_run_n6,
       top/balance_long_run_n7
   * - Target 2 with a 1 mOhm load line: average output over 1,000
       cycles within plus or minus 1 LSB of the VID less 1 mOhm times the
       true load current, at 0.6 V and 1.2 V, 5 A and 120 A. The window
       starts once the balance settle time (4096 cycles after the last
       count change) and eight load-line filter time constants have
       passed. The test splits the error into the loop (output against
       ``vref_o``), the applied offset against the AVP code, the AVP code
       against 1 mOhm times the sensed total and the sensed total against
       the load
     - top/load_line_0v6_light, top/load_line_0v6_full,
       top/load_line_1v2_light, top/load_line_1v2_full
   * - Load sweep from 2 A to 120 A and back through every add and drop
       between one phase (the reset floor) and eight phases:
       every rise at its slot for the count before or after the latest
       change, no skipped or doubled pulse, no stretch without a rise
       longer than one spacing of each count, no phase tri-stated above
       its zero level plus half its ripple, no STEP at the pins and no
       step or release event counted by the sequencer
     - top/load_sweep
   * - AVP with plus or minus 4 LSB of sense noise on every sample, the
       reset filter shift of 9 and 1 mOhm: ``vref_o`` does not move over
       2 ms, counted from eight load-line filter time constants after the
       load arrived. The load is 60 A, an offset at a code centre (96.0
       codes), and 60.3125 A, whose total of 482.5 current codes puts the
       exact offset half a code above code 96 after the rise. The test
       prints the mean sensed total over the 2 ms and the exact offset it
       gives
     - top/avp_noise, top/avp_noise_half_code
   * - Without phase management the active count stays at the populated
       count and every phase stays driven through the same sweep
     - top/load_sweep_no_phase_mgmt
   * - VID rise from 0.8 to 1.0 V at 5 A from one active phase of eight:
       the active count at eight from t + 4 for a write whose setting
       holds from clock t, each added phase first driven at its first
       cycle start under the eight-phase offsets, no phase tri-stated
       during the rise or the dwell after it, ``vref_o`` at its slew
       timing, the output within 40 mV of the setpoint and no STEP or
       RELEASE from the write to the end of the dwell, the first drop
       within the time-out after the dwell and drops back to two phases
     - top/vid_rise_shed (known issue)
   * - VID slew down from 1.0 to 0.8 V at one active phase: phase 0 alone
       driven and the count at one through the slew, ``vref_o`` at its
       slew timing, every add in the dwell after it one that the add rule
       asks for, the output inside the OV and UV levels
     - top/vid_fall_shed
   * - AVP moves at one active phase (load line at 2 mOhm, load from 2 A
       to 7 A and back): the reference falls and rises by 12 codes or
       more without a VID write, phase 0 alone driven and the count at
       one, with the pin total at or under the add level
     - top/avp_move_shed
   * - Plant model against hand calculation
     - top/plant_open_loop
   * - Closed-loop regulation (target 2)
     - top/steady_state_5a, top/steady_state_120a
   * - Random events at the top level, every fault judged
     - top/random_seed1, top/random_seed2, top/random_seed3
   * - Detector d, fill flag, sample flags, sums and slope, bit-exact
       against the model in every clock, with random settings, arming and
       resets
     - step_detector/random, step_detector/random_seed2,
       step_detector/random_seed3, model/detector_filter,
       model/detector_predict, model/detector_runs, model/detector_timing,
       the scoreboard in every top test
   * - Each level one below and at the threshold (step, step return,
       release, release return, relock), levels of 0 and 4095
     - step_detector/thresholds
   * - Confirmation at C = 0, 1 and 7, a broken run, a disarmed sample,
       hysteresis between the level and its return
     - step_detector/confirm, step_detector/hysteresis, model/detector_runs
   * - Fill restart on an M or D write in mid-stream, in the strobe clock,
       and none when a setting is restored between strobes
     - step_detector/fill_restart, model/detector_runs
   * - Predicted-response removal: no event from a reference ramp at
       20 and 50 mV/us with prediction on, with and without noise of plus
       or minus 2 LSB, and an event with it off
     - step_detector/predict_ramp
   * - d clamped at -4096 and 4095, no wrap
     - step_detector/saturation, model/detector_filter
   * - Difference filter against ``lfilter``, identified taps and Welch
       estimate against ``freqz`` and theory, nulls at 6 and 12 MHz at
       M = 4
     - step_detector/filter_scipy, top/detector_scipy, both with
       ``check_detector.py``
   * - STEP sizing at entry and its update during STEP, default gains,
       deficit at or below zero
     - fast_seq/step_sizing, model/fast_seq_modes, model/fast_seq_limits
   * - S_ref clamped at zero: entering samples at ``past`` -96, -1,
       -16384, 0 and 10 sized from d (at ``past`` -1 a d of 8 ends the
       STEP at the minimum and a d of 9 waits), later samples sized from
       S_ref, and at the default gains an entry of 38 whose next sample
       sizes 7
     - fast_seq/step_reference
   * - Sizing gains scaled by the populated count, read in the decision
       clock, every count from 0 to 15
     - fast_seq/step_populated, model/fast_seq_populated, random
       populated counts in fast_seq/random
   * - STEP minimum, maximum, 4-clock floor, RELEASE maximum, with STEPs
       chained by confirmed steps at ``lockout_clocks`` 0
     - fast_seq/step_times
   * - STEP exits by return, sized time and maximum, chained as above
     - fast_seq/step_exits
   * - A 120 A ramp at 400 A/us served by the STEP and its follow-on
       (two entries, 68 clocks of STEP, inductors peak at 136.9 A)
     - fast_seq/step_slow_ramp
   * - Follow-on STEP: probes at and above Q + margin, entry four clocks
       after the probe, sizing against the reference of the first STEP,
       nothing after an exit by the return, the maximum or the entering
       size, nothing across a disarm, and a chain of one follow-on
     - fast_seq/follow_on, fast_seq/follow_on_chain
   * - A chain entered at ``past`` -50 with d = 55, whose later samples,
       probes and two follow-ons all size against S_ref = 0
     - fast_seq/follow_on_reference
   * - Ramps of 2 to 122 A and 2 to 82 A, of which the STEP chain must
       deliver at least 75 % (the 82 A ramp falls short and is a known
       issue)
     - fast_seq/ramp_122a, fast_seq/ramp_82a
   * - Re-entry only after a return below ``step_exit_level``
     - fast_seq/step_reentry
   * - RELEASE, its exits, releases ignored in STEP and RELEASE
     - fast_seq/release
   * - Lockouts both ways, their lengths, 0 and 1023 clocks, a release
       and a confirmed step ignored in the RELEASE lockout and a relock
       sample accepted there
     - fast_seq/lockout
   * - Relock during RELEASE and during the STEP lockout, blocked by the
       re-entry block
     - fast_seq/relock_in_release
   * - Relock in both lockouts and not after them, a step confirmed in
       the STEP lockout deferred to its end, and the deferral cleared by a
       return, an entry, a disarm or a disable
     - fast_seq/relock_in_lockouts, fast_seq/deferred_step
   * - A rise confirmed in the last clock of a STEP lockout with all
       phases high 44 clocks after its start, and a rise from d = -22 in a
       RELEASE lockout started by its first relock sample
     - fast_seq/release_recovery
   * - A deferred step that waits through clocks without a sample after
       the lockout and is sized from the past and slope of its entering
       sample
     - fast_seq/deferred_entry
   * - A step event on the sample that ends a RELEASE, started after a
       32-clock STEP lockout, at the next sample with no lockout and by a
       relock sample inside a lockout, and nothing deferred by an event
       with a return
     - fast_seq/deferred_after_release
   * - Relock samples with ``step_return`` (relock level below the exit
       level) start nothing in either lockout or in RELEASE
     - fast_seq/relock_on_return
   * - A rise of d = 10, 18, 22, 22, 20 after a STEP exit, confirmed in
       the RELEASE lockout and going on past its end below
       ``relock_step_level``, gets no STEP
     - fast_seq/rise_in_release_lockout
   * - Run-time disable (counts go on, mode stays LINEAR), disarm in
       mid-STEP and mid-RELEASE
     - fast_seq/disable, fast_seq/disarm
   * - Random samples, settings, arming and resets against the model
     - fast_seq/random, fast_seq/random_seed2, fast_seq/random_seed3
   * - I2C target at 1 MHz: address match and mismatch (no acknowledge,
       lines left alone), single and burst writes and reads, pointer wrap,
       repeated START in all four direction pairs, an acknowledged last
       read byte, response strobes without a request (at random, in the
       clock of a request and while SCL is still held after the answer)
     - i2c_target/address, i2c_target/write_single,
       i2c_target/write_burst, i2c_target/read_single,
       i2c_target/read_burst, i2c_target/repeated_start,
       i2c_target/read_ack_last, i2c_target/spurious_response,
       i2c_target/random, i2c_target/random_seed9
   * - The same at 400 kHz and 100 kHz
     - i2c_target/\*_400k, i2c_target/\*_100k
   * - Refused write: not acknowledged on its second byte, pointer kept,
       the rest of the transfer ignored
     - i2c_target/nack, i2c_target/nack_100k
   * - Clock stretching at both stretch points with slow answers, and the
       edge table of the target (stretch on edge 23, SDA on edge 70 or
       max(70, R + 1), SCL released 480 clocks later), with every answer
       edge R from 24 to 76
     - i2c_target/stretch and its rate variants, i2c_target/answer_timing.
       The edge checker runs in every i2c_target test except pulse_width
       and filter_limits
   * - Spike filter: spikes of 2 to 50 ns on both lines ignored, a 45 ns
       pulse ignored and a 65 ns pulse taken (an extra SCL clock, an SDA
       pulse as a repeated START), and at the stated limits a 51.9 ns pulse
       ignored and a 60 ns pulse taken, each started at nine phases of the
       clock
     - i2c_target/spikes, i2c_target/pulse_width, i2c_target/filter_limits
       and their rate variants
   * - START and STOP after every bit of every byte of a write and of a
       read, with no half register written, and in place of the
       controller's acknowledge of a read byte
     - i2c_target/start_stop_positions, i2c_target/start_stop_ack_slot
       and their rate variants
   * - START and STOP qualification: an SDA fall or rise in the high
       phase of a data bit 120 ns before SCL falls is data, and 140 ns
       before (the START hold limit) it is a START or STOP that ends the
       transfer with the register unwritten
     - i2c_target/condition_window and its rate variants
   * - Reset with the bus idle and transfers tried while reset is held
       (no acknowledge, no request, both lines released), reset in
       mid-write and in mid-read, reset in a stretch with the request
       outstanding, a START in the first clock after reset and one that
       began before reset ended. Both outputs and the request strobe are
       checked to be 0 in every clock of reset
     - i2c_target/reset_idle, i2c_target/reset_mid_transfer,
       i2c_target/reset_mid_read, i2c_target/reset_in_stretch,
       i2c_target/reset_first_clock and their rate variants
   * - Reset value of every register read through the pins, unmapped
       addresses reading 0, the header's addresses and reset values
     - top/regs_reset, top/regs_reset_no_phase_mgmt
   * - Every writable field at both ends of its range and one step
       outside, reserved bits, the active-bank rule and both commands
     - top/regs_write_read
   * - Writes to read-only and unmapped addresses refused
     - top/regs_refused
   * - Register access at 100 kHz, 400 kHz and 1 MHz
     - top/regs_rates
   * - VID change slewing ``vref_o`` at the slew rate, and target 2 at
       0.6 V and 1.2 V
     - top/regs_vid_slew
   * - Fault clear over I2C, granted and refused while ADC lost or OV
       persists
     - top/regs_fault_clear
   * - Coefficient write to the inactive bank and a swap while the loop
       runs, u moving by at most 1 LSB at the swap preload
     - top/regs_bank_swap
   * - Telemetry registers read over I2C against a replay of the samples
       each channel takes, recorded at the pins and observation points
       (error sample with the reference of its clock, every compensator
       update, the total and the phases' latest codes at each balance
       total strobe with the active count of that clock), blocks counted
       from reset and restarted at each shift change, each block's mean
       due two clocks after its last sample enters the shared adder in
       the register map's order (``TELEM_IPHASE7`` 11 clocks after a
       lone total strobe), at k = 6, 0 and 3
       and during a reference ramp, with the output voltage and total
       also against the plant, in the default and the ``TELEMETRY_AVG`` =
       0 build
     - top/regs_telemetry, top/regs_telemetry_no_avg
   * - Pin reset in the middle of an I2C transfer, no transfer taken in
       reset, a START in each of the first clocks after reset
     - top/regs_reset_mid_transfer
   * - Register map: reset values, writes at the edges of every range,
       refusals, status read-back, answer timing, reset with a request in
       flight (register file in its own testbench)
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
   * - Telemetry update timing: the register takes a block's mean in the
       third clock after the strobe that completes it (the sample in the
       second clock in the latest-sample build), keeps its value in
       mid-block, and a shift change drops the blocks in progress on every
       channel
     - regfile/telemetry_timing, regfile/telemetry_timing_latest

Fast response at the top level
------------------------------

These tests drive load steps through the plant and settings through the
I2C pins, and read only the pins and the listed observation points. A STEP
counts as seen when every populated phase is high at the pins in one
clock, timed from the first clock that carries the new load. Every step
case measures the peak undershoot against the mean output of the
switching period before it, and the peak current of one phase and of all
phases in the 20 us after the step. The grids run every case twice, first
with fast mode and then with ``fast.enable`` written to 0, with the default
compensator in both runs and phase management off so that the populated
count is the active count. Every step stays inside the rated range of the
protection section (0 A to 15 A per populated phase).

A run with fast mode off may end in a fault, which the specification
allows. Its undershoot up to the fault is then a lower bound of the
baseline, so the cut computed against it errs low. When the fault is UV,
the baseline is taken as at least the UV level (125 mV). With fast mode on
any fault fails the test.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Feature or rule
     - Tests
   * - Fast mode within 250 ns of a step at 400 A/us and an undershoot cut
       of 35 % or more (target 3): at 8 phases 40 A at each of the 16
       clock positions within a sample period, 80 A and 120 A at 4
       positions, at 4 phases 40 A and 60 A (the rated maximum) at 4
       positions, each at 0.6 and 1.2 V, with the peak phase and total
       currents of every case printed for fast mode on and off
     - top/step_grid_8ph_0v6, top/step_grid_8ph_1v2,
       top/step_grid_8ph_0v6_large, top/step_grid_8ph_1v2_large,
       top/step_grid_4ph_0v6, top/step_grid_4ph_1v2,
       top/step_positions_boot (reset settings, 60 A base, fast mode only)
   * - Step of 40 A from one and from two active phases of eight with
       shedding on: every populated phase driven, none tri-stated in the
       20 us after, target 3 from that state
     - top/step_from_shed (``phase.min_active`` written to 2),
       top/step_from_shed_1ph (the default floor of 1)
   * - Rated load ramps from one and two active phases of eight with
       shedding on, at 5 to 40 A/us to 60 and 120 A: no cause latched and
       no current sample at the pins reaching the per-phase level in
       force during the ramp and the 200 cycles after it, and the worst
       ramp (15 A/us from one phase) started at 16 carrier positions 32
       clocks apart
     - top/ramp_from_shed_1ph_60a, top/ramp_from_shed_1ph_120a,
       top/ramp_from_shed_2ph_60a, top/ramp_from_shed_2ph_120a,
       top/ramp_from_shed_1ph_sweep
   * - The same ramps, each slope from one and from two active phases to
       60 and to 120 A started at 16 positions 32 clocks apart after a
       rise of phase 0, with the same checks. These rows shed with a drop
       time-out of 2 cycles and one burst write, which reaches the same
       state at the ramp (one or two phases at 3 A, every setting at its
       reset value for 50 cycles) in about two thirds of the time
     - top/ramp_from_shed_1ph_60a_5aus to top/ramp_from_shed_2ph_120a_40aus
       (20 tests, named by phases, load and slope)
   * - One active phase of eight at 3 A, shed with the short dwell alone
       and then ``PH_DWELL`` and ``SOFT_START_RATE`` written back, VID
       970, a ramp at 15.6 A/us to 118 A that starts in carrier 173
       (phase 0 rises at the pins in carrier 1)
     - top/ramp_from_shed_1ph_118a_vid970
   * - 40 ramps from one active phase, each to a load of 90 to 120 A at
       14 to 24 A/us, at a VID of 960 to 1920 and a start carrier of 0 to
       511, all drawn from seed 21
     - top/ramp_from_shed_1ph_random
   * - With fast mode on, no current sample of any phase at the pins
       reaches the per-phase overcurrent level in force (read from
       ``OC_PHASE``, 250 at reset) from the start of a rated step to the
       end of the settling after the return at 40 A/us. A sample equal to
       the level fails, so a recovery uses none of the debounce. Every case
       of the grids and of the steps from shed phases is judged, at every
       position the test runs
     - top/step_grid_8ph_0v6, top/step_grid_8ph_1v2,
       top/step_grid_8ph_0v6_large, top/step_grid_8ph_1v2_large,
       top/step_grid_4ph_0v6, top/step_grid_4ph_1v2,
       top/step_positions_boot, top/step_from_shed,
       top/step_from_shed_1ph
   * - Rated release to 0 A at 400 A/us, 120 A at eight phases and 60 A at
       four, at 0.6 and 1.2 V, with phase management off, at positions 3,
       7, 11 and 15 after a conversion, with fast mode on and then with
       ``fast.enable`` written to 0: with fast mode on no cause latches and
       the output stays at or below the OV level in force (read from
       ``OV``), with fast mode off no STEP or RELEASE. The overshoot above
       the setpoint and the lowest phase current are recorded for both.
       Only these four corners ran, at seed 1. Other populated counts,
       partial releases, releases from shed phases and other positions and
       seeds were not run
     - top/release_rated_8ph_0v6, top/release_rated_8ph_1v2,
       top/release_rated_4ph_0v6, top/release_rated_4ph_1v2
   * - Closed-loop steady state at every populated count from 1 to 8 with
       phase management off: over 1,000 switching cycles at a quarter of
       rated load and at rated load, the average within 1 LSB of the
       setpoint and the means of single switching periods within 16 LSB
       (10 mV) of each other, and the step between the two loads at 400 A/us with no
       fault
     - top/rated_step_1ph to top/rated_step_8ph
   * - ``u_max`` written so that it reaches the compensator during a STEP,
       and ``u_min`` during a RELEASE, each 48 duty LSB past the duty the
       rail needed before the event. Once a VID move puts the duty the load
       needs 12 LSB inside the limit, no more than 8 updates in a row find
       u at the limit with the error at least 4 ADC LSB the other way
       (design review row F)
     - top/limit_in_fast_mode
   * - No fast mode from VID slews at the full rate, up and down, at
       light and heavy load
     - top/slew_no_trigger_1ph, top/slew_no_trigger_4ph,
       top/slew_no_trigger_8ph
   * - A 40 A step at the start, middle and end of a slew, each way,
       detected within 250 ns
     - top/step_during_slew_shed, top/step_during_slew_4ph,
       top/step_during_slew_8ph
   * - Relock: a step during RELEASE, during its lockout and after it
     - top/release_then_step
   * - Target 3 for rises that meet a recovery. The load alternates
       between 33 and 73 A at 400 A/us, 199 clocks from the start of each
       rise to the fall and 296 clocks from the fall to the next rise, at
       0.6, 1.0 and 1.2 V with the reset settings. Every rise must have
       every populated phase high at the pins within 96 clocks (250 ns)
       of its start. The period of 495 clocks is one short of a multiple
       of 16, so successive rises meet every sample position. A late rise
       prints d and the flags of the detector samples in its window
     - top/rise_in_recovery_1v0, top/rise_in_recovery_0v6,
       top/rise_in_recovery_1v2 (40 periods),
       top/rise_in_recovery_1v2_offset11 (40 periods, 11 clocks later,
       seed 2) and top/rise_in_recovery_long_1v0 (400 periods, seed 3)
   * - The same limit for single rises from 33 to 73 A that start 100,
       200, 300, 400, 500 and 700 clocks after the start of a release
       from 73 to 33 A, at 1.0 and 0.6 V, and every 4 clocks from 240 to
       420 at 1.0 V. The output settles at 73 A before each release
     - top/rise_after_release_1v0, top/rise_after_release_0v6,
       top/rise_after_release_sweep_1v0
   * - The same limit for rises from 60 to 100 A that start 100 to 150
       clocks after the exit of the STEP of a rise from 20 to 60 A, in
       the RELEASE lockout of that STEP, at 0.6 and 1.2 V, with the first
       rise moved one clock against the conversions at every case
     - top/rise_after_step_0v6, top/rise_after_step_1v2,
       top/rise_after_step_0v6_offset8, top/rise_after_step_1v2_offset8
   * - The same limit for a 40 A rise placed 0 to 198 clocks after the
       exit of a RELEASE (60 to 20 A, then back to 60 A, in the STEP
       lockout) or after the exit of a STEP (20 to 60 A, then 60 to 100 A,
       in the RELEASE lockout), every 9 clocks, so the rises meet every
       sample position, at eight phases at 0.6 and 1.2 V and four phases
       at 1.0 V (0 to 20 to 60 A in the RELEASE lockout). The log gives d
       when each rise starts
     - top/rise_in_step_lockout_8ph_0v6, top/rise_in_step_lockout_8ph_1v2,
       top/rise_in_step_lockout_4ph_1v0,
       top/rise_in_release_lockout_8ph_0v6,
       top/rise_in_release_lockout_8ph_1v2,
       top/rise_in_release_lockout_4ph_1v0
   * - Repetitive 40 A steps at 1 MHz for 50 periods: a STEP on every
       step, no chatter, no fault, output inside the OV and UV levels, no
       growth of the surplus current
     - top/repetitive_steps_0v6, top/repetitive_steps_1v2
   * - Repetitive steps at 1 MHz between rated loads of eight phases
       (5 and 45 A, 20 and 60 A) for 100 periods with the reset settings,
       at 0.6, 1.0 and 1.2 V: the same checks. The 5 and 45 A steps with
       fast mode off at 0.6 and 1.2 V: no fault and no current sample
       reaching the per-phase level
     - top/repetitive_steps_rated_0v6_5a45a,
       top/repetitive_steps_rated_1v0_5a45a,
       top/repetitive_steps_rated_1v2_5a45a,
       top/repetitive_steps_rated_0v6_20a60a,
       top/repetitive_steps_rated_1v0_20a60a,
       top/repetitive_steps_rated_1v2_20a60a,
       top/repetitive_steps_no_fast_0v6, top/repetitive_steps_no_fast_1v2
   * - Repetitive 40 A load swings at eight phases with the reset settings:
       300 periods at 1 MHz from 20 A at 0.6, 1.0 and 1.2 V, from 60 A at
       0.6 and 1.2 V, and from 11 and 57 A at 1.0 V, 400 periods from 60 A
       at 1.0 V, 750 kHz at four start positions against the carrier,
       periods of 511 and 519 clocks, and the swings of 232 clocks high and
       101 low and of 461, 491, 501 and 554 clocks split in the same ratio.
       No cause latches, no current sample reaches the per-phase level, and
       every driven phase stays within 10 A of the mean of the driven phases
       when averaged over the last 50 periods. Rows with ``+CHECK_FAST=1``
       also need a fast-mode start at the pins within 250 ns of every rise.
       Fast mode off at 1 MHz (0.6, 1.0 and 1.2 V), at 750 kHz and for the
       232/101 swing. Four populated phases at 1 MHz with fast mode on and
       off, 5 to 45 A at 1 MHz and at 750 kHz locked to the carrier, and
       the locked 750 kHz load at 0.6 and 1.2 V. With fast mode off, the
       locked 750 kHz load from the other three start positions and at
       three and five to seven populated phases, and 45 to 85 A at 0.9 V
       at high and low times within a few clocks of 256 and of 128 clocks.
       With fast mode on, 30 to 70 A at 151/348 clocks, 80 to 120 A at
       141/115, 61 to 101 A at 264/247, 3 to 43 A at three phases at
       97/189, and rises into the STEP lockout of a RELEASE (20 to 60 A at
       327/164 and 296/194, 41 to 81 A at 325/176). Short rated pulses, 96
       clocks high and 439 low, at two (4 to 26 A), four and eight phases
       (20 to 60 A)
     - top/repetitive_load_* (see Repetitive load results)
   * - Period sweep of the 20 to 60 A swing from 0.5 to 2.7 us in steps of
       0.1 us, 60 periods each, at 0.6 and 1.2 V: no cause latches and no
       current sample reaches the per-phase level. With ``+CHECK_EACH=1``
       every period value is also held to the 10 A phase-average bound
       over its last 50 periods and, with fast mode on, every rise to a
       fast-mode start within 250 ns. The checked sweep runs at 0.6 and
       1.2 V and with fast mode off at 1.0 V
     - top/repetitive_sweep_0v6, top/repetitive_sweep_1v2,
       top/repetitive_sweep_0v6_checked,
       top/repetitive_sweep_1v2_checked (known issue),
       top/repetitive_sweep_1v0_no_fast_checked
   * - Fewer than one false trigger per million samples (target 4), at
       1, 4 and 8 populated phases with shedding on, 0.6 and 1.2 V, a tenth
       of rated and rated load, with VID slews, AVP moves and phase-count
       changes
     - top/false_trigger_1ph, top/false_trigger_4ph, top/false_trigger_8ph
       (100,000 armed samples each), and ``make false-triggers``
       (1,000,000 at each count, 3,000,000 in all)
   * - Error ADC pinned at full scale with fast mode armed: one entry at
       most, disarmed by the fault
     - top/adc_pinned_fast_high, top/adc_pinned_fast_low

The figures below come from the logs of ``make test`` on the present RTL,
one test log for each figure, at the seeds of the test lists.
``make false-triggers`` runs outside CI, and its counts are not given
here.

.. list-table::
   :header-rows: 1
   :widths: 34 14 30 22

   * - Figure
     - Target
     - Measured
     - Test
   * - Fast mode at the pins after the start of the ramp, worst of all
       positions and steps
     - 250 ns
     - 216.1 ns at 8 phases, 213.5 ns at 4 phases, 216.1 ns with the
       reset settings, 190.1 ns from two active phases and 203.1 ns from
       one
     - top/step_grid_8ph_0v6, top/step_grid_4ph_0v6,
       top/step_positions_boot, top/step_from_shed, top/step_from_shed_1ph
   * - Undershoot cut, 40 A, 8 phases, worst position
     - 35 %
     - 53.1 % at 0.6 V, 54.8 % at 1.2 V, one STEP at every position
     - top/step_grid_8ph_0v6, top/step_grid_8ph_1v2
   * - Undershoot cut, 80 A and 120 A, 8 phases
     - 35 %
     - 58.2 % or more at 80 A and 67.8 % or more at 120 A at 0.6 V,
       58.7 % and 67.2 % at 1.2 V, two STEPs (entry and follow-on) in
       every case but 80 A at position 7, which has one at both voltages
     - top/step_grid_8ph_0v6_large, top/step_grid_8ph_1v2_large
   * - Undershoot cut, 40 A and 60 A, 4 phases
     - 35 %
     - 54.9 % or more at 0.6 V and 54.5 % or more at 1.2 V, one STEP in
       every case
     - top/step_grid_4ph_0v6, top/step_grid_4ph_1v2
   * - Undershoot cut, 40 A from two and from one active phase of 8, at
       positions 0, 6 and 11
     - 35 %
     - 60.7 %, 62.3 % and 64.2 % from two phases (16.3, 15.6 and 14.8 mV
       with fast mode), 62.1 %, 41.9 % and 52.2 % from one (17.6, 24.9
       and 25.1 mV). No cause latched with fast mode off
     - top/step_from_shed, top/step_from_shed_1ph
   * - Largest current sample of any phase in a rated step and its
       recovery, fast mode on (off in parentheses)
     - below 250
     - 147 (177) at 8 phases, 1.2 V, 80 and 120 A. 151 (170) at 8
       phases, 0.6 V, 80 and 120 A. 151 (167) and 138 (171) at 4 phases,
       1.2 and 0.6 V. 59 (63) and 75 (64) at 8 phases, 40 A, 1.2 and
       0.6 V. 125 with the reset settings. 91 (196) from two active
       phases and 84 (194) from one
     - top/step_grid_*, top/step_positions_boot, top/step_from_shed,
       top/step_from_shed_1ph
   * - Largest current sample in a ramp from shed phases and the 200
       cycles after it
     - below 250
     - 168 from one phase to 120 A (at 40 A/us), 110 from one phase to
       60 A (at 40 A/us), 107 in the sweep of 16 start positions, 169
       from two phases to 120 A (at 40 A/us) and 97 from two phases to
       60 A (at 40 A/us)
     - top/ramp_from_shed_1ph_120a, top/ramp_from_shed_1ph_60a,
       top/ramp_from_shed_1ph_sweep, top/ramp_from_shed_2ph_120a,
       top/ramp_from_shed_2ph_60a
   * - Largest current sample in the ramps at 16 start positions, the
       118 A ramp from carrier 173 and the random ramps
     - below 250
     - 246 from one phase to 120 A at 40 A/us, 163 or less at 5 to
       20 A/us. 165 in the random ramps (116.1 A at 23.7 A/us, VID 1597)
       and 152 in the ramp from carrier 173. The table below gives every
       row
     - top/ramp_from_shed_*_*aus, top/ramp_from_shed_1ph_118a_vid970,
       top/ramp_from_shed_1ph_random
   * - Fast mode at the pins after a rise of 40 A under the repetitive
       33 and 73 A load, worst of 40 rises
     - 96 clocks (250 ns)
     - 83 clocks (216.1 ns) at 1.0 V, 82 (213.5 ns) at 0.6 V and 83
       (216.1 ns) at 1.2 V, 85 (221.3 ns) at 1.2 V with the pattern 11
       clocks later (seed 2), and 86 (223.9 ns) over 400 rises at 1.0 V
       (seed 3)
     - top/rise_in_recovery_*
   * - Fast mode at the pins after a 40 A rise that follows a 40 A release
     - 96 clocks (250 ns)
     - 77 clocks (200.5 ns) at 1.0 and 0.6 V, 85 clocks (221.3 ns) in the
       sweep from 240 to 420 clocks
     - top/rise_after_release_1v0, top/rise_after_release_0v6,
       top/rise_after_release_sweep_1v0
   * - Fast mode at the pins after a 40 A rise 100 to 150 clocks after
       a STEP exit, worst of 22 rises
     - 96 clocks (250 ns)
     - 83 clocks (216.1 ns) at 0.6 V and 76 clocks (197.9 ns) at 1.2 V
     - top/rise_after_step_*
   * - Average output minus setpoint over 1,000 cycles at a quarter of
       rated and at rated load, and the spread of the per-cycle means
     - 1 LSB average, 16 LSB spread (the testbench's)
     - Averages within 0.028 LSB at every count. Spreads of 8.69 and
       7.89 LSB at one phase, 2.07 and 2.56 at two, 9.08 and 8.42 at
       three, 2.51 and 2.83 at four, 5.85 and 6.62 at five, 4.44 and
       4.87 at six, 4.04 and 4.02 at seven, 3.45 and 3.61 at eight
     - top/rated_step_1ph to top/rated_step_8ph
   * - Average output minus setpoint over 1,000 cycles (target 2), no
       load line, 0.8 V
     - 1 LSB
     - -0.011 LSB at 5 A, -0.020 LSB at 120 A
     - top/steady_state_5a, top/steady_state_120a
   * - Average output minus setpoint minus load line over 1,000 cycles
       (target 2), 1 mOhm
     - 1 LSB
     - -0.008 LSB at 0.6 V and 5 A, -0.038 LSB at 0.6 V and 120 A,
       +0.010 LSB at 1.2 V and 5 A, +0.014 LSB at 1.2 V and 120 A. The AVP
       code held still over each window (8, 192, 8 and 192)
     - top/load_line_0v6_light, top/load_line_0v6_full,
       top/load_line_1v2_light, top/load_line_1v2_full
   * - Moves of ``vref_o`` over 2 ms under sense noise, 1 mOhm
     - none
     - 0 at 60 A (mean sensed total 480.05 codes, exact offset 96.01
       codes) and 0 at 60.3125 A (482.57 codes, 96.51 codes), with the
       AVP code at 96 in both
     - top/avp_noise, top/avp_noise_half_code
   * - u at a limit written in a fast mode, longest run against the error
     - 8 updates
     - 3 for ``u_max`` in STEP and 3 for ``u_min`` in RELEASE
     - top/limit_in_fast_mode
   * - STEP or RELEASE entries per period of repetitive rated steps at
       1 MHz, 100 periods, fast mode on
     - one per period
     - One in every period for both load pairs at 0.6, 1.0 and 1.2 V.
       No cause latched in any run, with fast mode on or off
     - top/repetitive_steps_rated_*, top/repetitive_steps_no_fast_0v6,
       top/repetitive_steps_no_fast_1v2
   * - False triggers, 0.6 and 1.2 V, light and rated load
     - fewer than 1 per million samples
     - 0 in 123,855 armed samples at one populated phase, 0 in 102,453
       at four and 0 in 129,474 at eight
     - top/false_trigger_1ph, top/false_trigger_4ph, top/false_trigger_8ph
   * - Release overshoot above the setpoint, 120 A at 8 phases, largest of
       four positions, fast mode on and off
     - 156.25 mV with fast mode on
     - 140.1 mV (224.2 LSB) on and 157.7 mV (252.3 LSB) off at 0.6 V,
       where OV latched with fast mode off. 96.8 mV (154.9 LSB) on and
       109.7 mV (175.6 LSB) off at 1.2 V
     - top/release_rated_8ph_0v6, top/release_rated_8ph_1v2
   * - Release overshoot above the setpoint, 60 A at 4 phases, largest of
       four positions, fast mode on and off
     - 156.25 mV with fast mode on
     - 80.7 mV (129.1 LSB) on and 92.6 mV (148.1 LSB) off at 0.6 V.
       57.7 mV (92.3 LSB) on and 59.2 mV (94.6 LSB) off at 1.2 V
     - top/release_rated_4ph_0v6, top/release_rated_4ph_1v2
   * - Cut of the release overshoot by fast mode, range over the four
       positions
     - none
     - 3.9 % to 12.0 % at 8 phases, 0.6 V. 10.9 % to 25.1 % at 8 phases,
       1.2 V. 3.4 % to 18.1 % at 4 phases, 0.6 V. 2.4 % to 29.5 % at
       4 phases, 1.2 V
     - top/release_rated_*
   * - Lowest phase current in a rated release, fast mode on and off
     - none
     - -8.7 A and -14.9 A at 8 phases, 0.6 V. -10.7 A and -13.8 A at 8
       phases, 1.2 V. -10.7 A and -14.2 A at 4 phases, 0.6 V. -11.7 A
       and -11.8 A at 4 phases, 1.2 V
     - top/release_rated_*

No release case latched a fault with fast mode on. With fast mode off,
the release at position 15 at eight phases and 0.6 V reached the OV level
and OV latched, so its 157.7 mV is a lower bound. At 0.6 V
RELEASE ran for 960 to 1023 clocks, at or near ``fast.release_max_clocks``
(1023 clocks, 2.66 us), which is shorter than the 3.75 us that the
inductor total of eight phases needs to fall by 120 A at 0.6 V. At eight
phases and 0.6 V, 3 to 5 STEP entries followed in the recovery of each
release, with the load at 0 A and the output still above the setpoint,
because the sink current pulls the output down as fast as a load step
does.

The ramps at 16 start positions give these largest samples, each the
largest of its 16 ramps, against the per-phase level of 250:

.. list-table::
   :header-rows: 1
   :widths: 28 12 12 12 12 12

   * - Active phases, load
     - 5 A/us
     - 10 A/us
     - 15 A/us
     - 20 A/us
     - 40 A/us
   * - 1, 60 A
     - 93
     - 87
     - 103
     - 115
     - 174
   * - 1, 120 A
     - 134
     - 149
     - 154
     - 159
     - 246
   * - 2, 60 A
     - 121
     - 83
     - 88
     - 97
     - 141
   * - 2, 120 A
     - 135
     - 149
     - 154
     - 163
     - 217

No cause latched in any ramp. The random row
(top/ramp_from_shed_1ph_random, 40 ramps) peaks at 165 and the ramp at
VID 970 (top/ramp_from_shed_1ph_118a_vid970) at 152. The largest sample
moves between neighbouring start positions and with the way the rail was
shed, so 16 positions sample the spread and do not bound it.

A rise can meet the end of a STEP lockout. On the RTL before the change
of the balance passes, canceller and credit, rise 38 of
top/rise_in_recovery_1v2_offset11 and rise 391 of
top/rise_in_recovery_long_1v0 did so, with their step runs confirmed by
the last sample inside the lockout (d at 17 and 21, below the relock
level of 24), and got no STEP before the deferred step existed. With the
deferred step they reached the pins after 52 and 64 clocks. On the
present RTL the load falls differently against the lockouts, and both
rows run without a late rise (worst 85 and 86 clocks).

Repetitive load results
~~~~~~~~~~~~~~~~~~~~~~~

The repetitive load tests step the plant load by 40 A at 400 A/us in both
directions and watch the run through the pins and the plant. A rise counts
as answered when every populated phase is high at the pins within 250 ns of
its first clock. Every rise is a 40 A step at 400 A/us, so target 3 applies
to each one, and every row with fast mode on sets ``+CHECK_FAST=1``
except the rows at two and three phases. The phase current band of the balance section does not
apply within 384 cycles of a load change, so under a repetitive load it
never applies. We use its 10 A instead as a bound on each phase's inductor
current averaged over the last 50 load periods. A whole number of periods
removes the load pattern itself, so what is left is a lasting difference
between phases. A 750 kHz load is locked to the carrier, and
``+START_OFFSET`` places its first rise that many clocks after a rise of
phase 0 at the pins, which is one clock after the master cycle start. A
latched cause ends the run at the end of its period. The sweep instead
drops the load, toggles ``en_i`` and starts the rail again, so that every
period is still run.

The table gives the figures of the present RTL. The error is the setpoint
minus the output over the whole run, the deviation is the largest distance
of a phase average from the mean (left empty where a fault ended the run
first), and late rises are those without a fast-mode start within 250 ns.
Fast mode is on unless stated.

.. list-table::
   :header-rows: 1
   :widths: 30 10 14 12 10 24

   * - Test
     - Periods run
     - Error (mV)
     - Deviation (A)
     - Largest sample
     - Outcome
   * - ``1mhz_0v6_20a60a``
     - 300
     - -59.3 to 53.6
     - 6.01
     - 121
     - Passes
   * - ``1mhz_1v0_20a60a``
     - 300
     - -37.1 to 59.3
     - 2.37
     - 105
     - Passes
   * - ``1mhz_1v2_20a60a``
     - 300
     - -29.8 to 41.2
     - 1.73
     - 98
     - Passes
   * - ``1mhz_1v0_57a97a``
     - 300
     - -38.5 to 50.7
     - 1.74
     - 140
     - Passes
   * - ``1mhz_0v6_60a100a``
     - 300
     - -56.7 to 50.0
     - 6.02
     - 155
     - Passes
   * - ``1mhz_1v2_60a100a``
     - 300
     - -44.5 to 45.6
     - 1.75
     - 165
     - Passes
   * - ``1mhz_1v0_11a51a``
     - 300
     - -43.9 to 50.3
     - 1.69
     - 101
     - Passes
   * - ``1mhz_1v0_60a100a_400``
     - 400
     - -41.0 to 52.5
     - 1.69
     - 139
     - Passes
   * - ``750k_1v0_20a60a_at0``
     - 300
     - -53.5 to 83.6
     - 4.07
     - 212
     - Passes
   * - ``750k_1v0_20a60a_at64``
     - 300
     - -58.7 to 68.4
     - 2.66
     - 216
     - Passes
   * - ``750k_1v0_20a60a_at128``
     - 300
     - -102.6 to 74.4
     - 9.44
     - 208
     - Passes
   * - ``750k_1v0_20a60a_at192``
     - 300
     - -97.1 to 70.2
     - 3.49
     - 225
     - Passes
   * - ``750k_1v0_60a100a``
     - 300
     - -60.1 to 90.1
     - 5.17
     - 228
     - Passes
   * - ``511clk_1v0_20a60a``
     - 300
     - -94.2 to 71.6
     - 13.49
     - 151
     - A phase average past the band, 5 of 300 rises late
   * - ``519clk_1v0_20a60a``
     - 300
     - -67.3 to 111.1
     - 4.89
     - 239
     - 7 of 300 rises late
   * - ``swing_333clk``
     - 100
     - -25.3 to 17.8
     - 1.25
     - 92
     - Passes
   * - ``swing_461clk``
     - 100
     - -28.2 to 19.8
     - 1.28
     - 96
     - Passes
   * - ``swing_491clk``
     - 100
     - -35.4 to 35.2
     - 1.26
     - 107
     - Passes
   * - ``swing_501clk``
     - 100
     - -36.1 to 41.3
     - 1.52
     - 118
     - Passes
   * - ``swing_554clk``
     - 100
     - -79.2 to 74.7
     - 2.18
     - 128
     - 2 of 100 rises late
   * - ``swing_333clk_no_fast``
     - 100
     - -19.7 to 30.8
     - 0.43
     - 76
     - Passes
   * - ``1mhz_1v0_20a60a_no_fast``
     - 300
     - -17.5 to 27.0
     - 0.12
     - 62
     - Passes
   * - ``750k_1v0_4ph_20a60a``
     - 300
     - -48.4 to 29.3
     - 3.68
     - 192
     - Passes
   * - ``750k_1v0_4ph_20a60a_no_fast``
     - 300
     - -15.7 to 29.4
     - 0.05
     - 160
     - Passes
   * - ``750k_1v0_2ph_10a30a``
     - 300
     - -31.5 to 25.9
     - 0.50
     - 173
     - Passes, 240 of 300 rises late, not checked
   * - ``750k_0v6_2ph_10a30a``
     - 300
     - -23.7 to 18.5
     - 6.18
     - 192
     - Passes, 109 of 300 rises late, not checked
   * - ``750k_1v2_2ph_10a30a``
     - 300
     - -23.1 to 23.0
     - 0.18
     - 155
     - Passes, 262 of 300 rises late, not checked
   * - ``750k_0v6_4ph_20a60a``
     - 300
     - -59.0 to 46.5
     - 5.87
     - 197
     - Passes
   * - ``750k_1v2_4ph_20a60a``
     - 300
     - -40.5 to 32.7
     - 1.39
     - 222
     - Passes
   * - ``750k_1v0_2ph_10a30a_no_fast``
     - 300
     - -7.8 to 16.4
     - 0.05
     - 128
     - Passes
   * - ``750k_0v6_2ph_10a30a_no_fast``
     - 300
     - -8.2 to 15.9
     - 0.03
     - 127
     - Passes
   * - ``750k_1v2_2ph_10a30a_no_fast``
     - 300
     - -7.8 to 16.5
     - 0.05
     - 120
     - Passes
   * - ``750k_0v6_4ph_20a60a_no_fast``
     - 300
     - -16.0 to 29.1
     - 0.08
     - 160
     - Passes
   * - ``750k_1v2_4ph_20a60a_no_fast``
     - 300
     - -15.7 to 30.1
     - 0.07
     - 162
     - Passes
   * - ``750k_1v0_3ph_15a45a``
     - 300
     - -47.1 to 25.0
     - 1.76
     - 203
     - Passes, 9 of 300 rises late, not checked
   * - ``750k_1v0_5ph_20a60a``
     - 300
     - -47.0 to 42.9
     - 2.39
     - 175
     - Passes
   * - ``750k_1v0_6ph_20a60a``
     - 81 of 300
     - -68.8 to 59.7
     - 
     - 255
     - Per-phase overcurrent in period 82, a sample reaches the level
   * - ``750k_1v0_7ph_20a60a``
     - 300
     - -68.0 to 58.6
     - 2.13
     - 171
     - Passes
   * - ``750k_1v0_20a60a_no_fast``
     - 300
     - -16.9 to 28.9
     - 0.12
     - 104
     - Passes
   * - ``1mhz_1v0_4ph_20a60a``
     - 300
     - -30.3 to 18.3
     - 0.75
     - 140
     - Passes
   * - ``1mhz_1v0_4ph_20a60a_no_fast``
     - 300
     - -16.6 to 26.8
     - 0.08
     - 108
     - Passes
   * - ``1mhz_1v0_5a45a``
     - 300
     - -39.1 to 41.5
     - 1.53
     - 88
     - Passes
   * - ``750k_1v0_5a45a``
     - 300
     - -60.9 to 67.7
     - 3.89
     - 141
     - Passes
   * - ``750k_0v6_20a60a_at0``
     - 300
     - -101.0 to 67.4
     - 3.74
     - 185
     - Passes
   * - ``750k_1v2_20a60a_at0``
     - 300
     - -45.2 to 76.9
     - 3.11
     - 196
     - Passes
   * - ``1mhz_0v6_20a60a_no_fast``
     - 300
     - -16.6 to 26.6
     - 0.12
     - 67
     - Passes
   * - ``1mhz_1v2_20a60a_no_fast``
     - 300
     - -16.8 to 27.5
     - 0.31
     - 69
     - Passes
   * - ``750k_1v0_20a60a_no_fast_at64``
     - 300
     - -17.0 to 29.1
     - 0.11
     - 106
     - Passes
   * - ``750k_1v0_20a60a_no_fast_at128``
     - 300
     - -16.4 to 28.9
     - 0.08
     - 101
     - Passes
   * - ``750k_1v0_20a60a_no_fast_at192``
     - 300
     - -16.6 to 29.5
     - 0.07
     - 107
     - Passes
   * - ``261_252clk_0v9_45a85a_no_fast``
     - 300
     - -17.0 to 28.7
     - 4.20
     - 135
     - Passes
   * - ``259_258clk_0v9_45a85a_no_fast``
     - 300
     - -17.0 to 28.1
     - 5.52
     - 160
     - Passes
   * - ``240_268clk_0v9_45a85a_no_fast``
     - 300
     - -16.7 to 27.5
     - 5.94
     - 157
     - Passes
   * - ``118_137clk_0v9_45a85a_no_fast``
     - 300
     - -13.9 to 24.4
     - 7.07
     - 132
     - Passes
   * - ``122_135clk_0v9_45a85a_no_fast``
     - 300
     - -13.8 to 24.9
     - 6.08
     - 133
     - Passes
   * - ``129_125clk_0v9_45a85a_no_fast``
     - 300
     - -15.6 to 25.7
     - 7.28
     - 151
     - Passes
   * - ``134_120clk_0v9_45a85a_no_fast``
     - 300
     - -16.2 to 26.2
     - 7.12
     - 150
     - Passes
   * - ``128_130clk_0v9_45a85a_no_fast``
     - 300
     - -14.3 to 25.4
     - 6.00
     - 144
     - Passes
   * - ``750k_1v0_3ph_15a45a_no_fast``
     - 300
     - -17.0 to 25.7
     - 0.11
     - 151
     - Passes
   * - ``750k_1v0_5ph_20a60a_no_fast``
     - 300
     - -20.8 to 30.9
     - 0.09
     - 107
     - Passes
   * - ``750k_1v0_6ph_20a60a_no_fast``
     - 300
     - -18.8 to 31.7
     - 0.09
     - 98
     - Passes
   * - ``750k_1v0_7ph_20a60a_no_fast``
     - 300
     - -17.9 to 31.3
     - 0.04
     - 93
     - Passes
   * - ``151_348clk_0v7_30a70a``
     - 300
     - -78.0 to 32.2
     - 2.65
     - 159
     - Passes
   * - ``141_115clk_0v64_80a120a``
     - 300
     - -24.8 to 47.4
     - 6.11
     - 216
     - Passes
   * - ``97_189clk_0v8_3ph_3a43a``
     - 300
     - -28.8 to 25.5
     - 4.65
     - 148
     - Passes
   * - ``264_247clk_0v8_61a101a``
     - 233 of 300
     - -63.5 to 54.8
     - 
     - 255
     - Per-phase overcurrent in period 234, a sample reaches the level
   * - ``pulse_1v0_2ph_4a26a``
     - 300
     - -26.3 to 17.9
     - 3.00
     - 136
     - Passes
   * - ``pulse_1v0_8ph_20a60a``
     - 300
     - -78.8 to 60.0
     - 2.85
     - 155
     - UV after the last period, 2 of 300 rises late
   * - ``pulse_1v0_4ph_20a60a``
     - 300
     - -39.9 to 32.4
     - 5.49
     - 172
     - Passes
   * - ``327_164clk_1v04_20a60a``
     - 300
     - -51.2 to 36.0
     - 1.84
     - 117
     - Passes
   * - ``325_176clk_1v0_41a81a``
     - 300
     - -69.9 to 49.5
     - 1.86
     - 167
     - 11 of 300 rises late
   * - ``296_194clk_1v0_20a60a``
     - 300
     - -49.9 to 44.1
     - 0.48
     - 120
     - 2 of 300 rises late

Test names in the table drop the ``repetitive_load_`` prefix. At 1 MHz
every row passes, with fast mode on and off, at four and eight phases. A
load locked to the carrier at 750 kHz with fast mode on passes at eight
phases from every start position at 1.0 V, from 0 clocks at 0.6 and 1.2 V,
with 5 to 45 A and with 60 to 100 A, and at two, three, four, five and
seven phases. It latches a per-phase overcurrent at six phases. With fast
mode off every row passes, also at eight phases from every start position
and at 45 to 85 A with high and low times near 256 and 128 clocks. The
two- and three-phase rows step by 20 and 30 A, below the 40 A of target 3,
and do not check rise timing. Short pulses of 96 clocks pass at two and
four phases, and at eight phases 2 rises of 300 are late and UV latches
after the last period. The period of 511 clocks fails on the band and on
late rises, and the period of 519 clocks, 325/176 and 296/194 fail on late
rises. At 264/247 a per-phase overcurrent latches in period 234, and at
386/168 two rises of 100 are late.

The sweep gives the worst phase deviation and the largest current sample
of each period. The plain rows check only that no cause latches and that
no sample reaches the level, and both hold at 0.6 and at 1.2 V (largest
samples 140 and 166). There the deviation and the rise timing are only
reported. The worst deviation of each is at 2.0 us (7.09 A at 0.6 V and
9.28 A at 1.2 V). At 0.6 V every rise finds a fast-mode start within
250 ns (latest 237.0 ns), and at 1.2 V one rise at 1.4 us finds none. Note that every row starts from its own
random initial state, whose seed comes from the test name, so a checked
row does not repeat the run of its plain row. The 1.2 V checked row fails
with one late rise at 1.4 us (latest start 247.4 ns), and its worst phase
average is 9.44 A from the mean at 2.0 us. The 0.6 V checked row passes
(worst deviation 7.49 A, largest sample 147, latest start 237.0 ns), and so
does the one with fast mode off at 1.0 V (worst deviation 3.49 A, largest
sample 153).

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 20 20

   * - Period (us)
     - 0.6 V (A)
     - 0.6 V sample
     - 1.2 V (A)
     - 1.2 V sample
   * - 0.5
     - 2.04
     - 105
     - 1.35
     - 103
   * - 0.6
     - 2.46
     - 93
     - 2.14
     - 100
   * - 0.7
     - 3.48
     - 85
     - 1.61
     - 96
   * - 0.8
     - 5.91
     - 116
     - 4.48
     - 108
   * - 0.9
     - 4.10
     - 106
     - 1.78
     - 113
   * - 1.0
     - 6.46
     - 128
     - 2.30
     - 108
   * - 1.1
     - 3.60
     - 97
     - 2.55
     - 110
   * - 1.2
     - 3.57
     - 81
     - 2.99
     - 119
   * - 1.3
     - 2.25
     - 101
     - 3.79
     - 123
   * - 1.4
     - 3.79
     - 137
     - 2.34
     - 161
   * - 1.5
     - 3.79
     - 107
     - 3.66
     - 166
   * - 1.6
     - 4.60
     - 114
     - 3.42
     - 112
   * - 1.7
     - 3.97
     - 106
     - 2.61
     - 121
   * - 1.8
     - 2.67
     - 102
     - 2.84
     - 118
   * - 1.9
     - 1.32
     - 110
     - 1.46
     - 105
   * - 2.0
     - 7.09
     - 140
     - 9.28
     - 125
   * - 2.1
     - 4.69
     - 127
     - 4.92
     - 148
   * - 2.2
     - 5.09
     - 118
     - 4.53
     - 136
   * - 2.3
     - 2.89
     - 95
     - 2.54
     - 115
   * - 2.4
     - 2.43
     - 93
     - 2.10
     - 94
   * - 2.5
     - 2.31
     - 102
     - 2.57
     - 91
   * - 2.6
     - 2.35
     - 95
     - 2.92
     - 105
   * - 2.7
     - 1.54
     - 105
     - 3.19
     - 135

Whole block at the top level
----------------------------

Every top-level test carries the checker ``tb_top_invariants``, whose
concurrent assertions stand for the invariants of the requirements. A
failed assertion fails the test it runs in. The checker reads only the
pins and the compensator observation points.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Assertion
     - Rule
   * - ``fault_no_rise``
     - No PWM pin rises in a clock in which ``fault_o`` is high.
   * - ``preload_bumpless``
     - The checker sorts every update into the kinds of the compensator
       section from ``run_i``, ``hold_i`` and ``active_bank_i`` at its
       entry clock. At every exit update (the first after a hold) and every
       swap update, ``duty_o`` differs by at most 1 LSB from the previous
       ``duty_o``. An update whose previous u lies outside the limits that
       the test has written is counted but not judged, because its preload
       is clamped.

The minimum on and off times outside fast mode are checked by the PWM
monitor, not by the checker. The sums of the integrators and
accumulators are not observation points, so the rule that they saturate
and never wrap is asserted inside the units that hold them (the
compensator recomputes its sums two bits wider, and the detector checks
its running sum and slope estimate, as the design description says).

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Invariant
     - Where it is checked
   * - No PWM rises while a fault is latched
     - ``fault_no_rise`` in the checker
   * - u steps by at most 1 LSB when fast mode exits
     - ``preload_bumpless`` in the checker
   * - Minimum on and off times outside fast mode
     - The PWM monitor
   * - Integrators and accumulators saturate and never wrap
     - Assertions inside the RTL units, which every top-level test runs
       with assertions on
   * - Phase current band of the balance section, and no unplanned
       overcurrent latch
     - ``tb_top_band`` in every top-level test, with its verdicts per
       cycle in the top-level testbench description

Phase current band results
~~~~~~~~~~~~~~~~~~~~~~~~~~

The table gives, from the logs of ``make test``, the largest deviation of a
phase from the mean of the active phases in one carrier cycle, with the
count and the number of cycles judged, under the band (10 A, 14 A at two
phases) and under the 20 A bound of the windows and soft start. Every one
of the 247 top-level tests, which between them cover the four builds,
reports its band verdicts.
Outside the repetitive load tests that are known issues, none has a cycle
past its limit or an overcurrent latch that it did not set out to cause,
and the pulse check found no cycle off its predicted width in any of them.

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - Test
     - Band
     - Windows and soft start
   * - ``rated_step_3ph``
     - 1.31 A, N = 3, 1548 cycles
     - 0.82 A, N = 3, 60 cycles
   * - ``balance_long_run_n3``
     - 1.48 A, N = 3, 8984 cycles
     - 1.40 A, N = 3, 2560 cycles
   * - ``load_sweep``
     - 1.66 A, N = 3, 3216 cycles
     - 1.26 A, N = 3, 4545 cycles
   * - ``load_line_1v2_light``
     - 1.10 A, N = 3, 2017 cycles
     - 2.62 A, N = 8, 3380 cycles
   * - ``false_trigger_4ph``
     - never applied
     - 0.89 A, N = 2, 33 cycles
   * - ``steady_state_5ph_light``
     - 0.87 A, N = 5, 728 cycles
     - never applied
   * - ``steady_state_5ph_rated``
     - 0.90 A, N = 5, 728 cycles
     - never applied
   * - ``steady_state_7ph_light``
     - 0.81 A, N = 7, 728 cycles
     - never applied
   * - ``steady_state_7ph_rated``
     - 0.98 A, N = 7, 727 cycles
     - never applied
   * - ``rated_step_5ph``
     - 0.85 A, N = 5, 1547 cycles
     - 0.61 A, N = 5, 60 cycles
   * - ``rated_step_7ph``
     - 0.88 A, N = 7, 1547 cycles
     - 0.53 A, N = 7, 60 cycles
   * - ``balance_long_run_n5``
     - 1.03 A, N = 5, 8504 cycles
     - 0.97 A, N = 5, 1536 cycles
   * - ``balance_long_run_n7``
     - 1.03 A, N = 7, 8024 cycles
     - 1.27 A, N = 7, 512 cycles
   * - ``steady_state_5a``
     - 0.87 A, N = 8, 476 cycles
     - 0.76 A, N = 7, 363 cycles
   * - ``steady_state_120a``
     - 1.01 A, N = 8, 727 cycles
     - never applied
   * - ``soft_start``
     - never applied
     - never applied
   * - ``step_grid_8ph_0v6``
     - never applied
     - never applied
   * - ``random_seed1``
     - 0.87 A, N = 8, 144 cycles
     - 6.37 A, N = 8, 451 cycles
   * - ``balance_share_30a``
     - 1.15 A, N = 4, 8744 cycles
     - 1.04 A, N = 7, 2048 cycles
   * - ``step_grid_8ph_1v2``
     - never applied
     - never applied
   * - ``step_grid_8ph_1v2_large``
     - never applied
     - never applied
   * - ``step_grid_4ph_0v6``
     - never applied
     - never applied
   * - ``step_from_shed``
     - never applied
     - never applied
   * - ``step_from_shed_1ph``
     - never applied
     - never applied
   * - ``repetitive_steps_0v6``
     - never applied
     - never applied
   * - ``repetitive_steps_1v2``
     - never applied
     - never applied

A coefficient write or swap request over I2C takes tens of microseconds,
while a STEP lasts some tens of clocks. The whole-block tests therefore
place the load change so that the clock in which the register file judges
the write falls inside the fast mode. That clock is a fixed time after the
next-to-last SCL rise of the write, and the testbench fires the load
change from that rise, using the detection time of the previous attempt.
It retries, up to eight times, until the judged clock is in the wanted
mode.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Tests
   * - During STEP and then during RELEASE: a write to the inactive bank
       is taken and reads back, a write to the active bank is refused and
       leaves it unchanged, and a swap request is taken in the clock after
       the first cycle start after it, with a bumpless hand-back
     - top/bank_write_in_fast_mode
   * - Swap requests scanned from 160 clocks before to 160 clocks after
       the exit update, so that the bank changes before, on and after
       that update's entry clock, each bumpless. Update entries are first
       moved onto the swap clock of the cycle start by the ADC phase and
       short ADC stalls
     - top/swap_at_exit
   * - Random traffic from a random plant state (output 0 to 0.7 V,
       inductor currents of plus or minus 8 A, DCRs of 0.4 to 0.6 mOhm
       and ADC phase): load steps and releases (2 A up to 13 A per
       populated phase and at most 110 A, 1 to 400 A/us, 10 to 80 us
       apart), VID moves over 960 to 1920, detector, fast-response, slew,
       balance, load-line and telemetry settings, phase-management
       settings, ``dpwm.populated`` from 2 to 8, inactive-bank
       coefficient changes with swaps, short ADC stalls and strobes that break the
       spacing, all settings through I2C. Every run also gets, in a
       random order, an overload beyond the overcurrent levels cleared
       over I2C once the phases are off, an ADC stall whose I2C clear is
       refused while the ADC stays silent and granted after its next
       strobe, a reset pin pulse with ``en_i`` high and an ``en_i`` low
       period. Any other fault must be explained by the plant (the
       checks of top/random) and is cleared over I2C. The scoreboard and
       every invariant run throughout
     - top/random_whole_seed11, top/random_whole_seed12,
       top/random_whole_seed13, top/random_whole_no_phase_mgmt,
       top/random_whole_no_telemetry_avg, top/random_whole_stripped

The figures below come from ``make test`` on the present RTL. Each random run
simulates about 8 ms (3 million clocks after the first soft start).
In the random runs every exit and swap preload that the checker judged
moved u by 0 LSB, the scoreboard found no mismatch, and the only faults
were the two planned ones. The I2C clear of the ADC stall was refused
once while the ADC stayed silent, and every other clear was granted.

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 15 15

   * - Test
     - STEP and RELEASE entries
     - Exit preloads judged
     - Swap preloads judged
     - Largest step (LSB)
   * - top/bank_write_in_fast_mode
     - 5, 3
     - 8
     - 3
     - at most 1
   * - top/random_whole_seed11
     - 9, 7
     - 16
     - 4
     - 0
   * - top/random_whole_seed12
     - 10, 6
     - 16
     - 2
     - 0
   * - top/random_whole_seed13
     - 8, 7
     - 15
     - 4
     - 0
   * - top/random_whole_no_phase_mgmt
     - 11, 7
     - 18
     - 3
     - 0
   * - top/random_whole_no_telemetry_avg
     - 3, 3
     - 6
     - 5
     - 0
   * - top/random_whole_stripped
     - 9, 3
     - 12
     - 3
     - 0

Invariants and corner cases
---------------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Invariant or case
     - Checked by
   * - No PWM rises while a fault is latched
     - ``fault_no_rise`` and the PWM monitor in every top test,
       dpwm/fault, top/prot_*
   * - Integrators saturate and never wrap
     - Concurrent assertions inside the units, active in every unit and
       top-level test: the compensator integrator, hand-back offset and
       derivative sum (``a_integral_saturates``, ``a_offset_saturates``,
       ``a_derivative_saturates``), the detector sums and runs
       (``a_sum_no_wrap``, ``a_slope_no_wrap``, ``a_fill_saturates``),
       the sequencer counters (``a_counts_saturate``), the balance trim
       accumulators (``a_acc_in_range``), the load-line filter and the
       phase manager's filter, dwell and time-out (``a_filter_in_range``,
       ``a_dwell_saturates``, ``a_timeout_saturates``) and the telemetry
       sums (``a_sum_no_wrap``). Directed cases: compensator/integ_extreme,
       compensator/saturation, model/saturation
   * - Minimum on and off times outside fast mode
     - The PWM monitor in every top test (it reads ``u_fast_seq.mode_o``
       to exempt the pulses that a fast mode cuts or starts),
       dpwm/min_times, dpwm/clamp_edges
   * - u steps by at most 1 LSB at a fast-mode exit
     - The exit watch of ``tb_top`` on every exit update in every top
       test, compensator/exit_held, compensator/exit_between,
       compensator/swap_exit, compensator/swap_preload,
       compensator/deriv_pending. The testbench checks every exit and swap
       preload whose limits did not change and whose previous u lies
       inside them, and compensator/limit_change_exit checks the clamped
       u where a limit did change. ``preload_bumpless`` asserts the same
       rule, swap preloads included, in every top test
   * - Load step during a VID slew
     - top/step_during_slew_shed, top/step_during_slew_4ph,
       top/step_during_slew_8ph
   * - Release coinciding with a phase drop
     - top/release_at_drop
   * - Repetitive steps at 1 MHz
     - top/repetitive_steps_0v6, top/repetitive_steps_1v2,
       top/repetitive_steps_rated_*, top/repetitive_load_1mhz_*,
       top/repetitive_sweep_*
   * - Error ADC pinned at full scale
     - top/adc_pinned_high, top/adc_pinned_low, top/adc_pinned_fast_high,
       top/adc_pinned_fast_low
   * - Coefficient-bank write during fast mode
     - compensator/bank_write, top/bank_write_in_fast_mode, top/swap_at_exit
   * - Reset alone, in mid-traffic, and a sample in the first clock after
       reset
     - front_end/reset_mid_traffic, compensator/reset, power_seq/reset_mid,
       protection/reset_mid, ref_gen/reset_mid_ramp, dpwm/reset,
       top/reset_mid_pulse, top/reset_mid_soft_start,
       top/reset_first_clock, model/scoreboard, step_detector/reset,
       fast_seq/reset, current_balance/reset_mid,
       phase_mgr/reset_mid_drop
   * - Stripped builds
     - top/soft_start_no_phase_mgmt, top/random_no_phase_mgmt,
       top/soft_start_no_telemetry_avg, top/random_no_telemetry_avg,
       top/soft_start_stripped, top/random_stripped, and ``make lint`` on
       every build. Without phase management the phase manager is not
       built and the active count is the populated count. Without
       telemetry averaging the averaging logic is not built and each
       telemetry register holds its latest sample (regfile/telemetry_latest,
       top/regs_telemetry_no_avg)

Formal proofs
-------------

``make formal`` proves, with SymbiYosys, the properties below on single
units at their full widths. Each unit has a property module in
``dv/formal`` that is bound into the unit. Under ``FORMAL`` it holds the
environment assumptions, the induction lemmas (``l_*``, which read
internal state and are proved with the rest) and an immediate form of
every property. Otherwise it holds the same properties as concurrent
assertions through ``BVR_ASSERT``, and every unit testbench that builds
the unit lists the module in its ``tb.f``, so the properties also run in
each of that unit's simulations. The properties are written against the
ports where the specification gives the behaviour there. The accumulator
properties read the pipeline sums inside the unit, because the ports do
not show them.

We reset each proof in its first step only, so a reset in mid-traffic is
left to the unit tests. The environment assumptions are:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Unit
     - Assumptions
   * - I2C target and filter
     - Both lines are wired-AND, so each reads low while the target pulls
       it. The controller is otherwise free, including spikes, early data
       and stray response strobes.
   * - Register file
     - One request at a time (proved for the target), and the coefficient
       bank gives exactly one verdict in the clock after each write.
   * - DPWM channel
     - The master carrier counts from 0 in the first clock after reset.
       The offset is 0 or at least 64 and changes only in the clock after
       a cycle start. For the cycle properties the mode is never STEP.
   * - Phase manager
     - ``populated_i`` is 1 to 8, and the state is OFF in the first clock
       after reset.
   * - Compensator
     - Samples at least 16 clocks apart. The five stage-1 products are
       free values of their full width.
   * - Load-step detector
     - Raw samples at least 6 clocks apart. The stage-3 sample is a free
       12-bit value.
   * - Fast-response sequencer
     - None. The two sizing products are free values of their full width.

.. list-table::
   :header-rows: 1
   :widths: 16 26 58

   * - Unit
     - Property
     - Statement
   * - I2C filter
     - ``p_rise_needs_run``, ``p_fall_needs_run``
     - The filtered level changes only after the line has held the new
       level for the 21 clocks before the two synchronizer clocks, so a
       shorter pulse is never passed.
   * -
     - ``p_run_passes``
     - A line level held that long is always the filtered level.
   * -
     - ``p_edge_strobes``
     - ``rise_o`` and ``fall_o`` mark exactly the changes of the level.
   * - I2C target
     - ``p_one_outstanding``
     - No request starts while one is outstanding (a response in the
       request clock is not an answer).
   * -
     - ``p_request_stretched``, ``p_stretch_has_request``
     - A request is sent only while SCL is held, and every stretch starts
       with a request.
   * -
     - ``p_stretch_while_outstanding``
     - SCL is held until the answer.
   * -
     - ``p_release_after_answer``, ``p_release_bound``
     - SCL is released 481 to 526 clocks after the answer and never
       earlier, so no START or STOP is acted on while SCL is held.
   * - Register file
     - ``p_answer_needs_request``, ``p_answer_bound``
     - Every request is answered exactly once, within 4 clocks, and there
       is no answer without a request.
   * - DPWM channel
     - ``p_min_on_time``, ``p_min_off_time``
     - Every pulse whose rise was decided in LINEAR lasts at least
       ``ton_min``, also when a STEP held it high, unless RELEASE cut it.
       Every rise decided in LINEAR after a driven low comes at least
       ``toff_min`` after the fall, with the settings of the decision
       clock.
   * -
     - ``p_no_rise_in_fault``, ``p_fall_in_fault``
     - Under the fault override the pin never rises, and a high pin falls
       in the clock after it has been high for ``ton_min`` clocks.
   * -
     - ``p_start_at_offset``
     - In steady switching a cycle starts where the offset seen at the
       previous sampling point puts it.
   * -
     - ``p_no_doubled_cycle``, ``p_no_skipped_cycle``
     - In steady switching, across any offset or count change, the phase
       starts a cycle every 256 to 767 clocks, never sooner and never
       later.
   * -
     - ``p_one_pulse_per_cycle``
     - At most one rise per cycle in LINEAR.
   * - Fast-response sequencer
     - ``p_mode_legal``, ``p_outputs``
     - The mode is LINEAR, STEP or RELEASE, never STEP straight to
       RELEASE, and ``hold_o``, ``set_all_o`` and ``freeze_o`` follow it.
   * -
     - ``p_inactive_linear``
     - The mode is LINEAR in the clock after one with ``armed_i`` or
       ``fast.enable`` low, so no fast mode runs under a latched fault or
       outside ON.
   * -
     - ``p_release_lockout``, ``p_step_lockout``,
       ``p_release_lockout_step``, ``p_lockout_status``
     - The lockouts last exactly ``lockout_clocks`` after each exit, no
       RELEASE starts in a RELEASE lockout, and no STEP starts in either
       lockout except on a relock sample or, in a RELEASE lockout, as a
       follow-on.
   * -
     - ``p_step_max``, ``p_release_max``
     - Every STEP and RELEASE ends by its maximum.
   * - Phase manager
     - ``p_within_populated``
     - The active count is 1 to ``populated_i`` (the clock in which the
       populated count drops aside).
   * -
     - ``p_count_at_cycle_start``
     - Outside set-all, a VID rise and a populated-count drop, the count
       changes only in the clock after a cycle start, and by one.
   * -
     - ``p_set_all``
     - After set-all the count is the populated count.
   * -
     - ``p_vid_rise``
     - After a clock with ``vid_rise_i`` high no drop is in progress, and
       the count is the populated count unless that count has just
       changed.
   * -
     - ``p_drop_time_out``, ``p_drop_at_cycle_start``
     - A drop starts at a cycle start and ends by the cycle start that
       reaches ``drop_timeout_cycles``.
   * - Compensator
     - ``p_integral_in_range``, ``p_integral_clamped``
     - The integrator and the hand-back offset stay within plus or minus
       2^30, and each integrator update is the clamp of the exact sum.
   * -
     - ``p_integral_sum_fits``, ``p_pi_fits``, ``p_sum_fits``
     - No 32-bit sum of the integrator, PI or output path wraps.
   * -
     - ``p_derivative_sum_fits``, ``p_derivative_clamped``
     - The derivative sum never wraps and the derivative state is its
       clamp.
   * - Load-step detector
     - ``p_sum_fits``
     - The moving sum never wraps (bounded, see the build notes).
   * -
     - ``p_slope_fits``, ``p_lag_fits``, ``p_difference_clamped``
     - The slope and the reference lag never wrap, and d is the clamp of
       the exact difference.

The unit tests cover what the proofs leave out, above all STEP joins of
idle DPWM phases, resets in mid-traffic and the detector sum beyond the
proof depth.

Reference model
---------------

The model itself is checked against hand-computed cases before it judges
the design (model/front_end, model/update_kinds, model/derivative_span, model/saturation,
model/rounding, model/coef_bank, model/detector_filter,
model/detector_predict, model/detector_runs, model/detector_timing,
model/fast_seq_modes, model/fast_seq_limits, model/fast_seq_populated,
model/balance_pass_clear, model/balance_count_change,
model/load_line_hysteresis, model/gain_shift, model/canceller,
model/pair_average). The scoreboard is checked
against a behavioural stand-in whose duty output comes from a second
implementation of the update rules, and whose detector and sequencer
outputs come from a second copy of their models, with one injected duty
error and one injected d error that it must report (model/scoreboard,
model/scoreboard_seed7, model/scoreboard_inject,
model/scoreboard_fast_inject, model/scoreboard_dump).

Cover points
------------

The cover points are SystemVerilog ``cover property`` statements in bind
modules, one per unit, in ``dv/coverage/bvr_cov_<unit>.sv``. Each is bound
into its unit by a ``bind`` statement at the end of its file and is listed in
the ``tb.f`` of every testbench that holds the unit, so the same point counts
in the unit test and at the top level. The bind modules read the unit's ports
and keep what little state they need themselves (the request in flight, the
clocks spent in STEP, whether the leaving phase was seen near zero), so a
renamed internal signal does not break them. There are a few exceptions. The
DPWM channel's clamp and dither stages have no port, so its bind module
reads ``cycle_end``, ``count_raw_q``, ``limit_q`` and ``dither_cycle_q`` and
the local parameters ``LengthW`` and ``DitherW``. The sequencer's follow-on
STEP is only visible inside it, so its bind module reads ``follow_q`` and
``enter_follow``. The compensator's gain shift is not a port either, and its
bind module reads ``gain_shift_q``, ``prev_shift_q``, ``prev_bank_q`` and
``count_rise``. The phase manager's demand flag is internal, and its
bind module reads ``demand_q``. The ripple canceller and the pair average of the DPWM keep
their decisions inside, so their bind module reads ``engaged``,
``count_steady``, ``seeded_q``, ``seeded_now``, ``in_slot``, ``reseed``,
``rounded``, ``clamped`` and ``difference`` of the canceller and
``pair_engaged``, ``pair``, ``paired_q`` and ``pair_sum`` of the average.

``make coverage`` sums every point over all tests and fails if one of them
was never hit. Line and branch coverage of the RTL must reach 90 % each, with
every exclusion given a reason in ``dv/coverage/exclusions.txt``. Verilator adds up
the counts of one source line over the iterations of a generate loop, so a
family of points (every phase count, every register) is written with a
small macro, one call per line, and each point is named by its argument,
for example ``c_count_3`` or ``c_written_Vid``. The counts of the eight
DPWM channels are added up on purpose.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Unit
     - Cover points
   * - Compensator
     - Each gain shift 0 to 3 in use at an update, the shift raised and
       lowered between two updates, a change of the shift on the update
       of a bank swap, the shift loaded in a hold clock between two cycle
       starts, and the shift loaded on a rising count between two cycle
       starts outside a hold
   * - Front end
     - A strobe 15 clocks after the last one and one 16 clocks after it,
       the spacing-error count at 255, ADC lost asserted and dropped again
   * - Power sequencer
     - Each state transition (OFF to SOFT_START, SOFT_START to ON, OFF and
       SOFT_STOP, ON to SOFT_STOP, SOFT_STOP to OFF and SOFT_START, FAULT
       from SOFT_START, ON and SOFT_STOP, FAULT to OFF), switch-on below
       the target and at it, OV armed before switch-on
   * - Reference generator
     - The soft-start, tracking and soft-stop goals reached, HOLD with the
       reference still, VID out of range, a VID rise started, a rise ended
       under REF_TRACK at the goal and with the goal taken below r, a rise
       ended by a command other than REF_TRACK and REF_SOFT_START, and a
       rise carried from soft start into ON
   * - Fast-response sequencer
     - Each mode change (LINEAR to STEP, LINEAR to RELEASE, STEP to LINEAR,
       RELEASE to LINEAR, and relock from RELEASE to STEP), disarming in a
       fast mode, each STEP exit reason (derivative return, sized length,
       maximum time), lockout after STEP and after RELEASE, lockout
       expiry, a step event held off by the lockout, relock during the
       lockout, a follow-on armed by a sized exit, a follow-on STEP
       entered, a follow-on armed again at the sized exit of a follow-on
       STEP (chained), a follow-on dropped without its STEP, and one dropped
       because the sequencer was disarmed
   * - Load-step detector
     - Step and release confirmed at confirmation setting 0 and at 7, step
       return, release return, relock, fill restart
   * - Phase manager
     - Every active count from 1 to 8, every add of one phase (2 to 3 up to
       7 to 8) and every drop of one phase (8 to 7 down to 3 to 2), an add
       of several phases at one cycle start, an add from below the floor
       (``min_active``), a drop started, a drop ended by a
       near-zero sample of the leaving phase and one ended by the time-out,
       a drop cancelled by an add and one cancelled by a fast mode, a VID
       rise from a shed count in ON, a drop cancelled by a VID rise, and
       the first drop started after a VID rise. Adds are counted only in
       ON with phase management enabled and never in the clock after a
       set-all or a VID rise.
   * - Protection
     - Each of the five causes latched, each latched as a second cause,
       clear granted, clear refused, clear requested with no fault, OV
       hold-low asserted and released to tri-state
   * - Coefficient banks
     - Bank 0 and bank 1 active, a swap to each bank, a swap request still
       waiting for its cycle boundary, a write to the inactive bank, a write
       done, a write refused
   * - Register file
     - Every setting read and written, every status and block register
       read, every coefficient read and written, bank swap and fault clear
       written, and a refused write of each kind (unmapped address,
       read-only register, illegal setting value, a phase floor of 0 at
       0x96, wrong command value, clear refused by the protection,
       coefficient write refused), and a read of an unmapped address
   * - I2C target
     - START, repeated START, STOP, clock stretching on a write and on a
       read, a refused write and a refused read
   * - DPWM channel
     - Each clamp branch of the on-count (zero, ``ton_min``, ``toff_min``,
       within limits), each of the 16 dither positions while switching,
       STEP entry on a high and on a low pin, a fault on a high pin
   * - DPWM ripple canceller and pair average
     - A strobe bypassed while switching, a reseed on engagement and on a
       count change, a strobe in its slot in LINEAR and one out of its
       slot, a strobe with the estimates learning in STEP and in RELEASE,
       the correction clamped at each end, u' saturated at 0 and at 8191.
       At four phases an averaged strobe, an average rounded up from a
       half, the first strobe of a pair, a strobe in the clock of a count
       change, a strobe in a fast mode and one while not switching, and
       averages of 0 and 8191

The balance and the load line have no cover properties, and their
behaviour is measured by line and branch coverage only. The integrator
clamp of the compensator cannot be reached with 13-bit limits.
