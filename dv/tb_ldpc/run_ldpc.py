#!/usr/bin/env python3
"""Run top-level tests of the LDPC decoder bank in Verilator.

A test is dv/tests/cases/ldpc_<name>.json. It names the build, the stream and the bench settings. The
model gives the stream's expected status and data, and the bench compares the RTL with them.
"""

import argparse
import fcntl
import hashlib
import json
import os
import pathlib
import shlex
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TB_DIR = ROOT / "dv" / "tb_ldpc"
CASE_DIR = ROOT / "dv" / "tests" / "cases"
RTL_DIR = ROOT / "rtl"
sys.path[:0] = [str(ROOT / "dv" / "model"), str(TB_DIR)]

from ldpcmodel import bank  # noqa: E402
import ldpc_streams  # noqa: E402

TB_SOURCES = ["tb_ldpc.sv", "tb_ldpc_cover.sv"]

BUILD_DEFAULTS = {"NUM_CARRIERS": 32, "NUM_ENGINES": 2, "CMD_DEPTH": 16}

SETTINGS = ("max_cycles", "progress_cycles", "soft_period", "soft_valid", "cmd_valid", "status_ready",
            "data_ready", "status_stall_every", "status_stall_len", "data_stall_every", "data_stall_len",
            "data_after_status", "throughput", "latency_check", "reset_cycles")

RUN_TIMEOUT_S = 3600

# as the demodulator's bench: split functions and -O1 cut the compile time to a fraction
BUILD_FLAGS = ["--output-split-cfuncs", "1000", "-MAKEFLAGS", "OPT_FAST=-O1"]


class TestError(Exception):
    pass


def read_case(name):
    path = CASE_DIR / f"ldpc_{name}.json"
    if not path.exists():
        raise TestError(f"no test file {path.relative_to(ROOT)}")
    case = json.loads(path.read_text())
    case["name"] = name
    case["build"] = {**BUILD_DEFAULTS, **case.get("build", {})}
    case.setdefault("seed", 1)
    return case


def build_name(params):
    return f"c{params['NUM_CARRIERS']}_e{params['NUM_ENGINES']}_d{params['CMD_DEPTH']}"


def file_list(params):
    carriers, engines = params["NUM_CARRIERS"], params["NUM_ENGINES"]
    name = f"cnr_ldpc_{carriers}.f" if engines == 2 else f"cnr_ldpc_{carriers}_e{engines}.f"
    path = RTL_DIR / name
    if not path.exists():
        raise TestError(f"no RTL file list rtl/{name}")
    return path


class Locked:
    def __init__(self, path):
        self.path = path

    def __enter__(self):
        self.handle = open(self.path, "w")
        fcntl.flock(self.handle, fcntl.LOCK_EX)
        return self

    def __exit__(self, *error):
        self.handle.close()


def run_logged(command, log, timeout=RUN_TIMEOUT_S):
    with open(log, "w") as handle:
        handle.write(" ".join(shlex.quote(str(word)) for word in command) + "\n")
        handle.flush()
        try:
            done = subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT, timeout=timeout)
        except subprocess.TimeoutExpired:
            return None
    return done.returncode


def build(params, build_root, extra_flags, jobs):
    tag = build_name(params)
    if extra_flags:
        tag += "_" + hashlib.sha1(" ".join(extra_flags).encode()).hexdigest()[:8]
    objdir = build_root / f"obj_{tag}"
    objdir.mkdir(parents=True, exist_ok=True)
    with Locked(objdir / "build.lock"):
        lines = ["--timescale", "1ns/1ps", "+incdir+" + str(RTL_DIR), "+incdir+" + str(TB_DIR)]
        lines += ["-F", str(file_list(params))]
        lines += [f"-G{key}={value}" for key, value in params.items()]
        # every bound checker of the decoder runs in the bench
        sva = RTL_DIR / "sva" / "cnr_ldpc_sva.f"
        if sva.exists():
            lines += [str(sva.parent / word) for word in sva.read_text().split() if word.endswith(".sv")]
        lines += [str(TB_DIR / source) for source in TB_SOURCES]
        flist = objdir / "tb_ldpc.f"
        flist.write_text("\n".join(lines) + "\n")
        command = ["verilator", "--binary", "--timing", "--assert", "-Wall", "-Wno-fatal",
                   "--x-initial", "unique", "--x-assign", "unique", "--top-module", "tb_ldpc", "-O2",
                   "-j", str(jobs), "-Mdir", str(objdir), "-o", "Vtb_ldpc", "-f", str(flist)]
        command += BUILD_FLAGS + list(extra_flags)
        code = run_logged(command, objdir / "build.log", timeout=RUN_TIMEOUT_S)
    if code != 0:
        raise TestError(f"Verilator build failed (see {os.path.relpath(objdir / 'build.log', ROOT)})")
    return objdir / "Vtb_ldpc"


def model_run(events, num_carriers, cmd_depth):
    """The model over the event list, with each write's answer and the status count at each idle point."""
    model = bank.Bank(num_carriers, cmd_depth)
    answers = []
    idle_counts = []
    for event in events:
        kind = event[0]
        if kind == "command":
            model.command(event[1])
        elif kind == "beat":
            model.beat(*event[1:4])
        elif kind == "write":
            answers.append(model.write(event[1], event[2]))
        elif kind == "reset":
            model.reset()
        elif kind == "idle":
            idle_counts.append(sum(len(entries) for entries in model.outputs.values()))
        else:
            raise TestError(f"unknown event {kind}")
    return model, answers, idle_counts


def write_files(events, model, answers, idle_counts, outdir):
    """Stimulus with each event's gate: a beat waits for its carrier's earlier commands and a command
    for its carrier's earlier beats, so the bench may interleave carriers freely."""
    commands = {}
    beats = {}
    lines = []
    answers = iter(answers)
    idle_counts = iter(idle_counts)
    for event in events:
        kind = event[0]
        if kind == "command":
            carrier = event[1] & 0xFF
            gate = beats.get(carrier, 0) if carrier < 64 else 0
            commands[carrier] = commands.get(carrier, 0) + 1
            lines.append(f"c {event[1]:016x} {gate}")
        elif kind == "beat":
            carrier = event[2] & 0x3F
            lines.append(f"b {event[1]:04x} {event[2]:07x} {event[3]:x} {commands.get(carrier, 0)}")
            beats[carrier] = beats.get(carrier, 0) + 1
        elif kind == "write":
            lines.append(f"w {event[1]:04x} {event[2]:08x} {int(next(answers))}")
        elif kind == "reset":
            lines.append("r")
        else:
            lines.append(f"i {next(idle_counts)}")
    (outdir / "stim.txt").write_text("\n".join(lines) + "\n")

    expected = []
    totals = {"status": 0, "decoded": 0, "failed": 0, "full_iterations": 0}
    for epoch in model.results():
        entries = [(carrier, entry) for carrier in sorted(epoch["outputs"]) for entry in epoch["outputs"][carrier]]
        expected.append(f"e {int(epoch['cut'])} {len(entries)}")
        for carrier, entry in entries:
            expected.append(f"s {carrier} {entry.status:016x} {len(entry.data)}")
            fields = bank.status_fields(entry.status)
            totals["status"] += 1
            totals["decoded"] += fields["outcome"] == bank.DECODED
            totals["failed"] += fields["outcome"] == bank.FAILED
            for word, keep, _, _ in entry.data:
                expected.append(f"d {word:016x} {keep:02x}")
    (outdir / "expect.txt").write_text("\n".join(expected) + "\n")
    (outdir / "counters.txt").write_text(" ".join(f"{model.counters[name]:x}" for name in bank.COUNTERS) + "\n")
    return totals


def run_test(case, args, build_root):
    outdir = build_root / case["name"]
    outdir.mkdir(parents=True, exist_ok=True)
    params = case["build"]
    seed = args.seed if args.seed is not None else case["seed"]
    stream = dict(case["stream"])
    stream.setdefault("seed", seed)
    try:
        events = ldpc_streams.generate(stream, params["NUM_CARRIERS"], params["CMD_DEPTH"])
        model, answers, idle_counts = model_run(events, params["NUM_CARRIERS"], params["CMD_DEPTH"])
    except bank.ModelError as error:
        raise TestError(f"stream not accepted by the model: {error}")
    totals = write_files(events, model, answers, idle_counts, outdir)
    print(f"{case['name']}: {len(events)} events, {totals['status']} status beats expected "
          f"({totals['decoded']} decoded, {totals['failed']} failed)", flush=True)
    if args.vectors_only:
        return f"PASS {case['name']}: vectors only"

    binary = build(params, build_root, shlex.split(args.verilator_flags), args.jobs)
    plusargs = [f"+test={case['name']}", f"+stim={outdir / 'stim.txt'}", f"+expect={outdir / 'expect.txt'}",
                f"+counters={outdir / 'counters.txt'}", f"+outdir={outdir}", f"+seed={seed}"]
    plusargs += [f"+{key}={case[key]}" for key in SETTINGS if key in case]
    plusargs += [word.format(test=case["name"], outdir=outdir) for word in shlex.split(args.plusargs)]
    # the simulator stops after a thousand failed assertions, because a broken checker fails in every
    # cycle and printing a million of them took a minute without changing the verdict
    command = [str(binary), "+verilator+rand+reset+2", f"+verilator+seed+{seed}",
               "+verilator+error+limit+1000"] + plusargs
    log = outdir / "run.log"
    code = run_logged(command, log)
    text = log.read_text(errors="replace")
    verdict = [line for line in text.splitlines()
               if line.startswith(f"PASS {case['name']}") or line.startswith(f"FAIL {case['name']}")]
    for line in text.splitlines():
        if line.startswith(("latency:", "throughput:", "outputs:")):
            print(f"{case['name']}: {line}")
    if code is None:
        return f"ERROR {case['name']}: run exceeded {RUN_TIMEOUT_S} s of wall clock, no verdict"
    if not verdict:
        # the bench stopped early, so its last words (an assertion, a watchdog) are the only verdict
        for line in text.splitlines()[-10:]:
            print(f"{case['name']}: {line}")
        return f"ERROR {case['name']}: no result line, exit {code} (see {os.path.relpath(log, ROOT)})"
    assertions = sum("Assertion failed" in line for line in text.splitlines())
    first_error = next((line for line in text.splitlines() if line.startswith("ERROR")), "")
    if assertions:
        return f"FAIL {case['name']}: {assertions} assertion failures (see {os.path.relpath(log, ROOT)})"
    if verdict[-1].startswith("PASS") and code != 0:
        return f"ERROR {case['name']}: exit {code} after PASS"
    if verdict[-1].startswith("FAIL") and first_error:
        return verdict[-1] + f"; first: {first_error}"
    return verdict[-1]


def main():
    global RTL_DIR
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("tests", nargs="+")
    parser.add_argument("--build", default=str(ROOT / "build" / "tb-ldpc"))
    parser.add_argument("--rtl", default=str(RTL_DIR), help="RTL folder, a mutated copy for the mutant runner")
    parser.add_argument("--seed", type=int, help="override every test's seed")
    parser.add_argument("--jobs", type=int, default=2, help="parallel jobs of a Verilator build")
    parser.add_argument("--verilator-flags", default="", help="extra Verilator options (as --verilator-flags=...)")
    parser.add_argument("--plusargs", default="", help="extra plusargs, with {test} and {outdir} filled in")
    parser.add_argument("--vectors-only", action="store_true", help="write the stimulus and expected files "
                        "and run nothing")
    parser.add_argument("--build-only", action="store_true")
    parser.add_argument("--noiseless", action="store_true", help="bursts without noise, to isolate a fault")
    parser.add_argument("--codes", help="comma-separated code ids that random bursts may use, to isolate a "
                        "fault (the test list uses every code)")
    args = parser.parse_args()
    RTL_DIR = pathlib.Path(args.rtl).resolve()

    if args.noiseless:
        ldpc_streams.noiseless()
        print("bursts without noise")
    if args.codes:
        ldpc_streams.restrict_codes(int(word, 0) for word in args.codes.split(","))
        print(f"random bursts restricted to codes {args.codes}")
    build_root = pathlib.Path(args.build).resolve()
    build_root.mkdir(parents=True, exist_ok=True)
    results = []
    for name in args.tests:
        try:
            case = read_case(name)
            if args.build_only:
                build(case["build"], build_root, shlex.split(args.verilator_flags), args.jobs)
                continue
            line = run_test(case, args, build_root)
        except (TestError, OSError, ValueError, KeyError) as error:
            line = f"ERROR {name}: {error}"
        results.append(line)
        print(line, flush=True)
    if args.build_only:
        return 0
    passed = sum(line.startswith("PASS") for line in results)
    print(f"{passed} passed, {len(results) - passed} failed")
    return 0 if passed == len(results) else 1


if __name__ == "__main__":
    sys.exit(main())
