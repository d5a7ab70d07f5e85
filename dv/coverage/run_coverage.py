#!/usr/bin/env python3
"""Run the unit benches and top-level tests of a test list with coverage collection.

Each unit target runs with VERILATOR pointing at verilate.py, which gives every
bench run its own data file. The top-level tests of the default build share one
bench build, so the first one builds it alone and the rest then run in parallel,
each writing its data through a plusarg. The tests of every other build run in
one call of their own. Results go to BUILD/runs.txt for the report.
"""
import argparse
import concurrent.futures
import os
import pathlib
import shlex
import shutil
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "tb"))
import run_top  # noqa: E402

TOP_TESTS = ROOT / "dv" / "tests" / "top"
VERILATOR_FLAGS = "--coverage-line --coverage-user"
TOP_COVER = ROOT / "dv" / "coverage" / "cnr_rx_cover.sv"


def read_list(path):
    targets = []
    for line in pathlib.Path(path).read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            targets.append(line.split()[0])
    return targets


def reference_of(test):
    path = TOP_TESTS / f"{test}.tb"
    if not path.exists():
        return None
    for line in path.read_text().splitlines():
        words = line.split("#", 1)[0].split()
        if words and words[0] == "identical_to":
            return words[1]
    return None


def build_of(test):
    try:
        params = run_top.parse_test(test)["params"]
    except run_top.TestError:
        params = run_top.PARAM_DEFAULTS
    return tuple(sorted(params.items()))


def top_groups(tests):
    """Groups of tests, each run by one call. A test compared with another runs in the same call,
    after it, and every build other than the default is made and used by one call alone, so no
    two calls write the same bench build at once."""
    groups = {test: [test] for test in tests}
    for test in tests:
        reference = reference_of(test)
        if reference in groups and reference != test:
            groups[reference] += groups.pop(test)
    default = tuple(sorted(run_top.PARAM_DEFAULTS.items()))
    shared = []
    by_build = {}
    for group in groups.values():
        build = build_of(group[0])
        if build == default:
            shared.append(group)
        else:
            by_build.setdefault(build, []).extend(group)
    return shared, list(by_build.values())


def run_make(name, arguments, log, timeout):
    command = ["make", "--no-print-directory"] + arguments
    start = time.time()
    with open(log, "w") as out:
        out.write(" ".join(shlex.quote(word) for word in command) + "\n")
        out.flush()
        try:
            code = subprocess.run(command, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT,
                                  timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            code = "timeout"
    seconds = time.time() - start
    print(f"{'PASS' if code == 0 else 'FAIL'} {name:32} {seconds:7.1f} s", flush=True)
    return code, seconds


def top_verdicts(group, code, log):
    # one entry per test, from the runner's result lines
    lines = pathlib.Path(log).read_text(errors="replace").splitlines()
    entries = []
    for test in group:
        verdict = [words[0] for words in map(str.split, lines)
                   if len(words) > 1 and words[0] in ("PASS", "FAIL") and words[1].rstrip(":") == test]
        passed = verdict[-1:] == ["PASS"]
        entries.append((f"test-top-{test}", 0 if passed else (code or 1), log))
    return entries


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=1800)
    args = parser.parse_args()

    build = (ROOT / args.build).resolve()
    data = build / "data"
    logs = build / "logs"
    shutil.rmtree(data, ignore_errors=True)
    logs.mkdir(parents=True, exist_ok=True)
    (build / "runs.txt").unlink(missing_ok=True)

    targets = read_list(args.list)
    units = [t for t in targets if not t.startswith(("test-top-", "test-model-", "test-targets-"))]
    tops = [t[len("test-top-"):] for t in targets if t.startswith("test-top-")]
    if not units and not tops:
        print(f"no bench targets in {args.list}")
        return 1

    common = [f"BUILD={build}", f"PYTHON={sys.executable}"]
    top_args = common + [f"TB_VERILATOR_FLAGS={VERILATOR_FLAGS} {TOP_COVER}",
                         f"TB_PLUSARGS=+verilator+coverage+file+{data}/top/{{test}}.dat"]
    (data / "top").mkdir(parents=True, exist_ok=True)

    def unit_job(target):
        verilator = f"{sys.executable} {ROOT}/dv/coverage/verilate.py --data {data}/{target} verilator"
        log = logs / f"{target}.log"
        code, _ = run_make(target, [target, f"VERILATOR={verilator}"] + common, log, args.timeout)
        return False, [(target, code, log)]

    def top_job(group, first=False):
        log = logs / ("test-top-" + "-".join(group) + ".log")
        code, _ = run_make("test-top " + " ".join(group), ["test-top", "TB_TESTS=" + " ".join(group)]
                           + top_args, log, args.timeout)
        return first, top_verdicts(group, code, log)

    results = []
    groups, own_builds = top_groups(tops)
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        # the top-level bench builds are the longest steps, so they start first
        pending = {pool.submit(top_job, groups.pop(0), True)} if groups else set()
        pending |= {pool.submit(top_job, group) for group in own_builds}
        pending |= {pool.submit(unit_job, target) for target in units}
        while pending:
            done, pending = concurrent.futures.wait(pending,
                                                    return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                first, entries = future.result()
                results += entries
                # the first top-level call has built the bench that the others share
                if first and groups:
                    log = entries[0][2]
                    if "Verilator build failed" in pathlib.Path(log).read_text(errors="replace"):
                        results += [(f"test-top-{test}", "build", log) for group in groups
                                    for test in group]
                    else:
                        pending |= {pool.submit(top_job, group) for group in groups}
                    groups = []

    with open(build / "runs.txt", "w") as out:
        for name, code, log in sorted(results):
            out.write(f"{name}\t{code}\t{os.path.relpath(log, ROOT)}\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
