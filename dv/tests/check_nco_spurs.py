#!/usr/bin/env python3
"""Spur check of NCO series: every spur of cos + j sin at least 84 dB below the tone.

A dump holds one or more series, each a line "series FREQ PHASE COUNT" and
then COUNT lines "COS SIN", the LO at the phases PHASE + m * FREQ (2^-32
cycle) for m from 0. A series whose phases repeat exactly within COUNT is
coherent and is taken with a rectangular window; any other with a Kaiser
window, whose main lobe around the tone is left out of the spur search.
"""

import argparse
import math
import sys

import numpy as np

LIMIT_DBC = -84.0
KAISER_BETA = 30.0
MIN_COUNT = 1024


def read_series(path):
    series = []
    with open(path) as f:
        lines = [line.split() for line in f if line.strip() and not line.startswith("#")]
    pos = 0
    while pos < len(lines):
        head = lines[pos]
        if len(head) != 4 or head[0] != "series":
            raise ValueError(f"{path}: expected 'series FREQ PHASE COUNT', found {' '.join(head)}")
        freq, phase, count = int(head[1]), int(head[2]), int(head[3])
        rows = lines[pos + 1 : pos + 1 + count]
        if len(rows) != count or any(len(r) != 2 for r in rows):
            raise ValueError(f"{path}: series FREQ {freq} is cut short")
        values = np.array(rows, dtype=np.int64)
        series.append((freq, phase, values[:, 0], values[:, 1]))
        pos += 1 + count
    return series


def spur_dbc(freq, cos, sin):
    """Worst spur against the tone in dB, and the bin of the tone."""
    count = len(cos)
    z = (cos + 1j * sin) / 32767.0
    coherent = (freq * count) % (1 << 32) == 0
    tone = freq / float(1 << 32) * count
    if coherent:
        window = np.ones(count)
        half = 0
    else:
        window = np.kaiser(count, KAISER_BETA)
        half = int(math.ceil(math.hypot(KAISER_BETA, math.pi) / math.pi)) + 2
    power = np.abs(np.fft.fft(z * window)) ** 2
    bins = np.arange(count)
    distance = np.abs((bins - tone + count / 2) % count - count / 2)
    lobe = distance <= half + 0.5
    tone_power = power[lobe].max()
    spur_power = power[~lobe].max()
    peak = int(np.argmax(power))
    return 10.0 * math.log10(max(spur_power, 1e-300) / tone_power), tone, lobe[peak]


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("dump", help="series dump")
    parser.add_argument("--limit", type=float, default=LIMIT_DBC, help="worst spur allowed, dBc")
    args = parser.parse_args()

    try:
        series = read_series(args.dump)
    except (OSError, ValueError) as error:
        print(f"check_nco_spurs: {error}")
        return 1
    if not series:
        print(f"check_nco_spurs: no series in {args.dump}")
        return 1

    failures = 0
    worst = (-math.inf, None)
    for freq, phase, cos, sin in series:
        if len(cos) < MIN_COUNT:
            print(f"check_nco_spurs: FREQ {freq}: {len(cos)} samples, at least {MIN_COUNT} needed")
            failures += 1
            continue
        if np.abs(cos).max() > 32767 or np.abs(sin).max() > 32767:
            print(f"check_nco_spurs: FREQ {freq}: a value outside +-32767")
            failures += 1
        level, tone, found = spur_dbc(freq, cos, sin)
        if not found:
            print(f"check_nco_spurs: FREQ {freq}: strongest line is not at the tone (bin {tone:.2f})")
            failures += 1
        if level > args.limit:
            print(f"check_nco_spurs: FREQ {freq} PHASE {phase}: spur at {level:.1f} dBc")
            failures += 1
        if level > worst[0]:
            worst = (level, freq)
    print(
        f"check_nco_spurs: {len(series)} series, worst spur {worst[0]:.1f} dBc at FREQ {worst[1]}, "
        f"limit {args.limit:.1f} dBc, {failures} failures"
    )
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
