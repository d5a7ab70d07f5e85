#!/usr/bin/env python3
"""Measure one of the specification's targets on the RTL at the top level."""

import argparse
import json
import pathlib
import shlex
import sys
import time

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parents[1]
sys.path[:0] = [str(HERE), str(ROOT / "dv" / "tb"), str(ROOT / "dv" / "model"),
                str(ROOT / "dv" / "model" / "measure")]

import figures  # noqa: E402
import results  # noqa: E402
import run_top  # noqa: E402
from cnrmodel import generator, receiver, scenario  # noqa: E402

# (plan, its size in full and reduced runs, evaluation, seed)
FIGURES = {
    "arrival": (figures.plan_arrival, 2000, 256, figures.evaluate_arrival, 101),
    "detect": (figures.plan_detect, 1000, 32, figures.evaluate_detect, 102),
    "false-alarm": (figures.plan_false_alarm, 245, 4, figures.evaluate_false_alarm, 103),
    "loss-qpsk": (lambda size, seed: figures.plan_loss("qpsk", size, seed), 24, 1,
                  lambda *run: figures.evaluate_loss(*run, target=1e-3), 104),
    "loss-8psk": (lambda size, seed: figures.plan_loss("8psk", size, seed), 60, 1,
                  lambda *run: figures.evaluate_loss(*run, target=1e-2), 105),
    "capture": (figures.plan_capture, 200, 4, figures.evaluate_capture, 106),
}

# full runs that also run the model on their stimulus, which takes about 0.2 s per window
MODEL_FULL = ("arrival", "detect")

# The bench waits for every descriptor and for the soft symbols of every burst that the RTL finds,
# and ends on its own once they are in. The watchdog is set this many clocks past the stream, and a
# run that reaches it fails.
TAIL_CLOCKS = 100_000


def truth_results(plan, stream, truths, preambles):
    """The export's expectations from the generator's truth alone, for runs without the model."""
    items = []
    for command in sorted(plan.commands, key=lambda item: item.cycle):
        if command.burst is None:
            item = scenario.Expected(command, receiver.OUTCOME_MISSED, receiver.REASON_NO_PEAK)
        else:
            truth = truths[command.burst]
            symbols = truth.layout.symbols[truth.layout.kinds == generator.KIND_DATA]
            item = scenario.Expected(command, receiver.OUTCOME_FOUND, 0, arrival=truth.arrival_frame,
                                     freq=truth.freq_cps, count=command.payload,
                                     truth_arrival=truth.arrival_frame, truth_symbols=symbols,
                                     soft=symbols)
        item.detail["model"] = False
        if command.burst is not None:
            item.detail["truth_echo_db"] = truths[command.burst].spec.echo_db
        items.append(item)
    return items


def export(case, vectors, with_model):
    if not with_model:
        scenario.expected_results = truth_results
    scenario.export(str(case), str(vectors))


def bench_test(name, clocks):
    test = {"name": name, "case": name, "params": dict(run_top.PARAM_DEFAULTS), "events": [],
            "regs": [], "identical_to": None, "expects": []}
    test.update(run_top.SETTING_DEFAULTS)
    test["max_cycles"] = clocks + TAIL_CLOCKS
    return test


def run(args, name, case, vectors, with_model, started):
    export(case, vectors, with_model)
    print(f"export {time.time() - started:.0f} s, model {'on' if with_model else 'off'}", flush=True)
    clocks = sum(1 for _ in open(vectors / "samples.hex"))
    bench_args = argparse.Namespace(vectors=str(vectors.parent), plusargs="", tool=args.tool,
                                    verilator_flags=args.verilator_flags, dut=None, jobs=args.jobs,
                                    sim_cmd=args.sim_cmd, error_pattern=args.error_pattern)
    line = run_top.run_test(bench_test(name, clocks), bench_args, pathlib.Path(args.build).resolve(),
                            {})
    print(f"bench {time.time() - started:.0f} s, {clocks} clocks, against the model: {line}",
          flush=True)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("figure", nargs="?", choices=sorted(FIGURES))
    parser.add_argument("--full", action="store_true", help="the specification's counts")
    parser.add_argument("--size", type=int,
                        help="override the run's size: bursts (arrival), bursts per length (detect), "
                        "windows per carrier and length (false-alarm), bursts per carrier (loss) or "
                        "bursts per point (capture)")
    parser.add_argument("--seed", type=int)
    parser.add_argument("--build", default=str(ROOT / "build" / "tb-verilator"))
    parser.add_argument("--model", choices=("on", "off"),
                        help="run the reference model on the same stimulus (default: on for "
                        "reduced runs and for the full arrival and detection runs)")
    parser.add_argument("--evaluate-only", action="store_true",
                        help="evaluate the logs of an earlier run with the same settings")
    parser.add_argument("--tool", choices=("verilator", "sim"), default="verilator")
    parser.add_argument("--sim-cmd", default="",
                        help="simulator command, with {flist}, {top}, {seed} and {dut} filled in")
    parser.add_argument("--error-pattern", default="Assertion failed",
                        help="text of the simulator's assertion failure messages")
    parser.add_argument("--jobs", type=int, help="parallel jobs of a Verilator build (default: the "
                        "number of cores)")
    parser.add_argument("--verilator-flags", default="",
                        help="extra Verilator options for the bench build (give as --verilator-flags=...)")
    parser.add_argument("--build-only", action="store_true", help="make the Verilator bench build of the "
                        "runs and run nothing")
    args = parser.parse_args()
    build_root = pathlib.Path(args.build).resolve()

    if args.build_only:
        try:
            run_top.build_verilator(bench_test("build", 0), None, build_root, {},
                                    shlex.split(args.verilator_flags), args.jobs)
        except run_top.TestError as error:
            print(f"FAIL targets build: {error}")
            return 1
        print("bench build up to date")
        return 0
    if not args.figure:
        parser.error("a figure is needed")

    plan_of, full_size, reduced_size, evaluate, seed = FIGURES[args.figure]
    size = args.size or (full_size if args.full else reduced_size)
    seed = seed if args.seed is None else args.seed
    name = f"targets_{args.figure.replace('-', '_')}{'_full' if args.full else ''}"
    if args.seed is not None:
        name += f"_seed{seed}"
    if args.tool == "sim":
        name += "_sim"
    vectors = build_root / "targets-vectors" / name
    vectors.mkdir(parents=True, exist_ok=True)

    started = time.time()
    plan = plan_of(size, seed)
    layout = plan.scenario()
    case = vectors.parent / f"{name}.json"
    if not args.evaluate_only:
        case.write_text(json.dumps(layout))
    print(f"{args.figure}: {len(plan.meta)} windows on {figures.NUM_CARRIERS} carriers, "
          f"{layout['frames']} frames, seed {seed}", flush=True)

    with_model = (args.model or ("on" if not args.full or args.figure in MODEL_FULL else "off")) == "on"
    outdir = build_root / name
    try:
        if not args.evaluate_only:
            run(args, name, case, vectors, with_model, started)
        log = (outdir / "run.log").read_text(errors="replace")
        # the bench ends a run with mismatches by a fatal assertion of its own, which is not counted
        assertions = sum(args.error_pattern in text and "finish_test" not in text
                         for text in log.splitlines())
        stopped = [text for text in log.splitlines() if text.startswith(f"FAIL {name}: timeout")]
        windows = results.collect(outdir, vectors, plan.meta)
        model_soft = results.read_truth_symbols(vectors / "expected_soft.txt")
        passed, lines = evaluate(windows, model_soft, args.full)
    except (run_top.TestError, results.LogError, OSError, ValueError) as error:
        print(f"FAIL targets-{args.figure}: {error}")
        return 1

    for text in lines:
        print(text)
    if assertions:
        print(f"{assertions} assertion failures in the run")
    if stopped:
        print(f"the bench stopped at its watchdog: {stopped[0].split(': ', 1)[1]}")
    verdict = "PASS" if passed and not assertions and not stopped else "FAIL"
    print(f"{verdict} targets-{args.figure} ({time.time() - started:.0f} s)")
    return 0 if verdict == "PASS" else 1


if __name__ == "__main__":
    sys.exit(main())
