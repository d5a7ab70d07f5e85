#!/usr/bin/env python3
"""Write a top-level case with some bursts of a target run, on the same stream as in that run."""

import argparse
import json
import pathlib
import sys

HERE = pathlib.Path(__file__).resolve().parent
sys.path[:0] = [str(HERE), str(HERE.parents[1] / "dv" / "model"), str(HERE.parents[1] / "dv" / "model" / "measure")]

import run_targets  # noqa: E402


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("figure", choices=sorted(run_targets.FIGURES))
    parser.add_argument("tags", type=int, nargs="+", help="software tags of the bursts to keep")
    parser.add_argument("--full", action="store_true", help="the run at the specification's counts")
    parser.add_argument("--seed", type=int)
    parser.add_argument("--size", type=int, help="the run's size, when it was not the default")
    run_targets.add_screen_options(parser)
    parser.add_argument("--output", required=True)
    args = parser.parse_args()

    _, full_size, reduced_size, _, seed = run_targets.FIGURES[args.figure]
    plan_of, _, _ = run_targets.screen_options(parser, args)
    size = args.size or (full_size if args.full else reduced_size)
    layout = plan_of(size, seed if args.seed is None else args.seed).scenario()

    # every earlier burst of a kept carrier stays, because the front end's filters remember it
    last = {}
    for burst in layout["bursts"]:
        if burst["tag"] in args.tags:
            last[burst["carrier"]] = max(last.get(burst["carrier"], 0), burst["tag"])
    missing = set(args.tags) - {b["tag"] for b in layout["bursts"]}
    if missing:
        parser.error(f"no burst with tag {sorted(missing)}")
    bursts = [b for b in layout["bursts"] if b["tag"] <= last.get(b["carrier"], -1)]

    # the noise of a carrier depends on the seed and the frame count, so both stay
    lines = ["{", f' "num_carriers": {layout["num_carriers"]},', f' "frames": {layout["frames"]},',
             f' "seed": {layout["seed"]},', f' "fill": {json.dumps(layout["fill"])},',
             f' "command_lead": {layout["command_lead"]},', ' "carriers": {']
    carriers = sorted(last)
    for index, carrier in enumerate(carriers):
        comma = "," if index < len(carriers) - 1 else ""
        lines.append(f'  "{carrier}": {json.dumps(layout["carriers"][str(carrier)])}{comma}')
    lines += [" },", ' "bursts": [']
    for index, burst in enumerate(bursts):
        comma = "," if index < len(bursts) - 1 else ""
        lines.append(f"  {json.dumps(burst)}{comma}")
    lines += [" ]", "}"]
    pathlib.Path(args.output).write_text("\n".join(lines) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
