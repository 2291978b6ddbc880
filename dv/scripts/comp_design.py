#!/usr/bin/env python3
"""Default PID design for the Bourges-VRC reference plant."""

import sys
from pathlib import Path

import numpy as np
from scipy import linalg, signal

# Plant
VIN = 12.0
PHASES = 8
L_PHASE = 150e-9
C_OUT = 1.5e-3
R_ESR = 0.3e-3
# The requirements give no winding resistance, and the testbench plant has 0.5 mOhm. Margins
# take the worse of the two, because the resistance damps the LC resonance.
DCR_TESTBENCH = 0.5e-3
DCR_CORNERS = (0.0, DCR_TESTBENCH)
LOAD_MAX = 120.0
LOAD_PER_PHASE = 15.0
VOUT_CORNERS = (0.6, 1.2)
LOAD_CORNERS = (0.0, LOAD_MAX)

# Converter gains
DUTY_LSB_VOLTS = VIN / 8192
ADC_LSB_VOLTS = 0.625e-3

# Timing, in clocks of 384 MHz
CLOCK = 1 / 384e6
UPDATE_CLOCKS = 64
SAMPLE_CLOCKS = 16
CARRIER_CLOCKS = 512
DECIMATION = 4
T_UPDATE = UPDATE_CLOCKS * CLOCK

# Sample instant of the newest ADC sample before the compensator entry:
# one sample of conversion, front-end register, decimator register.
SAMPLE_TO_ENTRY = SAMPLE_CLOCKS + 2
PIPELINE = 9
PWM_REGISTER = 1
# A duty strobe is taken by the phase cycles that start four or more clocks after it
LATCH_WAIT_BEST = 4
LATCH_WAIT_WORST = LATCH_WAIT_BEST + UPDATE_CLOCKS - 1
LATCH_WAITS = (LATCH_WAIT_BEST, LATCH_WAIT_WORST)

# Design, real-valued
KP = 1.25
KI = 0.0225
KD = 13.0
KF = 0.6

# Gain shift of Kp, Ki and Kd for each active count, so that N * 2^shift lies in 5..8
GAIN_SHIFT = {1: 3, 2: 2, 3: 1, 4: 1, 5: 0, 6: 0, 7: 0, 8: 0}
# For each gain shift, the updates that dx spans and the part of the shift left to Kd. The span
# averages the derivative over half of the updates between two latches of one phase at one, and
# all of them at two phases, so that its noise is not aliased into the duty.
DERIVATIVE_SPAN = {0: 1, 1: 1, 2: 4, 3: 4}
KD_SHIFT = {0: 0, 1: 1, 2: 0, 3: 1}

# Register formats (fraction bits, width 16, unsigned)
FORMATS = {"kp": 12, "ki": 16, "kd": 8, "kf": 16}
KFF_FRACTION = 16

# Loop figures the default design must meet at every corner
CROSSOVER_MIN = 60e3
CROSSOVER_MAX = 100e3
PHASE_MARGIN_MIN = 45.0
GAIN_MARGIN_MIN = 6.0


def plant_matrices(vout, load, phases, dcr_phase):
    inductance = L_PHASE / phases
    dcr = dcr_phase / phases
    resistance = vout / load if load > 0 else 1e6
    scale = 1 / (1 + R_ESR / resistance)

    # States: inductor current, capacitor voltage
    a = np.array(
        [
            [-(dcr + R_ESR * scale) / inductance, -scale / inductance],
            [scale / C_OUT, -scale / (resistance * C_OUT)],
        ]
    )
    b = np.array([[1 / inductance], [0.0]])
    c = np.array([[R_ESR * scale, scale]])
    return a, b, c


def add(first, second):
    """Sum of two polynomials in z^-1, ascending powers."""
    size = max(len(first), len(second))
    return np.pad(first, (0, size - len(first))) + np.pad(second, (0, size - len(second)))


def plant_tf(vout, load, latch_wait, phases=PHASES, dcr_phase=0.0):
    """Discrete transfer from u (duty LSB) to the mean ADC code in x."""
    a, b, c = plant_matrices(vout, load, phases, dcr_phase)
    phi = linalg.expm(a * T_UPDATE)
    duty = vout / VIN
    edge = latch_wait + PWM_REGISTER + duty * CARRIER_CLOCKS
    area = DUTY_LSB_VOLTS * T_UPDATE

    num_total = np.zeros(1)
    den = None
    for tap in range(DECIMATION):
        delay = (SAMPLE_TO_ENTRY + PIPELINE + tap * SAMPLE_CLOCKS + edge) * CLOCK
        whole = int(np.floor(delay / T_UPDATE))
        rest = delay - whole * T_UPDATE
        gamma = linalg.expm(a * (T_UPDATE - rest)) @ b * area
        num, den = signal.ss2tf(phi, gamma, c, np.zeros((1, 1)))
        num = np.atleast_1d(np.squeeze(num))
        num = np.concatenate([np.zeros(whole), num])
        num_total = add(num_total, num / DECIMATION / ADC_LSB_VOLTS)
        den_total = den
    den_total = np.concatenate([den_total, np.zeros(len(num_total) - len(den_total))])
    return num_total, den_total


def pid_tf(kp, ki, kd, kf, span=1):
    """C(z) as polynomials in z^-1, with dx taken over span updates."""
    den = np.polymul([1, -1], [1, -kf])
    num = add(kp * den, ki * np.array([1, -kf]))
    reach = np.zeros(span + 1)
    reach[0] = 1.0
    reach[span] = -1.0
    num = add(num, kd * np.polymul(reach, [1, -1]))
    return num, den


def response(num, den, omega):
    z_inv = np.exp(-1j * omega)
    return np.polyval(num[::-1], z_inv) / np.polyval(den[::-1], z_inv)


def margins(loop, freq):
    mag = np.abs(loop)
    phase = np.unwrap(np.angle(loop))
    crossing = np.where((mag[:-1] >= 1) & (mag[1:] < 1))[0]
    fc = pm = None
    if len(crossing):
        k = crossing[-1]
        fc = freq[k]
        pm = 180 + np.degrees(phase[k])
        while pm > 180:
            pm -= 360
    # A -180 degree crossing below the crossover has |L| > 1, and its margin is the factor by
    # which the gain may fall
    turns = np.floor((np.degrees(phase) + 180) / 360)
    crossing = np.nonzero(turns[:-1] != turns[1:])[0]
    gm = np.min(np.abs(20 * np.log10(mag[crossing]))) if len(crossing) else np.inf
    return fc, pm, gm


def closed_loop_radius(c_num, c_den, p_num, p_den):
    poly = add(np.polymul(c_num, p_num), np.polymul(c_den, p_den))
    roots = np.roots(np.trim_zeros(poly, "b")[::-1])
    # Roots of the polynomial in z^-1 are 1/z
    return np.max(1 / np.abs(roots))


# Ripple canceller of the DPWM
# At the strobe rate it acts as u' = (1 - C(z)) u with
# C(z) = r (z^-8 - (1/8)(z^-1 + ... + z^-8)) / (1 - (1 - r) z^-8),
# engaged at these active counts and bypassed at one phase. The learning rate r is 1/16 at
# eight phases and 1/4 below.
CANCELLER_COUNTS = (2, 3, 4, 5, 6, 7, 8)
CANCELLER_SLOTS = 8
CANCELLER_SHIFT = {count: 4 if count == 8 else 2 for count in CANCELLER_COUNTS}


def canceller_tf(phases):
    """1 - C(z) of the ripple canceller at this active count, polynomials in z^-1."""
    rate = 2.0 ** -CANCELLER_SHIFT[phases]
    num = np.zeros(CANCELLER_SLOTS + 1)
    num[0] = 1.0
    num[1:] += rate / CANCELLER_SLOTS
    # The pole term (1 - rate) and the slot's own estimate (rate) add up to the whole z^-8
    num[CANCELLER_SLOTS] -= 1.0
    den = np.zeros(CANCELLER_SLOTS + 1)
    den[0] = 1.0
    den[CANCELLER_SLOTS] = -(1.0 - rate)
    return num, den


# Pair average of the DPWM
# At four phases the duty register holds the mean of the last two canceller outputs, which is
# (1 + z^-1) / 2 at the strobe rate behind the canceller.
PAIR_AVERAGE_COUNTS = (4,)


def pair_average_tf():
    """(1 + z^-1) / 2 of the pair average, polynomials in z^-1."""
    return np.array([0.5, 0.5]), np.array([1.0])


DPWM_STAGES = ("canceller", "average")


def stage_names(filters):
    """DPWM stages in the loop: True for all, False for none, or a tuple of names."""
    if filters is True:
        return DPWM_STAGES
    return filters or ()


def dpwm_filter_tf(phases, filters=True):
    """Filter between u and the duty register at this active count, None where u passes."""
    names = stage_names(filters)
    stages = []
    if "canceller" in names and phases in CANCELLER_COUNTS:
        stages.append(canceller_tf(phases))
    if "average" in names and phases in PAIR_AVERAGE_COUNTS:
        stages.append(pair_average_tf())
    if not stages:
        return None
    num, den = np.array([1.0]), np.array([1.0])
    for stage_num, stage_den in stages:
        num, den = np.polymul(num, stage_num), np.polymul(den, stage_den)
    return num, den


def controller_tf(coef, phases, filters=True):
    """PID, followed by the ripple canceller and the pair average where the DPWM engages them."""
    c_num, c_den = pid_tf(*coef)
    dpwm = dpwm_filter_tf(phases, filters)
    if dpwm is not None:
        c_num, c_den = np.polymul(c_num, dpwm[0]), np.polymul(c_den, dpwm[1])
    return c_num, c_den


FREQ = np.logspace(2, np.log10(3e6), 20000)
OMEGA = 2 * np.pi * FREQ * T_UPDATE


def corner_figures(coef, vout, load, phases=PHASES, filters=True):
    """Crossover, margins and pole radius at one corner, for each latch wait and winding resistance."""
    c_num, c_den = controller_tf(coef, phases, filters)
    controller = response(c_num, c_den, OMEGA)
    for wait in LATCH_WAITS:
        for dcr in DCR_CORNERS:
            p_num, p_den = plant_tf(vout, load, wait, phases, dcr)
            fc, pm, gm = margins(controller * response(p_num, p_den, OMEGA), FREQ)
            radius = closed_loop_radius(c_num, c_den, p_num, p_den)
            yield wait, dcr, fc, pm, gm, radius


def count_figures(coef, shifts, filters=True):
    """Worst loop figures for each active count, over populated count, Vout, load, wait and DCR."""
    figures = {}
    for count, shift in shifts.items():
        loads = sorted({0.0} | {LOAD_PER_PHASE * populated for populated in range(count, PHASES + 1)})
        worst = {"fc": [], "pm": np.inf, "gm": np.inf, "radius": 0.0, "where": {}}
        for vout in VOUT_CORNERS:
            for load in loads:
                for wait, dcr, fc, pm, gm, radius in corner_figures(coef(count, shift), vout, load, count, filters):
                    corner = f"{count} phases, {vout} V, {load:.0f} A, wait {wait}, DCR {dcr * 1e3:.1f} mOhm"
                    if fc is None:
                        pm = -np.inf
                    else:
                        worst["fc"].append(fc)
                    for name, value, worse in (("pm", pm, min), ("gm", gm, min), ("radius", radius, max)):
                        if worse(worst[name], value) == value:
                            worst[name] = value
                            worst["where"][name] = corner
        figures[count] = worst
    return figures


def print_corner_header():
    print(f"{'Vout':>5} {'load':>5} {'wait':>5} {'DCR':>4} {'fc kHz':>7} {'PM deg':>7} {'GM dB':>6} {'|pole|':>7}")


def print_corner(vout, load, wait, dcr, fc, pm, gm, radius):
    print(
        f"{vout:5.2f} {load:5.0f} {wait:5d} {dcr * 1e3:4.1f} {fc / 1e3:7.1f} {pm:7.1f} {gm:6.1f} {radius:7.4f}"
    )


def print_counts(figures, shifts):
    print(f"{'N':>2} {'shift':>5} {'fc kHz':>13} {'PM deg':>7} {'GM dB':>6} {'|pole|':>7}")
    for count, worst in figures.items():
        fc = worst["fc"] or [0.0]
        print(
            f"{count:2d} {shifts[count]:5d} {min(fc) / 1e3:6.1f}-{max(fc) / 1e3:6.1f} "
            f"{worst['pm']:7.1f} {worst['gm']:6.1f} {worst['radius']:7.4f}"
        )


def filters_title(filters):
    counts = ", ".join(str(count) for count in CANCELLER_COUNTS)
    pairs = ", ".join(str(count) for count in PAIR_AVERAGE_COUNTS)
    if filters is True or not filters:
        state = "engaged" if filters else "bypassed"
        return f"ripple canceller at {counts} phases and pair average at {pairs} phases {state}"
    return f"{' and '.join(stage_names(filters))} alone engaged at {pairs} phases"


# At four phases the first strobe after a fast mode goes out unaveraged but corrected, and a
# strobe out of its slot uncorrected but averaged, so each stage alone must keep the margins
# there too
PARTIAL_FILTERS = (("canceller",), ("average",))


def print_canceller(figures):
    """Gain and phase of 1 - C at the ends of each count's crossover range, and the peak gain."""
    freq = np.linspace(1e3, 1 / (2 * CANCELLER_SLOTS * T_UPDATE), 20001)
    print("ripple canceller 1 - C at the crossovers of the count table with it engaged")
    print(f"{'N':>2} {'fc kHz':>13} {'gain dB':>13} {'phase deg':>13} {'peak dB':>7} {'at kHz':>6}")
    for count, worst in figures.items():
        if count not in CANCELLER_COUNTS or not worst["fc"]:
            continue
        num, den = canceller_tf(count)
        ends = np.array([min(worst["fc"]), max(worst["fc"])])
        at_ends = response(num, den, 2 * np.pi * ends * T_UPDATE)
        gain = 20 * np.log10(np.abs(at_ends))
        phase = np.degrees(np.angle(at_ends))
        sweep = np.abs(response(num, den, 2 * np.pi * freq * T_UPDATE))
        peak = np.argmax(sweep)
        print(
            f"{count:2d} {ends[0] / 1e3:6.1f}-{ends[1] / 1e3:6.1f} {gain[0]:+6.2f} {gain[1]:+6.2f} "
            f"{phase[0]:+6.2f} {phase[1]:+6.2f} {20 * np.log10(sweep[peak]):+7.2f} {freq[peak] / 1e3:6.0f}"
        )


def check_counts(coef, shifts):
    """Count table with and without the DPWM filters, and the margins that each must keep."""
    problems = []
    pair_shifts = {count: shifts[count] for count in PAIR_AVERAGE_COUNTS}
    for filters in (True, False) + PARTIAL_FILTERS:
        table_shifts = shifts if filters in (True, False) else pair_shifts
        figures = count_figures(coef, table_shifts, filters)
        print("worst figures for each active count N, at every populated count from N to 8, both Vout,")
        print(f"no load and {LOAD_PER_PHASE:.0f} A per populated phase, both latch waits and both DCR,")
        print(filters_title(filters))
        print_counts(figures, table_shifts)
        if filters is True:
            print_canceller(figures)
        for count, worst in figures.items():
            where = worst["where"]
            label = ""
            if filters is False and dpwm_filter_tf(count) is not None:
                label = ", DPWM filter bypassed"
            elif filters not in (True, False):
                label = f", {filters_title(filters)}"
            if worst["pm"] < PHASE_MARGIN_MIN:
                problems.append(f"phase margin {worst['pm']:.1f} deg at {where['pm']}{label}")
            if worst["gm"] < GAIN_MARGIN_MIN:
                problems.append(f"gain margin {worst['gm']:.1f} dB at {where['gm']}{label}")
            if worst["radius"] >= 1:
                problems.append(f"closed loop unstable at {where['radius']}{label}")
    return problems


def quantize():
    values = {"kp": KP, "ki": KI, "kd": KD, "kf": KF}
    registers = {}
    for name, value in values.items():
        code = int(round(value * 2 ** FORMATS[name]))
        if not 0 <= code < 2**16:
            raise SystemExit(f"{name} = {value} does not fit its format")
        registers[name] = code
    return registers


def read_settings(path):
    if not path.is_file():
        raise SystemExit(f"comp_design FAILED: {path} is missing")
    settings = {}
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        fields = line.split()
        if len(fields) != 2 or not fields[1].isdigit():
            raise SystemExit(f"comp_design FAILED: {path}:{number}: expected 'name value', got {line!r}")
        settings[fields[0]] = int(fields[1])
    return settings


def check(folder):
    """Check the reset values written by the compensator test default_design."""
    settings = read_settings(Path(folder) / "default_design.txt")
    problems = []

    # Registers against the quantized design
    expected = quantize()
    expected["kff"] = int(round(ADC_LSB_VOLTS / DUTY_LSB_VOLTS * 2**KFF_FRACTION))
    for name, code in expected.items():
        seen = settings.get(name)
        print(f"{name:6} package {seen}  design {code}")
        if seen != code:
            problems.append(f"{name} is {seen} in the package, the design gives {code}")
    for count, shift in GAIN_SHIFT.items():
        seen = settings.get(f"shift{count}")
        if seen != shift:
            problems.append(f"gain shift for {count} phases is {seen} in the package, the design gives {shift}")

    # Limits must leave room for the steady-state duty at every corner
    for vout in VOUT_CORNERS:
        for load in LOAD_CORNERS:
            duty = (vout + load * DCR_TESTBENCH / PHASES) / DUTY_LSB_VOLTS
            if not settings.get("u_min", 0) <= duty <= settings.get("u_max", 0):
                problems.append(f"steady-state duty {duty:.0f} at {vout} V, {load:.0f} A is outside the limits")

    # Loop figures with the package coefficients
    coef = [settings.get(n, 0) / 2 ** FORMATS[n] for n in ("kp", "ki", "kd", "kf")]
    print_corner_header()
    for vout in VOUT_CORNERS:
        for load in LOAD_CORNERS:
            for wait, dcr, fc, pm, gm, radius in corner_figures(coef, vout, load):
                corner = f"{vout} V, {load:.0f} A, wait {wait}, DCR {dcr * 1e3:.1f} mOhm"
                if fc is None:
                    problems.append(f"no crossover at {corner}")
                    continue
                print_corner(vout, load, wait, dcr, fc, pm, gm, radius)
                if not CROSSOVER_MIN <= fc <= CROSSOVER_MAX:
                    problems.append(f"crossover {fc / 1e3:.1f} kHz at {corner}")
                if pm < PHASE_MARGIN_MIN:
                    problems.append(f"phase margin {pm:.1f} deg at {corner}")
                if gm < GAIN_MARGIN_MIN:
                    problems.append(f"gain margin {gm:.1f} dB at {corner}")
                if radius >= 1:
                    problems.append(f"closed loop unstable at {corner}")

    # Every active count with the package gain shifts and derivative spans, scaled coefficients
    # saturating at 65535
    def package_coef(count, shift):
        kd_shift = settings.get(f"kdshift{count}", 0)
        codes = [min(settings.get(n, 0) << s, 2**16 - 1) for n, s in (("kp", shift), ("ki", shift), ("kd", kd_shift))]
        codes.append(settings.get("kf", 0))
        values = [code / 2 ** FORMATS[n] for code, n in zip(codes, ("kp", "ki", "kd", "kf"))]
        return values + [settings.get(f"span{count}", 1)]

    for count, shift in GAIN_SHIFT.items():
        for name, table in (("span", DERIVATIVE_SPAN), ("kdshift", KD_SHIFT)):
            seen = settings.get(f"{name}{count}")
            if seen != table[shift]:
                problems.append(f"{name} for {count} phases is {seen} in the package, the design gives {table[shift]}")

    shifts = {count: settings.get(f"shift{count}", 0) for count in GAIN_SHIFT}
    problems += check_counts(package_coef, shifts)
    print(
        f"limits: crossover {CROSSOVER_MIN / 1e3:.0f} to {CROSSOVER_MAX / 1e3:.0f} kHz with 8 phases, "
        f"phase margin {PHASE_MARGIN_MIN:.0f} deg, gain margin {GAIN_MARGIN_MIN:.0f} dB"
    )

    for problem in problems:
        print(f"comp_design FAILED: {problem}")
    if problems:
        return 1
    print("comp_design PASSED")
    return 0


def main():
    if len(sys.argv) == 2:
        return check(sys.argv[1])
    if len(sys.argv) > 2:
        print("usage: comp_design.py [dir with default_design.txt]")
        return 2

    print(f"design: Kp {KP}  Ki {KI}  Kd {KD}  Kf {KF}")
    print(
        "loop delay, newest sample to modulated edge: "
        f"{SAMPLE_TO_ENTRY + PIPELINE + PWM_REGISTER} clocks + latch wait "
        f"{LATCH_WAIT_BEST}..{LATCH_WAIT_WORST} clocks + 512 D clocks; "
        f"boxcar adds {(DECIMATION - 1) * SAMPLE_CLOCKS / 2:.0f} clocks of group delay"
    )
    print_corner_header()
    worst_pm = np.inf
    worst_gm = np.inf
    fc_range = []
    for vout in VOUT_CORNERS:
        for load in LOAD_CORNERS:
            for wait, dcr, fc, pm, gm, radius in corner_figures((KP, KI, KD, KF), vout, load):
                print_corner(vout, load, wait, dcr, fc, pm, gm, radius)
                worst_pm = min(worst_pm, pm)
                worst_gm = min(worst_gm, gm)
                fc_range.append(fc)
                if radius >= 1:
                    raise SystemExit("closed loop unstable")
    print(
        f"crossover {min(fc_range) / 1e3:.1f} to {max(fc_range) / 1e3:.1f} kHz, "
        f"worst phase margin {worst_pm:.1f} deg, worst gain margin {worst_gm:.1f} dB"
    )

    design_coef = lambda count, shift: (
        KP * 2**shift,
        KI * 2**shift,
        KD * 2 ** KD_SHIFT[shift],
        KF,
        DERIVATIVE_SPAN[shift],
    )
    for filters in (True, False):
        print(f"worst figures for each active count N with its gain shift, {filters_title(filters)}")
        print_counts(count_figures(design_coef, GAIN_SHIFT, filters), GAIN_SHIFT)

    registers = quantize()
    print("PidCoefDefault: " + ", ".join(f"{name} {code}" for name, code in registers.items()))
    c_num, c_den = pid_tf(KP, KI, KD, KF)
    c_num_q, c_den_q = pid_tf(*(registers[n] / 2 ** FORMATS[n] for n in ("kp", "ki", "kd", "kf")))
    error = response(c_num_q, c_den_q, OMEGA) / response(c_num, c_den, OMEGA)
    print(
        "quantization error of C: "
        f"{np.max(np.abs(20 * np.log10(np.abs(error)))):.4f} dB, "
        f"{np.max(np.abs(np.degrees(np.angle(error)))):.4f} deg"
    )
    return 0


if __name__ == "__main__":
    sys.exit(main())
