#!/usr/bin/env python3
"""Stimulus and expected values for the timing unit bench.

Writes into the output folder:
  farrow.hex    random cubic-interpolator cases with expected outputs
  diff.hex      random differentiator cases with expected outputs
  <case>.stream replay records, one line per clock
  <case>.bursts one line per burst with its parameters and true arrival
  lock.hex      random timing lock blocks with the expected decision
  preamble.hex  per-carrier preamble table words
The interpolator models below repeat the documented integer arithmetic and take
the differentiator coefficients from rtl/gen_farrow_tables.py.
"""

import argparse
import pathlib
import sys

import numpy as np

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[2] / "rtl"))
import gen_farrow_tables as tables  # noqa: E402

NUM_CARRIERS = 16
MAX_PREAMBLE = 128
UNIT = 4096
SW = 16
MU_W = 15
MF_TAPS = 17
LAUNCH_LEAD = 7


def wrap(value, bits):
    value = np.asarray(value, dtype=np.int64) & ((1 << bits) - 1)
    return np.where(value >= 1 << (bits - 1), value - (1 << bits), value)


def saturate(value, bits):
    return np.clip(value, -(1 << (bits - 1)), (1 << (bits - 1)) - 1)


def farrow_model(window, mu):
    """Cubic Lagrange interpolant at base + mu from samples base-1 .. base+2 (integer words)."""
    xm1, x0, x1, x2 = (np.asarray(w, dtype=np.int64) for w in window)
    mu = np.asarray(mu, dtype=np.int64)
    d1 = -2 * xm1 - 3 * x0 + 6 * x1 - x2
    d2 = xm1 - 2 * x0 + x1
    d3 = -xm1 + 3 * x0 - 3 * x1 + x2
    sixth = (mu * 43691) >> 16
    half_sq = (mu * mu) >> 15
    cube = (half_sq * sixth) >> 15
    t1 = (d1 >> 4) * sixth
    t2 = (d2 >> 2) * half_sq
    t3 = (d3 >> 3) * cube
    total = t1 + (t2 >> 1) + (t3 >> 1) + (x0 << 13) + (1 << 12)
    return saturate(total >> 13, SW)


def diff_model(window, mu, coef):
    """Eight-point differentiator at base + mu from samples base-4 .. base+3."""
    mu = np.asarray(mu, dtype=np.int64)
    square = (mu * mu) >> 15
    cube = (square * mu) >> 15
    powers = [None, mu, square, cube]
    total = 0
    for j in range(tables.DIFF_TAPS):
        acc = (int(coef[0, j]) << MU_W) + (1 << (MU_W - 1))
        for p in range(1, tables.DIFF_ORDER + 1):
            acc = acc + int(coef[p, j]) * powers[p]
        weight = saturate(acc >> MU_W, SW)
        total = total + np.asarray(window[j], dtype=np.int64) * weight
    return (total + (1 << (tables.DIFF_FRAC - 1))) >> tables.DIFF_FRAC


def write_unit_cases(out, rng, count=4000):
    lines = []
    for case in range(count):
        scale = [200, 4000, 12000, 32767][case % 4]
        window = rng.integers(-scale, scale + 1, size=(4, 2))
        window = np.clip(window, -32768, 32767)
        mu0, mu1 = rng.integers(0, 1 << MU_W, 2)
        if case < 8:
            mu0, mu1 = [(0, (1 << MU_W) - 1), (1, 1 << (MU_W - 1))][case % 2]
        y0 = [farrow_model(window[:, r], mu0) for r in range(2)]
        y1 = [farrow_model(window[:, r], mu1) for r in range(2)]
        words = [int(v) & 0xFFFF for v in window.flatten()] + [int(mu0), int(mu1)]
        words += [int(y0[0]) & 0xFFFF, int(y0[1]) & 0xFFFF, int(y1[0]) & 0xFFFF, int(y1[1]) & 0xFFFF]
        lines.append(" ".join(f"{w:04x}" for w in words))
    (out / "farrow.hex").write_text("\n".join(lines) + "\n")

    coef = tables.quantized_table()
    lines = []
    for case in range(count):
        scale = [300, 5000, 16000, 32767][case % 4]
        window = np.clip(rng.integers(-scale, scale + 1, size=(8, 2)), -32768, 32767)
        mu = int(rng.integers(0, 1 << MU_W))
        out_i = diff_model(window[:, 0], mu, coef)
        out_q = diff_model(window[:, 1], mu, coef)
        words = [int(v) & 0xFFFF for v in window.flatten()] + [mu]
        words += [int(out_i) & 0x1FFFFF, int(out_q) & 0x1FFFFF]
        lines.append(" ".join(f"{w:x}" for w in words))
    (out / "diff.hex").write_text("\n".join(lines) + "\n")


def lock_model(cb_i, cb_q, y_i, y_q, eb, pre, thr):
    """Timing lock decision of a block from its sums, with the documented word roundings."""
    energy = eb + ((y_i * y_i + y_q * y_q) >> 10 if pre else 0)
    return ((cb_i >> 5) ** 2 + (cb_q >> 5) ** 2) >= (thr * (energy >> 4)) >> 8


def write_lock_cases(out, rng, count=20000):
    lines = []
    for case in range(count):
        y_i, y_q = (int(v) for v in rng.integers(-32768, 32768, 2) >> int(rng.integers(0, 8)))
        pre = int(rng.integers(0, 2))
        # sums of up to 16 symbols, from weak blocks to full-scale ones
        eb = int(rng.integers(0, 15 << 21)) >> int(rng.integers(0, 12))
        thr = int(rng.integers(0, 1 << 16)) if case % 4 else 32768
        if case % 2:
            cb_i, cb_q = (int(v) for v in rng.integers(-(1 << 19), 1 << 19, 2) >> int(rng.integers(0, 10)))
        else:
            # near the threshold, where the roundings decide
            energy = eb + ((y_i * y_i + y_q * y_q) >> 10 if pre else 0)
            radius = np.sqrt(thr * 16.0 * energy * 1024.0 / 65536.0) * (1.0 + rng.uniform(-2e-3, 2e-3))
            angle = rng.uniform(0, 2 * np.pi)
            cb_i = int(np.clip(np.round(radius * np.cos(angle)), -(1 << 19), (1 << 19) - 1))
            cb_q = int(np.clip(np.round(radius * np.sin(angle)), -(1 << 19), (1 << 19) - 1))
        words = [cb_i & 0x1FFFFF, cb_q & 0x1FFFFF, (y_i * y_i) & 0xFFFFFFFF, (y_q * y_q) & 0xFFFFFFFF, eb, pre, thr,
                 int(lock_model(cb_i, cb_q, y_i, y_q, eb, pre, thr))]
        lines.append(" ".join(f"{w:x}" for w in words))
    (out / "lock.hex").write_text("\n".join(lines) + "\n")


class PulseTable:
    """Transmit RRC through the quantized matched filter on a fine grid, peak at 0."""

    def __init__(self, alpha, span=24, resolution=512):
        self.span = span
        self.resolution = resolution
        self.grid = np.arange(-span * resolution, span * resolution + 1) / resolution
        self.values = tables.pulse(self.grid, alpha)

    def __call__(self, t):
        position = (np.asarray(t) + self.span) * self.resolution
        index = np.clip(np.floor(position).astype(np.int64), 0, len(self.values) - 2)
        frac = position - index
        inside = np.abs(t) < self.span - 1
        return np.where(inside, self.values[index] * (1 - frac) + self.values[index + 1] * frac, 0.0)


def constellation(modulation):
    if modulation == 0:
        return np.array([1.0, -1.0], dtype=complex)
    if modulation == 1:
        return np.array([1 + 1j, -1 + 1j, 1 - 1j, -1 - 1j]) / np.sqrt(2)
    return np.exp(1j * np.pi * np.arange(8) / 4)


def burst_layout(preamble_bits, payload, pilot_len, spacing, pattern, modulation, rng):
    points = constellation(modulation)
    symbols = list(1.0 - 2.0 * np.asarray(preamble_bits, dtype=float))
    data = 0
    while data < payload:
        symbols.append(points[rng.integers(0, len(points))])
        data += 1
        if pilot_len and data % spacing == 0 and data < payload:
            symbols.extend(-1.0 if (pattern >> j) & 1 else 1.0 for j in range(pilot_len))
    return np.array(symbols, dtype=complex)


class Scenario:
    def __init__(self, name, frames, rng, alpha=0.25, rates=None):
        self.name = name
        self.frames = frames
        self.rng = rng
        self.pulse = PulseTable(alpha)
        self.rates = rates or {}
        self.valid = {}
        self.samples = {}
        self.noise_sigma = {}
        self.bursts = []
        self.events = {}
        for carrier in range(NUM_CARRIERS):
            step = self.rates.get(carrier, 1)
            frames_of_carrier = np.arange(0, frames, step)
            self.valid[carrier] = frames_of_carrier
            self.samples[carrier] = np.zeros(len(frames_of_carrier), dtype=complex)

    def add_noise(self, carrier, esn0_db):
        count = len(self.samples[carrier])
        sigma2 = 10.0 ** (-esn0_db / 10.0)
        white = np.sqrt(sigma2 / 2) * (self.rng.standard_normal(count + 40) + 1j * self.rng.standard_normal(count + 40))
        mf = tables.matched_filter(0.25)
        filtered = np.convolve(white, mf)[MF_TAPS // 2:MF_TAPS // 2 + count + 40]
        self.samples[carrier] += filtered[20:20 + count]

    def add_burst(self, carrier, start, preamble_bits, qidx, modulation=1, payload=32, pilot_len=0, spacing=16,
                  pattern=0, ppm=0.0, freq=0.0, phase=None, gain=1.0, acq_sigma=0.06, kind="clean", signal=True,
                  sent=None):
        segments = len(preamble_bits) // 8
        symbols = burst_layout(preamble_bits, payload, pilot_len, spacing, pattern, modulation, self.rng)
        total = len(symbols)
        if sent is not None:
            symbols = symbols[:sent]
        period = 2.0 * (1.0 + ppm * 1e-6)
        phase = self.rng.uniform(0, 2 * np.pi) if phase is None else phase
        count = len(self.samples[carrier])
        if signal:
            n = np.arange(count)
            centres = start + np.arange(len(symbols)) * period
            wave = np.zeros(count, dtype=complex)
            for k, centre in enumerate(centres):
                lo = max(0, int(centre) - 23)
                hi = min(count, int(centre) + 24)
                wave[lo:hi] += symbols[k] * self.pulse(n[lo:hi] - centre)
            rotation = np.exp(1j * (2 * np.pi * freq / 2.0 * (n - start) + phase))
            self.samples[carrier] += gain * wave * rotation
        estimate = start + self.rng.normal(0.0, acq_sigma)
        candidate = int(np.round(estimate))
        frac = int(np.clip(np.round((estimate - candidate) * 128), -127, 127))
        launch = candidate - LAUNCH_LEAD
        self.events.setdefault(carrier, {})[launch] = dict(
            launch=1, qidx=qidx, mod=modulation, seg=segments, payload=payload, plen=pilot_len,
            pspace=spacing, frac=frac & 0xFF)
        end_sample = int(start + len(symbols) * period) + 3
        self.bursts.append(dict(carrier=carrier, qidx=qidx, start=start, launch=launch, frac=frac,
                                length=len(preamble_bits), payload=payload, plen=pilot_len, spacing=spacing,
                                pattern=pattern, mod=modulation, symbols=total, ppm=ppm, kind=kind,
                                end_sample=end_sample))
        return end_sample

    def add_abort(self, carrier, sample):
        self.events.setdefault(carrier, {}).setdefault(sample, {})["abort"] = 1

    def write(self, out):
        scaled = {}
        for carrier in range(NUM_CARRIERS):
            x = self.samples[carrier] * UNIT
            i = saturate(np.round(x.real).astype(np.int64), SW)
            q = saturate(np.round(x.imag).astype(np.int64), SW)
            scaled[carrier] = (i, q)
        lines = []
        index = {carrier: 0 for carrier in range(NUM_CARRIERS)}
        for frame in range(self.frames):
            for carrier in range(NUM_CARRIERS):
                step = self.rates.get(carrier, 1)
                present = frame % step == 0 and index[carrier] < len(scaled[carrier][0])
                if present:
                    n = index[carrier]
                    i_word = int(scaled[carrier][0][n]) & 0xFFFF
                    q_word = int(scaled[carrier][1][n]) & 0xFFFF
                    event = self.events.get(carrier, {}).get(n, {})
                    index[carrier] += 1
                else:
                    i_word = q_word = 0
                    event = {}
                gap = 1 if (present and frame % 97 == 13) else 0
                fields = [int(present), gap, frame & 0xFFFF, i_word, q_word, event.get("launch", 0),
                          event.get("abort", 0), event.get("qidx", 0), event.get("mod", 0), event.get("seg", 0),
                          event.get("payload", 0), event.get("plen", 0), event.get("pspace", 0),
                          event.get("frac", 0), (frame * 7 + carrier) & 0xFFFF]
                lines.append(" ".join(f"{v:x}" for v in fields))
        (out / f"{self.name}.stream").write_text("\n".join(lines) + "\n")
        rows = []
        for burst in self.bursts:
            step = self.rates.get(burst["carrier"], 1)
            # truth in 1/65536 sample on the carrier's own sample index
            truth = int(np.round(burst["start"] * 65536))
            rows.append(" ".join(str(v) for v in (
                burst["carrier"], burst["qidx"], burst["length"], burst["payload"], burst["plen"], burst["spacing"],
                burst["pattern"], burst["mod"], truth, step, {"clean": 0, "noisy": 1, "overlap": 2, "abort": 3,
                                                                "noise": 4, "drift": 5}[burst["kind"]],
                burst["launch"])))
        (out / f"{self.name}.bursts").write_text("\n".join(rows) + "\n")


def preamble_tables(rng, candidates=64):
    """Per-carrier preambles, each the candidate with the lowest aperiodic sidelobes over its prefixes."""
    out = {}
    for carrier in range(NUM_CARRIERS):
        best, best_score = None, None
        for _ in range(candidates):
            bits = rng.integers(0, 2, MAX_PREAMBLE)
            score = 0.0
            for prefix in (32, 64, 128):
                seq = 1.0 - 2.0 * bits[:prefix]
                corr = np.correlate(seq, seq, mode="full")
                score = max(score, np.max(np.abs(np.delete(corr, prefix - 1))) / prefix)
            if best_score is None or score < best_score:
                best, best_score = bits, score
        out[carrier] = best
    return out


def write_preamble(out, preambles):
    lines = []
    for carrier in range(NUM_CARRIERS):
        bits = preambles[carrier]
        for word in range(MAX_PREAMBLE // 32):
            value = sum(int(bits[32 * word + i]) << i for i in range(32))
            lines.append(f"{carrier:x} {word:x} {value:08x}")
    (out / "preamble.hex").write_text("\n".join(lines) + "\n")


def pilot_pattern(carrier):
    return (carrier * 5 + 3) & 0xF


def scenario_clean(out, rng, preambles):
    """High-SNR bursts at random delays and clock offsets, two carriers at half rate."""
    sc = Scenario("clean", 2600, rng, rates={3: 2, 10: 2})
    for carrier in range(NUM_CARRIERS):
        sc.add_noise(carrier, 40.0)
        position = 30.0 + rng.uniform(0, 2)
        qidx = 0
        limit = len(sc.samples[carrier]) - 200
        while True:
            length = int(rng.choice([32, 64, 96, 128]))
            payload = int(rng.integers(1, 120))
            duration = 2.0 * (length + payload) + 40
            if position + duration > limit:
                break
            end = sc.add_burst(carrier, position, preambles[carrier][:length], qidx, modulation=int(rng.integers(0, 3)),
                               payload=payload, ppm=rng.uniform(-100, 100), gain=rng.uniform(0.9, 1.1),
                               kind="clean")
            position = end + 30 + rng.uniform(0, 2)
            qidx = (qidx + 1) % 16
    sc.write(out)


def scenario_pilots(out, rng, preambles):
    """Pilot blocks of 1 to 4 symbols every 16 to 256 data symbols."""
    sc = Scenario("pilots", 2300, rng)
    plans = [(1, 16, 100), (2, 17, 70), (3, 31, 95), (4, 16, 64), (4, 256, 600), (1, 256, 256), (2, 100, 201),
             (3, 64, 129), (1, 20, 21), (4, 40, 40), (2, 16, 17), (3, 255, 512), (1, 16, 1), (4, 16, 33),
             (2, 128, 900), (3, 16, 48)]
    for carrier, (plen, spacing, payload) in enumerate(plans):
        sc.add_noise(carrier, 40.0)
        sc.add_burst(carrier, 40.5 + 0.13 * carrier, preambles[carrier][:32], 3, modulation=2, payload=payload,
                     pilot_len=plen, spacing=spacing, pattern=pilot_pattern(carrier), ppm=50.0 * (carrier % 5 - 2),
                     kind="clean")
    sc.write(out)


def scenario_drift(out, rng, preambles):
    """Long bursts whose clock offset moves the strobes by more than a sample, so that
    some symbols span 1 or 3 samples."""
    sc = Scenario("drift", 8700, rng)
    for carrier in range(NUM_CARRIERS):
        sc.add_noise(carrier, 35.0)
        ppm = [150.0, -150.0, 100.0, -100.0, 300.0, -300.0, 500.0, -500.0, 300.0, -300.0, 250.0, -250.0, 200.0,
               -200.0, 150.0, -150.0][carrier]
        length = 64 if carrier < 8 else 128
        sc.add_burst(carrier, 40.0 + rng.uniform(0, 2), preambles[carrier][:length], 1, modulation=1, payload=4096,
                     ppm=ppm, kind="drift")
    sc.write(out)


def scenario_arrival(out, rng, preambles, bursts_per_carrier):
    """QPSK at Es/N0 10 dB, 64-symbol preamble, random delay, frequency and clock offset."""
    frames = int(bursts_per_carrier * 230 + 100)
    sc = Scenario("arrival", frames, rng)
    for carrier in range(NUM_CARRIERS):
        sc.add_noise(carrier, 10.0)
        position = 40.0 + rng.uniform(0, 2)
        for burst in range(bursts_per_carrier):
            # residual after coarse correction, which is 0.08% of the symbol rate RMS at 3 dB
            end = sc.add_burst(carrier, position, preambles[carrier][:64], burst % 16, modulation=1, payload=16,
                               ppm=rng.uniform(-100, 100), freq=rng.normal(0.0, 0.0008), gain=rng.uniform(0.9, 1.1),
                               acq_sigma=0.15, kind="noisy")
            position = end + 50 + rng.uniform(0, 2)
    sc.write(out)


def scenario_control(out, rng, preambles):
    """Back-to-back bursts with a 4-symbol guard, an early launch, an abort and a burst that never locks."""
    sc = Scenario("control", 1400, rng)
    for carrier in range(NUM_CARRIERS):
        sc.add_noise(carrier, 35.0)
    # 4-symbol guard on carriers 0 to 7, opposite offsets and a gain step
    for carrier in range(8):
        first = 40.0 + rng.uniform(0, 2)
        end = sc.add_burst(carrier, first, preambles[carrier][:64], 2, modulation=2, payload=int(rng.integers(1, 60)),
                           ppm=80.0, freq=0.0, kind="clean")
        period = 2.0 * (1 + 80e-6)
        last_centre = first + (sc.bursts[-1]["symbols"] - 1) * period
        sc.add_burst(carrier, last_centre + 5 * 2.0, preambles[carrier][:32], 3, modulation=1, payload=40,
                     ppm=-80.0, gain=0.5, kind="clean")
    # second launch inside the first burst's preamble, then inside its payload; the first stops sending
    for carrier, cut in ((8, 20), (9, 70)):
        start = 40.3
        sc.add_burst(carrier, start, preambles[carrier][:64], 4, payload=100, kind="overlap", sent=cut - 5)
        sc.add_burst(carrier, start + 2.0 * cut, preambles[carrier][:32], 5, payload=20, kind="clean")
    # abort during the payload
    sc.add_burst(10, 41.0, preambles[10][:32], 6, payload=200, kind="abort")
    sc.add_abort(10, 41 + 2 * 60)
    # no signal: the lock detector never asserts and the burst times out
    sc.add_burst(11, 40.0, preambles[11][:64], 7, payload=50, kind="noise", signal=False)
    # the slot's last symbol one sample before the next launch
    for carrier in (12, 13, 14, 15):
        first = 40.0 + 0.25 * (carrier - 12)
        sc.add_burst(carrier, first, preambles[carrier][:32], 8, modulation=0, payload=3, kind="clean")
        last_centre = first + (32 + 3 - 1) * 2.0
        end = sc.add_burst(carrier, last_centre + 10.0, preambles[carrier][:32], 9, modulation=0, payload=5,
                           kind="clean")
        # shortest bursts with a 4-symbol guard, whose next launch can share a record with the one data symbol
        first = end + 40.0 + 0.25 * (carrier - 12)
        sc.add_burst(carrier, first, preambles[carrier][:32], 10, modulation=1, payload=1, kind="clean")
        sc.add_burst(carrier, first + 37 * 2.0, preambles[carrier][:32], 11, modulation=1, payload=1, kind="clean")
    sc.write(out)


def scenario_strong(out, rng, preambles):
    """Bursts at 2.2 to 3.2 times the unit radius, whose 16-symbol energy sums exceed 2^20 LSB^2 / 2^10."""
    sc = Scenario("strong", 1300, rng)
    for carrier in range(NUM_CARRIERS):
        sc.add_noise(carrier, 35.0)
        length = [32, 64, 128][carrier % 3]
        sc.add_burst(carrier, 40.0 + rng.uniform(0, 2), preambles[carrier][:length], 12, modulation=carrier % 3,
                     payload=int(rng.integers(16, 200)), ppm=rng.uniform(-100, 100),
                     gain=2.2 + carrier / (NUM_CARRIERS - 1), kind="clean")
    sc.write(out)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=7)
    parser.add_argument("--arrival-bursts", type=int, default=16, help="bursts per carrier in the arrival case")
    args = parser.parse_args()
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(args.seed)
    preambles = preamble_tables(rng)
    write_preamble(out, preambles)
    write_unit_cases(out, rng)
    scenario_clean(out, rng, preambles)
    scenario_pilots(out, rng, preambles)
    scenario_drift(out, rng, preambles)
    scenario_arrival(out, rng, preambles, args.arrival_bursts)
    scenario_control(out, rng, preambles)
    scenario_strong(out, rng, preambles)
    write_lock_cases(out, np.random.default_rng(args.seed + 1))


if __name__ == "__main__":
    main()
