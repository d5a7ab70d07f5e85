import argparse
import sys

from common import carrier_label, draw_carriers, np, receiver
from scipy.stats import norm

from cnrmodel import acquisition, frontend, generator, params
from cnrmodel.generator import BurstSpec

# sampling phase, frequency and clock offsets, signal energy in E, quantized history
CASES = (
    ("ideal", False, False, False, False),
    ("sampling phase alone", True, False, False, False),
    ("frequency alone", False, True, False, False),
    ("signal energy in E alone", False, False, True, False),
    ("sampling phase and frequency", True, True, False, False),
    ("signal energy in E and sampling phase", True, False, True, False),
    ("signal energy in E and frequency", False, True, True, False),
    ("specified statistic, floating point", True, True, True, False),
    (f"specified statistic, {params.ACQ_W}-bit history", True, True, True, True),
)


def wilson(successes, total, confidence=0.95):
    z = norm.isf((1 - confidence) / 2)
    p = successes / total
    centre = (p + z * z / (2 * total)) / (1 + z * z / total)
    half = z * np.sqrt(p * (1 - p) / total + z * z / (4 * total * total)) / (1 + z * z / total)
    return centre - half, centre + half


def detect(bursts, preamble, esn0, rolloff, seed, phase, offsets, signal_in_e, fixed,
           halfway=False, reach=1, carrier=None):
    """Bursts with a passing candidate within reach samples of the truth.

    Every case draws the same noise, data and carriers from seed, so the steps between
    cases compare the same bursts. Each burst sends the preamble of its carrier, or of
    the given carrier only. With halfway, candidates halfway between the two sample
    phases are added (linear interpolation of the history).
    """
    rng = np.random.default_rng(seed)
    carriers = draw_carriers(bursts, seed, carrier)
    tables = {c: generator.preamble_table(c)[:preamble] for c in set(carriers.tolist())}
    segments = preamble // params.SEGMENT
    eta = acquisition.eta_register(segments)
    noise_rms = receiver.default_noise(esn0)
    lead = 64
    length = lead + params.SPS * (preamble + 16) + 96
    hits = 0
    done = 0
    while done < bursts:
        count = min(500, bursts - done)
        signal = np.zeros((count, length), dtype=complex)
        noise = np.zeros((count, length), dtype=complex)
        truth = np.zeros(count)
        bits = np.array([tables[c] for c in carriers[done:done + count]])
        for row in range(count):
            fraction = rng.uniform(0.0, 1.0)
            freq = rng.uniform(-0.02, 0.02)
            ppm = rng.uniform(-100.0, 100.0)
            carrier_phase = rng.uniform(-np.pi, np.pi)
            burst_seed = int(rng.integers(1 << 31))
            noise[row] = generator.noise(length, noise_rms, rng)
            spec = BurstSpec(modulation="qpsk", preamble=preamble, payload=16, esn0_db=esn0,
                             rolloff=rolloff, arrival=lead + (fraction if phase else 0.0),
                             freq=freq if offsets else 0.0, ppm=ppm if offsets else 0.0,
                             phase=carrier_phase, seed=burst_seed,
                             carrier=int(carriers[done + row]))
            wave, _ = generator.burst_signal(spec, bits[row], noise_rms, length,
                                             np.random.default_rng(burst_seed))
            signal[row] = wave
            truth[row] = spec.arrival + params.MF_DELAY

        if fixed:
            i, q = generator.quantize_input(signal + noise)
            _, y = receiver.front_end(i + 1j * q, rolloff)
            y_noise = None
        else:
            y = frontend.matched_filter(signal + noise, rolloff)
            y_noise = frontend.matched_filter(noise, rolloff)

        first = lead + params.MF_DELAY - reach
        stride, span = params.SPS, 2 * reach + 2
        if halfway:
            y = _halfway(y)
            y_noise = None if y_noise is None else _halfway(y_noise)
            first, stride, span = 2 * first, 2 * params.SPS, 2 * span

        s, e = statistic(y, y if (signal_in_e or y_noise is None) else y_noise, bits, first, span,
                         stride)
        position = (first + np.arange(span)) * params.SPS / stride
        near = np.abs(position[None, :] - truth[:, None]) <= reach
        passing = (s >= eta * params.SEGMENT * e) & near
        hits += int(np.sum(np.any(passing, axis=-1)))
        done += count
    return hits


def _halfway(y):
    """Samples at twice the rate, the new ones halfway between their neighbours."""
    out = np.repeat(y, 2, axis=-1)
    out[..., 1:-1:2] = 0.5 * (y[..., :-1] + y[..., 1:])
    return out


def statistic(y, y_energy, bits, first, span, stride):
    """S and E for candidates first .. first + span - 1, symbols stride samples apart. bits
    holds one preamble, or one per row of y."""
    symbols = 1.0 - 2.0 * np.asarray(bits, dtype=float)
    segments = symbols.shape[-1] // params.SEGMENT
    s = np.zeros(y.shape[:-1] + (span,))
    e = np.zeros(y.shape[:-1] + (span,))
    for k in range(segments):
        corr = np.zeros(y.shape[:-1] + (span,), dtype=complex)
        for i in range(params.SEGMENT):
            start = first + stride * (params.SEGMENT * k + i)
            corr += symbols[..., params.SEGMENT * k + i, None] * y[..., start:start + span]
            e += np.abs(y_energy[..., start:start + span]) ** 2
        s += np.abs(corr) ** 2
    return s, e


def main():
    parser = argparse.ArgumentParser(description="what the specified detection statistic reaches, "
                                     "cause by cause")
    parser.add_argument("--bursts", type=int, default=20000)
    parser.add_argument("--preamble", type=int, default=32)
    parser.add_argument("--esn0", type=float, default=3.0)
    parser.add_argument("--rolloff", type=float, default=0.25)
    parser.add_argument("--seed", type=int, default=73)
    parser.add_argument("--carrier", type=int, choices=range(params.NUM_CARRIERS), metavar="CARRIER",
                        help="send this carrier's preamble only (default: the carrier of each burst "
                        "drawn over all carriers)")
    parser.add_argument("--halfway", action="store_true",
                        help="add candidates halfway between the two sample phases")
    args = parser.parse_args()

    eta = acquisition.eta_register(args.preamble // params.SEGMENT)
    print(f"L = {args.preamble}, Es/N0 {args.esn0} dB, roll-off {args.rolloff}, eta {eta:.5f}, "
          f"{args.bursts} bursts per case, same bursts in every case, {carrier_label(args.carrier)}"
          + (", halfway candidates" if args.halfway else ""))
    print(f"{'case':40s} {'found':>8s} {'95 % interval':>17s} {'step':>8s}")
    base = None
    for name, phase, offsets, signal_in_e, fixed in CASES:
        hits = detect(args.bursts, args.preamble, args.esn0, args.rolloff, args.seed, phase,
                      offsets, signal_in_e, fixed, args.halfway, carrier=args.carrier)
        rate = hits / args.bursts
        low, high = wilson(hits, args.bursts)
        if base is None:
            base = rate
        print(f"{name:40s} {100 * rate:7.2f}% {100 * low:7.2f} to {100 * high:5.2f}% "
              f"{100 * (rate - base):+7.2f}%", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
