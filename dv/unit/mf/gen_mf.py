#!/usr/bin/env python3
"""Stimulus and expected records for the matched-filter bench.

Expected outputs are a NumPy convolution with the reference model's
quantized coefficients, rounded half up by 2^13.
"""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "model"))
from cnrmodel import params  # noqa: E402
from cnrmodel.pulses import mf_coefficients  # noqa: E402

NUM = 32
FRAMES = 420
FIRST_FRAME = 0x00AB_CDEF_FF70
OUT_SHIFT = 13


def rolloff_code(carrier):
    return 3 if carrier >= 30 else (carrier // 2) % 3


def filter_stream(x, code):
    alpha = params.ROLLOFFS[min(code, 2)]
    taps = mf_coefficients(alpha).astype(np.int64)
    acc = np.convolve(x, taps)[:len(x)]
    return (acc + (1 << (OUT_SHIFT - 1))) >> OUT_SHIFT


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=5)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    os.makedirs(args.out, exist_ok=True)

    # even carriers have a sample every frame, odd carriers replay the same
    # samples at a lower rate, so each pair must give the same output stream
    samples = {}
    gaps = {}
    for pair in range(NUM // 2):
        count = FRAMES
        if pair == 0:
            xi = np.zeros(count, dtype=np.int64)
            xq = np.zeros(count, dtype=np.int64)
            xi[20] = 2047
            xi[60] = -2048
            xq[100] = 2047
        else:
            xi = rng.integers(-2048, 2048, size=count)
            xq = rng.integers(-2048, 2048, size=count)
        gap = rng.random(count) < 0.02
        xi[gap] = 0
        xq[gap] = 0
        samples[2 * pair] = (xi, xq)
        samples[2 * pair + 1] = (xi, xq)
        gaps[2 * pair] = gap
        gaps[2 * pair + 1] = gap
    rates = {c: 1.0 if c % 2 == 0 else 0.2 + 0.1 * ((c // 2) % 5) for c in range(NUM)}

    stim = []
    expect = []
    taken = {c: 0 for c in range(NUM)}
    frames_of = {c: [] for c in range(NUM)}
    outputs = {c: (filter_stream(samples[c][0], rolloff_code(c)), filter_stream(samples[c][1], rolloff_code(c)))
               for c in range(NUM)}
    for c in range(0, NUM, 2):
        assert np.array_equal(outputs[c][0], outputs[c + 1][0])
    for f in range(FRAMES):
        frame = FIRST_FRAME + f
        for c in range(NUM):
            n = taken[c]
            valid = n < FRAMES and rng.random() < rates[c]
            if valid:
                xi, xq = samples[c][0][n], samples[c][1][n]
                gap = int(gaps[c][n])
                frames_of[c].append(frame)
                taken[c] += 1
                if n >= params.MF_DELAY:
                    centre = frames_of[c][n - params.MF_DELAY]
                    centre_gap = int(gaps[c][n - params.MF_DELAY])
                else:
                    centre = (frame >> 16) << 16
                    centre_gap = 0
                yi, yq = int(outputs[c][0][n]), int(outputs[c][1][n])
            else:
                xi = xq = gap = 0
                centre, centre_gap, yi, yq = frame, 0, 0, 0
            stim.append((c, int(valid), gap, frame, n & 0xFFFF, int(xi), int(xq)))
            expect.append((c, int(valid), centre_gap, centre, n & 0xFFFF, yi, yq))

    with open(os.path.join(args.out, "mf_stim.txt"), "w") as out:
        for c, v, g, frame, n, xi, xq in stim:
            out.write(f"{c:02x} {v} {g} {frame:012x} {n:04x} {xi & 0xFFF:03x} {xq & 0xFFF:03x}\n")
    with open(os.path.join(args.out, "mf_expect.txt"), "w") as out:
        for c, v, g, frame, n, yi, yq in expect:
            out.write(f"{c:02x} {v} {g} {frame:012x} {n:04x} {yi & 0xFFFF:04x} {yq & 0xFFFF:04x}\n")
    with open(os.path.join(args.out, "mf_rolloff.txt"), "w") as out:
        word = 0
        for c in range(NUM):
            word |= rolloff_code(c) << (2 * c)
        out.write(f"{word:016x}\n")
    peak = max(int(np.max(np.abs(outputs[c][0]))) for c in range(NUM))
    print(f"mf: {len(stim)} records, largest output {peak}")


if __name__ == "__main__":
    main()
