import os

# one thread per process, since the points run in parallel
for name in ("OMP_NUM_THREADS", "OPENBLAS_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(name, "1")

import argparse  # noqa: E402
import multiprocessing  # noqa: E402
import pathlib  # noqa: E402
import sys  # noqa: E402
import time  # noqa: E402

from common import carrier_label, demod, draw_carriers, np, params, receiver  # noqa: E402
from loss_budget import truth_of  # noqa: E402
from scipy.special import erfc  # noqa: E402

from cnrmodel.generator import ORDER, BurstSpec  # noqa: E402

MODULATIONS = ("bpsk", "qpsk", "8psk")
ESN0 = tuple(range(3, 15))
LOSS_SHARE = 0.02
DOC_SHARE = 0.002                # share of doc/units.rst
STEP = 5                         # cycles per sample * 2^16
LARGEST = 2000                   # no point runs beyond this residual
DOC = pathlib.Path(__file__).resolve().parents[3] / "doc" / "units.rst"
DOC_NAMES = {"BPSK": "bpsk", "QPSK": "qpsk", "8PSK": "8psk"}


class Undecided(Exception):
    pass


def q_function(x):
    return 0.5 * erfc(x / np.sqrt(2.0))


def theory_ser(modulation, esn0_db):
    """M-PSK symbol error rate, exact for BPSK and QPSK and the two-neighbour bound for 8PSK."""
    esn0 = 10 ** (esn0_db / 10)
    order = ORDER[modulation]
    if order == 2:
        return q_function(np.sqrt(2 * esn0))
    if order == 4:
        q = q_function(np.sqrt(esn0))
        return 2 * q - q * q
    return 2 * q_function(np.sqrt(2 * esn0) * np.sin(np.pi / order))


def doc_table():
    """H_M(e) of doc/units.rst, by modulation, in the order of its Es/N0 header."""
    lines = DOC.read_text().splitlines()
    header = [number for number, line in enumerate(lines) if line.startswith("e (dB)")]
    if len(header) != 1:
        raise Undecided(f"{DOC.name}: {len(header)} tables headed 'e (dB)', expected one")
    start = header[0]
    esn0 = tuple(int(word) for word in lines[start].split()[2:])
    table = {}
    for line in lines[start + 1:]:
        words = line.split()
        if not words or set(line.strip()) <= {"=", " "}:
            if table:
                break
            continue
        if words[0] not in DOC_NAMES or len(words) != len(esn0) + 1:
            raise Undecided(f"{DOC.name}: unparsed row of the H table: {line!r}")
        table[DOC_NAMES[words[0]]] = dict(zip(esn0, (None if word == "none" else float(word)
                                                     for word in words[1:])))
    if set(table) != set(MODULATIONS):
        raise Undecided(f"{DOC.name}: the H table has rows {sorted(table)}")
    return table


def crossing(residuals, shares, share):
    """Residual of the first crossing of share, linear between grid points, or None when the
    true frequency already loses more."""
    if shares[0] > share:
        return None
    for index in range(1, len(shares)):
        if shares[index] > share:
            low, high = shares[index - 1], shares[index]
            step = residuals[index] - residuals[index - 1]
            return residuals[index - 1] + (share - low) / (high - low) * step
    raise Undecided(f"no crossing of {100 * share:g} % up to {residuals[-1]} units")


def measure(point):
    """Loss shares on a grid of residuals for one modulation and Es/N0, and H."""
    modulation, esn0, args, seed = point
    start = time.time()
    template = BurstSpec(modulation=modulation, preamble=args.preamble, payload=args.payload,
                         esn0_db=esn0, rolloff=args.rolloff)
    rng = np.random.default_rng(seed)
    carriers = draw_carriers(args.bursts, seed, args.carrier)
    batch = receiver.make_batch(template, args.bursts, rng, freq_range=args.freq / 100,
                                ppm_range=args.ppm, carrier=carriers)
    ideal, _ = truth_of(batch)
    sent = np.array([truth.layout.data_index for truth in batch.truths])
    sign = np.where(np.random.default_rng([seed, 1]).random(args.bursts) < 0.5, -1.0, 1.0)
    settings = demod.Settings(alpha=args.rolloff)
    y, hist = receiver.front_end(batch.x, settings.alpha)
    order = ORDER[modulation]
    limit = (theory_ser(modulation, esn0) + (1 - 1 / order)) / 2

    residuals, shares, failed, found_count, search = [], [], [], None, None
    residual = 0
    while residual <= LARGEST:
        # descriptor units to radians per symbol
        offset = sign * 2 * np.pi * params.SPS * residual / 2 ** params.PHASE_W

        def loaded(launch, coarse):
            return {"freq": ideal(launch, coarse)["freq"] + offset}
        # the window search does not depend on the loaded frequency, so the first one is kept
        result = receiver.receive(y, hist, batch.first, batch.count, batch.frame, settings,
                                  ideal=loaded, search=search)
        search = result.search
        found = result.outcome == 0
        if found_count is None:
            found_count = int(found.sum())
            if found_count == 0:
                raise Undecided(f"{modulation} {esn0} dB: no burst found")
        elif int(found.sum()) != found_count:
            raise Undecided(f"{modulation} {esn0} dB: {int(found.sum())} found at {residual} units, "
                            f"{found_count} at 0")
        ser = np.mean(result.detail.decisions != sent, axis=-1)
        failed.append(int(np.sum(ser[found] > limit)))
        shares.append(failed[-1] / found_count)
        residuals.append(residual)
        # no H when the true frequency already loses more than the share
        if shares[-1] > args.stop or shares[0] > args.loss_share:
            break
        residual += STEP
    try:
        value = crossing(residuals, shares, args.loss_share)
    except Undecided as error:
        raise Undecided(f"{modulation} {esn0} dB: {error}") from None
    return dict(modulation=modulation, esn0=esn0, found=found_count, limit=limit, residuals=residuals,
                shares=shares, failed=failed, hold=value, seconds=time.time() - start)


def main():
    parser = argparse.ArgumentParser(description="residual frequency H at which a share of the "
                                                 "payloads lose the phase, against doc/units.rst")
    parser.add_argument("--bursts", type=int, default=600, help="bursts per point")
    parser.add_argument("--modulation", nargs="*", default=list(MODULATIONS), choices=MODULATIONS)
    parser.add_argument("--esn0", type=int, nargs="*", default=list(ESN0), help="Es/N0 in dB")
    parser.add_argument("--preamble", type=int, default=64)
    parser.add_argument("--payload", type=int, default=128)
    parser.add_argument("--freq", type=float, default=2.0, help="offsets uniform over +- this %%")
    parser.add_argument("--ppm", type=float, default=100.0)
    parser.add_argument("--rolloff", type=float, default=0.25)
    parser.add_argument("--carrier", type=int, default=None,
                        help="one carrier's preamble instead of all 32")
    parser.add_argument("--seed", type=int, default=71)
    parser.add_argument("--jobs", type=int, default=min(8, os.cpu_count() or 1))
    parser.add_argument("--loss-share", type=float, default=LOSS_SHARE,
                        help="share of found bursts that defines H")
    parser.add_argument("--stop", type=float, default=0.5,
                        help="a point's grid ends once more than this share is lost")
    parser.add_argument("--verbose", action="store_true", help="lost bursts at every grid point")
    args = parser.parse_args()
    if not 0 < args.loss_share < args.stop < 1:
        parser.error("need 0 < --loss-share < --stop < 1")
    compare = args.loss_share == DOC_SHARE

    documented = None
    if compare:
        try:
            documented = doc_table()
        except (OSError, ValueError, Undecided) as error:
            print(f"doc table: {error}")
            print("H against doc/units.rst: FAIL")
            return 1
        missing = [(m, e) for m in args.modulation for e in args.esn0 if e not in documented[m]]
        if missing:
            print(f"no documented H for {missing}")
            print("H against doc/units.rst: FAIL")
            return 1

    print(f"L = {args.preamble}, {args.payload} data symbols, {args.bursts} bursts per point, frequency "
          f"uniform over +-{args.freq} %, +-{args.ppm} ppm, roll-off {args.rolloff}, "
          f"{carrier_label(args.carrier)}, reset loop gains")
    print(f"the first payload symbol takes the true residual plus or minus Delta (steps of {STEP} "
          f"units, cycles per sample x 2^16), and a found burst loses the phase above SER "
          f"(p + 1 - 1/M) / 2")
    print(f"H is the residual at which {100 * args.loss_share:g} % of found bursts lose the phase, "
          f"none where more are lost at Delta = 0")
    points = [(m, e, args, args.seed + 1000 * index + e)
              for index, m in enumerate(args.modulation) for e in args.esn0]
    failures = []
    measured = {}
    context = multiprocessing.get_context("spawn")
    with context.Pool(args.jobs) as pool:
        for outcome in pool.imap(run_point, points):
            if isinstance(outcome, str):
                failures.append(outcome)
                print(f"undecided: {outcome}", flush=True)
                continue
            measured[(outcome["modulation"], outcome["esn0"])] = outcome
            residuals, failed = outcome["residuals"], outcome["failed"]
            head = (f"{outcome['modulation']:5s} {outcome['esn0']:3d} dB  found {outcome['found']:5d}, "
                    f"loss above SER {outcome['limit']:.3f}, ")
            if outcome["hold"] is None:
                print(head + f"{failed[0]} lost at Delta = 0, H none ({outcome['seconds']:.0f} s)",
                      flush=True)
            else:
                bracket = next(i for i, share in enumerate(outcome["shares"])
                               if share > args.loss_share)
                print(head + f"{failed[bracket - 1]} lost at {residuals[bracket - 1]} and "
                      f"{failed[bracket]} at {residuals[bracket]} units, H {outcome['hold']:.1f}, "
                      f"{failed[-1]} lost at {residuals[-1]} ({outcome['seconds']:.0f} s)", flush=True)
            if args.verbose:
                print("      " + " ".join(f"{r}:{n}" for r, n in zip(residuals, failed)))

    print()
    if compare:
        print("H in cycles per sample x 2^16, model / doc/units.rst (difference)")
    else:
        print(f"H in cycles per sample x 2^16 at {100 * args.loss_share:g} %, not compared with "
              f"doc/units.rst, whose H is at {100 * DOC_SHARE:g} %")
    print("e (dB)  " + "  ".join(f"{m.upper():>20s}" for m in args.modulation))
    differences = []
    for esn0 in args.esn0:
        cells = []
        for modulation in args.modulation:
            outcome = measured.get((modulation, esn0))
            value = "-" if outcome is None else "none" if outcome["hold"] is None else \
                f"{outcome['hold']:.1f}"
            if not compare:
                cells.append(value)
                continue
            doc = documented[modulation][esn0]
            if outcome is None or outcome["hold"] is None or doc is None:
                listed = "none" if doc is None else f"{doc:.1f}"
                cells.append(f"{value:>7s} / {listed:>5s} {'':7s}")
                continue
            difference = outcome["hold"] - doc
            differences.append((abs(difference), abs(difference) / doc, modulation, esn0, difference))
            cells.append(f"{value:>7s} / {doc:5.1f} ({difference:+5.1f})")
        print(f"{esn0:6d}  " + "  ".join(f"{cell:>20s}" for cell in cells))
    if differences:
        worst = max(differences)
        relative = max(differences, key=lambda item: item[1])
        rms = np.sqrt(np.mean([item[4] ** 2 for item in differences]))
        print(f"largest difference {worst[4]:+.1f} units ({worst[2]} at {worst[3]} dB), largest "
              f"relative {100 * relative[1]:.0f} % ({relative[2]} at {relative[3]} dB, "
              f"{relative[4]:+.1f}), RMS {rms:.1f} units over {len(differences)} points")
    without = [key for key, outcome in measured.items() if outcome["hold"] is None]
    if without:
        print(f"{len(without)} points without H: " + ", ".join(f"{m} {e} dB" for m, e in without))
    verdict = "H against doc/units.rst" if compare else "H"
    if failures:
        print(f"{len(failures)} undecided points")
        print(f"{verdict}: FAIL")
        return 1
    print(f"{verdict}: measured")
    return 0


def run_point(point):
    try:
        return measure(point)
    except Undecided as error:
        return str(error)


if __name__ == "__main__":
    sys.exit(main())
