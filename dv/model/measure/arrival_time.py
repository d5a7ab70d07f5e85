import argparse
import sys

from common import demod, np, run_batches, verdict

from cnrmodel.generator import BurstSpec

TARGET = 0.02


def mcrb(esn0_db, preamble, alpha):
    """Modified Cramer-Rao bound on the arrival time, symbols RMS."""
    from cnrmodel.interp import raised_cosine_curvature
    curvature = -raised_cosine_curvature(alpha) * 4.0
    return 1.0 / np.sqrt(2.0 * 10 ** (esn0_db / 10) * preamble * curvature)


def measure(args, alpha, derivative):
    template = BurstSpec(modulation="qpsk", preamble=args.preamble, payload=args.payload,
                         esn0_db=args.esn0, rolloff=alpha)
    settings = demod.Settings(alpha=alpha, derivative=derivative)
    errors, missed = [], 0
    for batch, result in run_batches(template, args.bursts, args.seed, settings=settings,
                                     freq_range=args.freq, ppm_range=args.ppm):
        truth = np.array([t.arrival for t in batch.truths])
        found = result.outcome == 0
        missed += int(np.sum(~found))
        errors.append((result.arrival[found] - truth[found]) / 2.0)
    errors = np.concatenate(errors)
    return errors, missed


def main():
    parser = argparse.ArgumentParser(description="arrival-time RMS error against truth")
    parser.add_argument("--full", action="store_true", help="2,000 bursts per roll-off")
    parser.add_argument("--bursts", type=int, default=None)
    parser.add_argument("--esn0", type=float, default=10.0)
    parser.add_argument("--preamble", type=int, default=64)
    parser.add_argument("--payload", type=int, default=32)
    parser.add_argument("--freq", type=float, default=0.02)
    parser.add_argument("--ppm", type=float, default=100.0)
    parser.add_argument("--rolloff", type=float, nargs="*", default=None)
    parser.add_argument("--derivative", choices=("differentiator", "lagrange", "both"),
                        default="differentiator")
    parser.add_argument("--seed", type=int, default=11)
    args = parser.parse_args()
    if args.bursts is None:
        args.bursts = 2000 if args.full else 400
    if args.rolloff is None:
        args.rolloff = [0.20, 0.25, 0.35] if args.full else [0.20]
    methods = ("differentiator", "lagrange") if args.derivative == "both" else (args.derivative,)

    print(f"QPSK, Es/N0 {args.esn0} dB, L = {args.preamble}, {args.bursts} bursts, "
          f"frequency within +-{100 * args.freq:.2f}% of symbol rate, +-{args.ppm} ppm")
    print("rolloff  derivative       found   mean (sym)   RMS (sym)   MCRB (sym)")
    ok = True
    for alpha in args.rolloff:
        for method in methods:
            errors, missed = measure(args, alpha, method)
            rms = float(np.sqrt(np.mean(errors ** 2)))
            print(f"{alpha:5.2f}    {method:14s} {len(errors):6d}   {np.mean(errors):+.5f}"
                  f"     {rms:.5f}     {mcrb(args.esn0, args.preamble, alpha):.5f}")
            if method == "differentiator":
                ok &= rms <= TARGET and missed == 0
    return verdict(ok, f"arrival RMS <= {TARGET} symbol")


if __name__ == "__main__":
    sys.exit(main())
