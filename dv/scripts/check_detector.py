#!/usr/bin/env python3
"""Check a dumped detector stream against the moving-average difference filter and its theory."""

import sys
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np
from scipy import signal

SAMPLE_RATE = 24e6
RIPPLE = 6e6
D_MIN = -(1 << 12)
D_MAX = (1 << 12) - 1
X_MIN = -2048
X_MAX = 2047
TOLERANCE = 1e-9
ID_TAPS = 24
WELCH_LENGTH = 256
WELCH_TOLERANCE = 0.05
RESPONSE_SAMPLES = 4 * WELCH_LENGTH


class CheckError(Exception):
    pass


@dataclass
class Segment:
    """Samples from one reset to the next, each with the settings of its strobe clock."""
    codes: list = field(default_factory=list)
    vrefs: list = field(default_factory=list)
    settings: list = field(default_factory=list)
    d: list = field(default_factory=list)
    filled: list = field(default_factory=list)


def difference_taps(window, delay):
    taps = np.zeros(window + delay)
    taps[:window] += 1.0
    taps[delay:delay + window] -= 1.0
    return taps


def theory_magnitude(window, delay, frequencies):
    """|1 - z^-D| times the boxcar |sin(M w / 2) / sin(w / 2)|, M at DC."""
    angle = np.pi * frequencies / SAMPLE_RATE
    with np.errstate(invalid="ignore", divide="ignore"):
        boxcar = np.abs(np.sin(window * angle) / np.sin(angle))
    boxcar[np.isclose(np.sin(angle), 0.0)] = window
    return 2.0 * np.abs(np.sin(delay * angle)) * boxcar


def filter_input(segment):
    """e minus the delayed reference plus its first-order lag, clamped, from reset."""
    lag = 0
    delay_line = [0] * 7
    inputs = np.zeros(len(segment.codes))
    for index, (code, vref, settings) in enumerate(zip(segment.codes, segment.vrefs,
                                                        segment.settings)):
        _, _, enable, shift, latency = settings
        delayed = vref if latency == 0 else delay_line[latency - 1]
        lag += ((delayed << 8) - lag) >> shift
        predicted = ((delayed << 8) - lag + 128) >> 8 if enable else 0
        inputs[index] = min(max(code - predicted, X_MIN), X_MAX)
        delay_line = [vref] + delay_line[:-1]
    return inputs


def read_dump(path):
    """Return the reset segments of one dump, each closed by its end line."""
    if not path.is_file():
        raise CheckError(f"{path} is missing")
    segments = []
    current = Segment()
    settings = None
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        text = line.split("#", 1)[0].strip()
        if not text:
            continue
        fields = text.split()
        try:
            if fields[0] == "settings" and len(fields) == 6:
                settings = tuple(int(value) for value in fields[1:])
                continue
            if fields[0] == "end" and len(fields) == 2:
                segments.append(current)
                current = Segment()
                settings = None
                continue
            if len(fields) != 6:
                raise ValueError
            index, code, vref, d, filled, _ = (int(value) for value in fields)
        except ValueError:
            raise CheckError(f"{path}:{number}: cannot read {line!r}") from None
        if settings is None:
            raise CheckError(f"{path}:{number}: sample before a settings line")
        if index != len(current.codes) + 1:
            raise CheckError(f"{path}:{number}: index {index} where {len(current.codes) + 1} "
                             f"was due")
        current.codes.append(code)
        current.vrefs.append(vref)
        current.settings.append(settings)
        current.d.append(d)
        current.filled.append(filled)
    if current.codes:
        raise CheckError(f"{path}: samples after the last end line")
    if not segments:
        raise CheckError(f"{path} holds no segment")
    return segments


def restart_runs(segment):
    """Index ranges between restarts, a restart being a change of M or D."""
    runs = []
    begin = 0
    for index in range(1, len(segment.settings) + 1):
        if index == len(segment.settings) or segment.settings[index][:2] != segment.settings[begin][:2]:
            runs.append((begin, index))
            begin = index
    return runs


def check_segments(segments):
    """Compare every d with lfilter, return the filter inputs and outputs by M and D."""
    records = {}
    compared = 0
    for number, segment in enumerate(segments, start=1):
        if not segment.codes:
            continue
        inputs = filter_input(segment)
        seen = np.array(segment.d, dtype=np.int64)
        filled = np.array(segment.filled, dtype=np.int64)
        for begin, end in restart_runs(segment):
            window, delay = segment.settings[begin][:2]
            span = window + delay
            run_inputs = inputs[begin:end]
            run_seen = seen[begin:end]

            # The first M + D samples after a restart are fill samples and report 0
            due = np.arange(1, end - begin + 1) > span
            wrong = np.nonzero(filled[begin:end] != due)[0]
            if wrong.size:
                raise CheckError(f"segment {number}, sample {begin + wrong[0] + 1}: filled is "
                                 f"{filled[begin + wrong[0]]}, M + D = {span}")
            expected = np.clip(np.rint(signal.lfilter(difference_taps(window, delay), [1.0],
                                                      run_inputs)), D_MIN, D_MAX)
            expected = np.where(due, expected, 0).astype(np.int64)
            wrong = np.nonzero(run_seen != expected)[0]
            if wrong.size:
                first = wrong[0]
                raise CheckError(f"segment {number}, sample {begin + first + 1} (M {window}, "
                                 f"D {delay}): d is {run_seen[first]}, lfilter gives "
                                 f"{expected[first]} ({wrong.size} wrong in all)")
            compared += int(due.sum())
            records.setdefault((window, delay), []).append((run_inputs, run_seen, due))
    if compared == 0:
        raise CheckError("no filled d to compare")
    return records, compared


def identify_taps(inputs, outputs, usable):
    """Least-squares FIR of ID_TAPS taps from the recording, on unsaturated filled samples."""
    rows, values = [], []
    for index in np.nonzero(usable)[0]:
        if index + 1 < ID_TAPS:
            continue
        rows.append(inputs[index + 1 - ID_TAPS:index + 1][::-1])
        values.append(outputs[index])
    if not rows:
        return None, 0
    rows = np.array(rows)
    rank = np.linalg.matrix_rank(rows)
    if rank < ID_TAPS:
        raise CheckError(f"the recording excites only {rank} of {ID_TAPS} taps")
    taps, _, _, _ = np.linalg.lstsq(rows, np.array(values, dtype=float), rcond=None)
    return taps, len(values)


def welch_response(inputs, outputs, frequencies):
    """Transfer magnitude |Pxy / Pxx| estimated from the recording alone."""
    _, pxx = signal.welch(inputs, fs=SAMPLE_RATE, nperseg=WELCH_LENGTH, detrend=False)
    bins, pxy = signal.csd(inputs, outputs, fs=SAMPLE_RATE, nperseg=WELCH_LENGTH, detrend=False)
    magnitude = np.abs(pxy / pxx)
    return np.interp(frequencies, bins, magnitude)


def check_response(window, delay, pieces):
    # Stitch the pieces with a gap of zeros, so no window spans two of them
    gap = np.zeros(ID_TAPS)
    inputs = np.concatenate([np.concatenate([piece[0], gap]) for piece in pieces])
    outputs = np.concatenate([np.concatenate([piece[1], gap]) for piece in pieces]).astype(float)
    usable = np.concatenate([np.concatenate([piece[2] & (piece[1] > D_MIN) & (piece[1] < D_MAX),
                                             np.zeros(ID_TAPS, dtype=bool)]) for piece in pieces])
    taps, rows = identify_taps(inputs, outputs, usable)
    if taps is None:
        raise CheckError(f"M {window}, D {delay}: too few samples to identify the taps")
    theory_taps = np.zeros(ID_TAPS)
    theory_taps[:window + delay] = difference_taps(window, delay)
    worst_tap = np.max(np.abs(taps - theory_taps))
    print(f"M {window}, D {delay}: identified taps " +
          " ".join(f"{tap:.6f}" for tap in taps[:window + delay + 2]) +
          f" ..., worst tap error {worst_tap:.3g} over {rows} samples")
    if worst_tap > TOLERANCE:
        raise CheckError(f"M {window}, D {delay}: identified taps are not the moving-average "
                         f"difference")

    frequencies = np.linspace(0.0, SAMPLE_RATE / 2, 33)
    _, response = signal.freqz(taps, [1.0], worN=frequencies, fs=SAMPLE_RATE)
    measured = np.abs(response)
    theory = theory_magnitude(window, delay, frequencies)
    worst = np.max(np.abs(measured - theory))
    if worst > TOLERANCE:
        raise CheckError(f"M {window}, D {delay}: freqz of the identified taps is off theory by "
                         f"{worst:.3g}")

    # The estimate assumes a linear filter, so it starts after the last clamped d of a piece
    welch_inputs, welch_outputs = [], []
    for piece_inputs, piece_outputs, due in pieces:
        clamped = np.nonzero(due & ((piece_outputs <= D_MIN) | (piece_outputs >= D_MAX)))[0]
        start = clamped[-1] + ID_TAPS if clamped.size else 0
        keep = due.copy()
        keep[:start] = False
        if keep.sum() >= WELCH_LENGTH:
            welch_inputs.append(piece_inputs[keep])
            welch_outputs.append(piece_outputs[keep])
    if sum(len(part) for part in welch_inputs) < RESPONSE_SAMPLES:
        raise CheckError(f"M {window}, D {delay}: fewer than {RESPONSE_SAMPLES} unclamped samples "
                         f"for the Welch estimate")
    estimate = welch_response(np.concatenate(welch_inputs),
                              np.concatenate(welch_outputs).astype(float), frequencies)
    peak = np.max(theory)
    worst_welch = np.max(np.abs(estimate - theory)) / peak
    print("  f (MHz)   |H| identified   |H| Welch   |H| theory")
    for frequency, seen, rough, expected in zip(frequencies[::4], measured[::4], estimate[::4],
                                                theory[::4]):
        print(f"  {frequency / 1e6:7.3f}  {seen:14.9f}  {rough:10.4f}  {expected:11.6f}")
    print(f"  Welch estimate within {worst_welch:.3g} of the peak gain {peak:.3f}")
    if worst_welch > WELCH_TOLERANCE:
        raise CheckError(f"M {window}, D {delay}: Welch estimate off theory by "
                         f"{worst_welch:.3g} of the peak gain")

    # The default window nulls the eight-phase ripple and its harmonic
    if window % 4 == 0:
        nulls = measured[np.isin(frequencies, [RIPPLE, 2 * RIPPLE])]
        rough = estimate[np.isin(frequencies, [RIPPLE, 2 * RIPPLE])]
        print(f"  |H(6 MHz)| {nulls[0]:.3g} (Welch {rough[0]:.3g}), "
              f"|H(12 MHz)| {nulls[1]:.3g} (Welch {rough[1]:.3g})")
        if np.any(nulls > TOLERANCE) or np.any(rough > WELCH_TOLERANCE * peak):
            raise CheckError(f"M {window}: no null at 6 MHz or 12 MHz")
    if abs(measured[0]) > TOLERANCE:
        raise CheckError(f"M {window}, D {delay}: DC gain {measured[0]:.3g} is not 0")


def main(argv):
    if len(argv) != 2:
        print("usage: check_detector.py <dir with det.txt>")
        return 2
    try:
        segments = read_dump(Path(argv[1]) / "det.txt")
        records, compared = check_segments(segments)
        print(f"detector: {compared} filled d values in {len(segments)} reset segments match "
              f"lfilter exactly")
        measured = 0
        for (window, delay), pieces in sorted(records.items()):
            if sum(int(piece[2].sum()) for piece in pieces) >= RESPONSE_SAMPLES:
                check_response(window, delay, pieces)
                measured += 1
            else:
                print(f"M {window}, D {delay}: compared sample by sample only, fewer than "
                      f"{RESPONSE_SAMPLES} filled samples for the response")
        if measured == 0:
            raise CheckError(f"no setting has {RESPONSE_SAMPLES} filled samples to measure the "
                             f"response from")
    except CheckError as error:
        print(f"check_detector FAILED: {error}")
        return 1
    print("check_detector PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
