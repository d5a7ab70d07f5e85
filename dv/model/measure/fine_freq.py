import argparse
import sys
from common import demod, np, receiver, verdict

from cnrmodel import params
from cnrmodel.generator import BurstSpec

UNITS = 65536 / params.SPS


def bound(preamble, esn0_db):
    """Cramer-Rao bound of a data-aided frequency estimate over L known symbols, cycles per symbol."""
    snr = 10 ** (esn0_db / 10)
    return np.sqrt(6 / ((2 * np.pi) ** 2 * snr * preamble * (preamble ** 2 - 1)))


def main():
    parser = argparse.ArgumentParser(description="fine frequency: the segment estimate against the bound, "
                                     "its fixed-point arithmetic and its segment length")
    parser.add_argument("--bursts", type=int, default=2000)
    parser.add_argument("--esn0", type=float, default=3.0)
    parser.add_argument("--seed", type=int, default=67)
    args = parser.parse_args()

    print(f"QPSK, Es/N0 {args.esn0} dB, frequency uniform over +-2 %, +-100 ppm, roll-off 0.25, "
          f"{args.bursts} bursts per length")
    print("   L  located   bound      RMS 8      max 8     RMS 16     max 16   fixed RMS   "
          "fixed - float (units)")
    ok = True
    for preamble in (32, 64, 128):
        template = BurstSpec(modulation="qpsk", preamble=preamble, payload=16, esn0_db=args.esn0, rolloff=0.25)
        rng = np.random.default_rng(args.seed + preamble)
        errors = {"float": [], "long": [], "fixed": []}
        difference = []
        done = 0
        while done < args.bursts:
            count = min(250, args.bursts - done)
            batch = receiver.make_batch(template, count, rng, freq_range=0.02, ppm_range=100.0)
            result = receiver.run_batch(batch, demod.Settings(alpha=0.25), trace=True)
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
            done += count
        errors = {name: np.concatenate(parts) for name, parts in errors.items()}
        difference = np.concatenate(difference)
        rms = {name: np.sqrt(np.mean(error ** 2)) for name, error in errors.items()}
        worst = {name: np.max(np.abs(error)) for name, error in errors.items()}
        print(f"{preamble:4d}  {len(difference):7d}  {100 * bound(preamble, args.esn0):6.4f} %  "
              f"{100 * rms['float']:6.4f} %  {100 * worst['float']:6.4f} %  {100 * rms['long']:6.4f} %  "
              f"{100 * worst['long']:6.4f} %  {100 * rms['fixed']:6.4f} %   "
              f"RMS {np.sqrt(np.mean(difference ** 2)):.3f}, max {np.max(np.abs(difference)):.3f}")
        ok &= np.max(np.abs(difference)) <= 1.0
    return verdict(ok, "the fixed-point estimate lies within one descriptor unit of the float one on every burst")


if __name__ == "__main__":
    sys.exit(main())
