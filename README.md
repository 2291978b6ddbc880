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
slang on every shipped build), `make test` (unit and top-level tests),
`make elab` (Yosys elaboration checks) and `make mutants` (planted test
bugs). `make synth` runs the OpenROAD flow on ASAP7 and `make
false-triggers` runs the long false-trigger count. Both are kept out of
CI. `doc/build.rst` describes every target.

The mutant table `dv/mutants/mutants.tsv` holds 51 deliberate test bugs,
drawn by `dv/mutants/draw.py` and committed before they ran. Of the 48 rows
whose units run in CI, 46 are caught by the tests and 2 are proved
equivalent to the original design by eqy (`make mutants`). The rows of the
I2C target and its line filter are in the table but not in CI yet.

A full `.ci/run` from a clean clone took 25 minutes on an 8-core machine
(251 tests passed, 19 known-issue tests ran and failed, 46 mutants run).
Most of it goes to the top-level testbench builds, the long top-level
simulations and the mutant builds, and it will take longer on fewer
cores.

## Measured results

| Figure | Target | Measured | Make target (test) |
|---|---|---|---|
| Compensator response against its floating-point design, 1 kHz to 3 MHz | within 0.1 dB and 1 degree | 0.0026 dB, 0.014 degrees worst case | `make test` (compensator/freq_response) |
| Steady-state average output minus setpoint over 1,000 cycles, noise of plus or minus 2 LSB, no load line | within plus or minus 1 LSB (0.625 mV) | -0.008 LSB at 5 A and -0.019 LSB at 120 A at 0.8 V, -0.001 LSB at 0.6 V and -0.004 LSB at 1.2 V | `make test` (top/steady_state_5a, top/steady_state_120a, top/regs_vid_slew) |
| Same with the load line on at 1 mOhm, 0.6 and 1.2 V, 5 and 120 A, after the balance and load-line settle times | within plus or minus 1 LSB of setpoint minus load line | -0.037 LSB at 0.6 V and 0.000 LSB at 1.2 V at 120 A, -0.027 LSB at 0.6 V and -0.007 LSB at 1.2 V at 5 A (two phases) | `make test` (top/load_line_*) |
| Fast mode at the pins after the start of a 40 A step at 400 A/us, 16 step positions | within 250 ns | 208.3 ns worst at 8 phases and 0.8 V, 205.7 ns at 0.6 V, 203.1 ns at 1.2 V, 221.3 ns at 4 phases | `make test` (top/step_positions_boot, top/step_grid_*) |
| Peak undershoot cut against fast mode off at run time | at least 35 % | 40 A at 8 phases: 51.6 % or more at 0.6 V, 53.4 % or more at 1.2 V, 81.5 % or more from two active phases. Missed: 33.3 % for 80 A, 10.3 % for 120 A, 3.5 % at 4 phases | `make test` (top/step_grid_*, top/step_from_shed) |
| False triggers under ripple and noise, closed loop | fewer than 1 per million samples | 8 phases: 0 in 129,454 samples in CI; 0 in 1,443,998 samples (below 2.07 per million at 95 %) on the tree before the last detector and phase-manager changes. 1 and 4 phases not measured (faults) | `make false-triggers`, `make test` (top/false_trigger_*) |
| Setup slack at 384 MHz, ASAP7 slow corner, after synthesis with ideal clock and no wires | no negative slack | +1038 ps, 60,485 cells | `make synth` |

## Known issues

Each item names the tests that show it. Those tests stay in `make test`
marked `known_issue`, so they run and report but do not fail CI.

- Target 3 is met for 40 A steps but not beyond. One STEP is sized from
  the deficit seen so far, so a ramp that is still rising when the second
  sample's length lands is served only in part (80 A cut 33 %, 120 A cut
  10 % and a total overcurrent at one position). The 120 A release at
  0.6 V outlasts `fast.release_max_clocks` and latches OV, and the runs
  without fast mode trip the total overcurrent at 120 A. At 4 phases the
  STEP gains are now scaled by the populated count (one STEP and a cut of
  67 % or more for every 40 A case in runs with the scoreboard comparison
  off), but 80 A is 20 A per phase and trips the per-phase overcurrent
  with or without fast mode. Tests: top/step_grid_8ph_0v6,
  top/step_grid_8ph_1v2, top/step_grid_4ph_0v6, top/step_grid_4ph_1v2,
  fast_seq/step_slow_ramp.
- Repeated 40 A steps at 1 MHz latched OV at 0.6 V and gave more than one
  STEP or RELEASE in some periods at 1.2 V, because every exit preload set
  I = u_target - P and short fast modes that end with e far from zero
  walked the integrator. The compensator now bleeds that offset back out,
  a quarter per update. Both tests and top/step_during_slew_4ph passed in
  runs with the scoreboard comparison off, and they stay known issues until
  the reference model has the bleed. Tests: top/repetitive_steps_0v6,
  top/repetitive_steps_1v2.
- Target 4 is shown only at 8 phases, with 1.44 million samples where
  about 3 million are needed for the figure. At 4 phases a slow load ramp
  trips per-phase overcurrent, and one populated phase oscillates with the
  default compensator (OV at 1.2 V), so the count stops at a fault. Tests:
  top/false_trigger_1ph, top/false_trigger_4ph, top/slew_no_trigger_1ph,
  `make false-triggers`.
- At 4 phases a release that follows a step at the end of a down-slew
  latched OV, from the same integrator walk as the repeated steps. Test:
  top/step_during_slew_4ph.
- The phase manager never sheds below two phases, because the default
  compensator oscillates with a single phase's 150 nH. A `dpwm.populated`
  setting of 1 is still accepted and oscillates.
- Noise in u reaches every phase as its own duty error, so phase currents
  wander around their shares by about 1.4 A (one standard deviation), which
  the balance cannot remove.
- The whole-block checks are written but have not run: top-level invariant
  assertions, a coefficient write during STEP and RELEASE, swaps at a
  fast-mode exit and a random test over the whole block with I2C writes
  (see the planned rows of the verification plan).
- The mutants of the I2C target and its line filter are drawn in the table
  but not yet run in CI.
- The integrator clamp (plus or minus 16384 duty LSB) cannot be reached with
  13-bit output limits and conditional integration, so it is covered by its
  assertion only.
- With the present offset table no phase moves by more than 192 counts, so
  the wrap of an offset change into -256 to 255 is never exercised.
- The block is about 60,500 cells after synthesis, twice the 20,000 to
  30,000 of the plan. The synthesis figure is from the netlist before
  placement, with an ideal clock and no wire load. `make pnr`, coverage and
  formal targets do not exist yet.
- CI takes about 25 minutes on 8 cores against the aim of ten. The
  top-level testbench is one large C++ model that takes minutes to
  compile.
