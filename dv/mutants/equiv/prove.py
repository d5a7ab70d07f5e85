#!/usr/bin/env python3
"""Prove mutants of the table equal to the RTL, one script per row.

A row's script is an eqy script (<id>.eqy), which proves the unit equal to the original at its ports, a Yosys
script (<id>.ys) that does the same with the equivalence passes in one process and ends in a checked
equiv_status, or a SymbiYosys job (<id>.sby) with its own miter, which may state the unit's input rules as
assumptions.
Both run in a folder that holds the original RTL under gold/ and the row's copy under gate/, together with
every file of this folder whose name starts with the row's id and an underscore.
"""
import argparse
import pathlib
import shutil
import subprocess
import sys

HERE = pathlib.Path(__file__).resolve().parent


def apply_row(row, rtl):
    ident, unit, kind, name, number, operator, old, new, test = row
    path = rtl / name
    lines = path.read_text().splitlines(keepends=True)
    index = int(number) - 1
    if index >= len(lines) or lines[index].strip() != old:
        matches = [(p, i) for p in sorted(rtl.glob("cnr_*.v"))
                   for i, text in enumerate(p.read_text().splitlines()) if text.strip() == old]
        if len(matches) != 1:
            return False
        path, index = matches[0]
        lines = path.read_text().splitlines(keepends=True)
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + new + "\n"
    path.write_text("".join(lines))
    return True


def proof_script(ident):
    """The proof script of a row, or None."""
    for suffix in (".eqy", ".ys", ".sby"):
        script = HERE / (ident + suffix)
        if script.exists():
            return script
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ids", nargs="*", help="rows to prove, all scripts here when none")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--build", default="build/mutants/equiv")
    parser.add_argument("--jobs", type=int, default=4)
    args = parser.parse_args()

    rows = {r.split("\t")[0]: r.split("\t") for r in pathlib.Path(args.table).read_text().splitlines()[1:]
            if r.strip()}
    ids = args.ids or sorted(p.stem for suffix in ("*.eqy", "*.ys", "*.sby") for p in HERE.glob(suffix)
                             if "_" not in p.stem)
    if not ids:
        print("no equivalence scripts")
        return 1

    failed = 0
    for ident in ids:
        script = proof_script(ident)
        if ident not in rows or script is None:
            print("%s: no table row or no script" % ident)
            failed += 1
            continue

        # gold is the RTL as it is, gate the copy with the row applied
        work = pathlib.Path(args.build) / ident
        shutil.rmtree(work, ignore_errors=True)
        shutil.copytree("rtl", work / "gold")
        shutil.copytree("rtl", work / "gate")
        if not apply_row(rows[ident], work / "gate"):
            print("%s: line gone" % ident)
            failed += 1
            continue
        shutil.copy(script, work)
        for support in HERE.glob(ident + "_*"):
            shutil.copy(support, work)

        if script.suffix == ".eqy":
            command, passed = ["eqy", "-f", "-j", str(args.jobs), "-d", "run", script.name], "DONE (PASS"
        elif script.suffix == ".ys":
            command, passed = ["yosys", "-s", script.name], "Equivalence successfully proven!"
        else:
            command, passed = ["sby", "-f", "-d", "run", script.name], "DONE (PASS"
        result = subprocess.run(command, cwd=work, capture_output=True, text=True)
        log = work / (script.suffix[1:] + ".log")
        log.write_text(result.stdout + result.stderr)
        if result.returncode == 0 and passed in result.stdout:
            print("%s: proved equal to the RTL (%s)" % (ident, script.name))
        else:
            print("%s: NOT proved, see %s" % (ident, log))
            failed += 1
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
