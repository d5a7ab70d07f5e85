#!/usr/bin/env python3
"""Stimulus and expected results for the acquisition unit bench.

The expected values come from a direct NumPy computation of the search
(segment correlations, S, E, the threshold test, peak, neighbours and
runner-up) on the quantized history, and from floating-point estimates.
The fraction is the parabola vertex mapped through one odd polynomial for all
roll-offs, fitted here to the reference model's composite pulses.
"""

import argparse
import functools
import math
import pathlib
import sys
from dataclasses import dataclass, field

import numpy as np
from scipy.stats import beta

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
from cnrmodel.pulses import composite_pulse  # noqa: E402

NUM_CARRIERS = 32
MAX_PREAMBLE = 128
HIST_W = 10
HIST_MAX = (1 << (HIST_W - 1)) - 1
SHIFT = 5
PFA = 3e-7
BC_LATENCY = 3
MF_TAPS = 17
ROLLOFF = 0.35
NOISE_RMS = 32.0          # input LSBs per rail, about 4 history LSBs after the filter
METRIC_MAX = (1 << 24) - 1   # descriptor metric fields saturate here
FULL_SCALE = 2047.0       # input full scale, the largest burst radius served


def eta_codes():
    codes = [0xFFFF] * (MAX_PREAMBLE // 8 + 1)
    for segments in range(4, MAX_PREAMBLE // 8 + 1):
        codes[segments] = min(0xFFFF, math.ceil(beta.isf(PFA, segments, 7 * segments) * 65536))
    return codes


ETA = eta_codes()


@functools.lru_cache(maxsize=None)
def frac_correction(rolloffs=(0.20, 0.25, 0.35)):
    """(c1, c3, c5) fitted to the vertex bias of every roll-off at once, offsets -0.5 .. 0.5 sample."""
    basis, target = [], []
    offset = np.linspace(-0.5, 0.5, 201)
    for alpha in rolloffs:
        times, response = composite_pulse(alpha)
        shape = lambda t: np.interp(t, times, response) ** 2
        before, centre, after = shape(-1 - offset), shape(-offset), shape(1 - offset)
        vertex = 0.5 * (before - after) / (before - 2 * centre + after)
        basis.append(np.stack([vertex, vertex ** 3, vertex ** 5], axis=-1))
        target.append(offset)
    coefficients, *_ = np.linalg.lstsq(np.concatenate(basis), np.concatenate(target), rcond=None)
    return tuple(float(c) for c in coefficients)


def corrected_frac(vertex):
    """Vertex in samples (|v| <= 0.5) to the fraction in 1/128 sample, unrounded, within +-64."""
    c1, c3, c5 = frac_correction()
    offset = vertex * (c1 + vertex ** 2 * (c3 + c5 * vertex ** 2))
    return float(np.clip(128.0 * offset, -64.0, 64.0))


def rrc(t, alpha):
    t = np.asarray(t, dtype=float)
    out = np.empty_like(t)
    for n, x in enumerate(t):
        if abs(x) < 1e-9:
            out[n] = 1.0 - alpha + 4.0 * alpha / np.pi
        elif abs(abs(4.0 * alpha * x) - 1.0) < 1e-9:
            out[n] = (alpha / np.sqrt(2.0)) * ((1 + 2 / np.pi) * np.sin(np.pi / (4 * alpha))
                                               + (1 - 2 / np.pi) * np.cos(np.pi / (4 * alpha)))
        else:
            out[n] = ((np.sin(np.pi * x * (1 - alpha)) + 4 * alpha * x * np.cos(np.pi * x * (1 + alpha)))
                      / (np.pi * x * (1 - (4 * alpha * x) ** 2)))
    return out


MF = rrc((np.arange(MF_TAPS) - MF_TAPS // 2) / 2.0, ROLLOFF)
MF /= np.sqrt(np.sum(MF ** 2))


@dataclass
class Burst:
    start: float              # matched-filter output sample of preamble symbol 0
    segments: int
    esn0_db: float
    freq: float               # cycles per sample
    phase: float = 0.0
    payload: int = 24         # QPSK symbols after the preamble

    @property
    def amplitude(self):
        """Constellation radius on the input scale."""
        return math.sqrt(10 ** (self.esn0_db / 10) * 2 * NOISE_RMS ** 2)

    @property
    def gain(self):
        """Q4.12 gain that brings this burst to unit radius, from its own amplitude."""
        return 2.0 ** 24 / (4.0 * self.amplitude)


@dataclass
class Window:
    start: int                # first candidate, carrier valid-sample index
    width: int                # symbols, 2 * width candidates
    segments: int
    qidx: int


@dataclass
class Carrier:
    preamble: np.ndarray
    samples: np.ndarray       # matched-filter output, complex integer
    windows: list = field(default_factory=list)


def mf_output(length, bursts, preamble, rng, noise=True):
    """Matched-filter output on the 16-bit scale (4 times the input scale)."""
    x = np.zeros(length + MF_TAPS, dtype=complex)
    if noise:
        x += NOISE_RMS * (rng.standard_normal(len(x)) + 1j * rng.standard_normal(len(x)))
    n = np.arange(len(x))
    for burst in bursts:
        amplitude = burst.amplitude
        length_sym = 8 * burst.segments
        symbols = np.concatenate([1.0 - 2.0 * preamble[:length_sym],
                                  rng.choice([1, -1], burst.payload) + 1j * rng.choice([1, -1], burst.payload)])
        centre_in = burst.start
        wave = np.zeros(len(x), dtype=complex)
        for k, symbol in enumerate(symbols):
            t = n - centre_in - 2 * k
            near = np.abs(t) < 24
            wave[near] += symbol * rrc(t[near] / 2.0, ROLLOFF) / np.sqrt(2.0)
        x += amplitude * wave * np.exp(1j * (2 * np.pi * burst.freq * (n - centre_in) + burst.phase))
    # centre-tap alignment, so the output index of a symbol is its input index
    y = 4.0 * np.convolve(x, MF)[MF_TAPS // 2:MF_TAPS // 2 + length]
    i = np.clip(np.round(y.real), -32768, 32767).astype(np.int64)
    q = np.clip(np.round(y.imag), -32768, 32767).astype(np.int64)
    return i + 1j * q


def quantize(values, shift):
    def rail(v):
        v = v.astype(np.int64)
        if shift:
            v = (v + (1 << (shift - 1))) >> shift
        return np.clip(v, -HIST_MAX, HIST_MAX)
    return rail(values.real) + 1j * rail(values.imag)


def search(carrier, window, shift):
    """Expected window result from the quantized history."""
    hist = quantize(carrier.samples, shift)
    signs = 1.0 - 2.0 * carrier.preamble
    length = 8 * window.segments
    count = 2 * window.width
    # candidates -1 .. count, the neighbours on both sides of the window included
    candidates = window.start - 1 + np.arange(count + 2)
    index = candidates[:, None] + 2 * np.arange(MAX_PREAMBLE)[None, :]
    taps = np.where(index >= 0, hist[np.clip(index, 0, None)], 0)
    corr = (taps[:, :length] * signs[:length]).reshape(count + 2, window.segments, 8).sum(axis=2)
    corr = np.round(corr.real).astype(np.int64) + 1j * np.round(corr.imag).astype(np.int64)
    power = (corr.real.astype(np.int64) ** 2 + corr.imag.astype(np.int64) ** 2).sum(axis=1)
    energy = (taps[:, :length].real.astype(np.int64) ** 2 + taps[:, :length].imag.astype(np.int64) ** 2).sum(axis=1)
    eta = ETA[window.segments]
    thresh = (eta * 8 * energy + 65535) // 65536
    passed = power >= thresh

    best = 1
    for j in range(2, count + 1):
        if (passed[j] and not passed[best]) or (passed[j] == passed[best] and power[j] > power[best]):
            best = j
    far = [power[j] for j in range(1, count + 1) if abs(j - best) > 2]
    runner = max(far) if far else 0
    after = power[best + 1]
    before = power[best - 1]

    peak = power[best]
    found = bool(passed[best])
    num = float(after - before)
    den = float(2 * peak - before - after)
    if num == 0:
        frac = 0.0
    elif den <= 0 or abs(num) >= den:
        frac = math.copysign(64.0, num)
    else:
        frac = corrected_frac(num / (2.0 * den))

    c = corr[best]
    rotation = np.sum(c[1:] * np.conj(c[:-1]))
    freq = np.angle(rotation) / (2 * np.pi * 16) * 65536.0

    excess = max(1, int(peak) - int(energy[best]))
    amplitude = math.sqrt(excess / (56.0 * window.segments)) * (1 << shift)
    gain = min(65535.0, 2.0 ** 24 / amplitude)

    return dict(found=found, index=best - 1, peak=min(int(peak), METRIC_MAX),
                thresh=min(int(thresh[best]), METRIC_MAX), runner=min(int(runner), METRIC_MAX),
                energy=int(energy[best]), before=int(before), after=int(after), frac=frac, freq=freq,
                gain=gain, passing=int(passed[1:count + 1].sum()))


class Scenario:
    """Per-clock records for every carrier, built from valid masks and windows."""

    def __init__(self, frames, rng):
        self.frames = frames
        self.rng = rng
        self.carriers = {}
        self.valid = {}

    def add(self, number, carrier, valid_mask):
        assert valid_mask.sum() == len(carrier.samples)
        self.carriers[number] = carrier
        self.valid[number] = valid_mask

    def records(self):
        """(clock lines, window end clocks) for this phase."""
        tags = {}
        ends = []
        for number, carrier in self.carriers.items():
            frames = np.nonzero(self.valid[number])[0]
            for window in carrier.windows:
                count = 2 * window.width
                for j in range(count):
                    sample = window.start + j + 2 * MAX_PREAMBLE - 1
                    tags[(int(frames[sample]), number)] = (j == 0, j == count - 1, window.segments, window.qidx, j)
                end_sample = window.start + count + 2 * MAX_PREAMBLE - 1
                ends.append((int(frames[end_sample]) * NUM_CARRIERS + number, number, window))
        lines = []
        position = {number: 0 for number in self.carriers}
        for frame in range(self.frames):
            for number in range(NUM_CARRIERS):
                if number in self.carriers and self.valid[number][frame]:
                    value = self.carriers[number].samples[position[number]]
                    position[number] += 1
                    i, q, valid = int(value.real), int(value.imag), 1
                else:
                    i, q, valid = 0, 0, 0
                tag = tags.get((frame, number))
                if tag is None:
                    lines.append("C 1 %d %d %d %d 0 0 0 0 0 0 0" % (number, valid, i & 0xFFFF, q & 0xFFFF))
                else:
                    first, last, segments, qidx, index = tag
                    lines.append("C 1 %d %d %d %d 1 1 %d %d %d %d %d" %
                                 (number, valid, i & 0xFFFF, q & 0xFFFF, first, last, segments, qidx, index))
        ends.sort(key=lambda item: item[0])
        return lines, ends


def preamble_lines(carriers):
    lines = []
    for number, carrier in carriers.items():
        bits = carrier.preamble
        for word in range(MAX_PREAMBLE // 32):
            value = sum(int(bits[32 * word + b]) << b for b in range(32))
            lines.append("P %d %d %08x" % (number, word, value))
    return lines


def random_preamble(rng):
    return rng.integers(0, 2, MAX_PREAMBLE)


def build_carrier(rng, length, windows, bursts, noise=True):
    preamble = random_preamble(rng)
    samples = mf_output(length, bursts, preamble, rng, noise)
    return Carrier(preamble, samples, windows)


def window_chain(rng, first, count, widths, segments_choice, qidx_start=0):
    windows = []
    start = first
    qidx = qidx_start
    for _ in range(count):
        width = int(rng.choice(widths))
        segments = int(rng.choice(segments_choice))
        windows.append(Window(start, width, segments, qidx % 16))
        start += 2 * width + int(rng.choice([0, 0, 3, 17]))
        qidx += 1
    return windows


def valid_mask(rng, frames, idle):
    return rng.random(frames) >= idle


def scenario_random(rng, idle, frames, with_bursts):
    scenario = Scenario(frames, rng)
    for number in range(NUM_CARRIERS):
        mask = valid_mask(rng, frames, idle)
        length = int(mask.sum())
        windows = window_chain(rng, int(rng.integers(0, 40)), 64, [1, 2, 4, 8, 16, 64], [4, 5, 8, 12, 16])
        windows = [w for w in windows if w.start + 2 * w.width + 2 * MAX_PREAMBLE + 2 < length]
        bursts = []
        if with_bursts:
            for w in windows[::3]:
                if w.width >= 4:
                    bursts.append(Burst(w.start + w.width + rng.uniform(-2, 2), w.segments,
                                        rng.uniform(3, 12), rng.uniform(-0.01, 0.01), rng.uniform(0, 6.28)))
        scenario.add(number, build_carrier(rng, length, windows, bursts), mask)
    return scenario


def scenario_abutting(rng, frames):
    scenario = Scenario(frames, rng)
    number = 5
    mask = np.ones(frames, dtype=bool)
    # the first burst ends before the narrow window opens, so the two never overlap
    wide = Window(40, 64, 4, 3)
    narrow = Window(40 + 128, 4, 8, 4)
    bursts = [Burst(wide.start + 9.3, 4, 10.0, 0.008, 0.3, payload=8), Burst(narrow.start + 3.6, 8, 10.0, -0.009, 2.0)]
    carrier = build_carrier(rng, frames, [wide, narrow], bursts)
    scenario.add(number, carrier, mask)
    for other in range(NUM_CARRIERS):
        if other != number:
            mask = np.ones(frames, dtype=bool)
            scenario.add(other, build_carrier(rng, frames, [], []), mask)
    return scenario, bursts


def scenario_edge(rng, frames):
    """Peaks on a window's first and last candidates, alone and between abutting windows of other lengths."""
    scenario = Scenario(frames, rng)
    cases = {
        # carrier: (windows, bursts, expected peak candidate per window, idle fraction)
        3: ([Window(40, 8, 8, 0)], [Burst(40.3, 8, 10.0, 0.004, 0.5)], [0], 0.0),
        4: ([Window(40, 8, 8, 0)], [Burst(39.6, 8, 10.0, -0.006, 1.5)], [0], 0.0),
        5: ([Window(40, 8, 8, 0)], [Burst(55.3, 8, 10.0, 0.002, 2.5)], [15], 0.0),
        6: ([Window(40, 32, 4, 0), Window(104, 1, 16, 1)], [Burst(103.6, 16, 10.0, 0.003, 0.7)], [63, 0], 0.0),
        7: ([Window(60, 1, 4, 2), Window(62, 1, 16, 3), Window(64, 1, 8, 4)],
            [Burst(61.7, 16, 10.0, -0.004, 4.0)], [1, 0, None], 0.0),
        8: ([Window(50, 4, 8, 5)], [Burst(49.7, 8, 10.0, 0.005, 3.0)], [0], 0.3),
    }
    for number in range(NUM_CARRIERS):
        windows, bursts, peaks, idle = cases.get(number, ([], [], [], 0.0))
        mask = valid_mask(rng, frames, idle) if idle else np.ones(frames, dtype=bool)
        carrier = build_carrier(rng, int(mask.sum()), windows, bursts)
        for window, peak in zip(windows, peaks):
            result = search(carrier, window, SHIFT)
            if peak is not None and (not result["found"] or result["index"] != peak):
                raise SystemExit("edge scenario: carrier %d window %d peaks at %d, not %d"
                                 % (number, window.qidx, result["index"], peak))
        scenario.add(number, carrier, mask)
    return scenario


def scenario_isolation(rng, frames, busy, seed_carrier):
    scenario = Scenario(frames, rng)
    number = 9
    local = np.random.default_rng(seed_carrier)
    mask = valid_mask(local, frames, 0.2)
    length = int(mask.sum())
    windows = window_chain(local, 30, 24, [2, 8, 16, 64], [4, 8, 16])
    windows = [w for w in windows if w.start + 2 * w.width + 2 * MAX_PREAMBLE + 2 < length]
    bursts = [Burst(w.start + local.uniform(0, 2 * w.width), w.segments, 8.0, local.uniform(-0.01, 0.01),
                    local.uniform(0, 6.28), payload=4) for w in windows]
    scenario.add(number, build_carrier(local, length, windows, bursts), mask)
    if busy:
        for other in range(NUM_CARRIERS):
            if other == number:
                continue
            other_mask = valid_mask(rng, frames, 0.1)
            other_length = int(other_mask.sum())
            other_windows = window_chain(rng, int(rng.integers(0, 9)), 40, [1, 2, 4, 64], [4, 8, 16])
            other_windows = [w for w in other_windows if w.start + 2 * w.width + 2 * MAX_PREAMBLE + 2 < other_length]
            scenario.add(other, build_carrier(rng, other_length, other_windows, []), other_mask)
    return scenario, number


def scenario_throughput(rng, frames):
    """Every carrier ends a window on the same frame, so window ends arrive on consecutive clocks."""
    scenario = Scenario(frames, rng)
    for number in range(NUM_CARRIERS):
        mask = np.ones(frames, dtype=bool)
        windows = [Window(20, 32, 4 + (number % 13), 1), Window(84, 16, 16 - (number % 9), 2)]
        bursts = [Burst(20 + 30.5 + 0.03 * number, windows[0].segments, 9.0, 0.005, 0.1 * number)]
        scenario.add(number, build_carrier(rng, frames, windows, bursts), mask)
    return scenario


def scenario_strong(rng, frames):
    """Bursts from 14 dB above the noise up to a matched-filter peak at the input's full scale, one carrier
    per level and preamble length."""
    scenario = Scenario(frames, rng)
    top = 20 * math.log10(FULL_SCALE / (NOISE_RMS * math.sqrt(2)))
    levels = [14.0, 20.0, 26.0, 30.0, top - 0.5, top]
    truths = {}
    number = 0
    for segments in (4, 8, 16):
        for esn0 in levels:
            window = Window(40, 16, segments, number % 16)
            burst = Burst(window.start + rng.uniform(8, 24), segments, esn0, rng.uniform(-0.01, 0.01),
                          rng.uniform(0, 6.28))
            scenario.add(number, build_carrier(rng, frames, [window], [burst]), np.ones(frames, dtype=bool))
            truths[(number, window.qidx)] = burst.gain
            number += 1
    for other in range(number, NUM_CARRIERS):
        scenario.add(other, build_carrier(rng, frames, [], []), np.ones(frames, dtype=bool))
    return scenario, truths


def scenario_false_alarm(rng, positions):
    windows_per_carrier = -(-positions // (NUM_CARRIERS * 128))
    frames = windows_per_carrier * 128 + 2 * MAX_PREAMBLE + 8
    scenario = Scenario(frames, rng)
    for number in range(NUM_CARRIERS):
        mask = np.ones(frames, dtype=bool)
        windows = [Window(1 + 128 * w, 64, int(rng.choice([4, 8, 16])), w % 16) for w in range(windows_per_carrier)]
        scenario.add(number, build_carrier(rng, frames, windows, []), mask)
    return scenario


def write_test(directory, phases, shift=SHIFT, iso_carrier=-1, truths=None):
    directory.mkdir(parents=True, exist_ok=True)
    stim = []
    expected = []
    summary = {"windows": 0, "found": 0, "positions": 0, "passing": 0}
    for phase, scenario in enumerate(phases):
        if phase:
            stim.append("R")
        stim.append("S %d" % shift)
        stim += preamble_lines(scenario.carriers)
        lines, ends = scenario.records()
        stim += lines
        for _, number, window in ends:
            result = search(scenario.carriers[number], window, shift)
            summary["windows"] += 1
            summary["found"] += int(result["found"])
            summary["positions"] += 2 * window.width
            summary["passing"] += result["passing"]
            truth = (truths or {}).get((number, window.qidx), 0.0)
            expected.append("E %d %d %d %d %d %d %d %d %d %d %d %.4f %.4f %.4f %.4f" % (
                phase, number, window.qidx, int(result["found"]), result["index"], result["peak"], result["thresh"],
                result["runner"], result["energy"], result["before"], result["after"], result["frac"],
                result["freq"], result["gain"], truth))
    # trailing idle frame so that the pipeline drains
    for _ in range(3):
        for number in range(NUM_CARRIERS):
            stim.append("C 1 %d 0 0 0 0 0 0 0 0 0 0" % number)
    (directory / "stim.txt").write_text("\n".join(stim) + "\n")
    (directory / "expected.txt").write_text("\n".join(expected) + "\n")
    (directory / "config.txt").write_text("%d %d\n" % (len(expected), iso_carrier))
    return summary


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--test", required=True,
                        choices=["random", "bursts", "abutting", "edge", "isolation", "throughput", "strong",
                                 "false_alarm"])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--positions", type=int, default=1_000_000)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    out = pathlib.Path(args.out)

    if args.test == "random":
        summary = write_test(out, [scenario_random(rng, 0.15, 1600, False)])
    elif args.test == "bursts":
        summary = write_test(out, [scenario_random(rng, 0.1, 1600, True)])
    elif args.test == "abutting":
        scenario, bursts = scenario_abutting(rng, 560)
        carrier = scenario.carriers[5]
        for window, burst in zip(carrier.windows, bursts):
            result = search(carrier, window, SHIFT)
            truth = burst.start - window.start
            if not result["found"] or abs(result["index"] + result["frac"] / 128.0 - truth) > 0.6:
                raise SystemExit("abutting scenario: model misses burst at %.2f (%s)" % (truth, result))
            if abs(result["freq"] / 65536.0 - burst.freq) > 0.002:
                raise SystemExit("abutting scenario: model frequency %.5f for %.5f"
                                 % (result["freq"] / 65536.0, burst.freq))
        summary = write_test(out, [scenario])
    elif args.test == "edge":
        summary = write_test(out, [scenario_edge(rng, 700)])
    elif args.test == "isolation":
        alone, number = scenario_isolation(rng, 1400, False, 77)
        busy, _ = scenario_isolation(rng, 1400, True, 77)
        summary = write_test(out, [alone, busy], iso_carrier=number)
    elif args.test == "throughput":
        summary = write_test(out, [scenario_throughput(rng, 420)])
    elif args.test == "strong":
        scenario, truths = scenario_strong(rng, 400)
        summary = write_test(out, [scenario], truths=truths)
    else:
        summary = write_test(out, [scenario_false_alarm(rng, args.positions)])
    print("%s: %d windows, %d found, %d positions, %d passing positions" % (
        args.test, summary["windows"], summary["found"], summary["positions"], summary["passing"]))


if __name__ == "__main__":
    main()
