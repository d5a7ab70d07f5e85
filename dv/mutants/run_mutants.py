#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the RTL and run its catching test.

Only rows of units listed in the joined-units file run. A mutant is killed when
its test fails at run time and says so (a FAIL line, a failed assertion or the
cycle watchdog). Any other failure, such as a copy that does not build, is no
kill and is reported as such.
"""
import argparse
import pathlib
import shutil
import subprocess
import sys

KILL_MARKERS = ("FAIL", "Assertion failed", "watchdog")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--joined", default="dv/mutants/joined_units.txt")
    parser.add_argument("--waivers", default="dv/mutants/waivers.txt")
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--timeout", type=int, default=600)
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

    survivors, broken, killed = [], [], []
    for ident, unit, kind, name, number, operator, old, new, test in selected:
        work = pathlib.Path(args.build) / ident
        shutil.rmtree(work, ignore_errors=True)
        shutil.copytree("rtl", work / "rtl")
        path = work / "rtl" / name
        lines = path.read_text().splitlines(keepends=True)
        index = int(number) - 1
        if index >= len(lines) or lines[index].strip() != old:
            # the line may have moved, within its file or to another file of the RTL
            matches = [(p, i) for p in sorted((work / "rtl").glob("cnr_*.v"))
                       for i, text in enumerate(p.read_text().splitlines()) if text.strip() == old]
            if len(matches) != 1:
                print("%s %-10s line gone (%s:%s)" % (ident, unit, name, number))
                broken.append(ident)
                continue
            path, index = matches[0]
            lines = path.read_text().splitlines(keepends=True)
        indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
        lines[index] = indent + new + "\n"
        path.write_text("".join(lines))
        log = work / "test.log"
        try:
            result = subprocess.run(["make", "--no-print-directory", test, "RTL_DIR=" + str(work / "rtl"),
                                     "BUILD=" + str(work / "build")],
                                    capture_output=True, text=True, timeout=args.timeout)
            output = result.stdout + result.stderr
            code = result.returncode
        except subprocess.TimeoutExpired:
            output, code = "wall-clock time-out", None
        log.write_text(output)
        if code is None:
            verdict = "no kill (wall-clock time-out)"
            broken.append(ident)
        elif code != 0 and any(marker in output for marker in KILL_MARKERS):
            verdict = "killed"
            killed.append(ident)
        elif code != 0:
            verdict = "no kill (failed without a test verdict, see log)"
            broken.append(ident)
        elif ident in waived:
            verdict = "survived, waived: " + waived[ident]
        else:
            verdict = "SURVIVED"
            survivors.append(ident)
        print("%s %-10s %-8s %s:%s %s -> %s" % (ident, unit, kind, name, number, test, verdict))

    print("mutants: %d killed, %d survived, %d without a verdict" % (len(killed), len(survivors), len(broken)))
    return 1 if survivors or broken else 0


if __name__ == "__main__":
    sys.exit(main())
