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
PORT_DELAY = re.compile(r"^set_(input|output)_delay\s+(\S+)\s+-clock\s+\[get_clocks \{?(\w+)\}?\]\s+(-min|-max)"
                        r"(?:\s+-add_delay)?(?:\s+-reference_pin\s+\[get_pins \{([^}]+)\}\])?"
                        r"\s+\[get_ports (?:\{([^}]+)\}|([^\]\s]+))\]$")
CLOCK_PERIOD = re.compile(r"^create_clock\s+-name\s+(\w+)\s+-period\s+(\S+)")
REFERENCE_ARRIVAL = re.compile(r"^\((\w+) ([\^v])\) r (\S+):(\S+) f (\S+):(\S+)$")
LATENCY_LINES = (
    ("clock", re.compile(r"^Clock (\w+)$")),
    ("edge", re.compile(r"^(rise|fall) -> (rise|fall)$")),
    ("heading", re.compile(r"^\s+min\s+max$")),
    ("source", re.compile(r"^\s*(-?[\d.]+)\s+(-?[\d.]+) source latency$")),
    ("network", re.compile(r"^\s*(-?[\d.]+)\s+network latency \S+$")),
    ("rule", re.compile(r"^-+$")),
    ("latency", re.compile(r"^\s*(-?[\d.]+)\s+(-?[\d.]+) latency$")),
    ("skew", re.compile(r"^\s*(-?[\d.]+) skew$")),
)
# the JSON reports give times to four digits, so within 1 ps of a nanosecond
LATENCY_TOLERANCE = 1.0
# the clock latency and arrival reports print three decimals
ARRIVAL_TOLERANCE = 0.002
PORT_BUDGET = 0.2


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


def unescape(name):
    return name.replace("\\", "")


def read_constraints(path):
    """port delays and clock periods of the routed constraints"""
    delays = {}
    periods = {}
    for number, line in enumerate(read_text(path).splitlines(), 1):
        line = line.strip()
        if line.startswith(("set_input_delay", "set_output_delay")):
            match = PORT_DELAY.match(line)
            if not match:
                raise ReportError(f"{path}:{number}: cannot parse '{line}'")
            direction, value, clock, side, reference, braced, bare = match.groups()
            reference = unescape(reference) if reference else None
            delays[(unescape(braced or bare), direction, side)] = (clock, float(value), reference)
            continue
        match = CLOCK_PERIOD.match(line)
        if match:
            periods[match.group(1)] = float(match.group(2))
    return delays, periods


def ports_without_delays(netlist, delays, design):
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
    return sorted(name for name, direction in ports.items() if name != "clk"
                  and not all((name, direction, side) in delays for side in ("-min", "-max")))


def port_delay_faults(sdc, delays, periods):
    """every port delay on clk at the reference pin, the maximum a fifth of the period and the minimum zero"""
    if "clk" not in periods:
        raise ReportError(f"{sdc}: no clock clk")
    period = periods["clk"]
    faults = []
    clocks = sorted({clock for clock, _, _ in delays.values()} - {"clk"})
    if clocks:
        faults.append(f"port delays on clocks {', '.join(clocks)}")
    bare = sorted(port for (port, _, _), (_, _, reference) in delays.items() if reference is None)
    if bare:
        faults.append(f"{len(bare)} port delays without a reference pin ({', '.join(bare[:4])})")
    budgets = {"-max": PORT_BUDGET * period, "-min": 0.0}
    off = sorted(port for (port, _, side), (_, value, _) in delays.items()
                 if abs(value - budgets[side]) > 0.01)
    if off:
        faults.append(f"{len(off)} port delays off the budget ({', '.join(off[:4])})")
    references = sorted({reference for _, _, reference in delays.values() if reference is not None})
    return period, references, faults


def reference_arrival(path, clock):
    """earliest and latest rising arrival of the clock at the reference pin"""
    result = None
    for number, line in enumerate(read_text(path).splitlines(), 1):
        if not line.strip():
            continue
        match = REFERENCE_ARRIVAL.match(line)
        if not match:
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
        if match.group(1) == clock and match.group(2) == "^":
            try:
                result = (float(match.group(3)), float(match.group(4)))
            except ValueError:
                raise ReportError(f"{path}:{number}: no rising arrival in '{line}'")
    if result is None:
        raise ReportError(f"{path}: no rising arrival of {clock}")
    return result


def insertion_delay(path):
    """earliest and latest arrival of the clock at the registers, rising edge"""
    clock = edge = None
    result = None
    for number, line in enumerate(read_text(path).splitlines(), 1):
        if not line.strip():
            continue
        for kind, pattern in LATENCY_LINES:
            match = pattern.match(line)
            if match:
                break
        else:
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
        if kind == "clock":
            clock = match.group(1)
        elif kind == "edge":
            edge = match.groups()
        elif kind == "latency" and clock == "clk" and edge == ("rise", "rise"):
            result = (float(match.group(1)), float(match.group(2)))
    if result is None:
        raise ReportError(f"{path}: no rising latency of clk")
    return result


def check_port_paths(path, period, arrival, delays, inputs):
    """the port end of each path must carry the clock arrival at the reference pin"""
    try:
        checks = json.loads(read_text(path))["checks"]
    except (ValueError, KeyError) as error:
        raise ReportError(f"{path}: cannot parse ({error})")
    if not checks:
        raise ReportError(f"{path}: no timed path")
    side = "-max" if "_max." in path.name else "-min"
    for check in checks:
        try:
            if inputs:
                name = check["startpoint"]
                ports = [point for point in check["source_path"]
                         if point["instance"] == "" and point["pin"] == name]
                if check["source_clock"] != "clk" or len(ports) != 1:
                    raise ReportError(f"{path}: path from {name} not launched by clk at that port")
                delay = delays[(name, "input", side)][1]
                seen = float(ports[0]["arrival"]) * 1e12 - delay
            else:
                name = check["endpoint"]
                if check["target_clock"] != "clk":
                    raise ReportError(f"{path}: path to {name} not captured by clk")
                delay = delays[(name, "output", side)][1]
                required = (float(check["required_time"]) - float(check["crpr"])) * 1e12
                seen = required - period + delay if side == "-max" else required + delay
        except (KeyError, IndexError, TypeError, ValueError) as error:
            raise ReportError(f"{path}: cannot parse a path ({error})")
        if not arrival[0] - LATENCY_TOLERANCE <= seen <= arrival[1] + LATENCY_TOLERANCE:
            raise ReportError(f"{path}: port end of {name} at {seen:.2f} ps where the reference pin has "
                              f"{arrival[0]:.2f} to {arrival[1]:.2f}")
    return len(checks)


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
    sdc = results / "6_final.sdc"
    delays, periods = read_constraints(sdc)
    row["open ports"] = ports_without_delays(results / "6_final.v", delays, unit)
    period, references, delay_faults = port_delay_faults(sdc, delays, periods)
    reference = read_pairs(reports / "6_reference_pin.rpt", ("pin", "flip_flop_clock_pin"))
    row["reference"] = reference["pin"]
    if references != [reference["pin"]]:
        delay_faults.append(f"port delays at reference pins {', '.join(references) or 'none'}, the report "
                            f"gives {reference['pin']}")
    if reference["flip_flop_clock_pin"] != "yes":
        delay_faults.append(f"reference pin {reference['pin']} is not a flip-flop clock pin "
                            f"({reference['flip_flop_clock_pin']})")
    for corner in corners:
        insertion = insertion_delay(reports / f"6_clock_latency_{corner}.rpt")
        arrival = reference_arrival(reports / f"6_reference_arrival_{corner}.rpt", "clk")
        row[f"insertion {corner}"] = insertion
        row[f"reference {corner}"] = arrival
        if arrival[0] < insertion[0] - ARRIVAL_TOLERANCE or arrival[1] > insertion[1] + ARRIVAL_TOLERANCE:
            delay_faults.append(f"reference arrival {arrival[0]:.1f} to {arrival[1]:.1f} ps at {corner} outside "
                                f"the tree's {insertion[0]:.1f} to {insertion[1]:.1f} ps")
        for side in ("max", "min"):
            for inputs, kind in ((True, "inputs"), (False, "outputs")):
                check_port_paths(reports / f"6_{kind}_{corner}_{side}.json", period, arrival, delays, inputs)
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
    faults.extend(delay_faults)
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
              f"{row['equivalence']}, reference {row['reference']} "
              + " ".join(f"{corner} {row[f'reference {corner}'][1]:.1f} in "
                         f"{row[f'insertion {corner}'][0]:.1f}..{row[f'insertion {corner}'][1]:.1f}"
                         for corner in corners)
              + f" ps, layout {row['seconds']} s, equivalence {row['eq seconds']} s"
              + (f" | {'; '.join(faults)}" if faults else ""))
        failed += bool(faults)
    print(f"{len(args.units) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
