#!/usr/bin/env python3
"""Make sure every bench of a test list has coverage data from the current sources.

make test runs every unit bench and top-level test with coverage and leaves a record of each run. A
bench without a record, or with one from other sources, is run here through the test runner, so the
report never merges the data of some benches only.
"""
import argparse
import pathlib
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "coverage"))
import collect  # noqa: E402


def read_list(path):
    targets = []
    for line in pathlib.Path(path).read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            targets.append(line.split()[0])
    return targets


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--jobs", type=int)
    args = parser.parse_args()

    build = (ROOT / args.build).resolve()
    benches = [target for target in read_list(args.list) if collect.is_bench(target)]
    if not benches:
        print(f"no bench targets in {args.list}")
        return 1

    digest = collect.fingerprint()
    missing = []
    for bench in benches:
        record = collect.read_record(build, bench)
        if record is None or record[2] != digest:
            missing.append(bench)
    if not missing:
        print(f"coverage data of all {len(benches)} benches is from make test on the current sources")
        return 0

    print(f"no coverage data from the current sources for {len(missing)} of {len(benches)} benches, "
          f"running them: {' '.join(missing)}", flush=True)
    command = [sys.executable, str(ROOT / "dv" / "run_tests.py"), "--list", args.list, "--known", args.known,
               "--logs", str(build / "logs"), "--coverage", str(build), "--only"] + missing
    if args.jobs:
        command += ["--jobs", str(args.jobs)]
    # a failing bench is judged by the report, against the known failures
    subprocess.run(command, cwd=ROOT)
    return 0


if __name__ == "__main__":
    sys.exit(main())
