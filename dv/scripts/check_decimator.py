#!/usr/bin/env python3
"""Check the dumped decimator streams against a boxcar filter and its theory."""

import sys
from dataclasses import dataclass
from pathlib import Path

import numpy as np
from scipy import signal

SAMPLE_RATE = 24e6
TAPS = 4
TOLERANCE = 1e-9


class CheckError(Exception):
    pass


@dataclass
class Segment:
    values: np.ndarray
    clocks: np.ndarray
    end: int


def read_stream(path):
    """Return the reset segments of one dump, each closed by its end line."""
    if not path.is_file():
        raise CheckError(f"{path} is missing")
    segments = []
    values, clocks = [], []
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        text = line.split("#", 1)[0].strip()
        if not text:
            continue
        fields = text.split()
        try:
            if fields[0] == "end" and len(fields) == 2:
                segments.append(Segment(np.array(values, dtype=np.int64),
                                        np.array(clocks, dtype=np.int64), int(fields[1])))
                values, clocks = [], []
                continue
            if len(fields) != 3:
                raise ValueError
            index, value, clock = (int(field) for field in fields)
        except ValueError:
            raise CheckError(f"{path}:{number}: expected 'index value clock' or 'end clock', "
                             f"got {line!r}") from None
        if index != len(values) + 1:
            raise CheckError(f"{path}:{number}: index {index} where {len(values) + 1} was due")
        if clocks and clock <= clocks[-1]:
            raise CheckError(f"{path}:{number}: clock {clock} does not follow {clocks[-1]}")
        values.append(value)
        clocks.append(clock)
    if values:
        raise CheckError(f"{path}: {len(values)} samples after the last end line")
    if not segments:
        raise CheckError(f"{path} holds no segment")
    return segments


def check_streams(raw_segments, dec_segments):
    """Compare every group with lfilter, return the (raw window, x) pairs compared."""
    if len(raw_segments) != len(dec_segments):
        raise CheckError(f"{len(raw_segments)} raw segments but {len(dec_segments)} decimated")

    boxcar = np.ones(TAPS)
    windows, sums = [], []
    for number, (raw, dec) in enumerate(zip(raw_segments, dec_segments), start=1):
        if raw.end != dec.end:
            raise CheckError(f"segment {number}: raw ends at clock {raw.end}, decimated at {dec.end}")

        # Groups are counted from reset, so the first sum ends on raw sample 4
        filtered = signal.lfilter(boxcar, [1.0], raw.values.astype(float))
        expected = np.rint(filtered[TAPS - 1::TAPS]).astype(np.int64)
        last_clocks = raw.clocks[TAPS - 1::TAPS]
        groups = len(expected)

        # x is due one clock after its last raw sample, so only a group whose last
        # sample came in the final clock before a reset or the end can lack it
        if len(dec.values) == groups - 1 and last_clocks[-1] + 1 >= raw.end:
            print(f"segment {number}: last group ended in clock {last_clocks[-1]}, cut at clock "
                  f"{raw.end}, its decimated sample was never due")
            expected, last_clocks = expected[:-1], last_clocks[:-1]
        elif len(dec.values) != groups:
            raise CheckError(f"segment {number}: {len(raw.values)} raw samples give {groups} groups, "
                             f"but {len(dec.values)} decimated samples were dumped")

        wrong = np.nonzero(dec.values != expected)[0]
        if wrong.size:
            first = wrong[0]
            raise CheckError(
                f"segment {number}: decimated sample {first + 1} is {dec.values[first]}, boxcar of "
                f"raw samples {TAPS * first + 1} to {TAPS * first + TAPS} is {expected[first]} "
                f"({wrong.size} wrong in all)")
        late = np.nonzero(dec.clocks != last_clocks + 1)[0]
        if late.size:
            first = late[0]
            raise CheckError(
                f"segment {number}: decimated sample {first + 1} in clock {dec.clocks[first]}, "
                f"its last raw sample in clock {last_clocks[first]}")

        for group in range(len(expected)):
            window = raw.values[TAPS * group:TAPS * group + TAPS]
            windows.append(window[::-1])
            sums.append(dec.values[group])
    if not sums:
        raise CheckError("no decimated sample to compare")
    return np.array(windows, dtype=float), np.array(sums, dtype=float)


def identify_taps(windows, sums):
    """Least-squares taps h with x[n] = sum over k of h[k] raw[4n + 3 - k]."""
    rank = np.linalg.matrix_rank(windows)
    if rank < TAPS:
        raise CheckError(f"the raw samples excite only {rank} of {TAPS} taps")
    taps, _, _, _ = np.linalg.lstsq(windows, sums, rcond=None)
    residual = np.max(np.abs(windows @ taps - sums))
    print("identified taps " + " ".join(f"{tap:.12f}" for tap in taps) +
          f", worst residual {residual:.3g} over {len(sums)} groups")
    if np.max(np.abs(taps - 1.0)) > TOLERANCE:
        raise CheckError("identified taps are not [1, 1, 1, 1]")
    return taps


def check_response(taps):
    frequencies = np.array([0.0, 1e6, 3e6, 4.5e6, 6e6, 9e6, 12e6])
    _, response = signal.freqz(taps, [1.0], worN=frequencies, fs=SAMPLE_RATE)
    magnitude = np.abs(response)

    # |sin(4 pi f / fs) / sin(pi f / fs)|, 4 at DC
    with np.errstate(invalid="ignore", divide="ignore"):
        angle = np.pi * frequencies / SAMPLE_RATE
        theory = np.abs(np.sin(TAPS * angle) / np.sin(angle))
    theory[frequencies == 0.0] = TAPS

    print("  f (MHz)    |H| freqz     |H| theory")
    for frequency, seen, expected in zip(frequencies, magnitude, theory):
        print(f"  {frequency / 1e6:7.3f}  {seen:12.9f}  {expected:12.9f}")
    worst = np.max(np.abs(magnitude - theory))
    if worst > TOLERANCE:
        raise CheckError(f"response of the identified taps differs from theory by {worst:.3g}")

    nulls = magnitude[np.isin(frequencies, [6e6, 12e6])]
    print(f"DC gain {magnitude[0]:.9f}, |H(6 MHz)| {nulls[0]:.3g}, |H(12 MHz)| {nulls[1]:.3g}")
    if abs(magnitude[0] - TAPS) > TOLERANCE:
        raise CheckError(f"DC gain {magnitude[0]} is not {TAPS}")
    if np.any(nulls > TOLERANCE):
        raise CheckError("no null at 6 MHz or 12 MHz")
    return worst


def main(argv):
    if len(argv) != 2:
        print("usage: check_decimator.py <dir with raw.txt and dec.txt>")
        return 2
    folder = Path(argv[1])
    try:
        raw_segments = read_stream(folder / "raw.txt")
        dec_segments = read_stream(folder / "dec.txt")
        windows, sums = check_streams(raw_segments, dec_segments)
        raw_count = sum(len(segment.values) for segment in raw_segments)
        print(f"decimator: {len(sums)} decimated samples from {raw_count} raw samples in "
              f"{len(raw_segments)} reset segments match lfilter exactly")
        worst = check_response(identify_taps(windows, sums))
        print(f"response of the identified taps within {worst:.3g} of theory")
    except CheckError as error:
        print(f"check_decimator FAILED: {error}")
        return 1
    print("check_decimator PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
