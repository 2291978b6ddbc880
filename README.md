# Bourges-VRC

Bourges-VRC is the digital controller of an eight-phase buck converter for a
laptop GPU core rail (0.6 to 1.2 V, up to 120 A, 750 kHz per phase). It is
written in SystemVerilog for one 384 MHz clock. An external windowed ADC
reports the error between the reference and the output, the block runs the
loop, and eight tri-state PWM outputs drive smart power stages. Settings
and telemetry go over an I2C target port.

```
              +------------------------------------------------------------------+
err_valid_i ->| front end -raw-+-> load-step detector -> fast-response sequencer |
err_data_i  ->|    |           |                           | mode, hold, set-all |
              |    | x         +-> protection -fault-------+-------------+       |
              |    v           +-> power sequencer -switching-----------+|       |
              | compensator <- coefficient banks       |               ||       |
              |    | u                            ref_gen <- load line  ||       |-> vref_o
              |    +---------------------------------------> DPWM, 8 channels  |-> pwm_o, pwm_oe_o
isense_*_i  ->| current balance -trims-> DPWM   phase manager -active count-^  |
              |     | total -> load line, phase manager, protection, telemetry |
scl_i,sda_i ->| I2C target <-> register file (settings, status, telemetry)    |-> scl_oe_o, sda_oe_o
en_i        ->| synchronizers                              pgood_o, fault_o  |->
rst_ni      ->|                                                              |
              +------------------------------------------------------------------+
```

## Features

- Error front end with a strobe spacing check, ADC-lost detection and a
  decimate-by-4 boxcar (11 bits, 2 fraction bits).
- Parallel PID with a filtered derivative, saturating fixed-point
  arithmetic throughout, an integrator clamp with conditional integration,
  output limits, and two coefficient banks swapped at a switching-cycle
  boundary. Preloads at start, fast-mode exit and bank swap hand the loop
  over without a bump. u follows its sample by 9 clocks, and every stage
  holds at most one 16x16 multiply or one wide add.
- Default compensator designed from the reference plant, with a crossover
  of 81.7 to 89.1 kHz, a phase margin of 58.5 degrees or more and a gain
  margin of 16.4 dB or more over 0.6 to 1.2 V and 0 to 120 A (`make test`,
  compensator/default_design).
- Load-step detector on every raw sample: the predicted error response to
  reference motion is removed, and a moving-average difference d = S_M[n] -
  S_M[n-D] with exact integer sums feeds separate step and release
  thresholds, each with its own return level, a confirmation count and a
  relock threshold. A write to M or D restarts the fill.
- Fast-response sequencer with LINEAR, STEP and RELEASE, a run-time enable,
  STEP sized at entry from the deficit estimate and resized on every
  sample, minimum and maximum times, lockouts both ways, relock into STEP
  during RELEASE, and step and release counters.
- Current balance with exact zero-sum share errors N I_k - sum(I), mean
  removal on every cycle, rounded trims and a trim limit, and a load line
  that turns the filtered total current into the AVP offset (resistance in
  mOhm with 6 fraction bits).
- Phase management that sheds phases at light load (down to two) and adds
  them back as the load rises, one drop per dwell, with the leaving phase's
  current steered to zero through its balance share before it is
  tri-stated. STEP sets every populated phase active at once. The
  `PHASE_MGMT=0` build leaves the unit out.
- Reference generator with one slew limiter for soft start, VID slew, soft
  stop and AVP moves, a VID range check and AVP hysteresis.
- Sequencer (OFF, SOFT_START, ON, SOFT_STOP, FAULT) that never discharges a
  pre-biased output and switches on only after a fresh sample.
- Protection: per-phase and total overcurrent, over- and undervoltage and
  ADC lost, each with its debounce count, a fault latch, OV crowbar through
  the low sides, and clear rules that refuse a clear while the cause
  persists.
- Eight-channel DPWM: 512-count carrier, interleave offsets for one to eight
  phases, 4-bit dither over 16 cycles for 13-bit duty, clamping after the
  dither, minimum on and off times on every pulse, offset changes without a
  skipped or doubled pulse, and fault and fast-mode overrides.
- I2C target (7-bit address from a strap, 8-bit register pointer, 16-bit
  registers, auto-increment, repeated START, clock stretching, 50 ns spike
  filter, up to 1 MHz) and a register file that reaches every setting,
  both coefficient banks, the fault status and clear, the status and
  counters of every unit, and telemetry averaged over 2^k samples (the
  `TELEMETRY_AVG=0` build keeps the latest sample). The C register header
  `include/bvr_regs.h` is generated from the package by
  `dv/scripts/gen_reg_header.py`, and a test fails on any difference.

The specification is `doc/interface.rst` and the design description
`doc/design.rst`. The design review is `doc/design_review.rst` and the
verification plan `doc/verification_plan.rst`.

## Build and test

The test command is `make ci`. It runs `make lint` (Verilator `-Wall` and
slang on every shipped build) and `make elab` (Yosys elaboration checks)
beside `make test-mutants`, which runs the unit and top-level tests of
`make test` and the planted test bugs of `make mutants` from one job queue,
largest jobs first, with every compile going through ccache. `make synth`
runs the OpenROAD flow on ASAP7 and `make false-triggers` runs the long
false-trigger count. Both are kept out of CI. `doc/build.rst` describes
every target.

The mutant table `dv/mutants/mutants.tsv` holds 51 deliberate test bugs,
drawn by `dv/mutants/draw.py` and committed before they ran. Every unit's
rows run in CI (`make mutants`). 48 are caught by the tests and 3 are
proved equivalent to the original design by eqy.

A full `.ci/run` from a clean clone with an empty home folder took 16
minutes of wall-clock time on an 8-core machine that was otherwise nearly
idle (118 CPU minutes). It gave 294 tests passed and 8 known-issue tests
run and failed, lint and elaboration clean in every build, and 48 mutants
killed and 3 proved equivalent. `doc/build.rst` gives the breakdown.

## Measured results

| Figure | Target | Measured | Make target (test) |
|---|---|---|---|
| Compensator response against its floating-point design, 1 kHz to 3 MHz | within 0.1 dB and 1 degree | 0.0026 dB, 0.014 degrees worst case | `make test` (compensator/freq_response) |
| Steady-state average output minus setpoint over 1,000 cycles, noise of plus or minus 2 LSB, no load line | within plus or minus 1 LSB (0.625 mV) | -0.009 LSB at 5 A and -0.020 LSB at 120 A at 0.8 V, -0.002 LSB at 0.6 V and -0.013 LSB at 1.2 V | `make test` (top/steady_state_5a, top/steady_state_120a, top/regs_vid_slew) |
| Same with the load line on at 1 mOhm, 0.6 and 1.2 V, 5 and 120 A, after the balance and load-line settle times | within plus or minus 1 LSB of setpoint minus load line | -0.050 LSB at 0.6 V and +0.006 LSB at 1.2 V at 120 A, -0.013 LSB at 0.6 V and -0.032 LSB at 1.2 V at 5 A (two phases) | `make test` (top/load_line_*) |
| Fast mode at the pins after the start of a 40 A step at 400 A/us, 16 step positions | within 250 ns | 208.3 ns worst at 8 phases (205.7 ns at 0.8 V, 208.3 ns at 0.6 V, 205.7 ns at 1.2 V), 221.3 ns at 4 phases | `make test` (top/step_positions_boot, top/step_grid_*) |
| Peak undershoot cut against fast mode off at run time, 40 A | at least 35 % | 54.2 % or more at 0.6 V and 55.1 % or more at 1.2 V at 8 phases, 66.8 % and 56.3 % or more at 4 phases, 81.6 % or more from two active phases | `make test` (top/step_grid_*, top/step_from_shed) |
| Same, 80 A and 120 A at 8 phases | at least 35 % | 80 A: 35.7 and 58.8 % at 0.6 V, 51.0 % at 1.2 V. Missed: 35.0 % for 80 A at 1.2 V at one position (below 35 % before rounding), and at 120 A 56.6 and 29.2 % at 0.6 V, 10.6 and 28.9 % at 1.2 V, each followed by a fault | `make test` (top/step_grid_8ph_*) |
| False triggers under ripple and noise, closed loop | fewer than 1 per million samples | 8 phases: 0 in 129,468 samples in CI; 0 in 1,443,998 samples (below 2.07 per million at 95 %) on an earlier tree. 1 and 4 phases not measured (faults) | `make false-triggers`, `make test` (top/false_trigger_*) |
| Setup slack at 384 MHz, ASAP7 slow corner, after synthesis with ideal clock and no wires | no negative slack | +1131 ps, 62,123 cells | `make synth` |

## Known issues

Each item names the tests that show it. Those tests stay in `make test`
marked `known_issue`, so they run and report but do not fail CI.

- Target 3 is met for 40 A steps at 8, 4 and 2 active phases but not for
  every larger step. One STEP is sized from the deficit seen so far, so a
  ramp that is still rising when the second sample's length lands is
  served only in part (80 A at 1.2 V cut 35.0 % at one position, 120 A cut
  10.6 to 56.6 %). After the 120 A steps the block latches a total
  overcurrent, or at 0.6 V an OV once the release outlasts
  `fast.release_max_clocks`, and the runs without fast mode trip the
  total overcurrent too. At 4 phases an 80 A step is 20 A per phase and
  trips the per-phase overcurrent with or without fast mode. Two rules
  for long ramps were tried in simulation and not taken (they gave two
  STEPs per period under repeated steps at 1.2 V, or overlong STEPs at
  40 A). Tests: top/step_grid_8ph_0v6, top/step_grid_8ph_1v2,
  top/step_grid_4ph_0v6, top/step_grid_4ph_1v2, fast_seq/step_slow_ramp.
- Target 4 is shown only at 8 phases, with 1.44 million samples where
  about 3 million are needed for the figure, and that long count ran on
  an earlier tree. At 4 phases a slow load ramp trips per-phase
  overcurrent, and one populated phase oscillates with the default
  compensator (OV at 1.2 V), so the count stops at a fault. Tests:
  top/false_trigger_1ph, top/false_trigger_4ph, top/slew_no_trigger_1ph,
  `make false-triggers`.
- The phase manager never sheds below two phases, because the default
  compensator oscillates with a single phase's 150 nH. A `dpwm.populated`
  setting of 1 is still accepted and oscillates.
- Noise in u reaches every phase as its own duty error, so phase currents
  wander around their shares by about 1.4 A (one standard deviation), which
  the balance cannot remove.
- The top-level scoreboard takes compensator coefficients only from tests
  that hand them to it as well, and keeps the output limits and the
  feed-forward gain at their reset values. The random whole-block tests
  hand over every coefficient they write but leave the limits and the
  feed-forward gain alone, so random limit changes are not covered at the
  top level.
- A limit written during a fast mode can hold u at the new limit for
  hundreds of microseconds after the exit: while S stays past the limit,
  conditional integration refuses dI but the hand-back bleed still moves
  I, so the integrator winds up by the exit's offset (design review row F).
  No test covers it.
- The load-line hysteresis hides sense noise only where the filtered
  offset sits near a code centre. Half a code away, noise of plus or minus
  4 codes per phase sample moves `vref_o` up to about 600 times a second
  (design review row I, shown by calculation). top/avp_noise runs at a
  code centre only.
- The integrator clamp (plus or minus 16384 duty LSB) cannot be reached with
  13-bit output limits and conditional integration, so it is covered by its
  assertion only.
- With the present offset table no phase moves by more than 192 counts, so
  the wrap of an offset change into -256 to 255 is never exercised.
- The block is about 62,100 cells after synthesis, twice the 20,000 to
  30,000 of the plan. The current balance (about 18,000 cells in a
  hierarchical synthesis) and the compensator (about 14,500) hold half of
  it. The synthesis figure is from the netlist before placement, with an
  ideal clock and no wire load. `make pnr`, coverage and formal targets do
  not exist yet.
- CI takes about 16 minutes on 8 cores against the aim of ten. Splitting
  the top-level test process, one job queue and ccache brought the old
  flow's work down, but the whole-block and I2C tests added since keep
  the total near 118 CPU minutes, so even a fully busy 8-core machine
  needs about 15 minutes. The largest shares are the mutant copies'
  builds and the top-level simulations.
