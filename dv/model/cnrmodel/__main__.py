import argparse
import sys

from . import acquisition, interp, params, pulses, scenario


def main(argv=None):
    parser = argparse.ArgumentParser(prog="cnrmodel")
    sub = parser.add_subparsers(dest="command", required=True)
    export = sub.add_parser("export", help="write testbench vectors for a scenario")
    export.add_argument("case")
    export.add_argument("outdir")
    export.add_argument("--num-carriers", type=int, default=None)
    export.add_argument("--max-preamble", type=int, default=params.MAX_PREAMBLE)
    export.add_argument("--ff-taps", type=int, default=params.FF_TAPS)
    eta = sub.add_parser("eta", help="print the eta_K reset table")
    eta.add_argument("--pfa", type=float, default=params.ETA_PFA)
    sub.add_parser("tables", help="print the constant tables the datapath uses")
    args = parser.parse_args(argv)

    if args.command == "export":
        case, results = scenario.export(args.case, args.outdir, num_carriers=args.num_carriers,
                                        max_preamble=args.max_preamble, ff_taps=args.ff_taps)
        found = sum(1 for r in results if r.outcome == 0)
        print(f"{case.name}: {case.frames} frames, {len(results)} windows, {found} found")
        for item in results:
            truth = "-" if item.truth_arrival is None else f"{item.truth_arrival:.4f}"
            model = "-" if item.arrival is None else f"{item.arrival:.4f}"
            print(f"  tag {item.command.tag} carrier {item.command.carrier} outcome "
                  f"{item.outcome} reason {item.reason} arrival {model} truth {truth}")
        return 0

    if args.command == "eta":
        print(" K    L   eta_K        code    P(S >= eta 8E)")
        for k, (value, code) in acquisition.eta_table(args.pfa).items():
            check = acquisition.beta.sf(code / float(1 << params.ETA_W), k, 8 * k - k)
            print(f"{k:2d} {8 * k:4d}  {value:.8f}  0x{code:04x}  {check:.3e}")
        return 0
    if args.command == "tables":
        for alpha in params.ROLLOFFS:
            code = pulses.rolloff_code(alpha)
            print(f"roll-off {alpha:.2f} (code {code})")
            print("  matched filter, Q1.15:", " ".join(str(int(c)) for c in
                                                    pulses.mf_coefficients(alpha)))
            c1, c3, c5 = acquisition.frac_correction(alpha)
            print(f"  fraction correction: {c1:.6f} {c3:.6f} {c5:.6f}")
        table, first = interp.shared_differentiator()
        print(f"differentiator, every roll-off, taps at b{first:+d} .. b{first + table.shape[1] - 1:+d},"
              " rows mu^0 .. mu^3:")
        for row in table:
            print("   ", " ".join(f"{value:+.6f}" for value in row))
        print("estimator curvature g(0..8), mean over roll-offs:",
              " ".join(f"{v:+.5f}" for v in interp.shared_kappa_lags()))
        return 0
    return 1


if __name__ == "__main__":
    sys.exit(main())
