import argparse
import sys

from common import carrier_label, demod, draw_carriers, np, run_batches

from cnrmodel import acquisition, params
from cnrmodel.generator import BurstSpec
from impl_loss import theory_ser

NAMES = {0: "found", 2: "timing", 3: "training", 4: "carrier", 5: "frequency", 6: "ambiguity"}
EDGES_DB = (-np.inf, 1.0, 2.0, 3.0, 4.0, 5.0, np.inf)


def main():
    parser = argparse.ArgumentParser(description="bursts missed after the detector, by the SNR that "
                                     "acquisition measures and by whether their payload decodes")
    parser.add_argument("--bursts", type=int, default=2000)
    parser.add_argument("--preamble", type=int, default=32)
    parser.add_argument("--payload", type=int, default=16)
    parser.add_argument("--esn0", type=float, default=3.0)
    parser.add_argument("--rolloff", type=float, default=0.25)
    parser.add_argument("--margin", type=float, default=0.5, help="dB below Es/N0 for the SER rule")
    parser.add_argument("--seed", type=int, default=57)
    parser.add_argument("--carrier", type=int, choices=range(params.NUM_CARRIERS), metavar="CARRIER",
                        help="send this carrier's preamble only (default: the carrier of each burst "
                        "drawn over all carriers)")
    parser.add_argument("--halfway", action="store_true",
                        help="also test the points halfway between the two sample phases")
    args = parser.parse_args()

    segments = args.preamble // params.SEGMENT
    eta = acquisition.eta_register(segments)
    limit = theory_ser("qpsk", 10 ** ((args.esn0 - args.margin) / 10))
    template = BurstSpec(modulation="qpsk", preamble=args.preamble, payload=args.payload,
                         esn0_db=args.esn0, rolloff=args.rolloff)
    rows = []
    settings = demod.Settings(alpha=args.rolloff, halfway_candidates=args.halfway)
    carriers = draw_carriers(args.bursts, args.seed, args.carrier)
    for batch, result in run_batches(template, args.bursts, args.seed, settings=settings,
                                     carriers=carriers, freq_range=0.02, ppm_range=100.0):
        search = result.search
        energy = search.threshold / (params.SEGMENT * eta)
        per_sample = energy / args.preamble
        signal = search.amplitude ** 2
        snr = 10 * np.log10(np.maximum(signal, 1e-12) / np.maximum(per_sample - signal, 1e-12))
        for row, truth in enumerate(batch.truths):
            if not search.found[row] or result.detail is None:
                continue
            errors = int(np.sum(result.detail.decisions[row] != truth.layout.data_index))
            rows.append((int(result.reason[row]), float(snr[row]), errors / args.payload))

    print(f"QPSK, L = {args.preamble}, Es/N0 {args.esn0} dB, {args.bursts} bursts, {args.payload} data "
          f"symbols, frequency uniform over +-2 %, +-100 ppm, roll-off {args.rolloff}, "
          f"{carrier_label(args.carrier)}" + (", halfway candidates" if args.halfway else ""))
    print(f"a burst decodes when its payload SER is at most {limit:.3f} (theory at Es/N0 "
          f"{args.esn0 - args.margin:.1f} dB). The payload runs through the same loops whatever "
          f"the handoff checks decide")
    header = "".join(f"{label:>12s}" for label in
                     ("< 1 dB", "1 to 2 dB", "2 to 3 dB", "3 to 4 dB", "4 to 5 dB", ">= 5 dB"))
    print(f"{'outcome':10s} {'bursts':>6s} {'decode':>6s} {'SER':>7s}  acquisition SNR: decode / bursts")
    print(f"{'':33s}{header}")
    for reason, name in NAMES.items():
        part = [(snr, ser) for code, snr, ser in rows if code == reason]
        if not part:
            continue
        snr = np.array([p[0] for p in part])
        ser = np.array([p[1] for p in part])
        good = ser <= limit
        cells = ""
        for low, high in zip(EDGES_DB[:-1], EDGES_DB[1:]):
            inside = (snr >= low) & (snr < high)
            cells += f"{int(np.sum(good & inside)):>5d} / {int(np.sum(inside)):<4d}"
        print(f"{name:10s} {len(part):6d} {int(np.sum(good)):6d} {np.mean(ser):7.3f}  {cells}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
