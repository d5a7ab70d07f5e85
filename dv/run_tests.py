#!/usr/bin/env python3
"""Run make targets as tests and summarise them.

A target passes when make exits 0. A target listed in the known-failures file
still runs; its failure is reported but does not fail the run. A missing
target, a crash or a time-out is a failure.

Targets run in parallel. Top-level tests and the target runs on the RTL share one
bench build per parameter set, so they run one after another in a single chain,
beside the other targets.
"""
import argparse
import concurrent.futures
import os
import pathlib
import subprocess
import sys
import threading
import time

SERIAL_PREFIXES = ("test-top-", "test-targets-")


def read_list(path):
    items = []
    for line in pathlib.Path(path).read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            items.append(line.split()[0])
    return items


def read_known(path):
    known = {}
    p = pathlib.Path(path)
    if not p.exists():
        return known
    for line in p.read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            name, _, reason = line.partition(":")
            known[name.strip()] = reason.strip()
    return known


def chains(targets):
    serial = []
    groups = []
    for target in targets:
        if not target.startswith(SERIAL_PREFIXES):
            groups.append([target])
            continue
        if not serial:
            groups.insert(0, serial)
        serial.append(target)
    return groups


def run_target(target, logs, timeout):
    log = logs / (target + ".log")
    start = time.time()
    try:
        with open(log, "w") as out:
            rc = subprocess.run(["make", "--no-print-directory", target], stdout=out,
                                stderr=subprocess.STDOUT, timeout=timeout).returncode
    except subprocess.TimeoutExpired:
        rc = "timeout"
    return rc, time.time() - start, log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("--logs", required=True)
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--jobs", type=int, default=int(os.environ.get("TEST_JOBS", os.cpu_count() or 2)))
    args = parser.parse_args()

    targets = read_list(args.list)
    known = read_known(args.known)
    logs = pathlib.Path(args.logs)
    logs.mkdir(parents=True, exist_ok=True)
    if not targets:
        print("no tests listed in " + args.list)
        return 1

    results = {}
    lock = threading.Lock()

    def report(target, rc, seconds, log):
        with lock:
            results[target] = rc
            if rc == 0:
                note = " (listed as a known issue, now passes)" if target in known else ""
                print("PASS %-28s %6.1f s%s" % (target, seconds, note), flush=True)
            elif target in known:
                print("FAIL %-28s %6.1f s known issue: %s" % (target, seconds, known[target]), flush=True)
            else:
                print("FAIL %-28s %6.1f s exit %s, log %s" % (target, seconds, rc, log))
                for line in log.read_text(errors="replace").splitlines()[-15:]:
                    print("     | " + line)
                sys.stdout.flush()

    def run_chain(chain):
        for target in chain:
            report(target, *run_target(target, logs, args.timeout))

    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for future in [pool.submit(run_chain, chain) for chain in chains(targets)]:
            future.result()

    passed = [t for t in targets if results.get(t) == 0]
    failed = [t for t in targets if results.get(t) != 0]
    unexpected = [t for t in failed if t not in known]
    if unexpected:
        print("failures not listed as known issues: " + " ".join(unexpected))
    elif failed:
        print("every failure is a listed known issue (dv/known_failures.txt)")
    print("%d passed, %d failed" % (len(passed), len(failed)))
    return 1 if unexpected else 0


if __name__ == "__main__":
    sys.exit(main())
