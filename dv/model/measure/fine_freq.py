import argparse
import sys
from common import demod, np, receiver, verdict

from cnrmodel import params
from cnrmodel.generator import BurstSpec


def centre_error(centre, known):
    """Im(x d*) of the rotated centre sample, held at a quarter turn once Re(x d*) is negative."""
    product = centre * np.conj(known)
    return np.where(product.real < 0, np.sign(product.imag) * np.pi / 2, product.imag)


def main():
    parser = argparse.ArgumentParser(description="fine frequency: detector error against rotated centre sample")
    parser.add_argument("--bursts", type=int, default=2000)
    parser.add_argument("--esn0", type=float, default=3.0)
    parser.add_argument("--seed", type=int, default=67)
    args = parser.parse_args()

    print(f"QPSK, Es/N0 {args.esn0} dB, frequency uniform over +-2 %, +-100 ppm, roll-off 0.25")
    print("   L   bursts   fitted   detector error RMS   centre sample RMS")
    ok = True
    for preamble in (32, 64):
        template = BurstSpec(modulation="qpsk", preamble=preamble, payload=16, esn0_db=args.esn0, rolloff=0.25)
        rng = np.random.default_rng(args.seed + preamble)
        errors = {"detector": [], "centre": []}
        done = 0
        while done < args.bursts:
            count = min(250, args.bursts - done)
            batch = receiver.make_batch(template, count, rng, freq_range=0.02, ppm_range=100.0)
            result = receiver.run_batch(batch, demod.Settings(alpha=0.25), trace=True)
            trace = result.detail.trace
            known = batch.frame.known[:, :preamble]
            loop_phase = trace["loop_phase"][:, :preamble]
            measured = {
                "detector": loop_phase + trace["detector"][:, :preamble],
                "centre": loop_phase + centre_error(trace["centre"][:, :preamble], known),
            }
            truth = np.array([spec.freq for spec in batch.specs])
            for name, phases in measured.items():
                slope, points = demod.fine_fit(phases, trace["lock_symbol"])
                fitted = result.search.found & (points >= params.CARRIER_FIT_MIN)
                estimate = result.search.freq * params.SPS + slope / (2 * np.pi)
                errors[name].append((estimate - truth)[fitted])
            done += count
        rms = {name: np.sqrt(np.mean(np.concatenate(parts) ** 2)) for name, parts in errors.items()}
        fitted = len(np.concatenate(errors["detector"]))
        print(f"{preamble:4d}  {args.bursts:7d}  {fitted:7d}   {100 * rms['detector']:15.4f} %   "
              f"{100 * rms['centre']:14.4f} %")
        ok &= rms["detector"] < rms["centre"]
    return verdict(ok, "detector error has the lower RMS error at L = 32 and 64")


if __name__ == "__main__":
    sys.exit(main())
