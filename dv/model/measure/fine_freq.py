import argparse
import sys
from common import demod, np, receiver, verdict

from cnrmodel import params
from cnrmodel.generator import BurstSpec

UNITS = 65536 / params.SPS
PREAMBLES = (32, 64, 128)


def bound(preamble, esn0_db):
    """Cramer-Rao bound of a data-aided frequency estimate over L known symbols, cycles per symbol."""
    snr = 10 ** (esn0_db / 10)
    return np.sqrt(6 / ((2 * np.pi) ** 2 * snr * preamble * (preamble ** 2 - 1)))


def batches(preamble, esn0, bursts, seed, trace, fixed_point):
    template = BurstSpec(modulation="qpsk", preamble=preamble, payload=16, esn0_db=esn0, rolloff=0.25)
    rng = np.random.default_rng(seed + preamble)
    done = 0
    while done < bursts:
        count = min(250, bursts - done)
        batch = receiver.make_batch(template, count, rng, freq_range=0.02, ppm_range=100.0)
        yield batch, receiver.run_batch(batch, demod.Settings(alpha=0.25, fixed_point=fixed_point),
                                          trace=trace)
        done += count


def class_terms(result):
    located = result.search.found
    return tuple(term[located] for term in result.detail.esn0)


def fine_table(args):
    print(f"QPSK, Es/N0 {args.esn0} dB, frequency uniform over +-2 %, +-100 ppm, roll-off 0.25, "
          f"{args.bursts} bursts per length" + (", fixed-point model" if args.fixed_point else ""))
    print("   L  located   bound      RMS 8      max 8     RMS 16     max 16   fixed RMS   "
          "fixed - float (units)")
    ok = True
    terms = {}
    for preamble in PREAMBLES:
        errors = {"float": [], "long": [], "fixed": []}
        difference, classes = [], []
        for batch, result in batches(preamble, args.esn0, args.bursts, args.seed, True, args.fixed_point):
            located = result.search.found
            centre = result.detail.trace["centre"][:, :preamble]
            known = batch.frame.known[:, :preamble]
            truth = np.array([spec.freq for spec in batch.specs]) - result.search.freq * params.SPS
            estimates = {"float": demod.fine_estimate(centre, known, False),
                         "long": demod.fine_estimate(centre, known, False, segment=16),
                         "fixed": demod.fine_estimate(demod.to_sample(centre), known, True)}
            for name, estimate in estimates.items():
                errors[name].append((estimate - truth)[located])
            difference.append(((estimates["fixed"] - estimates["float"]) * UNITS)[located])
            classes.append(class_terms(result))
        terms[preamble] = classes
        errors = {name: np.concatenate(parts) for name, parts in errors.items()}
        difference = np.concatenate(difference)
        rms = {name: np.sqrt(np.mean(error ** 2)) for name, error in errors.items()}
        worst = {name: np.max(np.abs(error)) for name, error in errors.items()}
        print(f"{preamble:4d}  {len(difference):7d}  {100 * bound(preamble, args.esn0):6.4f} %  "
              f"{100 * rms['float']:6.4f} %  {100 * worst['float']:6.4f} %  {100 * rms['long']:6.4f} %  "
              f"{100 * worst['long']:6.4f} %  {100 * rms['fixed']:6.4f} %   "
              f"RMS {np.sqrt(np.mean(difference ** 2)):.3f}, max {np.max(np.abs(difference)):.3f}")
        ok &= np.max(np.abs(difference)) <= 1.0
    return ok, terms


def class_table(args, fine_terms):
    print()
    print(f"Es/N0 class estimate 10 log10(s / n) less the true Es/N0, dB, over located bursts, "
          f"{args.bursts} bursts per point")
    print("   L  Es/N0  located    mean     RMS   99.9 %  largest over   s <= 0   n <= 0   class")
    unusable = []
    for preamble in PREAMBLES:
        for esn0 in args.class_esn0:
            if esn0 == args.esn0:
                parts = fine_terms[preamble]
            else:
                parts = [class_terms(result) for _, result in
                         batches(preamble, esn0, args.bursts, args.seed, False, args.fixed_point)]
            signal, noise, classes = (np.concatenate(part) for part in zip(*parts))
            # an estimate with s or n at or below zero has no finite value and is counted apart
            finite = (signal > 0) & (noise > 0)
            if not finite.any():
                span = f"{classes.min()} to {classes.max()}" if len(classes) else "-"
                print(f"{preamble:4d}  {esn0:5.1f}  {len(signal):7d}  {'-':>6s}  {'-':>6s}  {'-':>7s}  "
                      f"{'-':>12s}   {np.sum(signal <= 0):6d}   {np.sum(noise <= 0):6d}   {span}")
                unusable.append(f"L = {preamble} at {esn0:.1f} dB")
                continue
            error = 10 * np.log10(signal[finite] / noise[finite]) - esn0
            print(f"{preamble:4d}  {esn0:5.1f}  {len(signal):7d}  {np.mean(error):+6.2f}  "
                  f"{np.sqrt(np.mean(error ** 2)):6.2f}  {np.quantile(error, 0.999):+7.2f}  "
                  f"{np.max(error):+12.2f}   {np.sum(signal <= 0):6d}   {np.sum(noise <= 0):6d}   "
                  f"{classes.min()} to {classes.max()}")
    return unusable


def main():
    parser = argparse.ArgumentParser(description="fine frequency: the segment estimate against the bound, "
                                     "its fixed-point arithmetic and its segment length, and the spread "
                                     "of the Es/N0 class estimate")
    parser.add_argument("--bursts", type=int, default=2000)
    parser.add_argument("--esn0", type=float, default=3.0)
    parser.add_argument("--class-esn0", type=float, nargs="*", default=[3.0, 10.0, 25.0],
                        help="levels of the class estimate's spread in dB")
    parser.add_argument("--seed", type=int, default=67)
    parser.add_argument("--fixed-point", action="store_true", help="run the model at the RTL's word widths")
    args = parser.parse_args()

    ok, terms = fine_table(args)
    unusable = class_table(args, terms)
    status = verdict(ok, "the fixed-point estimate lies within one descriptor unit of the float one on every "
                         "burst")
    if unusable:
        status = verdict(False, "no located burst has s > 0 and n > 0, so no class estimate was usable, at "
                                + ", ".join(unusable))
    return status


if __name__ == "__main__":
    sys.exit(main())
