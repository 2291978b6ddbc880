#!/usr/bin/env python3
"""Compare the measured compensator response with the floating-point design."""

import sys
from pathlib import Path

import numpy as np
from scipy import signal

sys.path.insert(0, str(Path(__file__).resolve().parent))
import comp_design  # noqa: E402

GAIN_LIMIT_DB = 0.1
PHASE_LIMIT_DEG = 1.0
BAND_LOW = 1e3
BAND_HIGH = 3e6
MAX_STEP = 10 ** 0.25 * 1.01


class CheckError(Exception):
    pass


def read_table(path):
    if not path.is_file():
        raise CheckError(f"{path} is missing")
    rows = []
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        text = line.split("#", 1)[0].strip()
        if not text:
            continue
        fields = text.split()
        if len(fields) != 4:
            raise CheckError(f"{path}:{number}: expected 'freq ampl gain phase', got {line!r}")
        try:
            rows.append([float(field) for field in fields])
        except ValueError:
            raise CheckError(f"{path}:{number}: not four numbers: {line!r}") from None
    if not rows:
        raise CheckError(f"{path} holds no points")
    return np.array(rows)


def check_band(freq):
    if np.any(np.diff(freq) <= 0):
        raise CheckError("frequencies are not rising")
    if freq[0] > BAND_LOW * 1.001 or freq[-1] < BAND_HIGH * 0.999:
        raise CheckError(f"points span {freq[0]:.0f} to {freq[-1]:.0f} Hz, short of 1 kHz to 3 MHz")
    widest = np.max(freq[1:] / freq[:-1])
    if widest > MAX_STEP:
        raise CheckError(f"a gap of {widest:.2f}x between points, more than four per decade")


def main(argv):
    if len(argv) != 2:
        print("usage: check_compensator.py <dir with freq_response.txt>")
        return 2
    try:
        table = read_table(Path(argv[1]) / "freq_response.txt")
        freq, _, gain_db, phase_deg = table.T
        check_band(freq)

        # Design C(z) in floating point
        num, den = comp_design.pid_tf(comp_design.KP, comp_design.KI, comp_design.KD, comp_design.KF)
        _, design = signal.freqz(num, den, worN=freq, fs=1 / comp_design.T_UPDATE)
        design_db = 20 * np.log10(np.abs(design))
        design_deg = np.degrees(np.angle(design))

        gain_error = gain_db - design_db
        phase_error = (phase_deg - design_deg + 180) % 360 - 180

        print(f"{'f (Hz)':>12} {'design dB':>10} {'design deg':>11} {'error dB':>9} {'error deg':>10}")
        for row in zip(freq, design_db, design_deg, gain_error, phase_error):
            print(f"{row[0]:12.1f} {row[1]:10.4f} {row[2]:11.4f} {row[3]:9.5f} {row[4]:10.5f}")
        worst_gain = np.max(np.abs(gain_error))
        worst_phase = np.max(np.abs(phase_error))
        print(f"worst error {worst_gain:.5f} dB and {worst_phase:.5f} deg over {len(freq)} points, "
              f"limits {GAIN_LIMIT_DB} dB and {PHASE_LIMIT_DEG} deg")

        misses = np.nonzero((np.abs(gain_error) > GAIN_LIMIT_DB) | (np.abs(phase_error) > PHASE_LIMIT_DEG))[0]
        if misses.size:
            raise CheckError(f"{misses.size} points outside the limits, first at {freq[misses[0]]:.1f} Hz")
    except CheckError as error:
        print(f"check_compensator FAILED: {error}")
        return 1
    print("check_compensator PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
