#!/usr/bin/env python3
"""Draw one-line RTL faults and append them to the mutant table.

Lines are drawn once with shuf from a fixed random source, half from control
logic and half from datapath logic, and each line gets the first operator of
the fixed list that applies to it. Existing rows are never changed; a later
draw only adds rows.
"""
import argparse
import pathlib
import re
import subprocess

# fixed operator list: (name, pattern, replacement)
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("ge-to-gt", r">=", ">"),
    ("le-to-lt", r"(?<=[\w)\]] )<=(?= [\w(])", "<"),
    ("lt-to-le", r"(?<![<=])<(?![<=])", "<="),
    ("gt-to-ge", r"(?<![>=-])>(?![>=])", ">="),
    ("add-to-sub", r"(?<=\w|\)) \+ (?=\w|\()", " - "),
    ("sub-to-add", r"(?<=\w|\)) - (?=\w|\()", " + "),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("invert", r"(?<![~!])!(?!=)", ""),
]

# unit: (kind, file prefixes, catching test)
UNITS = {
    "ingest": ("control", ["cnr_ingest"], "test-ingest"),
    "burst_ctrl": ("control", ["cnr_burst_ctrl", "cnr_bc_"], "test-bc"),
    "output": ("control", ["cnr_output"], "test-output"),
    "regs": ("control", ["cnr_regs"], "test-regs"),
    "mf": ("datapath", ["cnr_mf"], "test-mf"),
    "replay": ("datapath", ["cnr_replay", "cnr_derotator", "cnr_sincos"], "test-ingest"),
    "acq": ("datapath", ["cnr_acq"], "test-acq"),
    "timing": ("datapath", ["cnr_timing", "cnr_farrow"], "test-timing"),
    "eq": ("datapath", ["cnr_eq"], "test-eq"),
    "carrier": ("datapath", ["cnr_carrier"], "test-carrier"),
    "ldpc_intake": ("control", ["cnr_ldpc_intake"], "test-ldpc-top-errors"),
    "ldpc_pool": ("control", ["cnr_ldpc_pool"], "test-ldpc-top-random"),
    "ldpc_sched": ("control", ["cnr_ldpc_sched"], "test-ldpc-top-random"),
    "ldpc_output": ("control", ["cnr_ldpc_output"], "test-ldpc-top-random"),
    "ldpc_regs": ("control", ["cnr_ldpc_regs"], "test-ldpc-top-random"),
    "ldpc_demap": ("datapath", ["cnr_ldpc_demap"], "test-ldpc-top-random"),
    "ldpc_engine": ("datapath", ["cnr_ldpc_engine"], "test-ldpc-engine"),
}


def unit_of(path):
    for unit, (_, prefixes, _) in UNITS.items():
        if any(path.name.startswith(p) for p in prefixes):
            return unit
    return None


def logic_line(text, nets=False):
    stripped = text.strip()
    if not stripped or stripped.startswith("//"):
        return False
    # a net declared with its value is an assignment
    if nets and re.match(r"wire\b[^=;]*[^=!<>]=[^=]", stripped):
        return True
    if re.match(r"(input|output|wire|reg|localparam|parameter|`|module|endmodule|integer|genvar)\b", stripped):
        return False
    return True


def in_parentheses(code, position):
    return code[:position].count("(") > code[:position].count(")")


def mutate(text):
    code, _, comment = text.partition("//")
    for name, pattern, replacement in OPERATORS:
        for match in re.finditer(pattern, code):
            # a non-blocking assignment is not a comparison
            if name == "le-to-lt" and not in_parentheses(code, match.start()):
                continue
            new = code[:match.start()] + replacement + code[match.end():]
            return name, new + ("//" + comment if comment else "")
    return None, None


def blamed_lines(path, commits):
    """Numbers of the lines of path that git blame, ignoring whitespace, gives to one of commits."""
    out = subprocess.run(["git", "blame", "-w", "--porcelain", "--", path.name], cwd=path.parent,
                         capture_output=True, text=True, check=True)
    numbers = set()
    for line in out.stdout.splitlines():
        match = re.match(r"([0-9a-f]{40}) \d+ (\d+)", line)
        if match and match.group(1) in commits:
            numbers.add(int(match.group(2)))
    return numbers


def parse_lines(specs, rtl):
    """Map each file named in specs to the commits whose lines it offers, or to None for all its lines."""
    selection = {}
    for spec in specs:
        name, _, revision = spec.partition("@")
        if not (rtl / name).exists():
            raise SystemExit("no file %s in %s" % (name, rtl))
        if not revision:
            selection[name] = None
            continue
        commit = subprocess.run(["git", "rev-parse", "--verify", revision + "^{commit}"], cwd=rtl,
                                capture_output=True, text=True, check=True).stdout.strip()
        if name not in selection or selection[name] is not None:
            selection.setdefault(name, set()).add(commit)
    return selection


def candidates(rtl, kind, units, selection=None, nets=False):
    # only lines whose text is unique in the RTL, so that a row can follow its line if it moves
    seen = {}
    for path in rtl.glob("cnr_*.v"):
        for text in path.read_text().splitlines():
            seen[text.strip()] = seen.get(text.strip(), 0) + 1
    rows = []
    for path in sorted(rtl.glob("cnr_*.v")):
        unit = unit_of(path)
        if unit is None or UNITS[unit][0] != kind or unit not in units:
            continue
        if selection is not None and path.name not in selection:
            continue
        commits = selection.get(path.name) if selection is not None else None
        allowed = blamed_lines(path, commits) if commits else None
        for number, text in enumerate(path.read_text().splitlines(), 1):
            if allowed is not None and number not in allowed:
                continue
            if logic_line(text, nets) and seen[text.strip()] == 1 and mutate(text)[0]:
                rows.append("%s:%d" % (path.name, number))
    return rows


def shuf(lines, count, seed):
    source = "/tmp/cnr_mutant_seed_%d" % seed
    pathlib.Path(source).write_bytes((str(seed) * 4096).encode())
    out = subprocess.run(["shuf", "-n", str(count), "--random-source=" + source],
                         input="\n".join(lines) + "\n", capture_output=True, text=True, check=True)
    return out.stdout.split()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--rtl", default="rtl")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--control", type=int, default=15)
    parser.add_argument("--datapath", type=int, default=15)
    parser.add_argument("--seed", type=int, default=20261220)
    parser.add_argument("--units", nargs="+", default=sorted(UNITS), help="units to draw from")
    parser.add_argument("--lines", nargs="+", metavar="FILE[@COMMIT]",
                        help="draw only from these files, and where a commit is given only from the lines that "
                             "git blame gives to it (a file may be named with several commits)")
    parser.add_argument("--nets", action="store_true",
                        help="also offer net declarations that assign a value (wire x = ...)")
    args = parser.parse_args()

    rtl = pathlib.Path(args.rtl)
    selection = parse_lines(args.lines, rtl) if args.lines else None
    table = pathlib.Path(args.table)
    existing = table.read_text().splitlines() if table.exists() else []
    header = "id\tunit\tkind\tfile\tline\toperator\told\tnew\tcatching_test"
    if not existing:
        existing = [header]
    taken = {tuple(r.split("\t")[3:5]) for r in existing[1:]}
    next_id = 1 + max([int(r.split("\t")[0][1:]) for r in existing[1:]] or [0])

    rows = []
    for kind, count in (("control", args.control), ("datapath", args.datapath)):
        offered = candidates(rtl, kind, args.units, selection, args.nets)
        pool = [c for c in offered if tuple(c.split(":")) not in taken]
        for pick in shuf(pool, count, args.seed):
            name, number = pick.split(":")
            path = rtl / name
            old = path.read_text().splitlines()[int(number) - 1]
            operator, new = mutate(old)
            unit = unit_of(path)
            rows.append("M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s" % (
                next_id, unit, kind, name, number, operator, old.strip(), new.strip(), UNITS[unit][2]))
            next_id += 1

    table.write_text("\n".join(existing + rows) + "\n")
    print("added %d rows to %s" % (len(rows), table))


if __name__ == "__main__":
    main()
