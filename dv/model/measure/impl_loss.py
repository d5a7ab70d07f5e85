import argparse
import sys
import time

from common import demod, np, receiver, run_batches, verdict
from scipy import integrate, optimize
from scipy.special import erfc

from cnrmodel.generator import ORDER, BurstSpec

TARGET_DB = 0.5
POINTS = {"qpsk": 1e-3, "8psk": 1e-2}


def theory_ser(modulation, esn0):
    """Symbol error rate of coherent M-PSK in AWGN, Es/N0 linear."""
    order = ORDER[modulation]
    if order == 2:
        return 0.5 * erfc(np.sqrt(esn0))
    if order == 4:
        q = 0.5 * erfc(np.sqrt(esn0 / 2.0))
        return 2 * q - q * q
    limit = np.pi * (order - 1) / order
    value, _ = integrate.quad(
        lambda phi: np.exp(-esn0 * np.sin(np.pi / order) ** 2 / np.sin(phi) ** 2), 0, limit)
    return value / np.pi


def theory_esn0_db(modulation, ser):
    return optimize.brentq(lambda db: np.log(theory_ser(modulation, 10 ** (db / 10))) - np.log(ser),
                           0.0, 30.0)


def run_point(args, modulation, esn0_db, pilots):
    template = BurstSpec(modulation=modulation, preamble=args.preamble, payload=args.payload,
                         esn0_db=esn0_db, rolloff=args.rolloff,
                         pilot_len=1 if pilots else 0, pilot_spacing=16, pilot_pattern=0b0110)
    settings = demod.Settings(alpha=args.rolloff)
    errors = symbols = missed = slips = blocks = clocked = 0
    for batch, result in run_batches(template, args.bursts, args.seed, settings=settings,
                                     freq_range=args.freq, ppm_range=args.ppm,
                                     echo_db=args.echo or None):
        found = result.outcome == 0
        missed += int(np.sum(~found))
        per_burst = receiver.symbol_errors(batch, result)
        errors += int(np.sum(per_burst[found]))
        symbols += int(np.sum(found)) * args.payload
        slips += int(np.sum(result.detail.slips[found]))
        clocked += int(np.sum(result.detail.carrier_lock[found]))
        if pilots:
            blocks += int(np.sum(found)) * ((args.payload - 1) // 16)
    return errors, symbols, missed, slips, blocks, clocked


def main():
    parser = argparse.ArgumentParser(description="implementation loss against M-PSK theory")
    parser.add_argument("--full", action="store_true")
    parser.add_argument("--bursts", type=int, default=None, help="bursts per point")
    parser.add_argument("--modulation", nargs="*", default=["qpsk", "8psk"])
    parser.add_argument("--pilots", choices=("off", "on", "both"), default="both")
    parser.add_argument("--preamble", type=int, default=64)
    parser.add_argument("--payload", type=int, default=2048)
    parser.add_argument("--rolloff", type=float, default=0.25)
    parser.add_argument("--freq", type=float, default=0.02)
    parser.add_argument("--ppm", type=float, default=100.0)
    parser.add_argument("--echo", type=float, default=-12.0, help="echo at T/2 in dB, 0 for none")
    parser.add_argument("--seed", type=int, default=23)
    args = parser.parse_args()
    if args.bursts is None:
        args.bursts = 400 if args.full else 40
    offsets = (0.0, 0.25, 0.5, 0.75) if args.full else (0.5,)
    pilot_runs = {"off": (False,), "on": (True,), "both": (False, True)}[args.pilots]

    print(f"{args.payload}-symbol bursts, L = {args.preamble}, roll-off {args.rolloff}, "
          f"frequency +-{100 * args.freq:.1f}%, +-{args.ppm} ppm, "
          f"{f'echo {args.echo} dB at T/2' if args.echo else 'no echo'}, "
          f"{args.bursts} bursts per point")
    print("mod    pilots  Es/N0   theory SER  model SER   errors  missed  slips/block  clock")
    ok = True
    for modulation in args.modulation:
        target = POINTS[modulation]
        reference = theory_esn0_db(modulation, target)
        for pilots in pilot_runs:
            measured = []
            for offset in offsets:
                esn0 = reference + offset
                start = time.time()
                errors, symbols, missed, slips, blocks, clocked = run_point(args, modulation, esn0,
                                                                            pilots)
                ser = errors / max(symbols, 1)
                measured.append((esn0, ser))
                slip_rate = f"{slips / blocks:.2e}" if blocks else "-"
                print(f"{modulation:5s}  {'P=1' if pilots else 'none':6s} {esn0:6.2f}  "
                      f"{theory_ser(modulation, 10 ** (esn0 / 10)):.3e}   {ser:.3e}  "
                      f"{errors:7d}  {missed:6d}  {slip_rate:>10s}  {clocked}/{args.bursts - missed}"
                      f"   ({time.time() - start:.0f} s)")
                ok &= missed == 0
            loss = loss_estimate(measured, target, reference)
            print(f"       implementation loss at SER {target:g}: {loss}")
            at_limit = dict(measured).get(reference + 0.5)
            ok &= at_limit is not None and at_limit <= target
    return verdict(ok, f"SER at theory + {TARGET_DB} dB within the target")


def loss_estimate(measured, target, reference):
    """Es/N0 where log SER crosses the target, interpolated, minus theory."""
    points = sorted(measured)
    for (e0, s0), (e1, s1) in zip(points, points[1:]):
        if s0 >= target >= s1 > 0:
            crossing = e0 + (np.log(s0) - np.log(target)) / (np.log(s0) - np.log(s1)) * (e1 - e0)
            return f"{crossing - reference:.2f} dB"
    if points[-1][1] > target:
        return f"more than {points[-1][0] - reference:.2f} dB"
    return f"less than {points[0][0] - reference:.2f} dB"


if __name__ == "__main__":
    sys.exit(main())
