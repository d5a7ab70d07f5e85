import argparse
import sys

from common import np, params, receiver, run_batches, verdict

from cnrmodel.generator import BurstSpec

DETECT_TARGET = 0.99
ARRIVAL_TARGET = 0.02
FULL_SCALE = (1 << (params.IN_W - 1)) - 1


def full_scale_esn0(noise):
    """Es/N0 of a burst whose matched-filter peak reaches the input's full scale, rounded down."""
    return np.floor(100 * 20 * np.log10(FULL_SCALE / (noise * np.sqrt(2.0)))) / 100


def main():
    parser = argparse.ArgumentParser(description="strong bursts at a fixed noise level against truth")
    parser.add_argument("--bursts", type=int, default=100)
    parser.add_argument("--noise", type=float, default=24.0)
    parser.add_argument("--esn0", type=float, nargs="*", default=None,
                        help="levels in dB (default 10, 14, 20, 26 and 32 dB and the full-scale level)")
    parser.add_argument("--preambles", type=int, nargs="*", default=[32, 64, 128])
    parser.add_argument("--seed", type=int, default=29)
    args = parser.parse_args()
    if args.esn0 is None:
        args.esn0 = [10.0, 14.0, 20.0, 26.0, 32.0, full_scale_esn0(args.noise)]

    print(f"QPSK, {args.noise} LSB of noise per rail, {args.bursts} bursts per point, frequency within "
          "+-2 % of symbol rate, +-100 ppm, roll-off 0.25")
    print("   L   Es/N0   radius   found    gain / truth gain (median, worst)   arrival RMS (sym)")
    ok = True
    for preamble in args.preambles:
        for esn0 in args.esn0:
            template = BurstSpec(modulation="qpsk", preamble=preamble, payload=32, esn0_db=esn0,
                                 rolloff=0.25)
            found, ratios, errors = 0, [], []
            for batch, result in run_batches(template, args.bursts, args.seed + preamble,
                                             noise_rms=args.noise, freq_range=0.02, ppm_range=100.0):
                radius = np.array([t.amplitude for t in batch.truths])
                located = result.search.found
                gain = receiver.gain_word(result.search.amplitude * receiver.history_scale())
                ratios.append(gain[located] / receiver.gain_word(radius)[located])
                truth = np.array([t.arrival for t in batch.truths])
                hit = result.outcome == 0
                found += int(np.sum(hit))
                errors.append((result.arrival[hit] - truth[hit]) / 2.0)
            ratios = np.concatenate(ratios)
            errors = np.concatenate(errors)
            rate = found / args.bursts
            rms = float(np.sqrt(np.mean(errors ** 2))) if errors.size else float("inf")
            worst = float(np.max(ratios)) if ratios.size else float("nan")
            median = float(np.median(ratios)) if ratios.size else float("nan")
            print(f"{preamble:4d}  {esn0:5.1f}  {batch.truths[0].amplitude:7.1f}  {100 * rate:5.1f} %"
                  f"    {median:6.3f}  {worst:6.3f}                        {rms:.5f}")
            ok &= rate >= DETECT_TARGET and rms <= ARRIVAL_TARGET
    return verdict(ok, f"found >= {100 * DETECT_TARGET:.0f} % and arrival RMS <= {ARRIVAL_TARGET} symbol "
                       "at every point")


if __name__ == "__main__":
    sys.exit(main())
