import argparse
import sys

from common import demod, np, receiver, verdict

from cnrmodel import params
from cnrmodel.generator import BurstSpec

BOUND = 1.0


def compare(template, count, seed, echo):
    rng = np.random.default_rng(seed)
    batch = receiver.make_batch(template, count, rng, freq_range=0.02, ppm_range=100.0,
                                echo_db=echo)
    exact = receiver.run_batch(batch, demod.Settings(alpha=template.rolloff))
    rounded = receiver.run_batch(batch, demod.Settings(alpha=template.rolloff, fixed_point=True))
    same = ((exact.outcome == rounded.outcome)
            & np.all(exact.detail.decisions == rounded.detail.decisions, axis=-1))
    keep = same & (exact.outcome == 0)
    limit = (1 << (params.SOFT_W - 1)) - 1
    z_exact = params.SOFT_SCALE * exact.detail.soft[keep]
    z_rounded = params.SOFT_SCALE * rounded.detail.soft[keep]
    diff = np.zeros(z_exact.shape)
    for part in (np.real, np.imag):
        a = np.clip(part(z_exact), -limit - 1, limit)
        b = np.clip(np.floor(part(z_rounded) + 0.5), -limit - 1, limit)
        diff = np.maximum(diff, np.abs(a - b))
    return same.mean(), diff


def main():
    parser = argparse.ArgumentParser(description="soft-symbol error of a rounded datapath")
    parser.add_argument("--full", action="store_true")
    parser.add_argument("--bursts", type=int, default=None)
    parser.add_argument("--seed", type=int, default=71)
    args = parser.parse_args()
    if args.bursts is None:
        args.bursts = 200 if args.full else 30

    print("float model against the model with sample words, taps and phase rounded")
    print("case                        same decisions   max |diff|   99.9%     mean (soft LSB)")
    ok = True
    cases = [
        ("QPSK 20 dB", BurstSpec(modulation="qpsk", preamble=64, payload=512, esn0_db=20.0), None),
        ("8PSK 20 dB echo pilots", BurstSpec(modulation="8psk", preamble=64, payload=512,
                                             esn0_db=20.0, pilot_len=2, pilot_spacing=32,
                                             pilot_pattern=5), -12.0),
        ("8PSK 14 dB echo", BurstSpec(modulation="8psk", preamble=64, payload=512,
                                      esn0_db=14.0), -12.0),
        ("QPSK 10 dB", BurstSpec(modulation="qpsk", preamble=64, payload=512, esn0_db=10.0), None),
    ]
    for name, template, echo in cases:
        share, diff = compare(template, args.bursts, args.seed, echo)
        print(f"{name:28s} {share:8.3f}        {diff.max():7.3f}    {np.quantile(diff, 0.999):6.3f}"
              f"    {diff.mean():.3f}")
        ok &= diff.max() <= BOUND
    return verdict(ok, f"rounded datapath within {BOUND} soft LSB of the model")


if __name__ == "__main__":
    sys.exit(main())
