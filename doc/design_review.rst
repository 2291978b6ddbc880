Design review
=============

The architecture was reviewed before design work started, by reviewers who
had only the requirements and the architecture. Every later change to it
was reviewed in the same way, against the requirements and the changed
sections of the specification, and a few rows come from top-level tests
that showed a fault. Each row gives the failing case, its severity, the
fix or the reason for none, and the test or run that covers it.

Test names are written as area/test, and every test named runs in
``make test``. A test marked as a known issue in its tests.txt runs there
but does not pass yet, and its row says so. A measured figure in the last
column is read from the log of the test named with it.

.. list-table::
   :header-rows: 1
   :widths: 5 31 8 30 26

   * - Id
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covering test or run
   * - R1
     - A 40 A step arrives with one phase active at 5 A. STEP turns on all
       eight, but adds were deferred during fast mode and lockout, so
       phases 1 to 7 are tri-stated at exit and their current (about 36 A)
       freewheels away within 0.5 us. A second, deeper dip follows.
     - high
     - STEP sets the active count to every populated phase at once, with
       no deferral and no wait for a cycle start. Phases driven in STEP
       stay active after exit at the populated count's offsets. The drop
       dwell restarts at exit.
     - top/step_from_shed_1ph (one active phase, the floor at reset) and
       top/step_from_shed (``phase.min_active`` written to 2), each a 40 A
       step at three positions. No phase driven in STEP may be tri-stated
       in the 20 us after it, and target 3 is measured from that state.
       Fast mode comes within 203.1 ns from one phase and 190.1 ns from
       two, and the cut is at least 53.8 % from one phase and 60.0 % from
       two. One active phase is
       stable with the default compensator because of the gain shift of
       row J
   * - R2
     - An exit preload I = u_out - P - D from the output held at entry
       absorbs the derivative of the recovery, so u climbs by about Kd
       times the error change (160 LSB at Kd = 8) as D decays, adding
       current while RELEASE is locked out. Taking the held value from the
       output also keeps the load ramp's derivative kick.
     - high
     - A held update outputs sat(I - O + max(P, 0)) with the P of its own
       sample, and the exit hands back at that u. A preload update clears
       the derivative path (D = 0) and loads I = u_target - P.
     - compensator/deriv_pending, compensator/exit_held,
       compensator/exit_between, compensator/limit_change_exit,
       model/update_kinds. Every u is predicted by the reference model, and
       every exit whose limits did not change is checked to move u by at
       most 1 LSB, including an exit whose hold fell between two updates.
   * - R3
     - The detector sees e = vref - Vout, so reference motion reaches d.
       A 20 mV/us up-slew adds about 11, which with noise starts STEP. A
       down-slew gives a false RELEASE, and so do AVP moves after a step.
     - high
     - All reference changes go through one slew limiter, and the
       detector removes the predicted error response to it (the R11 fix).
       A threshold raise is not used, because it stays on after the slew
       and delays a real step. Detecting on -Vout is not used either,
       since a tracking output carries the slew for its whole length.
     - ref_gen/vid_slew, ref_gen/exact_rate for the limiter.
       top/slew_no_trigger_8ph and top/step_during_slew_8ph (see R11)
   * - R4
     - Balance trims driven by I_k minus a truncated or table-scaled mean
       sum to a nonzero value every update. The PID hides the common
       mode, so all the trims walk to their clamp and sharing fails.
     - high
     - Trims are driven by N I_k - sum(I) over the active phases, which is
       exact and sums to zero. The mean trim is removed on each update,
       and every trim restarts from 0 when the count changes, because
       what the trims cancel moves with the interleave.
     - top/balance_long_run_n3, _n5, _n6 and _n7 with unequal DCRs (mean
       trim within 1 duty LSB of 0 after every pass, currents converge),
       top/balance_share_30a and _120a with a DCR mismatch of plus and
       minus 20 %, current_balance/trims_random
   * - R5
     - Clamping u + trim to {0} and [Ton_min, 512 - Toff_min] before the
       dither gives 1-count pulses at u = 0.5 count in soft start and an
       off time of Toff_min - 1 at the top.
     - high
     - The dither is added first and the integer count is clamped last,
       just before the compare.
     - dpwm/clamp_edges, dpwm/clamp_edges_wide, dpwm/dither, and the
       pulse-width monitor of the top-level tests
   * - R6
     - en_i falls, soft stop reaches 0.7 V and en_i rises. The held and
       next samples were converted before the ramp restarted and read
       e near 0, so switching starts at vref near 0, the low sides
       discharge 0.7 V (about 200 A reverse), and a false OV latches.
       A reset with en_i high can read a stale sample the same way.
     - high
     - Only a sample converted after the ramp restarted counts. Reset and
       SOFT_START entry clear the sample-valid flag and skip the next
       ``seq.fresh_skip`` strobes. The ADC-lost timer starts at the first
       strobe after reset.
     - top/restart_partial_stop, top/enable_through_reset,
       top/late_adc_start, power_seq/reenable, power_seq/prebias
   * - R7
     - Boot VID 0.8 V with the output held at 1.0 V. e stays at -256,
       switching does not start, OV is not armed, UV is masked and
       SOFT_START does not end. Clearing a latched OV while its cause
       persists reopens the hole.
     - high
     - OV is armed at switch-on or when the reference reaches its target.
       Beyond the OV level, OV latches and the phases are held low.
       Negative but inside it, switching starts with the preload. A clear
       is refused while the cause persists.
     - top/ov_start_beyond, top/ov_start_inside,
       power_seq/above_target_beyond, power_seq/above_target_inside,
       protection/ov_clear
   * - R8
     - A bank swap is taken at a cycle start and STEP exits one count
       later. The first update after exit has the old bank and gets the
       exit preload, the next one has the new bank and gets none, so u
       jumps by the change in P + D.
     - medium
     - An update is a preload when it is the first after an exit or the
       first whose bank differs from the previous update's, each with
       its own P. An assertion checks that u moves by at most 1 LSB at
       every preload.
     - compensator/swap_exit (swap before, on and after the exit
       update), compensator/swap_preload, compensator/bank_link,
       compensator/limit_change_exit, model/update_kinds, with u predicted
       by the reference model and the 1 LSB step checked at every swap.
       top/swap_at_exit sends bank swaps over I2C that land before (6),
       on (1) and after (4) a STEP exit update. At the top level every
       fast-mode exit is checked to move u by at most 1 LSB in every test
       with the fast response wired in
   * - R9
     - Detection time depends on where the step falls within a sample
       period. With a threshold of 24 and two confirmations, a step
       28 ns after a sample with -8 noise reaches the pins at 253 ns.
     - high
     - Detection is budgeted as crossing time plus (C + 1) samples plus
       the pipeline, worst case over step positions. Defaults are M = 4,
       D = 2, C = 1, step threshold 16 and release threshold 20.
     - top/step_positions_boot, top/step_grid_8ph_0v6 and _8ph_1v2 at
       each of the 16 clock positions. Fast mode reaches the pins within
       250 ns in every case, 216.1 ns at worst (top/step_grid_8ph_0v6 and
       top/step_positions_boot, position 6). The grids also judge the undershoot cut (see R10).
       At four phases top/step_grid_4ph_0v6 and _4ph_1v2 run positions 3,
       7, 11 and 15 only, so 12 of the 16 positions that the case asks for
       are not run there
   * - R10
     - With fast mode the peak undershoot is about 16 mV. Without it the
       peak depends on the linear loop's tuning, so the 35 % cut can be
       met or missed by retuning.
     - high
     - The default compensator is designed from the plant to a stated
       crossover and phase margin before target 3 is measured, and both
       runs use it unchanged.
     - compensator/default_design: the package coefficients equal the
       quantized design, and the loop on the reference plant has a
       crossover of 60 to 100 kHz at eight phases, a phase margin of at
       least 45 degrees and a gain margin of at least 6 dB at 0.6 and
       1.2 V, 0 and 120 A.
       compensator/freq_response: the fixed-point response is within
       0.1 dB and 1 degree of the design. The step grids measure the cut
       with fast mode on and off at run time, with this compensator
       unchanged. The cut reaches 35 % in every case (40 A at 8 phases,
       40 and 60 A at 4 phases, and 80 and 120 A at 8 phases in
       top/step_grid_8ph_0v6_large and _8ph_1v2_large). The smallest is
       53.1 % (top/step_grid_8ph_0v6, 40 A, position 6)
   * - R11
     - The output keeps moving after a slew ends, so d swings the other
       way. A 1.2 to 1.0 V down-slew at 20 mV/us with 4 phases reaches
       about 15 in d against a threshold of 16. A fixed or one-sided
       threshold raise either fires or delays a real step past 250 ns.
     - high
     - The detector works on e minus the predicted error response to
       reference motion (the delayed reference minus a first-order lag of
       it). The AVP code has hysteresis. There is no fixed threshold
       raise.
     - top/slew_no_trigger_8ph, _4ph and _1ph and
       top/step_during_slew_8ph, _4ph and _shed, with the step at the
       start, middle and end of a slew, step_detector/predict_ramp. No
       slew starts a fast mode at 8, 4 or 1 populated phases, and every
       step during a slew reaches fast mode within 250 ns. At 8 and 4
       phases the slews run at the reset rate of 20 mV/us. At one phase
       they run at 5 mV/us, because one phase cannot also carry the 30 A
       that a 20 mV/us rise puts into the output capacitor, so the slew
       at the full rate from one phase that the case asks for is not run
   * - R12
     - Dropping from 5 to 4 phases at 60 A and 1.2 V dumps the dropped
       phase's 12 A into its diode, and d reaches about 10 plus noise
       (16 with no noise for 8 to 4 at once). A false STEP re-adds every
       phase and the drop repeats after the dwell.
     - high
     - Phases drop one per dwell. The leaving phase's current is steered
       to zero through its trim and it is tri-stated at the end of a
       pulse, or after a time-out.
     - top/load_sweep: 2 to 120 A and back, 15 count changes between one
       and eight phases, no fast-mode entry, no skipped or doubled pulse,
       no phase tri-stated carrying current. top/release_at_drop.
       top/false_trigger_8ph, _4ph and _1ph add and drop phases under
       load with a short dwell and see no false trigger in 129,473,
       102,436 and 123,855 armed samples
   * - R13
     - 40 A steps at 1 MHz and 0.6 V. All-on current rises at about
       600 A/us while the error path lags 100 ns or more, so each STEP
       ends late. Removal is at most 32 A/us, so surplus grows by about
       13 A per cycle and OV latches within about six cycles.
     - high
     - Each STEP is sized at entry from the deficit estimate, bounded by
       the minimum and maximum times, with the derivative's return as an
       earlier exit. A surplus gives a STEP of minimum length. Each exit
       preload shifts the integrator by the exit's P, so we bleed that
       offset back out, a quarter per update, to avoid a walk over
       repeated exits.
     - top/repetitive_steps_0v6 and _1v2: 40 A at 1 MHz for 50 us, 50
       STEP entries in 50 periods and no fault in each.
       compensator/handback_bleed
   * - R14
     - AVP code changes of 1 LSB toggle the reference continuously, each
       a small reference move seen by the detector and the loop.
     - medium
     - AVP output hysteresis, and AVP moves go through the slew limiter
       and the predicted-response removal. The hysteresis works on the
       offset before rounding, with a band of 1/2 + h/16 code each side
       (0.75 at reset). It leaves at most 0.75 code of static error
       toward target 2, where a one-code hysteresis on the rounded code
       left up to 1.5 codes.
     - current_balance/load_line_random, top/avp_noise (vref_o steady for
       2 ms at constant load with sense noise), top/load_line_* (target 2
       with the load line on)
   * - A
     - An OC or UV fault cannot be cleared, because once the phases
       are tri-stated no current samples arrive and the output decays, so
       the condition does not end.
     - high
     - OC and UV conditions end once every phase is tri-stated. Clears are
       refused only while OV or ADC lost persists. The reference is held
       in FAULT and restarts from zero after a clear.
     - top/prot_oc_phase, top/prot_oc_total, top/prot_uv, top/prot_ov,
       top/prot_adc_lost, protection/oc_uv_clear
   * - B
     - STEP sized before the load ramp ends comes up short on a slow
       120 A step, and re-entry while d is still high is undefined, so a
       40 A step could fire twice.
     - high
     - The deficit is updated on every sample during STEP, less the current
       already delivered, and STEP is extended to match. After an exit, d
       must fall below the step exit threshold before another STEP. A
       ramp that is still rising when the second sample's length lands is
       served only in part. The sizing gains are scaled by 8 / N for N
       populated phases, so a 40 A step at 4 phases gets one STEP of the
       right length.
     - fast_seq/step_reentry, the 40 A cases of top/step_grid_4ph_0v6 and
       _1v2 (one STEP each). fast_seq/step_slow_ramp (a 120 A ramp from
       0 A served by two to four STEP entries, cut of 35 % or more) and
       top/step_grid_8ph_0v6_large and _8ph_1v2_large (80 and 120 A steps,
       cut of 35 % or more)
   * - C
     - A real load step during or just after RELEASE is locked out, which
       loses the fast response for repetitive steps at 1 MHz.
     - high
     - During RELEASE and its lockout a step is accepted above
       ``relock_step_level`` (default 24) without confirmation and goes
       straight to STEP. The full lockout stays only for a RELEASE after a
       STEP.
     - fast_seq/relock_in_release, top/release_then_step,
       top/repetitive_steps_0v6, top/repetitive_steps_1v2
   * - D
     - The error ADC is pinned at full scale and u sits at u_max = 2047
       with I = 1728.2 under conditional integration. A swap to a bank
       with Kp = 1280 preloads I = 1963.3 and, when a swap preload also
       records the hand-back offset, O = +235. The bleed then pulls u down
       to 1877 within eight updates (1.3 us) while the output is 160 mV
       low, so the swap is not glitch-free.
     - medium
     - A swap preload leaves O unchanged. Only an exit preload records
       the offset, since a swap's shift of I matches the new bank's P and
       happens once per swap.
     - compensator/swap_handback, model/update_kinds, top/regs_bank_swap,
       top/swap_at_exit, top/bank_write_in_fast_mode
   * - E
     - The text bounded the step of u at a fast-mode exit by 1 LSB without
       saying for which update. With I = 700, an exit at x = 80 and x
       held, the exit update keeps u at 700, but the next updates give
       706, 711, 715 and 718 as the offset bleeds out. The time constant
       given (four updates, 0.7 us) was also off.
     - medium
     - The specification states that the bound covers the exit update,
       that each later normal update moves u by up to a quarter of O on
       top of its own terms, and the time constant 1 / ln(4/3), about 3.5
       updates (0.58 us).
     - ``preload_bumpless`` in every top-level test, compensator/handback_bleed
   * - F
     - u_max is written from 820 down to 700 during a hold, so the exit at
       x = 80 preloads I = 675 and O = -145. While S stays above u_max the
       conditional integration refuses dI but the bleed still raises I, to
       811.8 after ten updates, and once the error has fallen to -4 u stays
       pinned at 700 for about 880 us instead of regulating at once.
     - low
     - A normal update whose loop integrator I - O lies past a limit, with
       the bleed moving I towards it, drops the offset (B = 0, O = 0). Here
       the first update after the exit finds I - O = 820 above 700, keeps
       I = 675, and u leaves 700 on the first update with the error at -4.
       The exit update is unchanged, so the 1 LSB bound holds at every exit
       with unchanged limits.
     - compensator/limit_write_step, compensator/limit_write_release (u_max
       and u_min written during each mode)
   * - G
     - With N = 2 and trims of +3 and -3, en_i falls and the sequencer
       enters SOFT_STOP. The active count returns to the populated count in
       that clock, so every accumulator is cleared, while the text said the
       trims hold in SOFT_STOP.
     - low
     - The specification says the trims hold in SOFT_STOP unless N changes,
       which it does on entry whenever phases were shed.
     - current_balance/count_change
   * - H
     - R = 64 and a steady S = 804 give an exact offset of 160.8 codes,
       v = 2572 and a held c of 160, a static error of 0.80 code against
       the 0.75 code the text gave. Counting the floors of v, the bound is
       0.825 code.
     - low
     - The specification gives 0.825 code. Target 2 is measured with the
       load line on at 0.6 and 1.2 V and 5 and 120 A.
     - top/load_line_0v6_full, top/load_line_1v2_full,
       top/load_line_0v6_light, top/load_line_1v2_light
   * - I
     - Sense noise of plus or minus 4 codes on every phase sample, R = 64,
       h = 4. At 60.0 A the filtered offset sits on a code centre and
       vref_o never moves, but at 60.4 A half of 60 seeds move it within
       2 ms, and at R = 65 and 60 A, where the offset sits on a half code,
       it moves about 600 times per second.
     - low
     - The load-line filter shift resets to 9, which leaves 0.046 code of
       noise on the offset, so the nearer band edge is 5 standard
       deviations from a mean half a code from the held code. A wider h
       would have cost target 2 accuracy. The AVP move is slewed by the
       reference generator.
     - top/avp_noise (60 A, code centre) and top/avp_noise_half_code
       (60.3125 A, half a code above), no move of vref_o over 2 ms
   * - J
     - With one phase the default compensator crosses over at 21.5 kHz,
       just above the 10.6 kHz LC resonance, with -10.6 degrees of phase
       margin at 1.2 V and no load (closed-loop pole radius above 1), so a
       rail with one phase active or populated oscillates.
     - high
     - Kp, Ki and Kd are scaled by 2^g, with g taken from the active count
       at each cycle start (3 for one phase, 2 for two, 1 for three or four,
       0 above), and the first update after a change of g is a swap
       preload. The worst phase margin over every count is 49.1 degrees.
     - compensator/default_design (every active and populated count),
       compensator/count_change
   * - K
     - u_max is written from 820 down to 700 during a STEP with a held
       value of 820. The exit preloads I = 820 - P, so S stays above 700
       and u sits
       at the limit until the integrator has integrated 120 duty LSB away,
       whatever the offset rule does.
     - low
     - The target of an exit or swap preload is clamped to the limits of
       the update, so the exit preloads I = 700 - P.
     - compensator/limit_write_step, compensator/limit_write_release,
       compensator/limit_change_exit
   * - L
     - A first form of the row F rule dropped the offset whenever S_new lay
       past a limit. With I = 1350, an exit that leaves O = 300 and a swap
       at x = 1000, the next update at x = 0 has D at -2048 and S below
       u_min = 0, and the offset was dropped, leaving I shifted by O for
       good.
     - medium
     - The drop is decided on I - O, the integrator that the bleed heads
       for, so no transient of P or D drops the offset.
     - compensator/swap_handback
   * - M
     - A STEP of 40 clocks with one phase active and eight populated
       begins and ends between two cycle starts. The exit preload still
       uses g = 3, and until the next cycle start (up to eight updates)
       the loop runs eight times its design gain on eight phases (18.1 dB,
       loop gain 1.21 at -180 degrees), beyond the 15.5 dB gain margin and
       with the largest error of the transient.
     - medium
     - g also loads from the active count in every clock with ``hold_i``
       high. The set-all raises the count in the clock after the STEP
       begins, every update in the hold is held, and the exit preload runs
       under g = 0 with u exact and no swap preload after it. A count
       change in the clock after the hold waits for the next cycle start
       and its swap preload.
     - compensator/short_step, compensator/hold_count_edge,
       compensator/count_change; the top-level case is not run
   * - N
     - A 120 A step from 2 A at 1.2 V with fast mode on, 8 phases. The
       inductor total peaks at 150.6 A and 157.5 A in the two cases, the
       sensed total stays above 1200 for four evaluations, and
       ``oc_total`` latches after both.
     - high
     - The default total level is 1440 (180 A), 22.5 A above the worst
       measured peak. The rated current per populated count and the rule
       that no cause latches in a rated step with fast mode on are in the
       specification.
     - top/step_grid_8ph_1v2_large (120 A from 2 A at 1.2 V, no fault
       with fast mode on, total peak 142.0 A), protection/oc_total
   * - O
     - The floor is raised to 4 while a drop from 4 is in progress and
       the leaving phase has already shown a low sample. If the end of the
       drop came first in the chain, N would fall to 3 at the cycle start
       and be raised to 4 at the next one, two count changes that clear
       every trim twice.
     - medium
     - The cancel of a drop at or below the floor comes ahead of the end
       of a drop, so the phase stays.
     - phase_mgr/min_active
   * - P
     - The floor is lowered from 4 to 2 long after the last count change.
       The first text said nothing happens at once, while the dwell has
       already passed and a drop starts at the next cycle start.
     - low
     - The specification says that a setting write does not restart the
       dwell, so the first drop can start at the next cycle start.
     - phase_mgr/min_active
   * - Q
     - A drop from 2 to 1 starts at 6 A and the load rises to 18 A while
       the leaving phase steers. 18 A is below the add level of 2 phases
       (24 A), so the drop completes, and at the next cycle start 18 A is
       above the add level of one phase (12 A), so the phase comes back.
       The same holds at every count.
     - low
     - None in this release. The phase is out for one switching cycle and
       both changes follow the levels. Cancelling at (N - 1) times the add
       level would avoid it and is left for a later rule change.
     - No directed test. phase_mgr/random, random_seed2, random_seed3,
       random_floor and random_rise compare the active count with the
       model in every clock, but no cover point shows that they reach
       this case.
   * - R
     - A 2 A to 120 A step at 1.2 V with fast mode on, 8 phases. The
       surplus after STEP does not split evenly, one phase reaches 30 A
       while the mean is 19 A, and a per-phase level of 240 with a
       debounce of 3 latches ``oc_phase``.
     - high
     - The per-phase defaults are 250 (31.25 A) and a debounce of 6, so a
       phase must stay past the level for six switching cycles (8 us).
       The sample saturates at 255, which is still beyond 250.
     - top/step_grid_8ph_1v2_large (80 and 120 A steps at 1.2 V and 8
       phases, no fault with fast mode on, largest sample 154),
       protection/oc_phase
   * - S
     - A 120 A to 2 A release at 0.6 V with fast mode on. The phases ramp
       down at 4 A/us each, the output overshoots by 102.4 mV and OV
       latches at an OV level of 100 mV.
     - high
     - The default OV level is 250 (156.25 mV), for the reason given in
       row AC.
     - top/step_grid_8ph_0v6_large (80 and 120 A steps and releases at
       0.6 V and 8 phases, no fault with fast mode on), protection/ov

   * - T
     - Repetitive 40 A steps at 1 MHz at 1.2 V. Each STEP after the first
       enters with surplus current and ends at the minimum of 8 clocks on
       an entering size of -3 to 6. The relock samples after it size 13 to
       17 clocks against the same reference, above Q + 8, so a second STEP
       started in 17 of 50 periods (and 19 of 50 at 0.6 V).
     - high
     - Only an exit by the L of a later sample arms a follow-on. An
       entering size at or below the minimum means the inductors already
       carry surplus, and the follow-on must not add to it.
     - top/repetitive_steps_0v6, top/repetitive_steps_1v2 (one STEP per
       period), fast_seq/follow_on
   * - U
     - A 40 A step at four phases and 1.2 V, position 14, detected at
       153.6 ns. The first STEP ended after 35 clocks, and the next relock
       sample sized 53, above 35 + 8, so the step got two STEPs. Sizes in
       clocks double at four phases, but a margin taken from
       ``step_min_clocks`` does not.
     - medium
     - The margin is its own setting (``fast.follow_margin``, 12 clocks at
       eight phases) and is scaled by 8 / N like the gains, so it is 24 at
       four phases.
     - top/step_grid_4ph_1v2 and top/step_grid_4ph_0v6 (40 A cases at
       positions 3, 7, 11 and 15, one STEP each), fast_seq/follow_on.
       Position 14 of the case is not run at four phases
   * - V
     - A 120 A ramp at 400 A/us at 1.2 V, position 7. The first STEP ends
       after 28 clocks and the first probe sizes exactly 40 = Q + 12, so it
       does not qualify, and the undershoot keeps growing for one more
       sample period.
     - low
     - None. The follow-on stays armed until a sample returns below
       ``step_exit_level``, and the next probe (46) starts it. A lower
       margin would start a second STEP on 40 A steps (row U).
     - top/step_grid_8ph_1v2_large (80 and 120 A cases). At 120 A and
       position 7 it enters STEP twice and cuts the undershoot by 68.9 %
       against the 35 % target
   * - W
     - A step far above the rating, or an ADC pinned high. A STEP whose L
       is clamped to ``step_max_clocks`` ends by that L, arms a follow-on,
       and a chain of STEPs of up to 96 clocks each can follow while d
       stays above the relock level.
     - low
     - None. Each follow-on needs a probe that sizes more than the margin
       above the length of the STEP before it, against the same reference,
       so the chain ends as soon as the inductors catch up. A pinned ADC gives d = 0 six samples after the pin, so
       it makes no probe. Overcurrent protection bounds the current.
     - top/adc_pinned_fast_high, fast_seq/random
   * - X
     - A release while a follow-on is armed, or a disarm while a probe is
       in flight. The probe result lands three clocks later and could start
       a STEP after RELEASE has begun or after a fault.
     - medium
     - A follow-on entry needs LINEAR, the sequencer active and the
       follow-on still armed in the clock of the result. Any entry and any
       clock that is not active disarm it.
     - fast_seq/follow_on (disarm with a probe in flight),
       fast_seq/random
   * - Y
     - A 2 to 122 A ramp at 400 A/us at eight phases and 1.2 V. The first
       STEP ends by its size with 40 A in the inductors, and the follow-on
       starts 26 clocks later against a 65 A deficit.
       It took S_ref from the past of its probe, which already contains
       that deficit, so it was sized only to the growth since the probe
       (22 clocks). The chain ended with 49 A, about 40 % of the step, left
       to the linear loop (46 A at 0.6 V).
     - high
     - A follow-on keeps S_ref and g_ref of the STEP that started the
       chain, and its entering L, taken from the probe against that
       reference, ends it like any later L. With the samples of the example
       the follow-on lasts 48 clocks and the chain ends there.
     - fast_seq/follow_on_chain, fast_seq/ramp_122a (the chain delivers at
       least 75 % of the step), fast_seq/follow_on,
       top/step_grid_8ph_0v6_large and top/step_grid_8ph_1v2_large (80 and
       120 A cases)
   * - Z
     - A 2 to 82 A ramp at eight phases and 1.2 V. The first STEP ends by
       its size after 25 clocks with 42 A still missing. The two probes
       size 32 and 36, not above Q + 12 = 37, because a probe made after
       the STEP already shows only the deficit that is left, and comparing
       it with Q counts the delivered current twice. d then stays between
       9 and 19, so neither a probe nor a return comes, and 52 % of the
       step is left to the linear loop.
     - medium
     - None in this release. Qualifying the probe against the margin
       after taking off the sag since the reference (its size less
       Gs * (past - S_ref) / 64) starts follow-ons on 70 to 100 A steps
       that leave a surplus of 20 to 36 A, because the follow-on is still
       sized against the sagged reference. Clearing the re-entry block on
       a sample at ``step_level`` does not help either, because the step
       run of the detector has not ended and raises no new
       ``step_event``. Nothing at the probe tells an 80 A ramp from a
       40 A step, so a rule that starts a follow-on for the ramp also
       gives a 40 A step a second STEP. The 60 to 80 A steps keep one STEP
       and the linear loop. The miss is listed in the README, and the 80 A
       and 120 A steps at the top level meet target 3.
     - fast_seq/ramp_82a (known issue, the STEP delivers 38.9 A of 80 A)
   * - AA
     - The held value is 820 and u_max is lowered to 700 during a STEP.
       The exit target is sat(820) = 700, so the exit moves u by 120 LSB,
       against
       the invariant that u steps by at most 1 LSB when fast mode exits.
     - low
     - Every held update outputs sat(I - O + max(P, 0)) clamped to the
       limits of its own entry clock, so u reaches 700 inside the hold,
       where the DPWM ignores it, and the exit moves u by 0. Rows F and K
       stand.
     - compensator/limit_write_step, compensator/limit_write_release,
       assertion ``a_exit_step``
   * - AB
     - As row AA, but u_max is written after the entry clock of the last
       held update, or during a STEP that falls between two entries and
       has no held update. The exit is the first update to see the limit
       and moves u to it.
     - low
     - None. The step is the limit write itself, which moves u at the next
       update in any mode, and honoring the new limit comes first. The
       window is at most one update period (64 clocks) per fast mode.
     - compensator/limit_change_exit
   * - AC
     - A rated release of 120 A to 0 A at 400 A/us, 8 phases, 0.6 V.
       RELEASE lets the inductors fall at only 8 x 0.6 V / 150 nH =
       32 A/us and ends at ``release_max_clocks`` with about 35 A still
       flowing. The surplus is about 224 uC, 149 mV on 1.5 mF, and an
       averaged estimate peaks at 132.6 mV with 26 samples in a row at
       -e = 209 to 212, beyond the OV level of 208. The other corners
       estimate 77 mV (1.2 V, 8 phases), 76 mV (0.6 V, 4 phases) and
       46 mV (1.2 V, 4 phases).
     - high
     - The default OV level is 250 (156.25 mV), above the physical bound
       of about 150 mV, and an error code of -256 is still beyond it. The
       specification states the release peaks and the bound.
     - protection/ov (150 mV held without a fault), and the releases at
       400 A/us of top/release_rated_*, with no fault while fast mode is
       on. The highest peak is 140.1 mV with fast mode on, at 0.6 V and
       eight phases (top/release_rated_8ph_0v6). With it off one release
       there reaches the OV level (157.7 mV) and OV latches
   * - AD
     - A ramp of 5 to 60 A at 15 A/us from one active phase of four
       populated, with adds at a cycle start from the total snapshotted
       one switching cycle before. The first add comes 1.33 to 2.67 us
       after the load passes 12 A, and adds of one phase per cycle start
       fall behind a ramp of 20 A per cycle. The one phase passes 30 A
       1.2 us after the crossing and carries up to 52 A before help
       arrives. The detector stays below its step level, so no STEP sets
       every phase.
     - medium
     - Adds compare, in any clock, a total predicted from the latest
       phase samples and their rise, A = L + 2 max(E, 0), and take the
       count at once to the smallest M with A <= M x ``add_level``, at
       least N + 1 and at most the populated count. The added phases
       start from 0 A, and for 32 passes after the rise a share term of
       the balance pulls the phases that were active toward the mean.
     - phase_mgr/add_jump, phase_mgr/random, top/ramp_from_shed_1ph_60a,
       top/ramp_from_shed_1ph_sweep, top/ramp_from_shed_2ph_60a,
       top/ramp_from_shed_2ph_120a, current_balance/share_counts
   * - AE
     - ``phase.min_active`` written to 0. The floor would be
       min(0, P) = 0 and a drop in ON would take N from 1 to 0.
     - low
     - The register file refuses a write of 0 (NACK), and the floor in
       force stays. The range 1 to 8 is stated with the setting and the
       register.
     - regfile/min_active_zero, regfile/map_write
   * - AF
     - Three active phases at 11.25 A and 0.8 V, phase management off. Each
       phase takes u four clocks before its own cycle start, at offsets 0,
       171 and 341. Those points fall in different 64-clock update
       intervals, and u carries the output ripple aliased into a pattern
       that repeats every cycle, so phase 0 sees about 530 and phase 2
       about 565 duty LSB. At 0.5 mOhm each LSB of difference drives about
       3 A between phases, the trims stay at 0 through soft start, and
       phase 2 reaches 35 A and latches the per-phase overcurrent 0.51 ms
       after the start. At two, four and eight phases the points share one
       ripple phase and the offset does not arise. Five, six and seven
       phases are exposed in the same way, with less gain shift.
     - high
     - The DPWM removes the aliased pattern with a ripple canceller at
       three, five, six and seven phases. It keeps a slow estimate of u
       for each of the eight update slots of the carrier and subtracts
       from each new u its slot's deviation from the mean of the eight,
       with no added clock. Feeding every channel the u of one sampling
       point is not used, because it adds up to one cycle of delay for the
       later phases (phase margin 37.6 to 40.2 degrees), and a smaller
       derivative gain at three phases leaves 19.3 degrees. Rows AG to AN
       review the fix.
     - dpwm/ripple_* (unit), model/canceller, the top-level pulse check
       through the canceller model, top/rated_step_3ph,
       top/balance_long_run_n3, top/load_sweep, top/load_line_1v2_light,
       top/steady_state_5ph_*, top/steady_state_7ph_*
   * - AG
     - The band's settling windows hide the row AF fault. With duty
       offsets of 10 to 20 LSB between phases, a phase at a 15 A share
       reaches the 31.25 A trip 73 to 182 cycles after switch-on or a
       count change, inside the 512-cycle window, and the latched fault
       then turns the band off. A test that breaks the canceller never
       sees the band fail.
     - medium
     - Inside the windows, and in SOFT_START while switching, every
       active phase stays within 20 A of the mean, and an overcurrent
       latch in a test that did not set out to cause one fails the band.
     - the band monitor, which runs in every top/ test
   * - AH
     - 64 cycles after a fast mode is too short. N = 3 at 1.2 V with a
       51-count pulse and STEP over carrier clocks 0 to 128: phase 0's
       own on-window lies inside STEP, so it gains 77 counts against 128
       for the others, and ends 7.1 A below the mean. With the trims
       frozen it is still 5.2 A off after 64 cycles.
     - medium
     - The window after the later of a fast-mode end and its lockout end
       is 384 cycles, in which 7.1 A decays to 1.3 A.
     - top/rated_step_3ph (one STEP at three phases, then 1,547 cycles
       judged in the band, largest deviation 2.45 A). In top/step_grid_*
       and top/repetitive_steps_* the steady band judges no cycle, because
       each falls in a window or in a state that the band leaves out, so
       only its overcurrent rule applies there
   * - AI
     - The band's reasoning was wrong in three places: 512 cycles are not
       three balance time constants at N = 3, a one-phase offset at N = 3
       leaves the band only above 5.1 LSB, and the noise case was taken at
       three phases, where the canceller cuts it, while two and four
       phases, where it is bypassed, were not assessed.
     - low
     - The band is restated per count (10 A at three or more phases,
       14 A at two, where the gain factor 4 gives about 3.9 A standard
       deviation between a phase and the mean), with the offsets and the
       window reasoning corrected.
     - the phase current band in top/rated_step_2ph, top/balance_long_run_*
   * - AJ
     - One late strobe discards the learnt pattern. Strobes at carrier
       64 j + 63, one arrives a clock late in slot s_p + 2 and reseeds, and
       the next lands in slot s_p and reseeds again. The phases fall back
       to the uncancelled offsets for about 57 cycles, a 3.4 A excursion.
       A stop with no strobe while stopped also let old estimates continue.
     - medium
     - Reseed only when the canceller becomes engaged or N changes, which
       clears the seeded flag in the clock itself. A strobe outside
       the expected slot goes out uncorrected once and updates its own
       slot. The DPWM asserts a strobe spacing of 64 clocks or more.
     - dpwm/ripple_slot, dpwm/ripple_stop, dpwm/ripple_reseed
   * - AK
     - The worked example was wrong. With the floored update E - (E >> 4)
       + 16 u an estimate settles at 256 u from below but at 256 u + 15
       from above, so with the reseed in slot 0 slot 2 got c = 18 and the
       phases saw 541 and 542, a 2.9 A offset.
     - low
     - The update rounds, E - ((E + 8) >> 4) + 16 u, a dead band of 8/256
       LSB either way. The example has a mean that is not a half and
       gives u' = 542 in every slot from every seed slot in a bit-level
       model.
     - dpwm/ripple_example (every seed slot)
   * - AL
     - The canceller is a loop element that the documents did not state.
       At the strobe rate it is u' = (1 - C) u, +0.24 dB and under 0.1
       degree at 85 kHz, a lead of 3.5 strobes below 7.5 kHz and a notch
       at every multiple of 750 kHz, at three, five, six and seven phases
       only. Measured at u', target 1 would fail.
     - low
     - The response is stated with the canceller. Target 1 is measured at
       u. The design script includes the canceller in the margins at the
       counts where it is engaged, and a closed-loop run at three and
       seven phases measures the margin.
     - compensator/default_design, compensator/freq_response,
       top/loop_gain_3ph_1v2, top/loop_gain_3ph_0v6_45a,
       top/loop_gain_7ph_1v2 and top/loop_gain_7ph_0v6_105a (measured
       phase margins of 56.41 to 63.94 degrees)
   * - AM
     - Trims run in soft start with every pulse at
       ``ton_min`` or skipped. The trim does not reach the pins, so passes
       integrate without feedback. At g = 4 a 1.5 A mismatch at a 15 A
       share winds a trim to 41 LSB in 290 cycles, which lands on the
       pins when the clamp lets go.
     - low
     - The trims stay off in SOFT_START. The specification states why and
       bounds the phase currents until the first pass by the resistance
       mismatch (about 20 % of the share), with equal average duty from
       the canceller.
     - current_balance/trims_random and trims_random_seed7 (SOFT_START
       among the random sequencer states, trims compared with the model),
       top/rated_step_3ph (soft start at three phases)
   * - AN
     - Points where two correct implementations would differ: the width
       of 8 E_s - F + 1024, whether estimates are in place for an early
       strobe, whether seeded clears without a strobe, whether lockout
       counts as LINEAR, which u the sampling point reads, the reset
       values, and the averaging and the active set of the band.
     - low
     - Each is stated: 25 bits signed, in place eight clocks after a
       strobe with a spacing assertion, seeded cleared in the clock
       itself, lockout is LINEAR, the sampling point reads u', every
       canceller register is reset, and the band averages each phase over
       the master carrier cycle with the active count of that cycle.
     - dpwm/ripple_* and dpwm/average_*, and the top-level canceller
       model in the pulse check
   * - AO
     - The first band applied in every steady cycle of ON, also after a
       load step without fast mode, and the 20 A bound applied after every
       count change and fast mode. The step grids without fast mode left
       one phase 10.0 to 13.9 A from the mean while the linear loop took
       up the step, two phases added to two during a 40 A step sat 20 to
       22 A above the mean of five, and repetitive steps at 1 MHz reached
       29.9 A. None of these is a fault of sharing.
     - medium
     - The band holds at steady load only (not within 384 cycles of a load
       change), and the 20 A bound holds in soft start and after switch-on
       and drops, where a circulating current has no other cause. An
       undeclared overcurrent latch fails the band in every case.
     - top/step_grid_*, top/repetitive_steps_* and top/step_from_shed,
       with no band error and no undeclared overcurrent latch. The steady
       band judges none of their cycles, because each falls in a window or
       in a state that the band leaves out
   * - AP
     - At one phase a phase takes u once in eight updates, so derivative
       noise folds down from every multiple of 750 kHz, and a span of four
       has zeros only at the multiples of 1.5 MHz. The folded noise falls
       by about 2.7 times at the default Kf, not to zero, and the text
       claimed the span keeps the noise out.
     - medium
     - The text states the partial cut at one phase and the measured
       spread (8.7 LSB at 3.75 A against 26 before).
     - top/rated_step_1ph (spread within 16 LSB)
   * - AQ
     - The specification gave only C(z) with Kd (1 - z^-1), while at gain
       shifts 2 and 3 the fixed-point derivative is 2^g_d Kd (1 - z^-4) /
       (1 - Kf z^-1). Checked against C(z) times 2^g, target 1 would fail
       at one and two phases (9 degrees more lag at 100 kHz, no gain at
       1.5 MHz).
     - medium
     - The specification states C_g(z) for every gain shift, target 1 is
       measured at g = 0, and the margins use C_g.
     - compensator/freq_response (g = 0), compensator/default_design
       (margins with C_g at every count)
   * - AR
     - The load line's stillness at f = 9 holds only at the reset
       resistance. The noise of the filtered offset grows with R, and with
       the mean 0.45 code from the held code the offset moves 2.4 times a
       second at R = 129 and 76 times at R = 193. "Still at every offset"
       was also too strong where the held code came to rest 0.5 to 0.75
       code from the mean.
     - medium
     - The specification states the stillness at R = 64, the filter shift
       a larger resistance needs (11 up to 192, 12 up to 255) with the
       floor bias at 12 and above, the one late move after a load change,
       and that target 2 with the load line is judged against the AVP
       offset in force.
     - top/avp_noise, top/avp_noise_half_code, top/load_line_*
   * - AS
     - Four active phases at 30 A with DCRs alternating plus and minus
       20 % (0.4 to 0.6 mOhm). At steady load phase 2 carries 17.5 to
       18.4 A against a mean of 7.4 A for about 30 cycles, 12.3 A from the
       mean. Each phase's sampled duty differs from the mean of the four
       by about 22 LSB per cycle, nearly white, which walks the phase
       currents apart by 2.4 to 3.3 A (standard deviation), and the
       one-LSB toggling of the trims adds 1.6 to 2.5 A. A first-order model
       of each phase driven by the sampled duties reproduces the distances
       with a correlation of 0.98. The band assumed 2.4 A in all, and the
       spread grows as one over the square root of R.
     - medium
     - At four phases the DPWM duty register holds the mean of the last
       two canceller outputs (the pair average), so each phase takes the
       noise of two updates that no other phase takes. It adds half a
       strobe of delay, 2.55 degrees at 85 kHz, and the design script
       includes it in the margins at four phases.
     - top/balance_share_30a and top/loop_gain_4ph_1v2 (largest band
       deviation 1.15 A over the run and 1.23 A at four phases),
       model/pair_average,
       dpwm/average_example, average_count, average_fast,
       average_switching, average_bounds and average_random
   * - AT
     - An add from two to three phases at 1.2 V and 27 A. The gain shift
       changes one carrier cycle after the count, the new phase pulls the
       output up, D swings to -359 and u to 430, and the swap preload of
       the gain change takes u_prev, so I = u_prev - P folds the derivative
       kick into the integrator for good (I loses 385 LSB and recovers at
       0.06 LSB per update). With the plain difference as the derivative
       the output sinks 84 mV and a release is confirmed. With the
       four-sample derivative the same adds lose 50 to 120 LSB of I, and
       the add from one to two phases 207 LSB.
     - medium
     - A change of the gain shift alone is no swap. The first update under
       the new g is a normal update with I, D_prev and the sample history
       kept and the hand-back offset taken out, so P and D take the new
       scale at once and the integrator stays. A rising count reaches g in
       the next clock instead of at the next cycle start.
     - compensator/gain_change, top/false_trigger_4ph,
       top/step_during_slew_shed, top/vid_rise_shed (known issue, row BJ)
   * - AU
     - A 40 A step from one active phase of eight in the middle of a VID
       slew up. At one phase u sits at its upper limit for four updates
       and phase 0 alone carries the charging current (39 to 44 A at a
       5 A load). The adds to two and three phases lose integrator as in
       row AT, the added phases start from 0 A and sink 5 to 9 A, and the
       output lags the ramp by 104 mV when the step comes. STEP adds the
       same on-time to every phase, so phase 0 keeps its surplus, and UV
       latches.
     - medium
     - The reference generator raises ``vid_rise_o`` while a VID rise is
       under way, and the phase manager keeps every populated phase active
       for as long (rule 1). AVP moves and slews down leave the count
       alone, because at u = 0 every added phase would sink current.
     - top/step_during_slew_shed, top/vid_rise_shed (known issue, row
       BJ), top/vid_fall_shed, top/avp_move_shed, ref_gen/vid_rise_example,
       vid_rise_avp, vid_rise_lowered and vid_rise_command,
       phase_mgr/vid_rise, vid_rise_floor and random_rise
   * - AV
     - The VID rise text gave about 35 A of charging current at "the reset
       slew rate of 683". 683 is the soft-start rate, and it gives 2.5
       mV/us and 3.75 A, below one add level. At the reset slew rate of
       5461 (20 mV/us) the charging current is 30 A, which a single active
       phase of eight carries on top of the load (row AU).
     - low
     - The text gives 30 A at the reset rate of 5461 with its derivation
       and the figures at one phase of eight. The example keeps the rate
       of 683 and gives the figures at 5461 too.
     - top/step_during_slew_shed (reset rate), ref_gen/vid_rise_example
   * - AW
     - At a slew rate of 1 a rise of 320 codes takes 54.6 ms, and every
       populated phase stays active for all of it for a charging current
       of 5.5 mA. A rate of 0 cannot be written.
     - low
     - None. The rule keys on the rise, not on its current, because the
       block does not know the output capacitance. The specification
       states the cost, and software that slews slowly can raise the
       floor or accept it.
     - No test runs a long rise at a rate of 1. ref_gen/exact_rate moves
       one code at a rate of 1 with ``vid_rise_o`` checked against the
       testbench model in every clock, and ref_gen/vid_rise_example and
       vid_rise_lowered cover the end of a rise
   * - AX
     - At 5 A after a rise from one phase, the count steps back from 8 to 1
       by one phase per dwell (about 7 ms), and a rise every 5 ms keeps
       the rail at four phases or more.
     - low
     - None. The specification states the cost of one dwell and the
       drops after it. ``phase.dwell_cycles`` sets the pace.
     - top/vid_rise_shed, a known issue for its lag (row BJ), whose log
       shows the drops resuming after the rise
   * - AY
     - Every rise from light load changes the count from 1 to 8 in the
       middle of the ramp, and under the rules of row AT that change was a
       swap preload that folds D into I. The top-level rise from one phase
       overshot the reference by 105 mV, because g also waited 253 clocks
       for the cycle start with eight phases running at the gain of one.
     - medium
     - The row AT fix (no preload at a change of g alone, and a rising
       count reaching g in the next clock).
     - top/vid_rise_shed, a known issue for its lag (row BJ). The output
       goes 0.00 mV above ``vref_o`` from the write to the end of the
       dwell
   * - AZ
     - By the figures of row AS, averaging two updates cuts the walk by
       about 1/sqrt(2) and leaves the one-LSB toggling of the trims, so
       the distance might stay above the band.
     - medium
     - With the average, the band's largest deviation is 1.15 A over the
       run of top/balance_share_30a and 1.23 A at four phases in
       top/loop_gain_4ph_1v2, inside the 10 A band.
     - top/balance_share_30a, top/loop_gain_4ph_1v2
   * - BA
     - Each phase takes its own independent update at every count from 2
       to 8, not only at four, so the walk should be about as large at
       five to eight phases.
     - medium
     - The average is used at four phases only. The tests with
       resistances spread by plus or minus 20 % pass the band at three,
       five, six and seven phases (with the canceller) and at eight, with
       a largest deviation of 3.48 A (top/balance_long_run_n3). Two phases
       run with the spread in top/balance_long_run_n2.
     - top/balance_long_run_n3, _n5, _n6, _n7, top/balance_share_120a,
       top/balance_long_run_n2
   * - BB
     - The gain of the average at 85 kHz was given as -0.002 dB. It is
       -0.009 dB.
     - low
     - The specification gives -0.009 dB.
     - compensator/default_design (margins with the average)
   * - BC
     - u' named the canceller output in one section and the duty register
       in another, so an implementation could skip the average at the
       sampling point.
     - low
     - The duty register is named d, and the sampling point, the clamp
       and every guard read d.
     - model/pair_average, the top-level pulse check
   * - BD
     - The start and end of ``vid_rise_o`` were worded against two
       different clocks of r.
     - low
     - The text says it is high from the first clock in which r holds a
       stepped value to the first clock in which r equals the goal, both
       included.
     - ref_gen/vid_rise_example
   * - BE
     - A VID raised so late in soft start that its marked clock falls in
       SOFT_START lost its rise, and the rest of the ramp ran in ON with
       the count free to drop.
     - low
     - The rise also runs under REF_SOFT_START and carries into ON.
     - ref_gen/vid_rise_command (a VID raised during soft start, with the
       rise carried into REF_TRACK)
   * - BF
     - The hand-back offset O cancels the P of an exit under the old g. Two
       phases leave a RELEASE at x = -80 and the count rises to eight
       within the bleed: the next update steps u up by 70 LSB while the
       output is above the reference (145 LSB from one phase).
     - low
     - The first update under a new g takes the whole offset out (B = O).
     - compensator/gain_change (offset taken out whole)
   * - BG
     - The example of the step of u at a change of g held only with
       Kf = 0, because D_prev keeps the old scale.
     - low
     - The example says Kf = 0.
     - None. The fix corrects the specification's text
   * - BH
     - The text said that an exit after a count fall in the first clock
       after a hold runs under the g of the last hold clock, which is wrong
       when a cycle start comes first.
     - low
     - The exit runs under the g of its entry clock, as the register rule
       gives.
     - compensator/gain_change, compensator/hold_count_edge
   * - BI
     - The previous count of the rising-count rule had no reset value, so
       a unit test that leaves reset at one phase could see g = 3 at once
       or at the first cycle start.
     - low
     - The previous count resets to 8.
     - compensator/gain_change (previous count of 8 after reset)
   * - BJ
     - A VID rise from one active phase of eight at 5 A (0.8 to 1.0 V at
       20 mV/us). At one phase, phase 0 latches u where the aliased ripple
       holds D near its peak (D swings from -138 to +125 in a cycle), so
       I settles about 40 duty LSB below the duty of eight phases. The
       integrator is kept at the count change to eight, and P carries the
       40 LSB through the rise, so the output lags the reference.
     - low
     - None in this release. A preload of I from a slow average of the
       latched duties would cut the lag, and it needs its own rule and
       review.
     - top/vid_rise_shed (known issue). The output lags ``vref_o`` by
       45.25 mV against the test's limit of 40 mV. Run again with noise
       seeds 1 to 16 and strobe positions 0 to 15, it stays within the
       limit at one seed and six positions and lags by 40.5 to 51.0 mV at
       the others. No test runs the
       rise at eight fixed phases
   * - BK
     - A controller at exactly the limits of the I2C timing table at 1 MHz
       (SCL low 203 ns, repeated START set-up 10.4 ns, START hold 140 ns)
       writes the pointer and sends a repeated START for the read. The
       target releases SDA after its acknowledge 182 to 185 ns after SCL
       falls, so SDA is high for about 31 ns before the START, and the
       spike filter removes that pulse. The target sees no START and takes
       the read address as a data byte.
     - medium
     - The timing table asks for SDA high for at least 60 ns before a
       repeated START, which passes the filter. After a bit that the target
       drove, SCL low time plus repeated START set-up time must therefore
       be at least 245 ns plus the SDA rise time. The standard-mode,
       fast-mode and Fast-mode Plus minima meet it (760 ns against 365 ns
       at 1 MHz with the largest rise time).
     - i2c_target/repeated_start, repeated_start_100k and
       repeated_start_hold_5ns, and
       i2c_target/read_burst_400k: repeated STARTs after the target's
       acknowledge at the minimum times of each mode. No test runs a
       controller at the table's limits
   * - BL
     - A STEP crosses a LINEAR pulse inside its window: one phase, u clamped
       up to ``ton_min`` = 100, ``toff_min`` = 60, STEPs of 8 clocks. STEP A
       raises phase 0 outside its window, so its next pulse rises late at
       p = 38, and STEP B holds that pulse high at p = 66 to 73. The pin
       fell at p = 100 after 62 clocks, because the channel marked every
       pulse that a fast mode drove as exempt from the guard.
     - high
     - Only a pulse that STEP raised is exempt. A pulse that began in
       LINEAR keeps its guard, counted from its rise, also when a STEP
       crossed it, so the example falls at p = 138. The on-time assertion
       and the formal on-time property cover every pulse that rose in
       LINEAR over its whole high time, except where RELEASE ends it.
     - dpwm/step_guard, dpwm/step_guard_example, top/step_guard_crossed,
       ``make formal`` (dpwm_channel.pulse)
   * - BM
     - Eight phases, fast mode off, rated load steps at 1 MHz (four load
       periods in three carrier cycles). u repeats every six updates and
       phase k takes updates k, k + 8, k + 16, so the even phases see one
       half of the pattern and the odd phases the other. Even phases got
       14 to 16 more high clocks per three carrier cycles, and oc_phase
       latched in half of the runs.
     - high
     - The ripple canceller is engaged at every count from two phases, so
       any pattern that repeats in step with the carrier reaches every
       phase as its mean. The loop margins include it at every count.
     - top/repetitive_steps_no_fast_0v6 and _1v2, compensator/default_design,
       dpwm/ripple_*
   * - BN
     - The same steps with fast mode on. STEP and RELEASE start at the same
       carrier positions in every period, so a RELEASE blanks the pulses of
       the same phases each time, and the balance is frozen under fast
       modes and lockouts. Some phases got 40 to 60 fewer high clocks per
       three carrier cycles, and oc_phase latched within 26 to 98 periods.
     - high
     - Each phase keeps an on-time credit against its LINEAR pulses while
       it drives. The mean over the phases is removed when a fast mode
       ends, and each phase repays its own deviation through its later
       LINEAR pulses, clamped like any pulse, so the repayment sums to zero
       over the phases.
     - top/repetitive_steps_rated_*, dpwm/credit_example,
       dpwm/credit_repay, dpwm/credit_zero_sum. All six rated runs pass,
       including the test's check of one STEP or RELEASE per period
   * - BO
     - One active phase of eight at 3 A, the load ramps to 120 A at
       15 A/us, too slow for the detector. The add waited for a snapshot
       total one cycle old, which at one phase is one sense code and
       saturates at 31.9 A, and the added phases started from 0 A with the
       same duty. Phase 0 carried 36 to 93 A and oc_phase latched.
     - high
     - The phase manager adds in any clock from a predicted total, the
       latest codes plus twice their rise, and the balance pulls every
       phase toward the mean with a proportional share term for 32 passes
       after the count rises.
     - top/ramp_from_shed_1ph_60a, _1ph_120a, _2ph_60a and _2ph_120a,
       model/phase_predict, model/balance_share
   * - BP
     - One active phase of eight, the load ramps from 3 A at 15 A/us. The
       first sample after the ramp starts can see only part of the rise,
       so the predicted total stays under the add level and the add comes
       with the next sample, 20 A later. The share term then reaches phase
       0 only at its sampling point in the cycle after the next pass. In a
       model with an ideal voltage loop, 21 of 32 ramp start positions give
       phase 0 a sample of 250 or more, and a closed-loop model of the
       reference plant 2 of 8.
     - high
     - The phase manager also adds every populated phase when the duty
       command, filtered over about four updates, stands more than 256
       duty LSB above the feedforward duty, which a ramp of 15 A/us at
       one phase reaches within about 0.9 us. The demand needs fast mode
       enabled and waits 4096 clocks after a fall of the reference, whose
       recovery asks for the same rise without a load behind it.
     - top/ramp_from_shed_1ph_sweep (16 start positions 32 clocks apart,
       largest sample 96), top/ramp_from_shed_1ph_120a (191),
       top/vid_fall_shed, phase_mgr/demand_add, phase_mgr/demand_hold,
       phase_mgr/demand_drop, phase_mgr/demand_fall
   * - BQ
     - A load that steps up and down once per carrier cycle, locked to the
       carrier (750 kHz), with eight phases, n = 50, a STEP at carrier 202
       to 241 and a RELEASE at carrier 442 to 29 in every cycle. Phase 7
       has its window and its sampling point inside the RELEASE in every
       cycle, so it never repays, its credit saturates and it keeps 40
       counts per cycle against 60 for the others.
     - high
     - A phase now repays at every sampling point, also inside a fast
       mode, unless its credit still holds fast-mode counts whose mean has
       not been removed (a pending flag per phase), so a repayment at a
       sampling point inside the RELEASE stretches the pulse past its end.
       The limit that remains is row CE.
     - top/repetitive_load_750k_1v0_20a60a_at128 and _at192 (pass),
       dpwm/credit_exits, and the rows of CE
   * - BR
     - n = 60, ``ton_min`` = 40. A RELEASE holds a phase low to p = 47, a
       relock STEP of 8 clocks raises it at p = 48, and LINEAR resumes at
       p = 56 inside the window, so the pulse falls at p = 60 after 12
       clocks, its last clocks decided in LINEAR.
     - medium
     - None. A pulse that STEP began is a fast-mode pulse, and STEP itself
       ends pulses of ``step_min_clocks`` outside their windows, so a guard
       here would protect nothing that the power stage does not already
       see in fast mode. The specification states the rule. Listed as a
       known issue.
     - dpwm/step_guard (a STEP-raised pulse inside its window falls at
       p = n)
   * - BS
     - ``lockout_clocks`` = 0 and ``release_max_clocks`` = 1. A 96-clock
       STEP ends, a one-clock RELEASE follows, and LINEAR returns two clocks
       later, before the first mean removal has landed. Both removals land,
       and the credits sum to -701, about 700 counts of on-time that no fast
       mode asked for.
     - low
     - A return to LINEAR cancels a removal still pending from an earlier
       return, so the later removal takes out the mean of both fast modes.
     - dpwm/credit_exits
   * - BT
     - The share-term examples used phase currents of 40 A and 35 A above
       the mean, which the 8-bit sense cannot report, and named a
       saturation of the term that cannot act.
     - low
     - The examples use codes up to 255, and the text gives the real bound
       of the term (446 at eight phases) and says that the loop gain falls
       while a code sits at 255.
     - model/balance_share
   * - BU
     - The credit text said that the mean removal rounds to nearest, which
       the rounded reciprocal table does not do for every sum at five,
       six and seven phases.
     - low
     - The formula decides the value and every tie.
     - None. The fix corrects the specification's text
   * - BV
     - A 33 to 73 A load (199 clocks high, 296 low) at 1.0 V. A rise comes
       with 27 clocks left of the STEP lockout that followed a RELEASE. Its
       step run is confirmed in the last clock of the lockout and ignored,
       and the samples after the lockout are relock samples outside any
       lockout and start nothing, so the rise gets no STEP.
     - high
     - A step confirmed inside a STEP lockout sets a deferred step, and
       the first sample without ``step_return`` after the lockout starts
       STEP. A relock sample starts STEP in either lockout.
     - top/rise_in_recovery_1v0, _0v6, _1v2, _1v2_offset11 and
       _long_1v0 (worst rise 86 clocks against 96),
       top/rise_after_release_1v0, _0v6 and _sweep_1v0, fast_seq/deferred_step,
       fast_seq/relock_in_lockouts, fast_seq/release_recovery
   * - BW
     - The deferred-step row of the decision table read "no
       ``step_return``", which also holds in a clock without a sample, so
       STEP could start 15 clocks before the next sample, with no sample
       to size it.
     - medium
     - The row needs a sample without ``step_return``, and that sample is
       the entering sample for S_ref, g_ref and the entry length.
     - fast_seq/deferred_entry
   * - BX
     - A rise that comes outside any lockout while the output still rises
       after a release that got no RELEASE starts from d near -25 and can
       reach the pins later than 250 ns.
     - medium
     - None in the rules. The specification states that target 3 is not
       guaranteed for such a rise and gives no bound. A relock sample in
       LINEAR without a lockout moved ordinary step entries one sample
       earlier, and a relock keyed on the slope estimate latched UV in
       more sweeps.
     - None. No project test measures the limit, and the rise tests above
       do not reach it
   * - BY
     - With ``detect.confirm`` 0, a step event on the sample that ends a
       RELEASE acts in RELEASE, so it set no deferred step and the rise got
       no STEP.
     - low
     - That event also sets the deferred step, for a RELEASE that ends on
       ``release_return`` or at its maximum.
     - fast_seq/deferred_after_release
   * - BZ
     - ``detect.relock_step_level`` written below ``step_exit_level``. In
       the RELEASE lockout after a STEP, a sample that clears the re-entry
       block and is also a relock sample starts a STEP, whose exit starts
       another lockout, endlessly.
     - low
     - A relock sample that also has ``step_return`` starts nothing.
     - fast_seq/relock_on_return
   * - CA
     - One active phase of eight at 5 A, a VID slew down from 1280 to 960
       at the reset rate. The single phase sinks about 25 A during the slew
       and must climb back when it ends, so the duty command stands far
       above the feedforward duty and the demand adds every phase at a
       light load.
     - medium
     - The demand waits 4096 clocks after any fall of ``vref_o``.
     - top/vid_fall_shed, phase_mgr/demand_fall
   * - CB
     - ``comp.u_max`` at or below the feedforward duty plus 256 keeps the
       demand from ever rising, and a ``comp.kff`` far below 12 V keeps it
       high, which holds every populated phase active.
     - low
     - The specification states both settings and their effect.
     - None. The fix states the conditions, and no test writes such
       settings
   * - CC
     - With the load line on, the AVP offset lowers ``vref_o`` by a code as
       the filtered current rises, and each such fall holds the demand off
       for 4096 clocks, so a ramp during which the AVP code moves is added
       by the samples alone.
     - low
     - Open. A hold keyed on the VID target instead of ``vref_o`` needs a
       flag from the reference generator and its own review. By estimate
       only (no run), the AVP filter at its reset shift of 9 moves the
       code by about one step over a ramp of 8 us.
     - None. No test ramps the load from shed phases with the load line
       on
   * - CD
     - Rated load steps at 1 MHz (192 clocks at each load), 300 periods,
       eight phases. A per-phase overcurrent latched after 105 to 268
       periods in about a third of the runs (57 to 97 A at 1.0 V: currents
       37.7, -11.1, 25.8, -8.8, 29.2, -3.5, 23.6 and -8.5 A), and loads at
       750 kHz, 511 and 519 clocks latched sooner. Every STEP fell in an
       even slot and every RELEASE in an odd one, the canceller learnt
       only in LINEAR, and the balance took no pass while a fast mode or
       its lockout was active, which was nearly every clock.
     - high
     - The balance takes its passes in every cycle whose start is in
       LINEAR, lockouts included. The canceller learns from every strobe
       in every mode. The credit repays at every sampling point with the
       pending flag of row BQ.
     - top/repetitive_load_1mhz_* (all 14 pass, worst phase average
       6.02 A from the mean), top/repetitive_sweep_0v6 and _1v2,
       top/repetitive_load_750k_* (known issues where they fail),
       dpwm/ripple_freeze, dpwm/average_fast
   * - CE
     - A load locked to the carrier with a RELEASE on carrier 230 to 400 in
       every cycle at eight phases. Phase 4 samples at 252 inside the
       RELEASE and repays at most 64 counts, so its window still ends
       inside the RELEASE for any pulse up to 81 counts and it stays
       starved.
     - high
     - Open. The specification states where the credit cannot repay. A
       rule that let a RELEASE slide the repaid part of a window past its
       end passed _at0 and _at64 but made four passing rows fail
       (_750k_1v0_20a60a_at192, _750k_1v0_2ph_10a30a,
       _swing_501clk and repetitive_steps_rated_0v6_5a45a), so it was not
       taken. With the held duty of row CK, _at0 and _at64 pass, and
       _60a100a still latches a per-phase overcurrent.
     - top/repetitive_load_750k_1v0_20a60a_at0 and _at64 (pass),
       _60a100a (known issue)
   * - CF
     - At 1 MHz the even phases sample the load cycle only at positions 25,
       153 and 281 and the odd phases at 89, 217 and 345, and cycle starts
       that fall in a STEP or RELEASE take no pass in the same places every
       time, so the trims equalize sampled currents that differ between
       even and odd phases.
     - medium
     - The specification no longer claims that the bias averages out at
       1 MHz and states the bound of a locked load (the load swing divided
       by N between phase averages).
     - top/repetitive_load_1mhz_* (worst phase average 6.02 A from the
       mean)
   * - CG
     - Under a periodic load the phase current band never applies, because
       its windows after a load change and after a fast mode never close,
       so no test of a periodic load could fail on the balance.
     - medium
     - The specification states the criterion under periodic loads: every
       phase's inductor current averaged over the last 50 load periods
       within 10 A of the mean, and no sample at the per-phase level.
     - top/repetitive_load_* (the 10 A check of every row)
   * - CH
     - Four statements of the new text were wrong: a phase whose sampling
       point lies inside a STEP repays too (the pending flag blocks it), a
       single fast mode moves one or two slots (a long RELEASE moves them
       all), the balance's mode input was in no port table, and the
       pending-flag exception named five clocks where four apply.
     - low
     - The text was corrected in each place.
     - None. The fix corrects the specification's text
   * - CI
     - The canceller was sized on eight phases. At two to four phases the
       gain shift of the compensator doubles or quadruples the pattern that
       a locked load puts in u, so the phases walk apart before the
       estimates settle.
     - high
     - Below eight active phases the estimates learn at 1/4 per strobe
       of their slot, and the correction clamp is -1024 to 1023. Eight
       phases keep 1/16, since a faster rate there made
       top/limit_in_fast_mode latch OV. The rows with fast mode off at two
       and four phases and those at three, five and seven phases now pass.
       At six phases with fast mode on a per-phase overcurrent latches in
       period 45 (known issue).
     - top/repetitive_load_750k_1v0_2ph_10a30a, _2ph_10a30a_no_fast,
       _4ph_20a60a_no_fast, _3ph_15a45a, _5ph_20a60a, _7ph_20a60a, the
       same at 0.6 and 1.2 V with fast mode off, _6ph_20a60a (known
       issue), dpwm/ripple_rate
   * - CJ
     - Every count change restarts the canceller estimates, so under a load
       locked to the carrier the whole pattern reaches the phases again
       after each change.
     - low
     - Open. Keeping the estimates across counts of two to eight needs its
       own rule and review.
     - None. No test changes the count under a locked load
   * - CK
     - Load steps of 20 to 60 A with 232 clocks high and 101 low at 1.0 V,
       eight phases. The output swings with a growing amplitude over about
       40 periods and OV latches (161.2 mV above the setpoint after 73
       periods), while the same load with fast mode off stays within
       30.7 mV. The hand-back offset of each exit stacks on what is left of
       the previous one when exits come closer together than its bleed.
     - high
     - A held update gives sat(I - O + max(P, 0)), the loop's own
       integrator plus a positive P, so the held duty no longer carries
       the previous hand-back. A full P handed short STEPs back below
       I - O and gave second STEPs, and at two phases drove the exit duty
       to 0, so a negative P is left out. A confirmed step in the RELEASE
       lockout now starts nothing, as in the STEP lockout, and only a
       relock sample starts STEP there, because a step confirmed after a
       short STEP's exit started a second STEP in the same period. The
       232/101 swing now passes. With 386/168 two rises in 100 find no
       fast-mode start within 250 ns.
     - top/repetitive_load_swing_333clk (passes), _554clk (known issue),
       top/repetitive_load_swing_333clk_no_fast,
       top/repetitive_steps_rated_* (all pass)
   * - CL
     - The reason given for the faster canceller rate covered two to four
       phases only, where the gain shift multiplies the pattern. At five to
       seven phases there is no gain shift, yet the rule used 1/4 there too,
       at a cost of up to 7 kHz of crossover and 1.8 dB of gain margin.
     - medium
     - The specification gives the reason at five to seven phases: at
       1/16 the locked load still drove a phase to the per-phase level
       there (five phases after 184 periods, seven in the last period).
     - top/repetitive_load_750k_1v0_5ph_20a60a and _7ph_20a60a (pass),
       compensator/default_design (margins at every count)
   * - CM
     - Nothing showed that a rate of 1/4 is enough. Summed over the
       settling of the estimates, a pattern of a few hundred duty LSB still
       walks a phase by several amperes, and a count change, a switching
       start or the end of a locked load brings the pattern back.
     - medium
     - The specification gives the locked-load rows at both rates, says
       that 1/4 is the rate that passed them and no proven bound, and
       states that the pattern reaches the phases uncorrected for about
       four carrier cycles after a reseed or the end of a locked load.
     - top/repetitive_load_750k_* (the rows named in row CI). No test
       changes the count under a locked load (row CJ)
   * - CN
     - Nothing showed that the widened clamp of 1023 covers every count
       and voltage, and the text read as if the clamp still bound.
     - medium
     - The testbench's canceller model reports its largest correction.
       The largest over every 750 kHz row is 372, at four phases and
       0.6 V with fast mode off. The clamp now only keeps c in 11
       bits and bounds how far d can stray from u.
     - top/repetitive_load_750k_* at two and four phases (the largest
       correction in each log)
   * - CO
     - The closed-loop crossover and margin figures of the compensator
       description were measured at the old rate.
     - medium
     - top/loop_gain_* and top/rated_step_* were run again and the figures
       replaced. The sweep centres of the three- and seven-phase runs moved
       to the new design crossovers (71 and 86 kHz). The measured loop
       stays within 1.02 % and 1.06 degrees of the model with each phase's
       own slot, lowest phase margin 56.41 degrees (three phases, 1.2 V).
     - top/loop_gain_*, top/rated_step_*
   * - CP
     - The gain and phase of the canceller near the crossover were
       misstated at the new rate (it peaks at +1.06 dB near 284 kHz), and
       the low-frequency lead of 3.5 strobes holds only well below the
       notch width.
     - low
     - The figures are printed by the design script and given once, in the
       compensator description: +0.82 to +0.97 dB and +2.42 to +1.08
       degrees at the crossovers of two to seven phases. The lead is stated
       with its range.
     - compensator/default_design
   * - CQ
     - Three effects of the wider clamp and faster rate were unstated: d
       can lie up to 1024 LSB beyond u_max or 1023 below u_min, u' can
       saturate at 0 at 0.6 V when a locked load stops, and the hand-back
       after a fast mode is bumpless at u but not at d.
     - low
     - The specification states all three. The duty latch clamp still
       keeps every pulse within ton_min and L_k - toff_min.
     - None. The fix corrects the specification's text
   * - CR
     - The unit tests covered the new rate at some counts only, no test
       crossed 8 to 7 or 7 to 8 mid-pattern, and none checked learning in a
       fast mode at 1/4. One test description still said that STEP and
       RELEASE keep the estimates.
     - low
     - dpwm/ripple_rate runs every count from 2 to 8, and two unit tests
       were added. The description was corrected, and the rule names N(t),
       the count in the strobe clock.
     - dpwm/ripple_rate, dpwm/ripple_rate_change, dpwm/ripple_rate_fast
   * - CS
     - The locked 750 kHz load with fast mode on at two phases (10 to 30 A)
       and four phases (20 to 60 A), at 0.6 and 1.2 V, found by probe.
     - high
     - Open. At two phases and 0.6 V a per-phase overcurrent latches in
       period 176, and 1.2 V passes. At four phases both voltages pass.
     - top/repetitive_load_750k_0v6_2ph_10a30a (known issue),
       _1v2_2ph_10a30a, _0v6_4ph_20a60a and _1v2_4ph_20a60a
   * - CT
     - The repetitive load rows pass or fail with the random initial state
       of the flip-flops. Run by hand with four other seeds, 28 of those
       rows passed 37 of 112 runs on the RTL before the held duty of row
       CK, and rows that pass at the runner's seed failed at others
       (_750k_1v0_2ph_10a30a at most seeds, _750k_1v0_20a60a_at192,
       repetitive_steps_rated_0v6_5a45a and _1v2_5a45a at some, and
       _swing_501clk at four of five on the present RTL). A pass at one
       seed therefore shows the rule under one start and not more.
     - high
     - Open. The runner fixes each row's seed from its name, so a test
       stays repeatable, and no row runs several seeds.
     - top/repetitive_load_* and top/repetitive_steps_rated_* at the
       runner's seeds, and runs by hand with ``+verilator+seed``
   * - CU
     - A share term of the balance written whenever one phase's term
       reached 64 duty LSB (about 4 A from the mean) kept the phases
       together under locked loads with fast mode off. Its review found
       that a phase drop forces every term off, so the walk returns during
       a drop, that the rounded terms do not sum to zero at three and five
       to eight phases, that the term acts on sense noise at two to four
       phases in steady operation, and that with the trim limit it can
       switch on and off indefinitely.
     - high
     - Not taken. The balance keeps its share term to the 32 passes after
       the count rises.
     - top/repetitive_load_750k_1v0_20a60a_no_fast (known issue)
   * - CV
     - The held duty from I - O stops the stacking only when an update
       falls inside the fast mode. A STEP between two update entries has
       no held update, and its exit preload starts from the previous u,
       so the rest of the previous offset carries over whole. About L/64
       of the STEPs of L clocks hold an update (one in eight of the
       8-clock STEPs).
     - medium
     - The specification gives O after an exit in both cases and the share
       of STEPs that hold an update.
     - compensator/exit_spacing (exits five updates apart with and
       without a held update, O checked against both formulas)
   * - CW
     - A confirmed step in the RELEASE lockout now starts nothing. A rise
       that starts from d of about -21 to -24 peaks near 22, is confirmed
       and never reaches the relock level of 24, so it gets no STEP at
       all, and with noise a relock can come one sample after the
       confirmation (41.7 ns later).
     - medium
     - The specification states this limit of target 3 beside the late
       rise after a release. Rises of 40 A 100 to 150 clocks after a STEP's
       exit reach the pins within 216.1 ns at 0.6 V and 197.9 ns at 1.2 V,
       and start from d of -21 to 5, so no project test reproduces the
       deep start.
     - fast_seq/rise_in_release_lockout, top/rise_after_step_0v6, _1v2,
       _0v6_offset8 and _1v2_offset8
   * - CX
     - The sentence on O after a hold gave what the limits took off with
       the wrong sign (u_max lowered from 820 to 700 with P = 25 at the
       exit gives O = -145).
     - low
     - Corrected, with the floor of up to 1 LSB.
     - compensator/limit_write_step
   * - CY
     - The held P takes the gain shift of its entry clock, and the shift
       follows the count two clocks after a STEP begins, so a held update
       in the first two clocks of a STEP from one active phase takes
       P = 240 instead of 30.
     - low
     - The specification states it. The exit then carries about 210 LSB
       in O, which bleeds out over the next updates. Listed as a known
       issue.
     - None. No test places an update in the first two clocks of a STEP
       from a shed count
   * - CZ
     - Four review rows and the verification plan still described the
       captured held value, and no property covered a STEP started in a
       RELEASE lockout.
     - low
     - The text was corrected. The property p_release_lockout_step allows
       a STEP in a RELEASE lockout only on a relock sample or as a
       follow-on.
     - ``make formal`` (fast_seq)
   * - DA
     - The reason given for ignoring a confirmed step in the RELEASE
       lockout named no test and gave two figures.
     - low
     - The specification gives one figure, the second STEP confirmed 136
       to 152 clocks after the first one's exit in
       top/repetitive_steps_rated_0v6_5a45a and _1v2_5a45a, and states
       that the rule needs ``lockout_clocks`` of at least about 170 (192
       at reset). The figure was taken by hand with the earlier rule.
     - top/repetitive_steps_rated_0v6_5a45a and _1v2_5a45a (pass)
   * - DB
     - The held sum I - O + max(P, 0) can reach 2^31 - 1 + 2^28, outside
       the 32 bits that the design stated for every sum.
     - low
     - The sum is formed in 34 bits and clamped to plus or minus 2^30
       before the shift. The design description states both.
     - compensator/random, compensator/exit_spacing
   * - DC
     - Short rated load pulses at two populated phases (4 A, then 26 A
       for 96 clocks and 4 A for 439 clocks, 1.0 V). Each rise got a
       STEP sized from the detector's ``past``, which sat below zero
       because the output was still above the setpoint from the period
       before, so the STEP was sized for the surplus as well. Two phases
       cannot take that current out within a period, and OV latched after
       13 to 19 periods with fast mode on.
     - high
     - At entry S_ref = max(``past``, 0), and every later sample, probe
       and follow-on sizes against it, so the deficit is measured from the
       setpoint. The same change lets the locked 750 kHz load at two
       phases and 1.2 V, at four phases and 0.6 V and at three phases
       pass.
     - top/repetitive_load_pulse_1v0_2ph_4a26a,
       _pulse_1v0_4ph_20a60a, _97_189clk_0v8_3ph_3a43a,
       _151_348clk_0v7_30a70a, _750k_1v2_2ph_10a30a,
       _750k_0v6_4ph_20a60a, _750k_1v0_3ph_15a45a,
       fast_seq/step_reference, fast_seq/follow_on_reference
   * - DD
     - With the entering sample also sized against the clamped S_ref, a
       rise that starts 10 mV above the setpoint sizes at or below
       ``step_min_clocks`` and its STEP ends after max(L, 4) clocks, which
       can cost the 35 % cut of target 3.
     - high
     - The entering sample keeps jump = ``sum`` - ``past`` (d before
       saturation), so whether its L can end the STEP is decided as
       before. Only the later samples, probes and follow-ons use the
       clamped S_ref.
     - fast_seq/step_reference (an entry at ``past`` below zero whose
       entering size is large and whose later samples size small)
   * - DE
     - During a VID rise with prediction on, the prediction can remove
       more than the loop lags, so x and ``past`` sit below zero while the
       output is below the setpoint. A step then gets later lengths
       measured from zero rather than from ``past``, that is shorter ones.
     - medium
     - Open. Listed as a known issue.
     - None. top/step_during_slew_* pass, but no test measures the cut
       of a step whose ``past`` is below zero during a slew
   * - DF
     - With fast mode off, a load locked to the carrier at eight phases
       (20 to 60 A at 750 kHz from every start position, 45 to 85 A at
       periods within a few clocks of 256 and 512 clocks) walks the phase
       currents apart until a per-phase overcurrent latches. The canceller
       learns at 1/16 there, and the trims, within plus or minus 1 LSB,
       are far too slow to hold the walk.
     - high
     - Partly fixed. Every pass whose last cycle had no fast mode writes
       a proportional share term, rounded as a running sum so that the
       terms of a pass add up to zero (rounded one by one, the trim mean
       could reach 1.125 LSB). Every fast-mode-off row passes, and so do
       several fast-mode rows. top/prot_oc_phase had assumed that the
       phase stays near its share while its sense reads high, and its
       offset now covers any current above -31.875 A.
       top/limit_in_fast_mode still fails with OV at 5 A. Its peak is set
       by the length of the RELEASE, which ends on the derivative's
       return, and lies within 2 mV of the raised OV level either way.
       Over nine ADC noise seeds it failed five times without the term
       and once with it. Written on every pass, the term drove one phase
       to the sense limit at four phases, and bounded by the trim limit
       of 64 LSB it no longer held the 45 to 85 A rows, so neither was
       taken. The canceller at 1/4 also at eight phases made most
       repetitive rows fail. The term stays 0 for the whole of a drop,
       and a term from the weighted share error there was not tried.
     - top/repetitive_load_750k_1v0_20a60a_no_fast and _at64, _at128,
       _at192, the eight 45 to 85 A rows (pass), top/limit_in_fast_mode
       and _264_247clk_0v8_61a101a (known issues),
       current_balance/share_every_pass, share_after_fast, share_random
   * - DG
     - Under some periodic loads rises get no STEP within 250 ns (one to
       eleven in 300), in three ways. A relock STEP that starts while the
       output is still above the setpoint after a RELEASE sizes at the
       minimum from its entering sample and ends after 8 clocks, the
       re-entry block then keeps the rest of the rise out, and the
       shortfall gives a second STEP at the fall, whose release lands in
       that STEP's RELEASE lockout, so the next rise starts from d of -30
       to -45. A rise in the STEP lockout of a RELEASE that ended early
       peaks at d of 17 to 23, below the relock level, and its deferred
       step is cleared before the lockout ends. With pulses of 96 clocks
       at eight phases every fall lands in the RELEASE lockout of the
       rise's STEP, so no RELEASE comes at all.
     - high
     - Open. Tried and not taken: a confirmed step that starts STEP at
       once in a STEP lockout (fewer misses, one new miss at four phases
       and 1.2 V), an entering length that can never end a relock STEP
       (OV at 0.6 V in five rows), a follow-on armed also by an exit on
       the entering sample's length (a second STEP per period in seven
       1 MHz rows), and a confirmed release that starts RELEASE in the
       RELEASE lockout (chatter at 1 MHz). Single rises placed every 9
       clocks through either lockout all reach the pins within 234.4 ns.
     - top/repetitive_load_325_176clk_1v0_41a81a,
       _296_194clk_1v0_20a60a, _519clk_1v0_20a60a, _swing_554clk,
       _pulse_1v0_8ph_20a60a, top/repetitive_sweep_1v2_checked (known
       issues), top/rise_in_step_lockout_*, top/rise_in_release_lockout_*
   * - DH
     - The share term is 0 on every pass after a cycle with a fast mode,
       so under fast modes in most cycles (steps at 1 MHz) the phases are
       held by the integral trims and the on-time credit alone, and it is
       0 for the whole of a drop, up to the drop time-out of 255 cycles.
     - medium
     - Open for the drop, listed as a known issue. Under repeated fast
       modes the fast-mode rows at 1 MHz and 750 kHz pass except those
       listed as known issues.
     - top/repetitive_load_1mhz_* and _750k_* (pass). None for a drop
       under a locked load
   * - DI
     - Rounded one by one, the share terms do not sum to zero. At eight
       phases with S = 2 mod 4 every term rounds up by half an LSB, and
       the mean of the trims could reach 1.125 LSB against the plus or
       minus 1 LSB of Phase current band.
     - low
     - Each term is the step of the rounded running sum of S - N I_j
       times R_N, so the terms of a pass sum to exactly zero and each is
       within one LSB of its exact value.
     - current_balance/share_every_pass and share_random (the sum of the
       terms checked on every pass), the trim-mean check of every
       top-level test
   * - DJ
     - The share term is not bounded by the trim limit, so a sense that
       reads far from its phase's current moves that phase by up to 446
       duty LSB of term. A sense stuck at 0 would push the load onto its
       phase, and neither the per-phase level nor the total would see it.
     - medium
     - Open, listed as a known issue. Bounding the term by the trim limit
       of 64 LSB lost the 45 to 85 A rows with fast mode off.
     - top/prot_oc_phase, whose sense offset pulls the real current of
       its phase far below its share within one pass
   * - DK
     - After a RELEASE the share term of the next clean pass answers the
       same difference that the on-time credit pays back, so the two can
       overshoot by 1 to 2 A for a few cycles.
     - low
     - Accepted. The difference stays inside the 384-cycle window after
       a fast mode.
     - top/release_rated_* (pass)
   * - DL
     - Sentences of the balance chapter still described the window of 32
       passes, the low damping of the integral loop and noise that the
       loop could not remove.
     - low
     - The chapter was rewritten to the present rule.
     - None. The fix corrects the specification's text
