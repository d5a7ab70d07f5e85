#!/usr/bin/env python3
"""Verilator with line and branch coverage, for the unit makefiles' VERILATOR variable.

Usage: verilate.py --data DIR VERILATOR_COMMAND [ARGS...]

The unit makefiles run each bench several times from the repository root, and
every run would write ./coverage.dat over the last one. A --binary build is
therefore moved aside and replaced by a small script that runs it with its own
coverage file in DIR.
"""
import os
import pathlib
import shlex
import subprocess
import sys

COVERAGE_FLAGS = ["--coverage-line", "--coverage-user"]
MARK = "# coverage runner"


def option(args, names, default=None):
    value = default
    for k, word in enumerate(args):
        for name in names:
            if word == name and k + 1 < len(args):
                value = args[k + 1]
            elif word.startswith(name + "="):
                value = word.split("=", 1)[1]
    return value


def binary_path(args):
    top = option(args, ["--top-module", "--top"])
    mdir = option(args, ["-Mdir", "--Mdir"], "obj_dir")
    prefix = option(args, ["--prefix"], "V" + (top or ""))
    name = option(args, ["-o"], prefix)
    return pathlib.Path(mdir) / name


def is_runner(path):
    try:
        with open(path, "rb") as handle:
            return MARK.encode() in handle.read(256)
    except OSError:
        return False


def main():
    argv = sys.argv[1:]
    if len(argv) < 3 or argv[0] != "--data":
        print("usage: verilate.py --data DIR VERILATOR_COMMAND [ARGS...]", file=sys.stderr)
        return 2
    data = pathlib.Path(argv[1]).resolve()
    command = shlex.split(argv[2]) + COVERAGE_FLAGS + argv[3:]
    args = argv[3:]

    building = "--binary" in args
    binary = binary_path(args) if building else None

    # a runner left from the last build would make the link step look up to date
    if building and binary.exists() and is_runner(binary):
        binary.unlink()

    code = subprocess.run(command).returncode
    if code != 0 or not building:
        return code
    if not binary.is_file():
        print(f"verilate.py: no binary at {binary}", file=sys.stderr)
        return 1

    data.mkdir(parents=True, exist_ok=True)
    real = binary.with_name(binary.name + ".real")
    os.replace(binary, real)
    # a run that stops before writing its data leaves an empty file, removed here
    runner = "\n".join([
        "#!/bin/sh",
        MARK,
        f"data=$(mktemp {shlex.quote(str(data))}/{shlex.quote(binary.name)}.XXXXXX.dat) || exit 1",
        f"{shlex.quote(str(real.resolve()))} \"$@\" \"+verilator+coverage+file+$data\"",
        "status=$?",
        "[ -s \"$data\" ] || rm -f \"$data\"",
        "exit $status",
        "",
    ])
    binary.write_text(runner)
    binary.chmod(0o755)
    return 0


if __name__ == "__main__":
    sys.exit(main())
