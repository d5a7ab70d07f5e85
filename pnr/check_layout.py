#!/usr/bin/env python3
"""Check the layout reports of each unit and print one line per unit."""

import argparse
import json
import pathlib
import re
import sys

SIGNOFF_KEYS = ("design", "corners", "cells", "area", "signal_nets", "unrouted_nets")
DRC_DETAIL = re.compile(r"^\s+(srcs:|bbox|congestion|comment|layer|net|inst|obs|pin)")
PORT_DECLARATION = re.compile(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?([\w$]+|\\\S+)\s*;")
PORT_DELAY = re.compile(r"^set_(input|output)_delay\s+\S+\s+-clock\s+\[get_clocks \{?\w+\}?\]\s+(-min|-max)"
                        r"(?:\s+-add_delay)?\s+\[get_ports (?:\{([^}]+)\}|([^\]\s]+))\]$")


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text()


def read_pairs(path, keys):
    values = {}
    for number, line in enumerate(read_text(path).splitlines(), 1):
        words = line.split(maxsplit=1)
        if len(words) != 2 or words[0] not in keys:
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
        values[words[0]] = words[1]
    missing = [key for key in keys if key not in values]
    if missing:
        raise ReportError(f"{path}: no {', '.join(missing)}")
    return values


def worst_slack(path):
    try:
        checks = json.loads(read_text(path))["checks"]
    except (ValueError, KeyError) as error:
        raise ReportError(f"{path}: cannot parse ({error})")
    if not checks:
        raise ReportError(f"{path}: no timed path")
    try:
        return min(float(check["slack"]) for check in checks) * 1e12
    except (KeyError, TypeError, ValueError) as error:
        raise ReportError(f"{path}: path without a slack ({error})")


def drc_count(path):
    count = 0
    for number, line in enumerate(read_text(path).splitlines(), 1):
        if line.startswith("violation type:"):
            count += 1
        elif line.strip() and not DRC_DETAIL.match(line):
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
    return count


def ports_without_delays(netlist, sdc, design):
    ports = {}
    inside = False
    for line in read_text(netlist).splitlines():
        if line.startswith(f"module {design}"):
            inside = True
        elif inside and line.startswith("endmodule"):
            break
        match = PORT_DECLARATION.match(line) if inside else None
        if match:
            direction, high, low, name = match.groups()
            if high is None:
                ports[name] = direction
            else:
                for index in range(min(int(high), int(low)), max(int(high), int(low)) + 1):
                    ports[f"{name}[{index}]"] = direction
    if not ports:
        raise ReportError(f"{netlist}: no ports of {design}")
    delays = set()
    for line in read_text(sdc).splitlines():
        match = PORT_DELAY.match(line.strip())
        if match:
            delays.add((match.group(3) or match.group(4), match.group(1), match.group(2)))
    return sorted(name for name, direction in ports.items() if name != "clk"
                  and not all((name, direction, side) in delays for side in ("-min", "-max")))


def check_unit(build, unit):
    reports = build / "reports" / "asap7" / "cnr_rx" / unit
    results = build / "results" / "asap7" / "cnr_rx" / unit
    signoff = read_pairs(reports / "6_signoff.rpt", SIGNOFF_KEYS)
    if signoff["design"] != unit:
        raise ReportError(f"{reports / '6_signoff.rpt'}: design {signoff['design']}")
    row = {"unit": unit, "cells": int(signoff["cells"]), "area": float(signoff["area"]),
           "nets": int(signoff["signal_nets"]), "unrouted": int(signoff["unrouted_nets"])}
    corners = signoff["corners"].split()
    for corner in corners:
        for side, label in (("max", "setup"), ("min", "hold")):
            row[f"{label} {corner}"] = worst_slack(reports / f"6_paths_{corner}_{side}.json")
            row[f"reset {label} {corner}"] = worst_slack(reports / f"6_reset_{corner}_{side}.json")
    row["drc"] = drc_count(reports / "5_route_drc.rpt")
    row["open ports"] = ports_without_delays(results / "6_final.v", results / "6_final.sdc", unit)
    row["seconds"] = int(read_pairs(reports / "6_runtime.rpt", ("seconds",))["seconds"])
    equivalence = read_pairs(build / "eq" / unit / "result.txt", ("equivalence", "seconds"))
    row["equivalence"] = equivalence["equivalence"]
    row["eq seconds"] = int(equivalence["seconds"])

    faults = [f"{key} {row[key]:.1f} ps" for key in row if ("setup" in key or "hold" in key)
              and row[key] < 0]
    if row["unrouted"]:
        faults.append(f"{row['unrouted']} unrouted nets")
    if row["drc"]:
        faults.append(f"{row['drc']} DRC violations")
    if row["open ports"]:
        faults.append(f"{len(row['open ports'])} ports without min and max delays "
                      f"({', '.join(row['open ports'][:4])})")
    if row["equivalence"] != "equivalent":
        faults.append(f"equivalence {row['equivalence']}")
    return row, corners, faults


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", required=True, help="work folder of the layout flow")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()
    build = pathlib.Path(args.build)

    failed = 0
    for unit in args.units:
        try:
            row, corners, faults = check_unit(build, unit)
        except (ReportError, OSError, ValueError) as error:
            print(f"FAIL {unit}: {error}")
            failed += 1
            continue
        slacks = " ".join(f"{label} {corner} {row[f'{label} {corner}']:.1f}"
                          for corner in corners for label in ("setup", "hold", "reset setup",
                                                                "reset hold"))
        print(f"{'FAIL' if faults else 'PASS'} {unit}: cells {row['cells']} area {row['area']:.1f} um2 "
              f"{slacks} ps, nets {row['nets']} unrouted {row['unrouted']}, drc {row['drc']}, "
              f"{row['equivalence']}, layout {row['seconds']} s, equivalence {row['eq seconds']} s"
              + (f" | {'; '.join(faults)}" if faults else ""))
        failed += bool(faults)
    print(f"{len(args.units) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
