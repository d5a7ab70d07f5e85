#!/usr/bin/env python3
"""Run make targets as tests and summarise them.

A target passes when make exits 0. A target listed in the known-failures file
still runs, and its failure does not fail the run when the target ran to its
end and the failing lines of its output are exactly those that its entry
names. A missing target, a failed bench build, a crash or a time-out is a
failure, listed or not.

Targets run in parallel. Every top-level bench build is made once by a step of
its own before the tests that use it, and a test compared with another runs
after it. Each target's line gives its wall time and the processor time of its
make call and everything that call ran.
"""
import argparse
import os
import pathlib
import re
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parents[1]
sys.path[:0] = [str(ROOT / "dv" / "tb"), str(ROOT / "dv" / "coverage")]
import collect  # noqa: E402
import run_top  # noqa: E402
from timed_run import run_timed  # noqa: E402


def read_list(path):
    items = []
    for line in pathlib.Path(path).read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            items.append(line.split()[0])
    return items


# lines that report a failed check or a run that did not end normally: verdicts of the benches, the
# top-level runner and the target runs, the model's check lines, simulator errors and assertions,
# Python tracebacks, watchdogs, and make stopping on anything but an exit status of 1
FAILING_LINE = re.compile(r"^(FAIL|ERROR)\b|: FAIL$|^(\[\d+\] )?%(Error|Fatal)|Assertion failed|"
                          r"assertion failure|watchdog|no result line|run exceeded|^Traceback|"
                          r"^make(\[\d+\])?: \*\*\* .*(?<!Error 1)$")


class Known:
    """A listed failure: its reason and the failing lines that it excuses, * standing for any text."""

    def __init__(self, name, reason):
        self.name = name
        self.reason = reason
        self.lines = {}

    def add(self, text):
        self.lines[text] = re.compile(".*".join(re.escape(part) for part in text.split("*")))

    def judge(self, log):
        """What this run shows beyond the listed failing lines, or nothing when it shows exactly those."""
        failing = [line.strip() for line in log.read_text(errors="replace").splitlines()
                   if FAILING_LINE.search(line.strip())]
        problems = ["failing line not listed: " + line for line in failing
                    if not any(pattern.fullmatch(line) for pattern in self.lines.values())]
        problems += ["listed line not seen: " + text for text, pattern in self.lines.items()
                     if not any(pattern.fullmatch(line) for line in failing)]
        return problems


def read_known(path):
    """Entries "target: reason", each followed by its failing lines, indented, with * for any text."""
    known = {}
    p = pathlib.Path(path)
    if not p.exists():
        return known
    entry = None
    for number, line in enumerate(p.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        if line[0].isspace():
            if entry is None:
                raise SystemExit(f"{path}:{number}: failing line before any target")
            entry.add(line.strip())
            continue
        name, _, reason = line.partition(":")
        entry = known[name.strip()] = Known(name.strip(), reason.strip())
    for entry in known.values():
        if not entry.lines:
            raise SystemExit(f"{path}: {entry.name} names no failing line")
    return known


class Job:
    def __init__(self, name, make_args, order, counted=True, rank=2):
        self.name = name
        self.make_args = make_args
        self.order = order
        self.counted = counted
        self.after = set()
        self.rank = rank


def build_of(test):
    try:
        test = run_top.parse_test(test)
        return run_top.build_name(test["params"], test["ram_macros"])
    except run_top.TestError:
        return None


# earlier ranks start first: bench builds, then the long target runs on the RTL, then the rest
RANKS = (("test-targets-", 1), ("test-top-", 2), ("test-model-", 3))


def plan(targets, coverage):
    """One job per target, plus one build step per top-level bench build."""
    jobs = {}
    builds = {}
    for order, target in enumerate(targets):
        rank = next((value for prefix, value in RANKS if target.startswith(prefix)), 2)
        make_args = [target]
        if coverage and collect.is_bench(target):
            make_args.append(f"COVERAGE_DATA={collect.data_dir(coverage, target)}")
        job = Job(target, make_args, order, rank=rank)
        if target.startswith("test-top-"):
            test = target[len("test-top-"):]
            build = build_of(test)
            if build:
                step = f"tb-build-{build}"
                if step not in builds:
                    builds[step] = Job(step, ["tb-build", f"TB_TESTS={test}"], order, counted=False, rank=0)
                    if coverage:
                        builds[step].make_args.append("COVERAGE_DATA=" + str(coverage / "data"))
                job.after.add(step)
            reference = run_top.reference_of(test)
            if reference and f"test-top-{reference}" in targets:
                job.after.add(f"test-top-{reference}")
        elif target.startswith("test-targets-"):
            if "tb-build-targets" not in builds:
                builds["tb-build-targets"] = Job("tb-build-targets", ["test-targets-build"], order,
                                                 counted=False, rank=0)
            job.after.add("tb-build-targets")
        jobs[target] = job
    jobs.update(builds)
    return jobs


def run_make(job, logs, timeout):
    log = logs / (job.name + ".log")
    rc, seconds, cpu = run_timed(["make", "--no-print-directory"] + job.make_args, log, timeout)
    return ("timeout" if rc is None else rc), seconds, cpu, log


def default_jobs():
    return int(os.environ.get("TEST_JOBS") or len(os.sched_getaffinity(0)) or 2)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("--logs", required=True)
    parser.add_argument("--coverage", help="coverage folder: benches build with coverage and write "
                        "their data and run records there")
    parser.add_argument("--only", nargs="*", help="run only these targets of the list")
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--jobs", type=int, default=default_jobs())
    args = parser.parse_args()

    targets = read_list(args.list)
    if args.only is not None:
        targets = [target for target in targets if target in args.only]
    known = read_known(args.known)
    logs = pathlib.Path(args.logs)
    logs.mkdir(parents=True, exist_ok=True)
    if not targets:
        print("no tests listed in " + args.list)
        return 1
    coverage = pathlib.Path(args.coverage).resolve() if args.coverage else None
    fingerprint = collect.fingerprint() if coverage else None

    jobs = plan(targets, coverage)
    results = {}
    excused = set()
    lock = threading.Condition()
    waiting = dict(jobs)
    running = set()
    started = time.time()
    cpu_total = [0.0]

    def report(job, rc, seconds, cpu, log):
        results[job.name] = rc
        cpu_total[0] += cpu
        times = "%7.1f s %7.1f s cpu" % (seconds, cpu)
        if not job.counted:
            state = "done" if rc == 0 else "FAIL"
            print("%s %-34s %s (bench build)" % (state, job.name, times), flush=True)
            if rc != 0:
                print("     | see " + str(log), flush=True)
            return
        if rc == 0:
            note = " (listed as a known issue, now passes)" if job.name in known else ""
            print("PASS %-34s %s%s" % (job.name, times, note), flush=True)
            return
        entry = known.get(job.name)
        # a target that did not run to its end is never the listed failure
        problems = []
        if entry and isinstance(rc, int) and log.exists():
            problems = entry.judge(log)
        elif entry:
            problems = [f"did not run to its end ({rc})"]
        if entry and not problems:
            excused.add(job.name)
            print("FAIL %-34s %s known issue: %s" % (job.name, times, entry.reason), flush=True)
            return
        print("FAIL %-34s %s exit %s, log %s" % (job.name, times, rc, log))
        if problems:
            print("     | listed in the known failures, but this run failed otherwise:")
            for problem in problems:
                print("     |   " + problem)
        if log.exists():
            for line in log.read_text(errors="replace").splitlines()[-15:]:
                print("     | " + line)
        sys.stdout.flush()

    def next_job():
        ready = [job for job in waiting.values() if not job.after & (set(waiting) | running)]
        if not ready:
            return None
        job = min(ready, key=lambda item: (item.rank, item.order))
        del waiting[job.name]
        running.add(job.name)
        return job

    def failed_build(job):
        return next((name for name in job.after if not jobs[name].counted and results.get(name) != 0), None)

    def run(job, build):
        if coverage and collect.is_bench(job.name):
            collect.start(coverage, job.name)
        if build:
            # its tests would only repeat the failing build
            rc, seconds, cpu, log = "build", 0.0, 0.0, logs / (build + ".log")
        else:
            rc, seconds, cpu, log = run_make(job, logs, args.timeout)
        if coverage and collect.is_bench(job.name):
            collect.finish(coverage, job.name, rc, log, fingerprint)
        return rc, seconds, cpu, log

    def worker():
        while True:
            with lock:
                job = next_job()
                while job is None and waiting and running:
                    lock.wait()
                    job = next_job()
                if job is None:
                    return
                build = failed_build(job)
            outcome = ("crash", 0.0, 0.0, logs / (job.name + ".log"))
            try:
                outcome = run(job, build)
            finally:
                with lock:
                    report(job, *outcome)
                    running.discard(job.name)
                    lock.notify_all()

    threads = [threading.Thread(target=worker) for _ in range(max(1, args.jobs))]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()

    passed = [t for t in targets if results.get(t) == 0]
    failed = [t for t in targets if results.get(t) != 0]
    unexpected = [t for t in failed if t not in excused]
    print("%.1f s wall, %.1f s processor time in the targets" % (time.time() - started, cpu_total[0]))
    if unexpected:
        print("failures that no known issue excuses: " + " ".join(unexpected))
    elif failed:
        print("every failure is a listed known issue, with exactly its named failing lines "
              "(dv/known_failures.txt)")
    print("%d passed, %d failed" % (len(passed), len(failed)))
    return 1 if unexpected else 0


if __name__ == "__main__":
    sys.exit(main())
