#!/usr/bin/env python3
"""Detection and noise-only threshold crossings against the history rail width.

Each rail is quantized with the noise at the same fraction of full scale
(4 LSB rms at 6 bits). Detection is a found window whose peak lies within
one sample of the burst, at Es/N0 3 dB with a random fractional delay,
phase and a frequency offset up to 2% of the symbol rate. The noise-only
column counts positions with S / (8 E) above the Beta(K, 7K) point for
1e-3, so that a change in the law shows with a modest number of trials.
"""

import argparse
import math

import numpy as np
from scipy.stats import beta

import gen_acq as acq


def rrc_fast(t, alpha):
    t = np.asarray(t, dtype=float)
    out = np.empty_like(t)
    zero = np.abs(t) < 1e-9
    edge = np.abs(np.abs(4 * alpha * t) - 1) < 1e-9
    rest = ~(zero | edge)
    out[zero] = 1 - alpha + 4 * alpha / np.pi
    out[edge] = (alpha / np.sqrt(2)) * ((1 + 2 / np.pi) * np.sin(np.pi / (4 * alpha))
                                        + (1 - 2 / np.pi) * np.cos(np.pi / (4 * alpha)))
    x = t[rest]
    out[rest] = ((np.sin(np.pi * x * (1 - alpha)) + 4 * alpha * x * np.cos(np.pi * x * (1 + alpha)))
                 / (np.pi * x * (1 - (4 * alpha * x) ** 2)))
    return out


def received(rng, length, preamble_length, start, esn0_db, freq):
    n = np.arange(length + acq.MF_TAPS)
    x = rng.standard_normal(len(n)) + 1j * rng.standard_normal(len(n))
    if preamble_length:
        symbols = 1.0 - 2.0 * rng.integers(0, 2, preamble_length + 16)
        amplitude = math.sqrt(10 ** (esn0_db / 10) * 2)
        t = (n[None, :] - start - 2 * np.arange(len(symbols))[:, None]) / 2.0
        wave = (symbols[:, None] * rrc_fast(t, acq.ROLLOFF) / np.sqrt(2)).sum(axis=0)
        x = x + amplitude * wave * np.exp(1j * (2 * np.pi * freq * (n - start) + rng.uniform(0, 2 * np.pi)))
        signs = symbols[:preamble_length]
    else:
        signs = 1.0 - 2.0 * rng.integers(0, 2, 256)
    y = np.convolve(x, acq.MF)[acq.MF_TAPS // 2:acq.MF_TAPS // 2 + length]
    return y, signs


def quantize(y, width):
    if width is None:
        return y
    top = (1 << (width - 1)) - 1
    scale = 4.0 * 2.0 ** (width - 6)
    rail = lambda v: np.clip(np.round(v * scale), -top, top)
    return rail(y.real) + 1j * rail(y.imag)


def metrics(hist, signs, segments, candidates):
    length = 8 * segments
    index = candidates[:, None] + 2 * np.arange(length)[None, :]
    taps = hist[index]
    corr = (taps * signs[:length]).reshape(len(candidates), segments, 8).sum(axis=2)
    power = (np.abs(corr) ** 2).sum(axis=1)
    energy = (np.abs(taps) ** 2).sum(axis=1)
    return power, energy


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--trials", type=int, default=1000)
    parser.add_argument("--seed", type=int, default=3)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    widths = [None, 8, 6, 5, 4]
    print("%-6s %-5s %-9s %-12s" % ("width", "L", "detected", "P(>eta 1e-3)"))
    for preamble_length in (32, 64, 128):
        segments = preamble_length // 8
        eta = acq.ETA[segments]
        eta_loose = beta.isf(1e-3, segments, 7 * segments)
        detected = {w: 0 for w in widths}
        loose = {w: 0 for w in widths}
        noise_positions = 0
        for _ in range(args.trials):
            start = 40 + rng.uniform(0, 16)
            freq = rng.uniform(-0.01, 0.01)
            y, signs = received(rng, 2 * preamble_length + 120, preamble_length, start, 3.0, freq)
            noise, noise_signs = received(rng, 2 * preamble_length + 120, 0, 0, 0, 0)
            candidates = np.arange(32, 64)
            noise_positions += len(candidates)
            for w in widths:
                power, energy = metrics(quantize(y, w), signs, segments, candidates)
                thresh = eta / 65536.0 * 8 * energy
                passed = power >= thresh
                if passed.any():
                    best = np.argmax(np.where(passed, power, -1))
                    if abs(candidates[best] - start) <= 1.0:
                        detected[w] += 1
                power, energy = metrics(quantize(noise, w), noise_signs, segments, candidates)
                loose[w] += int((power >= eta_loose * 8 * energy).sum())
        for w in widths:
            print("%-6s %-5d %-9.4f %-12.2e" % ("float" if w is None else w, preamble_length,
                                              detected[w] / args.trials, loose[w] / noise_positions))


if __name__ == "__main__":
    main()
