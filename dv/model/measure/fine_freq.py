import argparse
import sys
from common import demod, np, receiver, verdict

from cnrmodel import params
from cnrmodel.generator import BurstSpec

FROM_LOCK_MIN = 8


def main():
    parser = argparse.ArgumentParser(description="fine frequency: whole-preamble fit against the fit from the lock on")
    parser.add_argument("--bursts", type=int, default=2000)
    parser.add_argument("--esn0", type=float, default=3.0)
    parser.add_argument("--seed", type=int, default=67)
    args = parser.parse_args()

    print(f"QPSK, Es/N0 {args.esn0} dB, frequency uniform over +-2 %, +-100 ppm, roll-off 0.25")
    print("   L   bursts   located   whole preamble RMS   from lock: fitted   whole RMS   from lock RMS")
    ok = True
    for preamble in (32, 64, 128):
        template = BurstSpec(modulation="qpsk", preamble=preamble, payload=16, esn0_db=args.esn0, rolloff=0.25)
        rng = np.random.default_rng(args.seed + preamble)
        whole, paired_whole, paired_lock = [], [], []
        done = 0
        while done < args.bursts:
            count = min(250, args.bursts - done)
            batch = receiver.make_batch(template, count, rng, freq_range=0.02, ppm_range=100.0)
            result = receiver.run_batch(batch, demod.Settings(alpha=0.25), trace=True)
            trace = result.detail.trace
            measured = trace["measured"][:, :preamble]
            truth = np.array([spec.freq for spec in batch.specs])
            coarse = result.search.freq * params.SPS
            slope, _ = demod.fine_fit(measured, np.ones(count, dtype=np.int64))
            lock_slope, points = demod.fine_fit(measured, trace["lock_symbol"])
            error = coarse + slope / (2 * np.pi) - truth
            lock_error = coarse + lock_slope / (2 * np.pi) - truth
            located = result.search.found
            paired = located & (points >= FROM_LOCK_MIN)
            whole.append(error[located])
            paired_whole.append(error[paired])
            paired_lock.append(lock_error[paired])
            done += count
        rms = lambda parts: np.sqrt(np.mean(np.concatenate(parts) ** 2))
        located = len(np.concatenate(whole))
        fitted = len(np.concatenate(paired_lock))
        print(f"{preamble:4d}  {args.bursts:7d}  {located:8d}   {100 * rms(whole):15.4f} %   {fitted:17d}   "
              f"{100 * rms(paired_whole):7.4f} %   {100 * rms(paired_lock):11.4f} %")
        ok &= rms(paired_whole) < rms(paired_lock)
    return verdict(ok, "the whole-preamble fit has the lower RMS error at every length")


if __name__ == "__main__":
    sys.exit(main())
