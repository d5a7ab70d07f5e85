#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the RTL and run its catching test.

Only rows of units listed in the joined-units file run. A mutant is killed when
its test fails at run time and says so (a FAIL line, a failed assertion or the
cycle watchdog). Any other failure, such as a copy that does not build, is no
kill and is reported as such.

The catching test of a row is a make target, optionally followed by make
variables that select its cases (for example ``test-output OUTPUT_TESTS=retire_order``).
"""
import argparse
import concurrent.futures
import os
import pathlib
import re
import shutil
import sys

HERE = pathlib.Path(__file__).resolve().parent
sys.path[:0] = [str(HERE / "equiv"), str(HERE.parent)]
from prove import apply_row, proof_script  # noqa: E402
from timed_run import run_timed  # noqa: E402

# a verdict of a test; a bench's report of a failed build is none, but a path under build/ in a verdict
# line does not make it one. Nor is a report that the bench could not be set up or did not report at all
# (vectors or model export missing, no result line), because a test that did not run has no verdict.
KILL_PATTERN = re.compile(r"^\s*FAIL\b(?!.*\bbuild\b(?!/))(?!.*(export failed|no vectors|no result line|"
                          r"no test file|no model scenario|no RTL file list))|Assertion failed|watchdog",
                          re.MULTILINE)

# make variables that list a bench's cases; empty, the bench only generates its vectors and builds
CASE_VARIABLES = {
    "test-acq": "ACQ_TESTS",
    "test-carrier": "CARRIER_TESTS",
    "test-eq": "EQ_TESTS",
    "test-ldpc-engine": "LDPC_ENGINE_CASES",
    "test-output": "OUTPUT_TESTS",
    "test-regs": "REGS_TESTS",
    "test-timing": "TIMING_CASES",
}

# benches whose generator a row can skip when it is given the shared vectors
SHARED_VECTORS = ("test-carrier", "test-eq", "test-regs", "test-timing")

# every row of a bench compiles the same paths, so the compile cache hits on all unchanged C++
REPOSITORY_ENTRIES = ("Makefile", "dv", "sw", "tools")


def block_of(unit):
    """The top whose table a unit's rows belong to."""
    return "cnr_ldpc" if unit.startswith("ldpc_") else "cnr_rx"


def parse_test(field):
    words = field.split()
    if not words or not all(re.fullmatch(r"[A-Z][A-Z0-9_]*=\S*", w) for w in words[1:]):
        raise ValueError("catching test not understood: " + field)
    return words[0], words[1:]


def make_tree(work):
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    shutil.copytree("rtl", work / "rtl")
    for entry in REPOSITORY_ENTRIES:
        (work / entry).symlink_to(pathlib.Path(entry).resolve())


def run_make(work, arguments, log, timeout, environment):
    command = ["make", "--no-print-directory", "RTL_DIR=rtl", "BUILD=build"] + arguments
    return run_timed(command, log, timeout, environment, work)


def copy_vectors(source, target):
    """Copy a bench's generated files, leaving out its builds and logs."""
    for path in source.rglob("*"):
        relative = path.relative_to(source)
        if relative.parts[0].startswith("obj") or path.suffix == ".log" or path.is_dir():
            continue
        (target / relative).parent.mkdir(parents=True, exist_ok=True)
        shutil.copy2(path, target / relative)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--joined", default="dv/mutants/joined_units.txt")
    parser.add_argument("--waivers", default="dv/mutants/waivers.txt")
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--rows", default="", help="only these rows, by id, separated by commas, joined or not")
    parser.add_argument("--timeout", type=int, default=900)
    # a row mostly keeps one core busy, so two run side by side even on two cores
    parser.add_argument("--jobs", type=int, default=max(2, len(os.sched_getaffinity(0)) // 2))
    args = parser.parse_args()

    rows = [r.split("\t") for r in pathlib.Path(args.table).read_text().splitlines()[1:] if r.strip()]
    joined = set(pathlib.Path(args.joined).read_text().split())
    waived = {}
    if pathlib.Path(args.waivers).exists():
        for line in pathlib.Path(args.waivers).read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                ident, _, reason = line.partition(":")
                waived[ident.strip()] = reason.strip()
    if len(waived) > 2:
        print("more than two waived mutants")
        return 1

    if args.rows:
        wanted = set(args.rows.split(","))
        unknown = wanted - {r[0] for r in rows}
        if unknown:
            print("no mutant rows " + " ".join(sorted(unknown)))
            return 1
        selected = [r for r in rows if r[0] in wanted]
    else:
        selected = [r for r in rows if r[1] in joined]
    if not selected:
        print("no mutant rows of joined units")
        return 1
    tests = {r[0]: parse_test(r[8]) for r in selected}

    build = pathlib.Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    environment = dict(os.environ)
    make_variables = []
    if shutil.which("ccache"):
        environment.update(CCACHE_DIR=str(build / "ccache"), CCACHE_BASEDIR=str(build), CCACHE_NOHASHDIR="1",
                           CCACHE_SLOPPINESS="pch_defines,time_macros,include_file_mtime,include_file_ctime")
        make_variables.append("OBJCACHE=ccache")
    else:
        print("no ccache: every row compiles its bench in full")

    # each bench with several rows: vectors once, and one build of the RTL as it is to fill the compile cache
    counts = {}
    for target, _ in tests.values():
        counts[target] = counts.get(target, 0) + 1
    shared = sorted(t for t, n in counts.items() if n > 1 and t in CASE_VARIABLES)

    def prepare(target):
        work = build / "shared" / target
        make_tree(work)
        code, wall, cpu = run_make(work, [target, CASE_VARIABLES[target] + "="] + make_variables,
                                   work / "make.log", args.timeout, environment)
        print("shared %-14s %6.0f s wall %6.0f s cpu %s" % (target, wall, cpu, "" if code == 0 else "FAILED"),
              flush=True)
        return target, code == 0

    def run(row):
        # a row's bench objects go once it has its verdict, and its logs stay, so that the run's disk use
        # does not grow with the table
        try:
            return judge(row)
        finally:
            shutil.rmtree(build / row[0] / "build", ignore_errors=True)

    def judge(row):
        ident = row[0]
        target, variables = tests[ident]
        work = build / ident
        make_tree(work)
        if not apply_row(row, work / "rtl"):
            return row, "gone", "line gone", 0, 0
        if target in prepared and target in SHARED_VECTORS:
            unit_build = build / "shared" / target / "build"
            copy_vectors(unit_build, work / "build")
            variables = variables + ["VECTORS_READY=1"]
        code, wall, cpu = run_make(work, [target] + variables + make_variables, work / "test.log", args.timeout,
                                   environment)
        output = (work / "test.log").read_text(errors="replace")
        if code is None:
            return row, "broken", "no kill (wall-clock time-out)", wall, cpu
        if code != 0 and KILL_PATTERN.search(output):
            return row, "killed", "killed", wall, cpu
        if code != 0:
            return row, "broken", "no kill (failed without a test verdict, see log)", wall, cpu
        proof = proof_script(ident)
        if proof is not None:
            # one process a proof, because the rows already run side by side on every core
            code, proof_wall, proof_cpu = run_timed([sys.executable, str(proof.parent / "prove.py"), ident, "--build",
                                                     str(build / "equiv"), "--jobs", "1"], work / "equiv.log", None)
            wall, cpu = wall + proof_wall, cpu + proof_cpu
            if code == 0:
                return row, "proved", "survived, proved equivalent (equiv/%s)" % proof.name, wall, cpu
        if ident in waived:
            return row, "waived", "survived, waived: " + waived[ident], wall, cpu
        return row, "survived", "SURVIVED", wall, cpu

    survivors, broken, killed, proved, waived_rows = [], [], [], [], []
    statuses = {}
    units = {r[0]: r[1] for r in rows}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        prepared = {t for t, ok in pool.map(prepare, shared) if ok}
        for target in sorted(set(shared) - prepared):
            print("shared build of %s failed, see %s" % (target, build / "shared" / target / "make.log"))
        # rows with a proof first, because a survivor's proof is the longest step
        ordered = sorted(selected, key=lambda row: proof_script(row[0]) is None)
        for row, status, verdict, wall, cpu in pool.map(run, ordered):
            ident, unit, kind, name, number, test = row[0], row[1], row[2], row[3], row[4], row[8]
            print("%s %-10s %-8s %s:%s %s -> %s (%.0f s wall, %.0f s cpu)"
                  % (ident, unit, kind, name, number, test, verdict, wall, cpu), flush=True)
            statuses[ident] = status
            if status == "killed":
                killed.append(ident)
            elif status == "waived":
                waived_rows.append(ident)
            elif status == "survived":
                survivors.append(ident)
            elif status == "proved":
                proved.append(ident)
            elif status in ("broken", "gone"):
                broken.append(ident)

    verdicts = {}
    for ident, status in statuses.items():
        verdicts.setdefault((block_of(units[ident]), status), []).append(ident)
    for block in sorted({block_of(r[1]) for r in rows}):
        table = [r[0] for r in rows if block_of(r[1]) == block]
        left = [r[0] for r in rows if block_of(r[1]) == block and r[0] not in statuses]
        counts = ", ".join("%d %s" % (len(verdicts.get((block, status), [])), name)
                           for status, name in (("killed", "killed"), ("proved", "proved equivalent"),
                                                ("waived", "waived"), ("survived", "survived")))
        print("mutants %s: %d rows, %d run: %s, %d without a verdict%s"
              % (block, len(table), len(table) - len(left), counts,
                 len(verdicts.get((block, "broken"), [])) + len(verdicts.get((block, "gone"), [])),
                 (", not run: " + " ".join(left)) if left else ""))
    print("mutants: %d killed, %d proved equivalent, %d waived, %d survived, %d without a verdict"
          % (len(killed), len(proved), len(waived_rows), len(survivors), len(broken)))
    # one verdict line for each row that fails the table, in the test runner's failing-line form
    for ident in survivors:
        print("FAIL mutants: %s survived" % ident)
    for ident in broken:
        print("FAIL mutants: %s without a verdict" % ident)
    for target in sorted(set(shared) - prepared):
        print("FAIL mutants: shared build of %s" % target)
    return 1 if survivors or broken or set(shared) - prepared else 0


if __name__ == "__main__":
    sys.exit(main())
