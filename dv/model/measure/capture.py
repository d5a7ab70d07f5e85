import argparse
import sys
from common import demod, draw_carriers, np, params, receiver, verdict

from cnrmodel.generator import BurstSpec

REASON_FREQUENCY = 5
CHUNK = 1000
CAPTURE_LIMIT = 0.0225
SHARE = 0.99
CHECKED_LENGTH = 64
# a found burst decodes as noise above this SER against the sent symbols
NOISE_SER = 0.4

# capture-check rules: with and without the coarse test after a late lock
RULES = {"coarse": dict(late_lock_coarse=True),
         "plain": dict(late_lock_coarse=False)}


def applied_checks(preamble, freq):
    """Checks that a point applies: none found beyond the limit at any length, and at
    CHECKED_LENGTH the found share inside it or the share missed by frequency beyond it."""
    if abs(freq) > CAPTURE_LIMIT:
        return ("none", "missed") if preamble == CHECKED_LENGTH else ("none",)
    return ("found",) if preamble == CHECKED_LENGTH else ()


def offset_list(values):
    return ", ".join(f"{100 * value:g}" for value in sorted(values)) + "%"


def length_list(values):
    return ", ".join(str(value) for value in sorted(values))


def summary(applied, uniform=False):
    """Verdict label naming only the checks that were applied."""
    parts = []
    spread = "uniform over +-" if uniform else ""
    at_length = [f"{spread}{offset_list(applied[name])} {text}" for name, text in
                 (("found", "found"), ("missed", "missed by frequency")) if applied[name]]
    if at_length:
        parts.append(" and ".join(at_length) + f" at L = {CHECKED_LENGTH}")
    if applied["none"]:
        offsets = {freq for freq, _ in applied["none"]}
        lengths = {preamble for _, preamble in applied["none"]}
        parts.append(f"{offset_list(offsets)} never found at L = {length_list(lengths)}")
    return ", ".join(parts)


def main():
    parser = argparse.ArgumentParser(description="frequency capture limit: found at 2%, missed at 2.5%")
    parser.add_argument("--full", action="store_true", help="1,000 bursts per point")
    parser.add_argument("--bursts", type=int, default=None)
    parser.add_argument("--rolloff", type=float, default=0.25)
    parser.add_argument("--ppm", type=float, default=100.0)
    parser.add_argument("--seed", type=int, default=51)
    parser.add_argument("--rule", choices=sorted(RULES), default="coarse")
    parser.add_argument("--no-guard", action="store_true",
                        help="test coarse plus fine against CAPTURE at every length, without the guard G")
    parser.add_argument("--fixed-point", action="store_true", help="the model's RTL word widths")
    parser.add_argument("--cases", nargs="*", default=["64:10", "64:3", "32:10", "32:3"],
                        help="preamble length and Es/N0 in dB, as L:dB")
    parser.add_argument("--offsets", type=float, nargs="*", default=[2.0, -2.0, 2.5, -2.5],
                        help="frequency offsets in %% of the symbol rate")
    parser.add_argument("--uniform", type=float, default=None,
                        help="one point with offsets uniform over +-this %% in place of --offsets")
    parser.add_argument("--payload", type=int, default=256)
    parser.add_argument("--spread", action="store_true",
                        help="preambles of all 32 carriers instead of carrier 5")
    parser.add_argument("--no-hold", action="store_true",
                        help="clock flag from the lock alone, without the class test q >= Q_HOLD")
    args = parser.parse_args()
    if args.bursts is None:
        args.bursts = 1000 if args.full else 200
    settings = dict(RULES[args.rule], capture_guard=not args.no_guard, fixed_point=args.fixed_point,
                    hold_rule=not args.no_hold)
    # a uniform point is labelled by its bound, which lies inside the limit
    if args.uniform is not None:
        args.offsets = [args.uniform]

    guard = "without the guard" if args.no_guard else "less G by length and Es/N0 class"
    spread = f"uniform over +-{args.uniform} %" if args.uniform is not None else "fixed"
    hold = "lock alone" if args.no_hold else "lock and q >= Q_HOLD"
    print(f"QPSK, {args.payload} data symbols, {args.bursts} bursts per point, offsets {spread}, "
          f"+-{args.ppm} ppm, capture limit 2.25 % {guard}, clock flag from {hold}")
    print(f"clock: share of found bursts with the clock flag, noise: found bursts at SER above "
          f"{NOISE_SER} and how many of them have the clock flag")
    print("   L  Es/N0  offset   limit            found   missed(freq)   SER of found   clock    "
          "noise   noise+clock   freq RMS error   max error   found     missed by other reasons")
    ok = True
    checks = []
    reported = []
    cases = [(int(case.split(":")[0]), float(case.split(":")[1])) for case in args.cases]
    applied = {"found": set(), "missed": set(), "none": set()}
    for preamble, _ in cases:
        for freq in (offset / 100 for offset in args.offsets):
            for name in applied_checks(preamble, freq):
                applied[name].add(abs(freq) if name != "none" else (abs(freq), preamble))
    if not any(applied.values()):
        return verdict(False, f"no check applies to these cases, which need an offset beyond "
                              f"{100 * CAPTURE_LIMIT:g}% or L = {CHECKED_LENGTH}")
    for preamble, esn0 in cases:
        template = BurstSpec(modulation="qpsk", preamble=preamble, payload=args.payload,
                             esn0_db=esn0, rolloff=args.rolloff)
        for freq in (offset / 100 for offset in args.offsets):
            rng = np.random.default_rng(args.seed + int(1000 * freq) + preamble)
            carriers = draw_carriers(args.bursts, args.seed) if args.spread else \
                np.full(args.bursts, 5)
            found, freq_miss, errors, estimate, located, reasons, limits = [], [], [], [], [], [], []
            clock, truth = [], []
            # batches of at most CHUNK draw the same bursts as one batch
            for first in range(0, args.bursts, CHUNK):
                count = min(CHUNK, args.bursts - first)
                if args.uniform is None:
                    batch = receiver.make_batch(template, count, rng, ppm_range=args.ppm,
                                                fixed_freq=freq, carrier=carriers[first:first + count])
                else:
                    batch = receiver.make_batch(template, count, rng, ppm_range=args.ppm,
                                                freq_range=freq, carrier=carriers[first:first + count])
                truth.append(np.array([spec.freq for spec in batch.specs]))
                result = receiver.run_batch(batch, demod.Settings(alpha=args.rolloff, **settings))
                found.append(result.outcome == 0)
                freq_miss.append(result.reason == REASON_FREQUENCY)
                # a chunk in which no burst has a peak is never demodulated and has no detail
                errors.append(np.zeros(count, dtype=int) if result.detail is None else
                              receiver.symbol_errors(batch, result))
                clock.append(np.zeros(count, dtype=bool) if result.detail is None else
                             result.detail.carrier_lock)
                estimate.append(result.freq * 2.0)
                located.append(result.search.found)
                reasons.append(result.reason)
                guard = 0.0 if args.no_guard or result.detail is None else \
                    params.capture_guard(preamble, result.detail.esn0[2])
                limits.append(np.broadcast_to(params.CAPTURE_LIMIT - guard, (count,)))
                if abs(freq) > CAPTURE_LIMIT and args.uniform is None:
                    for row in np.nonzero(found[-1])[0]:
                        spec = batch.specs[row]
                        print(f"      found at {100 * freq:+.2f}%: burst {first + row}, carrier {spec.carrier}, "
                              f"seed {spec.seed}, frequency {100 * estimate[-1][row]:.3f}%, "
                              f"class {result.detail.esn0[2][row]}")
            found, freq_miss, errors, estimate, located, reasons, limits, clock, truth = (
                np.concatenate(parts) for parts in (found, freq_miss, errors, estimate, located, reasons,
                                                    limits, clock, truth))
            limits = limits[located] if located.any() else limits
            span = f"{100 * limits.min():.2f}%" if limits.min() == limits.max() else \
                f"{100 * limits.min():.2f} to {100 * limits.max():.2f}%"
            codes, counts = np.unique(reasons[(reasons != 0) & (reasons != REASON_FREQUENCY)],
                                      return_counts=True)
            other = ", ".join(f"{receiver.REASONS[code]} {count}" for code, count in zip(codes, counts))
            ser = f"{errors[found].sum() / (found.sum() * template.payload):.2e}" if found.any() else "-"
            noise = found & (errors > NOISE_SER * template.payload)
            if found.any():
                clocked = f"{clock[found].mean():.4f}"
                noisy = f"{noise.sum() / found.sum():.4f}"
            else:
                clocked = noisy = "-"
            if located.any():
                rms = f"{100 * np.sqrt(np.mean((estimate[located] - truth[located]) ** 2)):.3f}%"
                worst = f"{100 * np.max(np.abs(estimate[located] - truth[located])):.3f}%"
            else:
                rms = worst = "-"
            point = f"+-{100 * freq:.2f}%" if args.uniform is not None else f"{100 * freq:+5.2f}%"
            print(f"{preamble:4d}  {esn0:5.1f}  {point}  {span:15s}  {found.mean():7.4f}   "
                  f"{freq_miss.mean():7.4f}         {ser:>8s}       {clocked:6s}   {noisy:6s}  "
                  f"{f'{(noise & clock).sum()}/{noise.sum()}':11s}   {rms:6s}           "
                  f"{worst:6s}      {f'{found.sum()}/{len(found)}':9s} {other or '-'}")
            label = f"L = {preamble}, {esn0:.1f} dB {point}"
            if not located.any():
                checks.append((False, f"{label} no burst located of {len(located)}, "
                                      "so the frequency error is undefined"))
            if abs(freq) > CAPTURE_LIMIT:
                checks.append((not found.any(), f"{label} none found ({found.sum()} found)"))
                share = f"{label} missed {100 * freq_miss.mean():.1f} % by frequency"
                if preamble == CHECKED_LENGTH:
                    checks.append((freq_miss.mean() >= SHARE, share))
                else:
                    reported.append(f"{share} (reported)")
            elif preamble == CHECKED_LENGTH:
                checks.append((found.mean() >= SHARE, f"{label} found {100 * found.mean():.1f} %"))
            else:
                reported.append(f"{label} found {100 * found.mean():.1f} % (reported)")
    for line in reported:
        print(line)
    for point_ok, label in checks:
        ok &= verdict(point_ok, label) == 0
    return verdict(ok, summary(applied, args.uniform is not None))


if __name__ == "__main__":
    sys.exit(main())
