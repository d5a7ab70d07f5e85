import argparse
import sys

from common import carrier_label, demod, draw_carriers, np, run_batches, verdict

from cnrmodel import params
from cnrmodel.generator import BurstSpec

TARGET = 0.99


def main():
    parser = argparse.ArgumentParser(description="detection rate at low Es/N0 per preamble length")
    parser.add_argument("--full", action="store_true", help="2,000 bursts per length")
    parser.add_argument("--bursts", type=int, default=None)
    parser.add_argument("--esn0", type=float, default=3.0)
    parser.add_argument("--preambles", type=int, nargs="*", default=[32, 64, 128])
    parser.add_argument("--modulation", default="qpsk")
    parser.add_argument("--rolloff", type=float, default=0.25)
    parser.add_argument("--freq", type=float, default=0.02)
    parser.add_argument("--ppm", type=float, default=100.0)
    parser.add_argument("--window", type=int, default=16)
    parser.add_argument("--seed", type=int, default=31)
    parser.add_argument("--carrier", type=int, choices=range(params.NUM_CARRIERS), metavar="CARRIER",
                        help="send this carrier's preamble only (default: the carrier of each burst "
                        "drawn over all carriers)")
    parser.add_argument("--halfway", action="store_true",
                        help="also test the points halfway between the two sample phases")
    args = parser.parse_args()
    if args.bursts is None:
        args.bursts = 2000 if args.full else 300

    print(f"{args.modulation.upper()}, Es/N0 {args.esn0} dB, {args.bursts} bursts per length, "
          f"frequency +-{100 * args.freq:.1f}%, +-{args.ppm} ppm, window {args.window} symbols, "
          f"{carrier_label(args.carrier)}" + (", halfway candidates" if args.halfway else ""))
    print("   L   passed   located   found    missed by reason")
    ok = True
    for preamble in args.preambles:
        template = BurstSpec(modulation=args.modulation, preamble=preamble, payload=16,
                             esn0_db=args.esn0, rolloff=args.rolloff, window=args.window)
        passed = found = located = total = 0
        reasons = np.zeros(16, dtype=np.int64)
        settings = demod.Settings(alpha=args.rolloff, halfway_candidates=args.halfway)
        seed = args.seed + preamble
        carriers = draw_carriers(args.bursts, seed, args.carrier)
        for batch, result in run_batches(template, args.bursts, seed, settings=settings,
                                         carriers=carriers, freq_range=args.freq,
                                         ppm_range=args.ppm, window=args.window):
            truth = np.array([t.arrival for t in batch.truths]) + params.MF_DELAY
            coarse = result.search.peak + result.search.frac
            hit = result.search.found & (np.abs(coarse - truth) <= 1.0)
            passed += int(np.sum(result.search.found))
            located += int(np.sum(hit))
            found += int(np.sum((result.outcome == 0) & hit))
            reasons += np.bincount(result.reason[result.outcome != 0], minlength=16)
            total += len(truth)
        rate = found / total
        detail = ", ".join(f"{name} {count}" for name, count in
                           zip(("none", "no_peak", "timing", "training", "carrier", "frequency",
                                "ambiguity"), reasons[:7]) if count)
        print(f"{preamble:4d}  {passed / total:7.4f}  {located / total:7.4f}  {rate:7.4f}   "
              f"{detail or '-'}")
        ok &= rate >= TARGET
    return verdict(ok, f"found >= {TARGET:.0%} at every length")


if __name__ == "__main__":
    sys.exit(main())
