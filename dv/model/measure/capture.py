import argparse
import sys
from common import demod, np, receiver, verdict

from cnrmodel.generator import BurstSpec

REASON_FREQUENCY = 5


def main():
    parser = argparse.ArgumentParser(description="frequency capture limit: found at 2%, missed at 2.5%")
    parser.add_argument("--full", action="store_true", help="1,000 bursts per point")
    parser.add_argument("--bursts", type=int, default=None)
    parser.add_argument("--rolloff", type=float, default=0.25)
    parser.add_argument("--ppm", type=float, default=100.0)
    parser.add_argument("--seed", type=int, default=51)
    args = parser.parse_args()
    if args.bursts is None:
        args.bursts = 1000 if args.full else 200

    print(f"QPSK, {args.bursts} bursts per point, +-{args.ppm} ppm, capture limit 2.25%")
    print("   L  Es/N0  offset   found   missed(freq)   SER of found   freq RMS error")
    ok = True
    checks = []
    cases = [(64, 10.0), (64, 3.0), (32, 3.0)]
    for preamble, esn0 in cases:
        template = BurstSpec(modulation="qpsk", preamble=preamble, payload=256, esn0_db=esn0,
                             rolloff=args.rolloff)
        for freq in (0.02, -0.02, 0.025, -0.025):
            rng = np.random.default_rng(args.seed + int(1000 * freq) + preamble)
            batch = receiver.make_batch(template, args.bursts, rng, ppm_range=args.ppm,
                                        fixed_freq=freq)
            result = receiver.run_batch(batch, demod.Settings(alpha=args.rolloff))
            found = result.outcome == 0
            freq_miss = result.reason == REASON_FREQUENCY
            errors = receiver.symbol_errors(batch, result)
            ser = errors[found].sum() / max(1, found.sum() * template.payload)
            estimate = result.freq * 2.0
            rms = np.sqrt(np.mean((estimate[result.search.found] - freq) ** 2))
            print(f"{preamble:4d}  {esn0:5.1f}  {100 * freq:+5.2f}%  {found.mean():7.4f}   "
                  f"{freq_miss.mean():7.4f}        {ser:.2e}       {100 * rms:.3f}%")
            if preamble == 64:
                if abs(freq) < 0.0225:
                    checks.append((found.mean() >= 0.99, f"{esn0:.1f} dB {100 * freq:+.2f}% found"))
                else:
                    checks.append((freq_miss.mean() >= 0.99 and not found.any(),
                                   f"{esn0:.1f} dB {100 * freq:+.2f}% missed"))
    for point_ok, label in checks:
        ok &= verdict(point_ok, f"L = 64, {label}") == 0
    return verdict(ok, "2% found and 2.5% missed at L = 64")


if __name__ == "__main__":
    sys.exit(main())
