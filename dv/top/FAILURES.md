# Top-level failures

Cases where a top-level test fails and we believe the design is wrong. Each
names its test, the stimulus, what the specification expects and what the
design does.

## Open

None.

## Settled

Both cases below were fixed in the DPWM, and the specification now states
the rules they rely on (every populated phase is driven low during the OV
hold, and the dither count steps at every cycle start of the phase). Both
tests pass.

### OV latched before switch-on leaves the phases tri-stated

Test: `ov_start_beyond`.

Stimulus: an external source holds the output at 1.0 V with a 2 A load, and
`en_i` rises after reset with every setting at its reset value (boot VID
0.8 V). The phases never switch on because e stays negative. When the
reference reaches its target, OV is armed by the target rule, the ADC reads
-256, and OV latches 28 clocks later (`fault_o` high, first cause `ov`).

Expected: Protection, Latch and pins. OV is among the latched causes and no
raw sample has shown -e < `ov_clear_level`, so the phases are held low
(driven, `pwm_o` 0). The hold starts in the clock in which OV latches and
ends in the clock after the first raw sample with -e < `ov_clear_level`. The
same behaviour is what the start into an output held above target relies on
to pull the output in.

Seen: `pwm_oe_o` stays 0 on every phase from the fault until the clear. With
the source released, the output is not pulled in and decays only through
the 2 A load, so the clear by `en_i` low is granted 42,800 clocks (111 us)
after the release instead of within a few microseconds.

Note: rule 1 of Multiphase DPWM, Driving, fault and fast modes ("A low pin
is held low while the protection asks for it (OV hold), and tri-stated
otherwise") can be read as applying only to a pin that is already driven.
The Protection section does not allow that reading, but the DPWM wording
should say that a tri-stated active phase is also driven low during the OV
hold.

### Dither cycle count stands still while a phase is tri-stated

Test: `dpwm_dither`.

Stimulus: reset, `en_i` high, every setting at its reset value, soft start
from 0 V to the boot VID, 30 us in ON, soft stop. Switching starts early in
the ramp, where u is below 16 duty LSB and the dither bit alone decides
between no pulse and a `ton_min` pulse, so every dither step shows at the
pins.

Expected: Multiphase DPWM, Duty latch, dither and clamp. c_k is 0 after
reset and goes up by one at each of phase k's cycle starts, so the m-th
cycle start of phase k after reset (m from 0, the first one for phase 0 in
the first clock out of reset) uses dither = (v mod 16) > bitrev4(m mod 16).

Seen: 406 of 3,999 fully driven cycles have the other pulse (8 clocks
instead of none, or none instead of 8), the first on phase 0 at clock
3,595 after the start of the run. Every one of the 3,999 pulses matches
when c_k counts only the cycle starts at which the phase is driven, so the
count stands still while the phase is tri-stated before switch-on and after
a soft stop. The random tests show the same with `en_i` toggles. The
average over 16 driven cycles is still exact.

Note: if counting only driven cycles is intended, the DPWM section should
say "one up at each of its cycle starts at which the phase is driven, after
use", and the test will follow the corrected text.
