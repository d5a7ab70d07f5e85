import argparse
import sys

from common import np, receiver, verdict
from scipy.stats import beta

from cnrmodel import acquisition, generator, params

LIMIT = 2
TAIL = (1e-4, 1e-5, 1e-6)


def exceedances(rng, positions, preamble, noise_rms, eta_values, alpha, chunk=250_000,
                halfway=False):
    """Count candidates with S >= eta 8 E on a noise-only carrier stream.

    With halfway, a candidate also counts when it takes a passing halfway point.
    """
    bits = generator.preamble_table(5)[:preamble]
    counts = np.zeros(len(eta_values), dtype=np.int64)
    done = 0
    while done < positions:
        count = min(chunk, positions - done)
        length = count + params.SPS * preamble + 64
        wave = generator.noise(length, noise_rms, rng)
        i, q = generator.quantize_input(wave)
        _, hist = receiver.front_end((i + 1j * q)[None, :], alpha)
        corr = acquisition.segment_correlations(hist, bits, 31, count + 2)
        s_all = np.sum(np.abs(corr) ** 2, axis=-2)
        s = s_all[0, 1:-1]
        e = acquisition.energies(hist, preamble, 32, count)[0]
        for index, value in enumerate(eta_values):
            passing = s >= value * params.SEGMENT * e
            if halfway:
                passing |= acquisition.halfway_pass(hist, bits, 31, count + 2, corr, s_all, value)[0]
            counts[index] += int(np.sum(passing))
        done += count
    return counts


def main():
    parser = argparse.ArgumentParser(description="false detections on noise-only positions")
    parser.add_argument("--full", action="store_true", help="10^7 positions per length")
    parser.add_argument("--positions", type=int, default=None)
    parser.add_argument("--preambles", type=int, nargs="*", default=[32, 64, 128])
    parser.add_argument("--noise", type=float, nargs="*", default=[64.0, 24.0],
                        help="noise per rail, input LSBs")
    parser.add_argument("--rolloff", type=float, default=0.25)
    parser.add_argument("--seed", type=int, default=41)
    parser.add_argument("--halfway", action="store_true",
                        help="also test the points halfway between the two sample phases")
    parser.add_argument("--tail", action="store_true",
                        help="also count exceedances at the law's 1e-4, 1e-5 and 1e-6 points")
    args = parser.parse_args()
    if args.positions is None:
        args.positions = 10_000_000 if args.full else 1_000_000
    scale = args.positions / 1e6

    print(f"{args.positions} noise-only positions per length and level, roll-off {args.rolloff}")
    print("   L  noise  eta_K (register)  false  per 1e6   law check at 1e-3: seen / expected")
    ok = True
    rng = np.random.default_rng(args.seed)
    for preamble in args.preambles:
        segments = preamble // params.SEGMENT
        threshold = acquisition.eta_register(segments)
        loose = float(beta.isf(1e-3, segments, preamble - segments))
        tails = [float(beta.isf(p, segments, preamble - segments)) for p in TAIL] if args.tail else []
        for noise in args.noise:
            counts = exceedances(rng, args.positions, preamble, noise, [threshold, loose] + tails,
                                 args.rolloff, halfway=args.halfway)
            expected = 1e-3 * args.positions
            tail = "".join(f"   {p:.0e}: {seen} / {p * args.positions:.0f}"
                           for p, seen in zip(TAIL, counts[2:]))
            print(f"{preamble:4d}  {noise:5.0f}  {threshold:.6f}         {counts[0]:5d}  "
                  f"{counts[0] / scale:7.2f}   {counts[1]:7d} / {expected:.0f}{tail}")
            ok &= counts[0] <= LIMIT * scale
            ok &= abs(counts[1] - expected) <= 5 * np.sqrt(expected) + 0.1 * expected
    return verdict(ok, f"at most {LIMIT} false detections per 10^6 positions")


if __name__ == "__main__":
    sys.exit(main())
