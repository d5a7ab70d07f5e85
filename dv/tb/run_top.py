#!/usr/bin/env python3
"""Run top-level testbench tests in Verilator or in the simulator.

A test is a file dv/tests/top/<name>.tb. It names a model scenario, the bench
settings and timed events. The model exports the vectors, tb_vectors.py turns
them into the bench's files, and this script builds and runs the bench.
"""

import argparse
import fcntl
import hashlib
import os
import pathlib
import shlex
import subprocess
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import tb_vectors  # noqa: E402

# the tree the script was called from, not where its links lead, so that a copy of the repository made of
# links with an rtl/ of its own (as the mutant rows are) builds that rtl/
ROOT = pathlib.Path(os.path.abspath(__file__)).parents[2]
TB_DIR = ROOT / "dv" / "tb"
TEST_DIR = ROOT / "dv" / "tests" / "top"
CASE_DIR = ROOT / "dv" / "tests" / "cases"
MODEL_DIR = ROOT / "dv" / "model"
sys.path.insert(0, str(MODEL_DIR))

TB_SOURCES = [
    "cnr_tb_source.sv",
    "cnr_tb_cmd_driver.sv",
    "cnr_tb_sink.sv",
    "cnr_tb_axis_check.sv",
    "cnr_tb_scoreboard.sv",
    "cnr_tb_stream.sv",
    "cnr_tb_probe.sv",
    "cnr_tb.sv",
]

PARAM_DEFAULTS = {"NUM_CARRIERS": 32, "MAX_PREAMBLE": 128, "FF_TAPS": 8}

SETTING_DEFAULTS = {
    "seed": 1,
    "max_cycles": 3_000_000,
    "reset_cycles": 16,
    "drain_cycles": 4000,
    "soft_ready": 100,
    "desc_ready": 100,
    # 1/256 symbol against the model's floating-point arrival
    "arrival_tolerance": 4,
    # 1/256 symbol against the generator's truth
    "truth_tolerance": 16,
    # 2^-16 cycle per sample against the model
    "frequency_tolerance": 8,
    # 1 builds the RAM wrappers onto the macro models of rtl/macros
    "ram_macros": 0,
}

RUN_TIMEOUT_S = 3600

# Verilator puts most of a clock domain into a few functions of 10,000 statements and more, and the
# compiler needs minutes for each. Split, and compiled at -O1, a build takes a fifth of the
# processor time and the tests run as fast as at the default -Os.
BUILD_FLAGS = ["--output-split-cfuncs", "1000", "-MAKEFLAGS", "OPT_FAST=-O1"]


class TestError(Exception):
    pass


def parse_test(name):
    path = TEST_DIR / f"{name}.tb"
    if not path.exists():
        raise TestError(f"no test file {path.relative_to(ROOT)}")
    test = {"name": name, "params": dict(PARAM_DEFAULTS), "events": [], "regs": [],
            "identical_to": None, "expects": []}
    test.update(SETTING_DEFAULTS)
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.split("#", 1)[0].strip()
        if not line:
            continue
        words = line.split()
        key = words[0]
        if key == "case":
            test["case"] = words[1]
        elif key == "param":
            test["params"][words[1]] = int(words[2])
        elif key == "soft_bound":
            test["soft_bound"] = int(words[1])
        elif key in SETTING_DEFAULTS:
            test[key] = int(words[1])
        elif key == "reg":
            test["regs"].append((int(words[1], 16), int(words[2], 16)))
        elif key == "at":
            test["events"].append((int(words[1]), " ".join(words[2:])))
        elif key == "identical_to":
            test["identical_to"] = (words[1], int(words[2]))
        elif key == "expect":
            if len(words) < 4 and words[2:] != ["or"]:
                raise TestError(f"{path.name}:{number}: expect needs a tag, a field and a value")
            test["expects"].append((int(words[1]), words[2], [int(word) for word in words[3:]]))
        else:
            raise TestError(f"{path.name}:{number}: unknown key {key}")
    if "case" not in test:
        raise TestError(f"{path.name}: no case")
    if test["ram_macros"] not in (0, 1):
        raise TestError(f"{path.name}: ram_macros must be 0 or 1")
    test["events"].sort(key=lambda event: event[0])
    return test


def reference_of(name):
    try:
        reference = parse_test(name)["identical_to"]
    except TestError:
        return None
    return reference[0] if reference else None


def build_name(params, ram_macros=0):
    name = f"c{params['NUM_CARRIERS']}_p{params['MAX_PREAMBLE']}_f{params['FF_TAPS']}"
    return name + "_macros" if ram_macros else name


def cores():
    return len(os.sched_getaffinity(0)) or 2


class Locked:
    """An exclusive lock on a file, held by one process at a time."""

    def __init__(self, path):
        self.path = path

    def __enter__(self):
        self.handle = open(self.path, "w")
        fcntl.flock(self.handle, fcntl.LOCK_EX)
        return self

    def __exit__(self, *error):
        self.handle.close()


def run_logged(command, log, cwd=ROOT, env=None, timeout=RUN_TIMEOUT_S):
    with open(log, "w") as handle:
        handle.write(" ".join(shlex.quote(str(word)) for word in command) + "\n")
        handle.flush()
        try:
            done = subprocess.run(command, cwd=cwd, env=env, stdout=handle,
                                  stderr=subprocess.STDOUT, timeout=timeout)
        except subprocess.TimeoutExpired:
            return None
    return done.returncode


def export_vectors(test, outdir):
    case = CASE_DIR / f"{test['case']}.json"
    if not case.exists():
        raise TestError(f"no model scenario {case.relative_to(ROOT)}")
    vectors = outdir / "vectors"
    vectors.mkdir(parents=True, exist_ok=True)
    env = dict(os.environ)
    env["PYTHONPATH"] = os.pathsep.join(filter(None, [str(MODEL_DIR), env.get("PYTHONPATH")]))
    params = test["params"]
    code = run_logged([sys.executable, "-m", tb_vectors.MODEL_PACKAGE, "export", str(case),
                       str(vectors), "--num-carriers", str(params["NUM_CARRIERS"]),
                       "--max-preamble", str(params["MAX_PREAMBLE"]),
                       "--ff-taps", str(params["FF_TAPS"])], outdir / "export.log", env=env)
    if code != 0:
        raise TestError(f"model export failed (see {(outdir / 'export.log').relative_to(ROOT)})")
    return vectors


def file_list(test, dut, outdir):
    params = test["params"]
    rtl_dir = ROOT / "rtl"
    if dut and not pathlib.Path(dut).is_dir():
        dut = pathlib.Path(dut).resolve()
        rtl = ["-f", str(dut)] if dut.suffix == ".f" else [str(dut)]
    else:
        # a folder stands for the rtl/ of another tree, file lists and checkers included
        if dut:
            rtl_dir = pathlib.Path(dut).resolve()
        flist = rtl_dir / f"cnr_rx_{params['NUM_CARRIERS']}.f"
        if not flist.exists():
            flist = rtl_dir / "cnr_rx_32.f"
        if not flist.exists():
            raise TestError(f"no RTL file list {rtl_dir}/cnr_rx_*.f")
        rtl = ["-F", str(flist)]
        # the file lists carry no checkers, and the bench runs with every bound checker
        rtl += [str(path) for path in sorted((rtl_dir / "sva").glob("*.sv"))]
        if test["ram_macros"]:
            models = sorted((rtl_dir / "macros").glob("*.v"))
            if not models:
                raise TestError(f"no macro models {rtl_dir}/macros/*.v")
            rtl += [str(path) for path in models]
    lines = ["--timescale", "1ns/1ps", "+incdir+" + str(rtl_dir), "+incdir+" + str(TB_DIR)]
    # a stand-in's own file list names the macro models it needs
    if test["ram_macros"]:
        lines.append("+define+CNR_RAM_MACROS=1")
    lines += [f"-G{key}={value}" for key, value in params.items()]
    lines += rtl
    lines += [str(TB_DIR / source) for source in TB_SOURCES]
    path = outdir / "cnr_tb.f"
    path.write_text("\n".join(lines) + "\n")
    return path


def plusargs(test, files, outdir):
    args = {
        "test": test["name"],
        "outdir": outdir,
        "samples": files["samples"],
        "commands": files["commands"],
        "regs": files["regs"],
        "events": files["events"],
        "exp_desc": files["exp_desc"],
        "exp_soft": files["exp_soft"],
        "exp_stream": files["exp_stream"],
        "model_estimates": files["estimates"],
        "model_states": files["states"],
        "soft_bound": files["soft_bound"],
    }
    for key in ("seed", "max_cycles", "reset_cycles", "drain_cycles", "soft_ready", "desc_ready",
                "arrival_tolerance", "truth_tolerance", "frequency_tolerance"):
        args[key] = test[key]
    return [f"+{key}={value}" for key, value in args.items()]


def build_verilator(test, dut, build_root, built, extra_flags=(), jobs=None):
    tag = build_name(test["params"], test["ram_macros"])
    if dut and pathlib.Path(dut).is_dir():
        tag += "_rtl_" + hashlib.sha1(str(pathlib.Path(dut).resolve()).encode()).hexdigest()[:8]
    elif dut:
        tag += "_shell"
    # other options, coverage among them, get a folder of their own
    if extra_flags:
        tag += "_" + hashlib.sha1(" ".join(extra_flags).encode()).hexdigest()[:8]
    if tag in built:
        return built[tag]
    objdir = build_root / f"obj_{tag}"
    objdir.mkdir(parents=True, exist_ok=True)
    # tests of one build may start together: one builds, the others wait and find it up to date
    with Locked(objdir / "build.lock"):
        flist = file_list(test, dut, objdir)
        command = ["verilator", "--binary", "--timing", "--assert", "-Wall", "-Wno-fatal",
                   "--x-initial", "unique", "--x-assign", "unique",
                   "--top-module", "cnr_tb", "-O2", "-j", str(jobs or cores()),
                   "-Mdir", str(objdir), "-o", "Vcnr_tb", "-f", str(flist)]
        command += BUILD_FLAGS + list(extra_flags)
        code = run_logged(command, objdir / "build.log")
    if code != 0:
        raise TestError(f"Verilator build failed (see {(objdir / 'build.log').relative_to(ROOT)})")
    built[tag] = objdir / "Vcnr_tb"
    return built[tag]


def run_test(test, args, build_root, built, status=None):
    outdir = build_root / test["name"]
    outdir.mkdir(parents=True, exist_ok=True)
    vectors = pathlib.Path(args.vectors).resolve() / test["name"] if args.vectors else export_vectors(test,
                                                                                          outdir)
    files = tb_vectors.prepare(test, vectors, outdir)
    print(f"{test['name']}: soft bound {files['soft_bound']} LSB ({files['bound_source']})")
    extra = plusargs(test, files, outdir)
    extra += [word.format(test=test["name"], outdir=outdir) for word in shlex.split(args.plusargs)]
    log = outdir / "run.log"

    if args.tool == "verilator":
        binary = build_verilator(test, args.dut, build_root, built, shlex.split(args.verilator_flags),
                                 args.jobs)
        command = [str(binary), "+verilator+rand+reset+2", f"+verilator+seed+{test['seed']}",
                   "+verilator+error+limit+1000000"] + extra
    else:
        if not args.sim_cmd:
            raise TestError("no simulator command (SIM_TOP_CMD is not set)")
        flist = file_list(test, args.dut, outdir)
        command = shlex.split(args.sim_cmd.format(flist=flist, top="cnr_tb", seed=test["seed"],
                                                  dut="cnr_rx"))
        command += extra

    code = run_logged(command, log)
    text = log.read_text(errors="replace")
    verdict = [line for line in text.splitlines()
               if line.startswith(f"PASS {test['name']}") or line.startswith(f"FAIL {test['name']}")]
    if status is not None:
        status.update(exit=code, verdict=bool(verdict))
    if code is None:
        return f"FAIL {test['name']}: run exceeded {RUN_TIMEOUT_S} s"
    if not verdict:
        return f"FAIL {test['name']}: no result line, exit {code} (see {log.relative_to(ROOT)})"
    assertions = sum(args.error_pattern in line and "finish_test" not in line
                     for line in text.splitlines()) if args.error_pattern else 0
    if assertions:
        first = verdict[-1].split(": ", 1)[1] if verdict[-1].startswith("FAIL") else "bench clean"
        return f"FAIL {test['name']}: {first}, {assertions} assertion failures"
    if verdict[-1].startswith("PASS") and code != 0:
        return f"FAIL {test['name']}: exit {code} after PASS"
    return verdict[-1]


def carrier_lines(outdir, carrier):
    soft = [line for line in (outdir / "soft.log").read_text().splitlines()
            if int(line.split()[0]) == carrier]
    desc = [line for line in (outdir / "desc.log").read_text().splitlines()
            if (int(line, 16) >> 8) & 0xFF == carrier]
    return soft, desc


def compare_identical(test, build_root):
    other, carrier = test["identical_to"]
    mine = carrier_lines(build_root / test["name"], carrier)
    theirs = carrier_lines(build_root / other, carrier)
    problems = []
    for label, a, b in (("soft beats", mine[0], theirs[0]), ("descriptors", mine[1], theirs[1])):
        if a == b:
            continue
        first = next((k for k, (x, y) in enumerate(zip(a, b)) if x != y), min(len(a), len(b)))
        problems.append(f"carrier {carrier} {label} differ from {other} at entry {first} "
                        f"({len(a)} against {len(b)})")
    return problems


def run_key(test, args, binary):
    """What a Verilator run's outputs depend on, so that a later call can reuse them."""
    digest = hashlib.sha256()
    stat = binary.stat()
    # where a run writes its coverage data changes none of its outputs
    extra = [word for word in shlex.split(args.plusargs) if not word.startswith("+verilator+coverage+file+")]
    digest.update(f"{binary} {stat.st_mtime_ns} {stat.st_size} {test['seed']} {extra}".encode())
    sources = [TEST_DIR / f"{test['name']}.tb", CASE_DIR / f"{test['case']}.json", TB_DIR / "tb_vectors.py"]
    sources += sorted((MODEL_DIR / tb_vectors.MODEL_PACKAGE).glob("*.py"))
    for path in sources:
        digest.update(path.read_bytes())
    return digest.hexdigest()


def earlier_run(name, args, build_root, built):
    """True when the outputs of test name under build_root came from the same binary and inputs."""
    if args.tool != "verilator" or args.vectors:
        return False
    test = parse_test(name)
    if args.seed is not None:
        test["seed"] = args.seed
    stamp = build_root / name / "run.key"
    if not stamp.exists():
        return False
    binary = build_verilator(test, args.dut, build_root, built, shlex.split(args.verilator_flags), args.jobs)
    return stamp.read_text().strip() == run_key(test, args, binary)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("tests", nargs="+")
    parser.add_argument("--tool", choices=("verilator", "sim"), default="verilator")
    parser.add_argument("--sim-cmd", default="",
                        help="simulator command, with {flist}, {top}, {seed} and {dut} filled in")
    parser.add_argument("--error-pattern", default=None,
                        help="text of the simulator's assertion failure messages")
    parser.add_argument("--build", default=str(ROOT / "build" / "tb-verilator"))
    parser.add_argument("--seed", type=int, help="override every test's seed")
    parser.add_argument("--jobs", type=int, help="parallel jobs of a Verilator build (default: the "
                        "number of cores)")
    parser.add_argument("--vectors", help="folder of exported vectors, one subfolder per test")
    parser.add_argument("--dut", help="a stand-in source or file list for the top, or the rtl/ folder "
                        "of another tree, instead of rtl/cnr_rx_*.f")
    parser.add_argument("--verilator-flags", default="",
                        help="extra Verilator options for the bench build (give as --verilator-flags=...)")
    parser.add_argument("--plusargs", default="",
                        help="extra plusargs for every run, with {test} and {outdir} filled in")
    parser.add_argument("--build-only", action="store_true", help="make the bench builds of the tests "
                        "and run none")
    args = parser.parse_args()

    if args.error_pattern is None and args.tool == "verilator":
        args.error_pattern = "Assertion failed"
    build_root = pathlib.Path(args.build).resolve()
    build_root.mkdir(parents=True, exist_ok=True)
    built = {}
    results = {}
    order = list(args.tests)
    for name in list(order):
        reference = reference_of(name)
        if args.build_only or not reference or reference in order[:order.index(name)]:
            continue
        try:
            reused = earlier_run(reference, args, build_root, built)
        except (TestError, OSError) as error:
            print(f"{reference}: earlier run not reusable ({error})")
            reused = False
        if reused:
            print(f"{name}: compared with the earlier run of {reference}, same binary and inputs")
        else:
            order.insert(order.index(name), reference)

    for name in order:
        if name in results:
            continue
        try:
            test = parse_test(name)
            if args.seed is not None:
                test["seed"] = args.seed
            if args.build_only:
                if args.tool == "verilator":
                    build_verilator(test, args.dut, build_root, built, shlex.split(args.verilator_flags),
                                    args.jobs)
                continue
            stamp = build_root / name / "run.key"
            stamp.unlink(missing_ok=True)
            with Locked(build_root / f"{name}.lock"):
                line = run_test(test, args, build_root, built)
                if args.tool == "verilator" and not args.vectors:
                    binary = build_verilator(test, args.dut, build_root, built,
                                             shlex.split(args.verilator_flags), args.jobs)
                    stamp.write_text(run_key(test, args, binary) + "\n")
            # compared whatever the run's own verdict, so a failure elsewhere hides no difference
            if test["identical_to"]:
                problems = compare_identical(test, build_root)
                if problems and line.startswith("PASS"):
                    line = f"FAIL {name}: " + "; ".join(problems)
                elif problems:
                    line += "; " + "; ".join(problems)
        except (TestError, OSError, ValueError) as error:
            line = f"FAIL {name}: {error}"
            if args.build_only:
                print(line, flush=True)
                return 1
        results[name] = line
        print(line, flush=True)

    if args.build_only:
        print("bench builds up to date")
        return 0
    passed = sum(line.startswith("PASS") for line in results.values())
    failed = len(results) - passed
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
