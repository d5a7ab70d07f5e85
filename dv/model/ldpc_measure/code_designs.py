#!/usr/bin/env python3
"""Frame error rate of a code's alternative shift designs at one Eb/N0."""

import argparse
import multiprocessing
import os
import random
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, ".."))
sys.path.insert(0, os.path.join(HERE, "..", "..", "..", "rtl"))

import gen_ldpc_codes as generator  # noqa: E402
from code_family import fer_of, normal_approximation, run_point  # noqa: E402
from ldpcmodel import codes  # noqa: E402


def build(code_id, design, seed):
    rate_index, lift_index = codes.rate_index(code_id), codes.lift_index(code_id)
    layers = generator.LAYERS[rate_index]
    rate = generator.RATES[rate_index]
    placed, _ = generator.design_base(layers, random.Random(f"{seed} base {rate}"))
    shift = generator.code_shifts(seed, rate_index, lift_index, placed, design)
    edges = []
    for layer in range(layers):
        columns = sorted(c for (r, c) in shift if r == layer)
        for k, column in enumerate(columns):
            edges.append(codes.Edge(layer, column, shift[(layer, column)], k == len(columns) - 1))
    counts = generator.cycle_counts(layers, shift, generator.LIFTS[lift_index], lengths=(4, 6, 8))
    return codes.Code(code_id, layers, edges), counts


def work(task):
    code_id, design, args = task
    code, counts = build(code_id, design, args.generator_seed)
    ebn0 = round(normal_approximation(code.n, code.k) + args.offset, 2)
    point = run_point(code, ebn0, args.seed, args.errors, args.frames, max(128, 65536 // code.lift // 4))
    return (f"code {code_id} design {design}: cycles {counts[6]} of length 6, {counts[8]} of length 8, "
            f"Eb/N0 {ebn0:.2f} dB, {point['errors']} frame errors in {point['frames']} frames, "
            f"FER {fer_of(point):.3g}, {point['undetected']} undetected")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--codes", type=int, nargs="+", required=True)
    parser.add_argument("--designs", type=int, default=6)
    parser.add_argument("--offset", type=float, default=1.1, help="dB above the normal approximation")
    parser.add_argument("--errors", type=int, default=50)
    parser.add_argument("--frames", type=int, default=200000)
    parser.add_argument("--seed", type=int, default=11)
    parser.add_argument("--generator-seed", type=int, default=generator.SEED)
    parser.add_argument("--processes", type=int, default=2)
    args = parser.parse_args()

    tasks = [(code_id, design, args) for code_id in args.codes for design in range(args.designs)]
    with multiprocessing.Pool(args.processes) as pool:
        for line in pool.imap(work, tasks):
            print(line, flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
