#!/usr/bin/env python3
"""Run make targets as tests and summarise them.

A target passes when make exits 0. A target listed in the known-failures file
still runs; its failure is reported but does not fail the run. A missing
target, a crash or a time-out is a failure.
"""
import argparse
import pathlib
import subprocess
import sys
import time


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


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("--logs", required=True)
    parser.add_argument("--timeout", type=int, default=1800)
    args = parser.parse_args()

    targets = read_list(args.list)
    known = read_known(args.known)
    logs = pathlib.Path(args.logs)
    logs.mkdir(parents=True, exist_ok=True)
    if not targets:
        print("no tests listed in " + args.list)
        return 1

    passed, failed, unexpected = [], [], []
    for target in targets:
        log = logs / (target + ".log")
        start = time.time()
        try:
            with open(log, "w") as out:
                rc = subprocess.run(["make", "--no-print-directory", target],
                                    stdout=out, stderr=subprocess.STDOUT,
                                    timeout=args.timeout).returncode
        except subprocess.TimeoutExpired:
            rc = "timeout"
        seconds = time.time() - start
        if rc == 0:
            passed.append(target)
            note = " (listed as a known issue, now passes)" if target in known else ""
            print("PASS %-28s %6.1f s%s" % (target, seconds, note), flush=True)
        else:
            failed.append(target)
            if target in known:
                print("FAIL %-28s %6.1f s known issue: %s" % (target, seconds, known[target]), flush=True)
            else:
                unexpected.append(target)
                print("FAIL %-28s %6.1f s exit %s, log %s" % (target, seconds, rc, log))
                tail = log.read_text().splitlines()[-15:]
                for line in tail:
                    print("     | " + line)
                sys.stdout.flush()

    if unexpected:
        print("failures not listed as known issues: " + " ".join(unexpected))
    elif failed:
        print("every failure is a listed known issue (dv/known_failures.txt)")
    print("%d passed, %d failed" % (len(passed), len(failed)))
    return 1 if unexpected else 0


if __name__ == "__main__":
    sys.exit(main())
