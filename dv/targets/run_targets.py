#!/usr/bin/env python3
"""Measure one of the specification's targets on the RTL at the top level."""

import argparse
import functools
import json
import multiprocessing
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
from cnrmodel import generator, params, receiver, scenario  # noqa: E402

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
    "capture-beyond": (figures.plan_capture_beyond, 15360, 32, figures.evaluate_capture_screen, 107),
    "capture-limit": (figures.plan_capture_limit, 3072, 32, figures.evaluate_capture_screen, 108),
    "capture-decode": (figures.plan_capture_decode, 3072, 32, figures.evaluate_capture_decode, 109),
}

# full runs of these are split into parts of this many bursts per sign, each a bench run of its own well
# under the bench's hour, with the stimulus of a run with seed 1000 x seed + part and the part's size
PART_SIZE = {"capture-beyond": 256, "capture-limit": 256, "capture-decode": 256}

# screens of the capture check, which take a preamble and a level and write one line per window into
# windows.txt, with their default preamble and level
SCREENS = {"capture-beyond": ("64", 3), "capture-limit": ("64", 3), "capture-decode": ("32", 3)}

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
    print(f"{name}: export {time.time() - started:.0f} s, model {'on' if with_model else 'off'}",
          flush=True)
    clocks = sum(1 for _ in open(vectors / "samples.hex"))
    bench_args = argparse.Namespace(vectors=str(vectors.parent), plusargs="", tool=args.tool,
                                    verilator_flags=args.verilator_flags, dut=args.dut, jobs=args.jobs,
                                    sim_cmd=args.sim_cmd, error_pattern=args.error_pattern)
    status = {}
    line = run_top.run_test(bench_test(name, clocks), bench_args, pathlib.Path(args.build).resolve(),
                            {}, status)
    print(f"{name}: bench {time.time() - started:.0f} s, {clocks} clocks, against the model: {line}",
          flush=True)

    # the model comparison is ignored, but only a bench that ended on its own result line and exit 0
    # leaves logs that can be judged
    if status["exit"] != 0 or not status["verdict"]:
        reason = line.split(": ", 1)[1] if line.startswith(f"FAIL {name}: ") else line
        if status["exit"] is not None and f"exit {status['exit']}" not in reason:
            reason += f", exit {status['exit']}"
        raise run_top.TestError(f"bench run failed: {reason}")


def preamble_choice(text):
    if text == "mixed":
        return text
    if not text.isdigit() or int(text) not in figures.SCREEN_LENGTHS:
        raise argparse.ArgumentTypeError(f"{text} is neither mixed nor a preamble length from "
                                         f"{figures.SCREEN_LENGTHS[0]} to {figures.SCREEN_LENGTHS[-1]} "
                                         f"in steps of {params.SEGMENT}")
    return text


def add_screen_options(parser):
    defaults = ", ".join(f"{preamble} for {screen}" for screen, (preamble, _) in SCREENS.items())
    parser.add_argument("--preamble", type=preamble_choice,
                        help="preamble length of a screen, or mixed for one drawn per burst from "
                        f"{figures.SCREEN_LENGTHS[0]} to {figures.SCREEN_LENGTHS[-1]} (default "
                        f"{defaults})")
    parser.add_argument("--level", type=int, choices=sorted(figures.SCREEN_LEVELS),
                        help="Es/N0 of a screen in dB, 3 or 5 on 64 LSB of noise per rail, 7 or 10 on "
                        "24 LSB (default 3)")


def screen_options(parser, args):
    """The plan of the figure with the screen options filled in, the suffix of its run's name and the
    preamble lengths that the screen must hold."""
    plan_of = FIGURES[args.figure][0]
    if args.figure not in SCREENS:
        if args.preamble is not None or args.level is not None:
            parser.error("--preamble and --level are options of the capture screens")
        return plan_of, "", None
    default_preamble, default_level = SCREENS[args.figure]
    preamble = args.preamble or default_preamble
    level = args.level or default_level
    plan_of = functools.partial(plan_of, preamble=None if preamble == "mixed" else int(preamble),
                                level=level)
    suffix = "" if preamble == default_preamble else f"_L{preamble}"
    suffix += "" if level == default_level else f"_{level}db"
    lengths = figures.SCREEN_LENGTHS if preamble == "mixed" else (int(preamble),)
    return plan_of, suffix, lengths


class Part:
    """One bench run of a figure: its stimulus, folders and windows."""

    def __init__(self, args, plan_of, name, size, seed):
        build_root = pathlib.Path(args.build).resolve()
        self.name, self.seed = name, seed
        self.vectors = build_root / "targets-vectors" / name
        self.vectors.mkdir(parents=True, exist_ok=True)
        self.plan = plan_of(size, seed)
        self.layout = self.plan.scenario()
        self.case = self.vectors.parent / f"{name}.json"
        self.outdir = build_root / name
        for info in self.plan.meta.values():
            info["run_seed"] = seed

    def run(self, args, with_model, started):
        for log in ("desc.log", "soft.log", "run.log"):
            (self.outdir / log).unlink(missing_ok=True)
        self.case.write_text(json.dumps(self.layout))
        run(args, self.name, self.case, self.vectors, with_model, started)

    def windows(self, error_pattern):
        log = (self.outdir / "run.log").read_text(errors="replace")
        # the bench ends a run with mismatches by a fatal assertion of its own, which is not counted
        assertions = sum(error_pattern in text and "finish_test" not in text
                         for text in log.splitlines())
        stopped = [text for text in log.splitlines() if text.startswith(f"FAIL {self.name}: timeout")]
        windows = results.collect(self.outdir, self.vectors, self.plan.meta)
        if len(windows) != len(self.plan.meta):
            raise results.LogError(f"{self.name}: {len(windows)} windows in the logs, the plan has "
                                   f"{len(self.plan.meta)}")
        model_soft = {(self.seed,) + key: soft for key, soft in
                      results.read_truth_symbols(self.vectors / "expected_soft.txt").items()}
        return windows, model_soft, assertions, stopped


def run_part(part, args, with_model, started):
    try:
        part.run(args, with_model, started)
    except (run_top.TestError, OSError, ValueError) as error:
        return f"{part.name}: {error}"
    return None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("figure", nargs="?", choices=sorted(FIGURES))
    parser.add_argument("--full", action="store_true", help="the specification's counts")
    parser.add_argument("--size", type=int,
                        help="override the run's size: bursts (arrival), bursts per length (detect), "
                        "windows per carrier and length (false-alarm), bursts per carrier (loss), "
                        "bursts per point (capture) or bursts per sign (screens)")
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
    parser.add_argument("--parts", type=int, help="bench runs the figure is split into (default: 1, and "
                        "for a full screen one per 256 bursts per sign)")
    parser.add_argument("--processes", type=int, default=1, help="parts run at the same time")
    add_screen_options(parser)
    parser.add_argument("--dut", help="the rtl/ folder of another tree, whose RTL and checkers the bench "
                        "runs instead of this tree's")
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

    _, full_size, reduced_size, evaluate, seed = FIGURES[args.figure]
    plan_of, suffix, lengths = screen_options(parser, args)
    if lengths:
        evaluate = functools.partial(evaluate, lengths=lengths)
    size = args.size or (full_size if args.full else reduced_size)
    seed = seed if args.seed is None else args.seed
    name = f"targets_{args.figure.replace('-', '_')}{'_full' if args.full else ''}{suffix}"
    if args.size is not None:
        name += f"_size{size}"
    if args.seed is not None:
        name += f"_seed{seed}"
    if args.tool == "sim":
        name += "_sim"
    count = args.parts or (max(1, size // PART_SIZE[args.figure])
                           if args.full and args.figure in PART_SIZE else 1)

    started = time.time()
    try:
        if size % count:
            raise ValueError("the parts would differ in size")
        if count == 1:
            parts = [Part(args, plan_of, name, size, seed)]
        else:
            parts = [Part(args, plan_of, f"{name}_part{index}", size // count, 1000 * seed + index)
                     for index in range(count)]
    except ValueError as error:
        print(f"FAIL targets-{args.figure}: a size of {size} in {count} parts: {error}")
        return 1
    windows_total = sum(len(part.plan.meta) for part in parts)
    frames = sum(part.layout["frames"] for part in parts)
    print(f"{args.figure}: {windows_total} windows on {figures.NUM_CARRIERS} carriers, {frames} frames, "
          f"seed {seed}" + (f", {count} parts of seeds {parts[0].seed} to {parts[-1].seed}"
                            if count > 1 else ""), flush=True)

    with_model = (args.model or ("on" if not args.full or args.figure in MODEL_FULL else "off")) == "on"
    try:
        if not args.evaluate_only:
            if args.processes > 1 and count > 1:
                with multiprocessing.Pool(min(args.processes, count)) as pool:
                    problems = pool.starmap(run_part, [(part, args, with_model, started) for part in parts])
            else:
                problems = [run_part(part, args, with_model, started) for part in parts]
            problems = [problem for problem in problems if problem]
            if problems:
                raise run_top.TestError("; ".join(problems))
        windows, model_soft, assertions, stopped = [], {}, 0, []
        for part in parts:
            part_windows, part_soft, part_assertions, part_stopped = part.windows(args.error_pattern)
            windows += part_windows
            model_soft.update(part_soft)
            assertions += part_assertions
            stopped += part_stopped
        asked = 2 * size if args.figure in SCREENS else windows_total
        if len(windows) != asked or windows_total != asked:
            raise results.LogError(f"{len(windows)} windows judged, the plan asked for {asked}")
        passed, lines = evaluate(windows, model_soft, args.full)
        if args.figure in SCREENS:
            table = build_root / name / "windows.txt"
            table.parent.mkdir(parents=True, exist_ok=True)
            table.write_text("\n".join(figures.window_table(windows)) + "\n")
            lines.append(f"one line per window in {table}")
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
