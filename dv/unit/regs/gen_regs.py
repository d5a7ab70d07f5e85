#!/usr/bin/env python3
"""Expected register map for the register block bench.

Addresses are taken from the C header (compiled and evaluated with the C compiler),
reset values from the register specification and the model's parameters, and the eta
reset table from the Beta(K, 7K) law. The bench checks all of it through bus accesses.
"""

import argparse
import math
import pathlib
import re
import subprocess
import sys

from scipy.stats import beta

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))
from cnrmodel import params  # noqa: E402

# name, access, writable mask; access: ro, rw, w1p (reads zero), wc (write clears)
GLOBAL_REGS = [
    ("ID", "ro", 0),
    ("PARAMS", "ro", 0),
    ("STATUS", "ro", 0),
    ("CONTROL", "w1p", 0),
    ("COUNT_LO", "ro", 0),
    ("COUNT_HI", "ro", 0),
    ("LOAD_LO", "rw", 0xFFFFFFFF),
    ("LOAD_HI", "rw", 0x0000FFFF),
    ("SHIFTS", "rw", 0x00000F0F),
    ("MIN_LEAD", "rw", 0x0000FFFF),
    ("CAPTURE", "rw", 0x0000FFFF),
    ("TM_KP_ACQ", "rw", 0x0000FFFF),
    ("TM_KI_ACQ", "rw", 0x0000FFFF),
    ("TM_KP_TRK", "rw", 0x0000FFFF),
    ("TM_KI_TRK", "rw", 0x0000FFFF),
    ("TM_LOCK", "rw", 0x0000FFFF),
    ("TM_TIMEOUT", "rw", 0x00000FFF),
    ("LMS_MU", "rw", 0x00000F0F),
    ("TRAIN_THR", "rw", 0x0000FFFF),
    ("FREEZE_HI", "rw", 0x0000FFFF),
    ("FREEZE_LO", "rw", 0x0000FFFF),
    ("TRAIN_TIMEOUT", "rw", 0x00000FFF),
    ("CR_KP_ACQ", "rw", 0x0000FFFF),
    ("CR_KI_ACQ", "rw", 0x0000FFFF),
    ("CR_KP_TRK", "rw", 0x0000FFFF),
    ("CR_KI_TRK", "rw", 0x0000FFFF),
    ("CR_LOCK", "rw", 0x0000FFFF),
    ("STAT_DROPS", "wc", 0),
    ("STAT_COMMANDS", "wc", 0),
    ("STAT_FOUND", "wc", 0),
    ("STAT_MISSED", "wc", 0),
    ("STAT_ABORTED", "wc", 0),
    ("STAT_OVERFLOWS", "wc", 0),
]

# encodings of the register specification
Q16 = 1 << 16
POWER_SCALE = 1 << 14
MIN_LEAD_RESET = 16
TRAIN_TIMEOUT_RESET = 128


def header_values(header, num_carriers, max_preamble):
    text = header.read_text()
    objects = re.findall(r"^#define[ \t]+(CNR_RX_\w+)[ \t]+\S", text, re.M)
    lines = ['#include <stdio.h>', f'#include "{header}"', "int main(void) {"]
    for name in objects:
        lines.append(f'  printf("{name} %lu\\n", (unsigned long)({name}));')
    eta_entries = max_preamble // 8 + 1
    for k in range(eta_entries):
        lines.append(f'  printf("ETA.{k} %lu\\n", (unsigned long)CNR_RX_ETA({k}));')
    for c in range(num_carriers):
        lines.append(f'  printf("CARRIER_CFG.{c} %lu\\n", (unsigned long)CNR_RX_CARRIER_CFG({c}));')
        words = f"CNR_RX_PREAMBLE_WORDS({max_preamble})"
        lines.append(f"  for (unsigned w = 0; w < {words}; w++)")
        lines.append(f'    printf("PREAMBLE.{c}.%u %lu\\n", w, (unsigned long)CNR_RX_PREAMBLE({c}, w));')
    lines += ["  return 0;", "}"]
    return lines


def evaluate_header(header, out, num_carriers, max_preamble):
    source = out / "header_dump.c"
    binary = out / "header_dump"
    source.write_text("\n".join(header_values(header, num_carriers, max_preamble)) + "\n")
    subprocess.run(["cc", "-std=c99", "-Wall", "-Werror", "-O1", "-o", str(binary), str(source)], check=True)
    result = subprocess.run([str(binary)], check=True, capture_output=True, text=True)
    values = {}
    for line in result.stdout.splitlines():
        name, value = line.split()
        values[name] = int(value)
    return values


def eta_reset(max_preamble):
    table = []
    for k in range(max_preamble // 8 + 1):
        if k < 4:
            table.append(0xFFFF)
        else:
            eta = beta.isf(params.ETA_PFA, k, 7 * k)
            table.append(min(0xFFFF, math.ceil(eta * Q16)))
    return table


def reset_values(num_carriers, max_preamble, queue_depth, ff_taps):
    def q16(x):
        return int(round(x * Q16))

    # timing gains apply per interpolant, two per symbol
    def per_interpolant(x, bits):
        return int(round(x / 2 * 2**bits))

    # carrier gains are held in cycles rather than radians
    def per_cycle(x, bits):
        return int(round(x / (2 * math.pi) * 2**bits))

    return {
        "ID": 0x434E5231,
        "PARAMS": num_carriers | (max_preamble << 8) | (queue_depth << 18) | (ff_taps << 24),
        "STATUS": 0,
        "CONTROL": 0,
        "COUNT_LO": None,
        "COUNT_HI": 0,
        "LOAD_LO": 0,
        "LOAD_HI": 0,
        "SHIFTS": params.DC_SHIFT | (params.ACQ_SHIFT << 8),
        "MIN_LEAD": MIN_LEAD_RESET,
        "CAPTURE": int(round(params.CAPTURE_LIMIT / params.SPS * Q16)),
        "TM_KP_ACQ": per_interpolant(params.TIMING_KP_ACQ, 16),
        "TM_KI_ACQ": per_interpolant(params.TIMING_KI_ACQ, 24),
        "TM_KP_TRK": per_interpolant(params.TIMING_KP_TRK, 16),
        "TM_KI_TRK": per_interpolant(params.TIMING_KI_TRK, 24),
        "TM_LOCK": q16(params.TIMING_LOCK_THRESH),
        "TM_TIMEOUT": params.TIMING_LOCK_TIMEOUT,
        "LMS_MU": round(-math.log2(params.EQ_MU_TRAIN)) | (round(-math.log2(params.EQ_MU_DD)) << 8),
        "TRAIN_THR": int(round(params.EQ_TRAIN_THRESH * POWER_SCALE)),
        "FREEZE_HI": int(round(params.EQ_FREEZE_ON * POWER_SCALE)),
        "FREEZE_LO": int(round(params.EQ_FREEZE_OFF * POWER_SCALE)),
        "TRAIN_TIMEOUT": TRAIN_TIMEOUT_RESET,
        "CR_KP_ACQ": per_cycle(params.CARRIER_KP_ACQ, 16),
        "CR_KI_ACQ": per_cycle(params.CARRIER_KI_ACQ, 24),
        "CR_KP_TRK": per_cycle(params.CARRIER_KP_TRK, 16),
        "CR_KI_TRK": per_cycle(params.CARRIER_KI_TRK, 24),
        "CR_LOCK": q16(params.CARRIER_LOCK_THRESH),
        "STAT_DROPS": 0,
        "STAT_COMMANDS": 0,
        "STAT_FOUND": 0,
        "STAT_MISSED": 0,
        "STAT_ABORTED": 0,
        "STAT_OVERFLOWS": 0,
    }


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--header", default=str(ROOT / "sw" / "cnr_rx_regs.h"))
    parser.add_argument("--carriers", type=int, default=16)
    parser.add_argument("--max-preamble", type=int, default=128)
    parser.add_argument("--ff-taps", type=int, default=8)
    args = parser.parse_args()

    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    header = pathlib.Path(args.header).resolve()
    values = evaluate_header(header, out, args.carriers, args.max_preamble)

    depth = 1 << math.ceil(math.log2(2 * params.MAX_WINDOW + 2 * args.max_preamble + params.MF_DELAY + 11))
    resets = reset_values(args.carriers, args.max_preamble, depth // 32, args.ff_taps)

    rows = []
    problems = []
    for name, access, mask in GLOBAL_REGS:
        key = "CNR_RX_" + name
        if key not in values:
            problems.append(f"{key} missing from the header")
            continue
        reset = resets[name]
        rows.append((name, values[key], access, -1 if reset is None else reset, mask))
    for k, reset in enumerate(eta_reset(args.max_preamble)):
        rows.append((f"ETA.{k}", values[f"ETA.{k}"], "rw", reset, 0xFFFF))
    for c in range(args.carriers):
        rows.append((f"CARRIER_CFG.{c}", values[f"CARRIER_CFG.{c}"], "cfg", 0x5, 0xF7))
        for w in range(args.max_preamble // 32):
            rows.append((f"PREAMBLE.{c}.{w}", values[f"PREAMBLE.{c}.{w}"], "pre", 0, 0xFFFFFFFF))

    # field macros that software composes values with
    fields = {
        "CNR_RX_ID_VALUE": 0x434E5231,
        "CNR_RX_CONTROL_REALIGN": 1 << 0,
        "CNR_RX_CONTROL_FLUSH": 1 << 1,
        "CNR_RX_CONTROL_FLUSH_ALL": 1 << 2,
        "CNR_RX_CONTROL_FLUSH_CARRIER_SHIFT": 8,
        "CNR_RX_CONTROL_FLUSH_CARRIER_MASK": 0x3F << 8,
        "CNR_RX_STATUS_ALIGNED": 1,
        "CNR_RX_SHIFTS_DC_SHIFT": 0,
        "CNR_RX_SHIFTS_DC_MASK": 0xF,
        "CNR_RX_SHIFTS_HISTORY_SHIFT": 8,
        "CNR_RX_SHIFTS_HISTORY_MASK": 0xF00,
        "CNR_RX_LMS_MU_TRAIN_SHIFT": 0,
        "CNR_RX_LMS_MU_TRAIN_MASK": 0xF,
        "CNR_RX_LMS_MU_DD_SHIFT": 8,
        "CNR_RX_LMS_MU_DD_MASK": 0xF00,
        "CNR_RX_CARRIER_CFG_ENABLE": 1,
        "CNR_RX_CARRIER_CFG_ROLLOFF_SHIFT": 1,
        "CNR_RX_CARRIER_CFG_ROLLOFF_MASK": 0x6,
        "CNR_RX_CARRIER_CFG_PILOT_SHIFT": 4,
        "CNR_RX_CARRIER_CFG_PILOT_MASK": 0xF0,
        "CNR_RX_PARAMS_NUM_CARRIERS_SHIFT": 0,
        "CNR_RX_PARAMS_NUM_CARRIERS_MASK": 0xFF,
        "CNR_RX_PARAMS_MAX_PREAMBLE_SHIFT": 8,
        "CNR_RX_PARAMS_MAX_PREAMBLE_MASK": 0x3FF << 8,
        "CNR_RX_PARAMS_QUEUE_DEPTH_SHIFT": 18,
        "CNR_RX_PARAMS_QUEUE_DEPTH_MASK": 0x3F << 18,
        "CNR_RX_PARAMS_FF_TAPS_SHIFT": 24,
        "CNR_RX_PARAMS_FF_TAPS_MASK": 0xF << 24,
        "CNR_RX_RESP_OKAY": 0,
        "CNR_RX_RESP_SLVERR": 2,
    }
    for name, expected in fields.items():
        if values.get(name) != expected:
            problems.append(f"{name} is {values.get(name)}, the map says {expected}")

    # an address must name one register only
    seen = {}
    for name, address, *_ in rows:
        if address in seen:
            problems.append(f"{name} and {seen[address]} share address {address:#06x}")
        seen[address] = name

    with open(out / "regs.txt", "w") as handle:
        for name, address, access, reset, mask in rows:
            known = 1 if reset >= 0 else 0
            handle.write(f"{name} {address:x} {access} {known} {max(reset, 0):x} {mask:x}\n")
    for problem in problems:
        print(f"FAIL header: {problem}")
    if problems:
        sys.exit(1)
    print(f"PASS header ({len(rows)} registers, {len(fields)} field constants)")


if __name__ == "__main__":
    main()
