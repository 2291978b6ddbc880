#!/usr/bin/env python3
"""Check the dumped decimator streams against a boxcar filter and its theory."""

import sys
from pathlib import Path

import numpy as np
from scipy import signal

SAMPLE_RATE = 24e6
TAPS = 4
TOLERANCE = 1e-9


class CheckError(Exception):
    pass


def read_stream(path):
    """Return the stream as segments, a new one wherever the index restarts at 1."""
    if not path.is_file():
        raise CheckError(f"{path} is missing")
    segments = []
    expected_index = None
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        text = line.split("#", 1)[0].strip()
        if not text:
            continue
        fields = text.split()
        if len(fields) != 2:
            raise CheckError(f"{path}:{number}: expected 'index value', got {line!r}")
        try:
            index, value = int(fields[0]), int(fields[1])
        except ValueError:
            raise CheckError(f"{path}:{number}: not two integers: {line!r}") from None
        if index == 1:
            segments.append([])
        elif index != expected_index:
            raise CheckError(f"{path}:{number}: index {index} where {expected_index or 1} was due")
        segments[-1].append(value)
        expected_index = index + 1
    if not segments:
        raise CheckError(f"{path} holds no samples")
    return [np.array(segment, dtype=np.int64) for segment in segments]


def check_streams(raw_segments, dec_segments):
    if len(raw_segments) != len(dec_segments):
        # A reset before the fourth raw sample leaves a raw segment with no decimated one
        short = [len(segment) for segment in raw_segments if len(segment) < TAPS]
        if len(raw_segments) - len(dec_segments) != len(short):
            raise CheckError(f"{len(raw_segments)} raw segments but {len(dec_segments)} decimated")
        raw_segments = [segment for segment in raw_segments if len(segment) >= TAPS]

    boxcar = np.ones(TAPS)
    compared = 0
    for number, (raw, dec) in enumerate(zip(raw_segments, dec_segments), start=1):
        # Groups are counted from reset, so the first sum ends on raw sample 4
        filtered = signal.lfilter(boxcar, [1.0], raw.astype(float))
        expected = np.rint(filtered[TAPS - 1::TAPS]).astype(np.int64)
        if len(dec) not in (len(expected), len(expected) - 1):
            raise CheckError(
                f"segment {number}: {len(raw)} raw samples give {len(expected)} groups, "
                f"but {len(dec)} decimated samples were dumped")
        if len(dec) < len(expected):
            print(f"segment {number}: last group ended too close to the end of the run, "
                  "its decimated sample is not checked")
        wrong = np.nonzero(dec != expected[:len(dec)])[0]
        if wrong.size:
            first = wrong[0]
            raise CheckError(
                f"segment {number}: decimated sample {first + 1} is {dec[first]}, boxcar of raw "
                f"samples {TAPS * first + 1} to {TAPS * first + TAPS} is {expected[first]} "
                f"({wrong.size} wrong in all)")
        compared += len(dec)
    if compared == 0:
        raise CheckError("no decimated sample to compare")
    return compared


def check_response():
    frequencies = np.array([0.0, 1e6, 3e6, 4.5e6, 6e6, 9e6, 12e6])
    _, response = signal.freqz(np.ones(TAPS), [1.0], worN=frequencies, fs=SAMPLE_RATE)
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
        raise CheckError(f"boxcar response differs from theory by {worst:.3g}")

    _, nulls = signal.freqz(np.ones(TAPS), [1.0], worN=np.array([6e6, 12e6]), fs=SAMPLE_RATE)
    dc_gain = magnitude[0]
    print(f"DC gain {dc_gain:.9f}, |H(6 MHz)| {abs(nulls[0]):.3g}, |H(12 MHz)| {abs(nulls[1]):.3g}")
    if abs(dc_gain - TAPS) > TOLERANCE:
        raise CheckError(f"DC gain {dc_gain} is not {TAPS}")
    if np.any(np.abs(nulls) > TOLERANCE):
        raise CheckError("boxcar has no null at 6 MHz or 12 MHz")
    return worst


def main(argv):
    if len(argv) != 2:
        print("usage: check_decimator.py <dir with raw.txt and dec.txt>")
        return 2
    folder = Path(argv[1])
    try:
        raw_segments = read_stream(folder / "raw.txt")
        dec_segments = read_stream(folder / "dec.txt")
        compared = check_streams(raw_segments, dec_segments)
        raw_count = sum(len(segment) for segment in raw_segments)
        print(f"decimator: {compared} decimated samples from {raw_count} raw samples in "
              f"{len(raw_segments)} reset segments match the boxcar exactly")
        worst = check_response()
        print(f"boxcar response within {worst:.3g} of theory")
    except CheckError as error:
        print(f"check_decimator FAILED: {error}")
        return 1
    print("check_decimator PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
