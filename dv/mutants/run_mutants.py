#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the RTL and run its catching test.

Only rows of units listed in the joined-units file run. A mutant is killed when
its test fails at run time and says so (a FAIL line, a failed assertion or the
cycle watchdog). Any other failure, such as a copy that does not build, is no
kill and is reported as such.
"""
import argparse
import concurrent.futures
import os
import pathlib
import re
import shutil
import subprocess
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent / "equiv"))
from prove import apply_row  # noqa: E402

# a verdict of a test; a bench's report of a failed build is none
KILL_PATTERN = re.compile(r"^\s*FAIL\b(?!.*\bbuild\b)|Assertion failed|watchdog", re.MULTILINE)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--joined", default="dv/mutants/joined_units.txt")
    parser.add_argument("--waivers", default="dv/mutants/waivers.txt")
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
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

    selected = [r for r in rows if r[1] in joined]
    if not selected:
        print("no mutant rows of joined units")
        return 1

    def run(row):
        ident, test = row[0], row[8]
        work = pathlib.Path(args.build) / ident
        shutil.rmtree(work, ignore_errors=True)
        shutil.copytree("rtl", work / "rtl")
        if not apply_row(row, work / "rtl"):
            return row, "gone", "line gone"
        try:
            result = subprocess.run(["make", "--no-print-directory", test, "RTL_DIR=" + str(work / "rtl"),
                                     "BUILD=" + str(work / "build")],
                                    capture_output=True, text=True, timeout=args.timeout)
            output = result.stdout + result.stderr
            code = result.returncode
        except subprocess.TimeoutExpired:
            output, code = "wall-clock time-out", None
        (work / "test.log").write_text(output)
        if code is None:
            return row, "broken", "no kill (wall-clock time-out)"
        if code != 0 and KILL_PATTERN.search(output):
            return row, "killed", "killed"
        if code != 0:
            return row, "broken", "no kill (failed without a test verdict, see log)"
        proof = pathlib.Path(__file__).resolve().parent / "equiv" / (ident + ".eqy")
        if proof.exists():
            result = subprocess.run([sys.executable, str(proof.parent / "prove.py"), ident, "--build",
                                     str(pathlib.Path(args.build) / "equiv")],
                                    capture_output=True, text=True)
            (work / "equiv.log").write_text(result.stdout + result.stderr)
            if result.returncode == 0:
                return row, "proved", "survived, proved equivalent (equiv/%s.eqy)" % ident
        if ident in waived:
            return row, "waived", "survived, waived: " + waived[ident]
        return row, "survived", "SURVIVED"

    survivors, broken, killed, proved = [], [], [], []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, status, verdict in pool.map(run, selected):
            ident, unit, kind, name, number, test = row[0], row[1], row[2], row[3], row[4], row[8]
            print("%s %-10s %-8s %s:%s %s -> %s" % (ident, unit, kind, name, number, test, verdict), flush=True)
            if status == "killed":
                killed.append(ident)
            elif status == "survived":
                survivors.append(ident)
            elif status == "proved":
                proved.append(ident)
            elif status in ("broken", "gone"):
                broken.append(ident)

    print("mutants: %d killed, %d proved equivalent, %d survived, %d without a verdict"
          % (len(killed), len(proved), len(survivors), len(broken)))
    return 1 if survivors or broken else 0


if __name__ == "__main__":
    sys.exit(main())
