# Bourges-VRC

Bourges-VRC is the digital controller of an eight-phase buck converter for a
laptop GPU core rail (0.6 to 1.2 V, up to 120 A, 750 kHz per phase). It is
written in SystemVerilog for one 384 MHz clock. An external windowed ADC
reports the error between the reference and the output, the block runs the
loop, and eight tri-state PWM outputs drive smart power stages.

```
               +----------------------------------------------------------------+
 err_valid_i ->| front end --raw--+--> protection --fault, hold low--+          |
 err_data_i  ->|     |            |        ^                         |          |
               |     |            +--> power sequencer --switching---+          |
               |     | x (sum of 4)           |      |               v          |
               |     v                        |  ref_gen ------------|--------->| vref_o
               | compensator <-- coefficient banks                   |          |
               |     | u                                             v          |
               |     +--------------------------------------> DPWM, 8 channels->| pwm_o, pwm_oe_o
 isense_*_i  ->|---------------------------------> protection                   |
 en_i        ->| synchronizers                             pgood_o, fault_o  -->|
 rst_ni      ->|                                                                |
               +----------------------------------------------------------------+
```

## Features

- Error front end with a strobe spacing check, ADC-lost detection and a
  decimate-by-4 boxcar (11 bits, 2 fraction bits).
- Parallel PID with a filtered derivative, saturating fixed-point
  arithmetic throughout, an integrator clamp with conditional integration,
  output limits, and two coefficient banks swapped at a switching-cycle
  boundary. Preloads at start, fast-mode exit and bank swap hand the loop
  over without a bump. The pipeline has at most one 16x16 multiply or one
  wide add per stage.
- Default compensator designed from the reference plant, with a crossover
  of 81.7 to 89.1 kHz, a phase margin of 58.5 degrees or more and a gain
  margin of 16.4 dB or more over 0.6 to 1.2 V and 0 to 120 A (`make test`,
  compensator/default_design).
- Reference generator with one slew limiter for soft start, VID slew and
  soft stop, a VID range check and AVP hysteresis.
- Sequencer (OFF, SOFT_START, ON, SOFT_STOP, FAULT) that never discharges a
  pre-biased output and switches on only after a fresh sample.
- Protection: per-phase and total overcurrent, over- and undervoltage and
  ADC lost, each with its debounce count, a fault latch, OV crowbar through
  the low sides, and clear rules that refuse a clear while the cause
  persists.
- Current balance with exact zero-sum share errors N I_k - sum(I), mean
  removal on every cycle, rounded trims and a trim limit, and a load line
  that turns the filtered total current into the AVP offset (resistance in
  mOhm with 6 fraction bits).
- Phase management that sheds phases at light load (down to two) and adds
  them back as the load rises, one drop per dwell, with the leaving phase's current
  steered to zero through its balance share before it is tri-stated.
- Eight-channel DPWM: 512-count carrier, interleave offsets for one to eight
  phases, 4-bit dither over 16 cycles for 13-bit duty, clamping after the
  dither, minimum on and off times on every pulse, offset changes without a
  skipped or doubled pulse, and fault and fast-mode overrides.

The specification is `doc/interface.rst` and the design description
`doc/design.rst`. The design review is `doc/design_review.rst` and the
verification plan `doc/verification_plan.rst`.

## Build and test

The test command is `make ci`. It runs `make lint` (Verilator `-Wall` and
slang on every shipped build), `make test` (unit and top-level tests),
`make elab` (Yosys elaboration checks) and `make mutants` (planted test
bugs). `make synth` runs the OpenROAD flow on ASAP7 and is kept out of CI.
`doc/build.rst` describes every target. In `make mutants`, 28 of the 30
planted test bugs are caught by the tests and the other 2 are proved
equivalent to the original design by eqy. A full `make ci` took about
9 minutes on an 8-core machine, most of it in the mutant builds, and will
take longer on fewer cores.

## Measured results

| Figure | Target | Measured | Make target (test) |
|---|---|---|---|
| Compensator response against its floating-point design, 1 kHz to 3 MHz | within 0.1 dB and 1 degree | 0.0026 dB, 0.014 degrees worst case | `make test` (compensator/freq_response) |
| Steady-state average output minus setpoint over 1,000 cycles, noise of plus or minus 2 LSB, 0.8 V | within plus or minus 1 LSB (0.625 mV) | -0.019 LSB at 5 A, -0.012 LSB at 120 A | `make test` (top/steady_state_5a, top/steady_state_120a) |
| Setup slack at 384 MHz, ASAP7 slow corner, after synthesis with ideal clock and no wires | no negative slack | +1506 ps, 13,165 cells | `make synth` |

Fast-mode entry time (target 3) and the false-trigger rate (target 4) are
not measured yet, because the load-step detector and the fast-response
sequencer are not built.

## Known issues

- The load-step detector and the fast-response sequencer are not built. The
  DPWM mode input is held at LINEAR and the compensator hold at 0, so
  targets 3 and 4 are not measured.
- The load line is off at reset and no top-level test enables it yet, so
  target 2 is measured with a zero load line.
- The phase manager never sheds below two phases, because the default
  compensator oscillates with a single phase's 150 nH.
- At light load the current sense reads a negative phase current as 0, so
  while the balance settles after a drop the sensed total exceeds the load
  and the AVP offset depends on the active count.
- Noise in u reaches every phase as its own duty error, so phase currents
  wander around their shares by about 1.4 A (one standard deviation),
  which the balance cannot remove.
- The I2C target, register file and telemetry are not built. Every setting
  stays at its reset value, both I2C lines stay released, `TELEMETRY_AVG`
  has no effect, no coefficient write, bank swap or I2C fault clear reaches
  the core, and there is no register header yet. Coefficient writes and
  swaps are tested in the compensator's own tests only.
- Target 2 is measured only at the boot VID (0.8 V), because the VID cannot
  be changed before the register file exists.
- The integrator clamp (plus or minus 16384 duty LSB) cannot be reached with
  13-bit output limits and conditional integration, so it is covered by its
  assertion only.
- With the present offset table no phase moves by more than 192 counts, so
  the wrap of an offset change into -256 to 255 is never exercised.
- The synthesis figure is from the netlist before placement, with an ideal
  clock and no wire load. `make pnr`, coverage and formal targets do not
  exist yet.
