#!/usr/bin/env python3
"""Closed-loop crossover and phase margin of top/loop_gain_* against the design model."""

import sys
from pathlib import Path

import numpy as np

import comp_design as design

# Tolerances of the measurement against the model with the phases' own slots.
# Against the design model the slots' own effect is added (see the compensator
# design notes).
CROSSOVER_TOLERANCE = 0.03
PHASE_MARGIN_TOLERANCE = 2.0
# Standard errors of the measured crossover and phase margin must stay within these
CROSSOVER_SE_MAX = 0.008
PHASE_MARGIN_SE_MAX = 0.5

HEADER = (
    "phases",
    "vref_code",
    "load_a",
    "dcr_ohm",
    "amplitude_lsb",
    "wait_mean",
    "wait_min",
    "wait_max",
    "strobes",
    "averaged_strobes",
)


def fail(message):
    print(f"check_loop_gain FAILED: {message}")
    sys.exit(1)


def read_result(path):
    if not path.is_file():
        fail(f"{path} is missing")
    values = {}
    points = []
    phases = {}
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        fields = line.split()
        try:
            if fields and fields[0] == "point" and len(fields) == 9:
                points.append([float(field) for field in fields[1:]])
            elif fields and fields[0] == "phase" and len(fields) == 4:
                phase, slot, wait = (int(field) for field in fields[1:])
                phases[phase] = (slot, wait)
            elif len(fields) == 2 and fields[0] in HEADER:
                values[fields[0]] = float(fields[1])
            else:
                raise ValueError
        except ValueError:
            fail(f"{path}:{number}: cannot parse {line!r}")
    missing = [name for name in HEADER if name not in values]
    if missing:
        fail(f"{path} lacks {', '.join(missing)}")
    if len(points) < 3:
        fail(f"{path} has {len(points)} points")
    if sorted(phases) != list(range(int(values["phases"]))):
        fail(f"{path} lists the slot and wait of phases {sorted(phases)}")
    for slot, wait in phases.values():
        if not design.LATCH_WAIT_BEST <= wait <= design.LATCH_WAIT_WORST or not 0 <= slot < 8:
            fail(f"{path}: slot {slot} and wait {wait} clocks outside the DPWM timing")
    return values, sorted(points), [phases[k] for k in sorted(phases)]


def package_coef(count):
    """Reset coefficients scaled by the gain shift of the count, saturating at 65535."""
    registers = design.quantize()
    shift = design.GAIN_SHIFT[count]
    codes = [min(registers[name] << shift, 2**16 - 1) for name in ("kp", "ki", "kd")] + [registers["kf"]]
    return [code / 2 ** design.FORMATS[name] for code, name in zip(codes, ("kp", "ki", "kd", "kf"))]


def model_loop(count, vout, wait, dcr, filters, omega):
    # The testbench load is a current source, which adds no damping, so the
    # plant is the one of no load at the same output voltage
    c_num, c_den = design.controller_tf(package_coef(count), count, filters)
    p_num, p_den = design.plant_tf(vout, 0.0, wait, count, dcr)
    return design.response(c_num, c_den, omega) * design.response(p_num, p_den, omega)


def harmonic_loop(count, vout, dcr, slots, filters, freq):
    """Loop gain seen at the injection with each phase's own slot and wait.

    Phase k latches the strobe of slot s_k and takes it after w_k clocks, so
    the modulator is periodic in the carrier cycle and couples f with
    f + m x 750 kHz. With P_w the design plant at wait w and H the controller
    with the DPWM filter of the count, which acts at the strobe rate ahead of
    the latches, the decimated error at f_m = f + m x 750 kHz obeys
    X_m + sum_n M_mn X_n = D_m with
    M_mn = (1/N) sum_k P_wk(f_m) H(f_n) exp(-2 pi i (m - n) s_k / 8),
    and the injection alone at f gives T = D_0 / X_0 - 1.
    """
    slots_per_cycle = design.CARRIER_CLOCKS // design.UPDATE_CLOCKS
    c_num, c_den = design.controller_tf(package_coef(count), count, filters)
    plants = {wait: design.plant_tf(vout, 0.0, wait, count, dcr) for _, wait in slots}
    index = np.arange(slots_per_cycle)
    loop = []
    for f in freq:
        omega = 2 * np.pi * (f + index / (slots_per_cycle * design.T_UPDATE)) * design.T_UPDATE
        controller = design.response(c_num, c_den, omega)
        coupling = np.zeros((slots_per_cycle, slots_per_cycle), complex)
        for slot, wait in slots:
            plant = design.response(*plants[wait], omega)
            shift = np.exp(-2j * np.pi * np.subtract.outer(index, index) * slot / slots_per_cycle)
            coupling += plant[:, None] * shift * controller[None, :] / count
        drive = np.zeros(slots_per_cycle, complex)
        drive[0] = 1.0
        error = np.linalg.solve(np.eye(slots_per_cycle) + coupling, drive)
        loop.append(1 / error[0] - 1)
    return np.array(loop)


def crossing(freq, loop):
    """Crossover and phase margin interpolated between the points, linear in log f."""
    mag = np.log(np.abs(loop))
    phase = np.degrees(np.unwrap(np.angle(loop)))
    below = np.nonzero((mag[:-1] >= 0) & (mag[1:] < 0))[0]
    if len(below) != 1:
        return None, None, None
    k = below[0]
    share = mag[k] / (mag[k] - mag[k + 1])
    log_f = np.log(freq[k]) + share * (np.log(freq[k + 1]) - np.log(freq[k]))
    margin = 180 + phase[k] + share * (phase[k + 1] - phase[k])
    margin = (margin + 180) % 360 - 180
    return np.exp(log_f), margin, k


def figures(label, fc, pm):
    if fc is None:
        print(f"{label}: no single crossover")
    else:
        print(f"{label}: crossover {fc / 1e3:.2f} kHz, phase margin {pm:.2f} deg")


def compare(problems, label, fc, pm, fc_expected, pm_expected, fc_tolerance, pm_tolerance):
    if fc_expected is None:
        problems.append(f"{label} has no single crossover")
        return
    print(
        f"against the {label}: crossover {100 * (fc / fc_expected - 1):+.2f} % "
        f"(tolerance {100 * fc_tolerance:.1f} %), phase margin {pm - pm_expected:+.2f} deg "
        f"(tolerance {pm_tolerance:.2f} deg)"
    )
    if abs(fc / fc_expected - 1) > fc_tolerance:
        problems.append(f"crossover {fc / 1e3:.2f} kHz, {label} {fc_expected / 1e3:.2f} kHz")
    if abs(pm - pm_expected) > pm_tolerance:
        problems.append(f"phase margin {pm:.2f} deg, {label} {pm_expected:.2f} deg")


def crossing_errors(freq, loop, mag_se, phase_se, k):
    """Standard errors of the interpolated crossover (relative) and phase margin (degrees)."""
    mag = np.log(np.abs(loop[k : k + 2]))
    phase = np.degrees(np.unwrap(np.angle(loop[k : k + 2])))
    span = np.log(freq[k + 1] / freq[k])
    share = mag[0] / (mag[0] - mag[1])
    share_se = np.hypot(mag[1] * mag_se[k], mag[0] * mag_se[k + 1]) / (mag[0] - mag[1]) ** 2
    crossover_se = span * share_se
    margin_se = np.sqrt(
        ((1 - share) * phase_se[k]) ** 2 + (share * phase_se[k + 1]) ** 2 + ((phase[1] - phase[0]) * share_se) ** 2
    )
    return crossover_se, margin_se


def main():
    if len(sys.argv) != 2:
        print("usage: check_loop_gain.py OUTDIR")
        return 2
    values, points, slots = read_result(Path(sys.argv[1]) / "loop_gain.txt")
    count = int(values["phases"])
    vout = values["vref_code"] * design.ADC_LSB_VOLTS
    wait = values["wait_mean"]
    dcr = values["dcr_ohm"]
    points = np.array(points)
    freq = points[:, 0]
    measured = points[:, 1] + 1j * points[:, 2]
    omega = 2 * np.pi * freq * design.T_UPDATE
    problems = []

    print(
        f"{count} phases, {vout:.3f} V, {values['load_a']:.1f} A, DCR {dcr * 1e3:.2f} mOhm, "
        f"perturbation {values['amplitude_lsb']:.1f} LSB, latch wait {wait:.1f} clocks "
        f"({values['wait_min']:.0f} to {values['wait_max']:.0f})"
    )
    print("slot and wait of each phase: " + ", ".join(f"{slot}/{wait}" for slot, wait in slots))

    # Every strobe of the sweep goes through the pair average at four phases, and none at the others
    strobes = int(values["strobes"])
    averaged = int(values["averaged_strobes"])
    expected = strobes if count in design.PAIR_AVERAGE_COUNTS else 0
    print(f"pair average model: {averaged} of {strobes} strobes of the sweep averaged")
    if strobes == 0 or averaged != expected:
        fail(f"{averaged} of {strobes} strobes averaged at {count} phases, expected {expected}")

    # Loop gain at the points
    model = model_loop(count, vout, wait, dcr, True, omega)
    harmonic = harmonic_loop(count, vout, dcr, slots, True, freq)
    print(
        f"{'f kHz':>8} {'|T| dB':>8} {'se dB':>6} {'phase':>8} {'se deg':>6} "
        f"{'LTI dB':>8} {'LTI deg':>8} {'slot dB':>8} {'slot deg':>8}"
    )
    for row, value, lti, slotted in zip(points, measured, model, harmonic):
        f, mag_se, phase_se = row[0], row[3], row[4]
        print(
            f"{f / 1e3:8.2f} {20 * np.log10(abs(value)):8.3f} {20 * np.log10(1 + mag_se):6.3f} "
            f"{np.degrees(np.angle(value)):8.2f} {phase_se:6.2f} "
            f"{20 * np.log10(abs(lti)):8.3f} {np.degrees(np.angle(lti)):8.2f} "
            f"{20 * np.log10(abs(slotted)):8.3f} {np.degrees(np.angle(slotted)):8.2f}"
        )

    # Crossover and phase margin
    fc, pm, k = crossing(freq, measured)
    if fc is None:
        fail("the measured loop gain does not cross 1 exactly once within the sweep")
    fc_se, pm_se = crossing_errors(freq, measured, points[:, 3], points[:, 4], k)
    print(f"standard error of the measured crossover {100 * fc_se:.2f} %, of the phase margin {pm_se:.2f} deg")
    if fc_se > CROSSOVER_SE_MAX or pm_se > PHASE_MARGIN_SE_MAX:
        problems.append(
            f"measurement too noisy (standard errors {100 * fc_se:.2f} % and {pm_se:.2f} deg, "
            f"limits {100 * CROSSOVER_SE_MAX:.1f} % and {PHASE_MARGIN_SE_MAX:.1f} deg)"
        )
    for filters in (True, False):
        if design.dpwm_filter_tf(count) is None and not filters:
            continue
        fc_lti, pm_lti, gm_lti = design.margins(
            model_loop(count, vout, wait, dcr, filters, design.OMEGA), design.FREQ
        )
        label = f"design model{', DPWM filter bypassed' if not filters else ''}"
        figures(label, fc_lti, pm_lti)
        if filters:
            fc_design, pm_design = fc_lti, pm_lti
    dense = np.geomspace(0.7 * fc_design, 1.4 * fc_design, 300)
    fc_slotted, pm_slotted, _ = crossing(dense, harmonic_loop(count, vout, dcr, slots, True, dense))
    figures("model with the phase slots", fc_slotted, pm_slotted)
    figures("design model interpolated between the points", *crossing(freq, model)[:2])
    figures("measured", fc, pm)

    if fc_slotted is None:
        fail("the model with the phase slots has no single crossover")
    compare(
        problems, "model with the phase slots", fc, pm, fc_slotted, pm_slotted,
        CROSSOVER_TOLERANCE, PHASE_MARGIN_TOLERANCE,
    )
    compare(
        problems, "design model", fc, pm, fc_design, pm_design,
        CROSSOVER_TOLERANCE + abs(fc_slotted / fc_design - 1),
        PHASE_MARGIN_TOLERANCE + abs(pm_slotted - pm_design),
    )
    if pm < design.PHASE_MARGIN_MIN:
        problems.append(f"phase margin {pm:.2f} deg below {design.PHASE_MARGIN_MIN:.0f} deg")
    for problem in problems:
        print(f"check_loop_gain FAILED: {problem}")
    if problems:
        return 1
    print("check_loop_gain PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
