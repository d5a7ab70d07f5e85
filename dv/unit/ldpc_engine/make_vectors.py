#!/usr/bin/env python3
"""Engine bench vectors from the bit-exact model, written in the model's engine format."""
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from ldpcmodel import codes, encoder, family, layered, mapper, vectors  # noqa: E402

MODULATION = mapper.QPSK


def noisy(identifier, count, ebn0, rng):
    _, k, _ = family.sizes(identifier)
    info = rng.integers(0, 2, (count, k), dtype=np.uint8)
    _, llrs = vectors.channel_llrs(identifier, info, MODULATION, np.full(count, ebn0), rng)
    return llrs


def codes_case(identifiers, max_iter, rng):
    runs = vectors.engine_runs(identifiers, 6, max_iter, MODULATION, rng)

    # every code at several Eb/N0, full runs and runs of each size, then pure noise, which never stops
    for identifier in identifiers:
        n, _, z = family.sizes(identifier)
        largest = layered.run_size(z)
        for ebn0 in (0.5, 2.0, 4.0):
            for count in sorted({1, largest // 2 or 1, largest}):
                runs.append((identifier, count, max_iter, noisy(identifier, count, ebn0, rng)))
        noise = rng.integers(-layered.LLR_MAX, layered.LLR_MAX + 1, (largest, n))
        runs.append((identifier, largest, max_iter, noise))
    return runs


def alone_case(identifiers, max_iter, rng):
    # codewords decoded packed and then each alone, with partners that stop at other iterations
    runs = []
    for identifier in identifiers:
        n, k, z = family.sizes(identifier)
        largest = layered.run_size(z)
        if largest == 1:
            continue
        low, high = vectors.EBN0_RANGE[identifier >> 2]
        llrs = noisy(identifier, largest, 0.0, rng)
        for group, ebn0 in enumerate(np.linspace(low - 1.0, high + 1.0, largest)):
            llrs[group] = noisy(identifier, 1, ebn0, rng)[0]
        llrs[0] = rng.integers(-layered.LLR_MAX, layered.LLR_MAX + 1, n)
        runs.append((identifier, largest, max_iter, llrs))
        for group in range(largest):
            runs.append((identifier, 1, max_iter, llrs[group:group + 1]))
    return runs


def limits_case(identifiers, rng):
    # the smallest and the largest maximum, clean codewords and noise
    runs = []
    for identifier in identifiers:
        n, k, z = family.sizes(identifier)
        largest = layered.run_size(z)
        info = rng.integers(0, 2, (largest, k), dtype=np.uint8)
        clean = (1 - 2 * encoder.encode(family.code(identifier), info).astype(np.int64)) * layered.LLR_MAX
        runs.append((identifier, largest, 1, clean))
        runs.append((identifier, largest, 1, noisy(identifier, largest, 2.0, rng)))
        runs.append((identifier, 1, 31, rng.integers(-layered.LLR_MAX, layered.LLR_MAX + 1, (1, n))))
    return runs


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("case", choices=("codes", "alone", "limits", "hazard"))
    parser.add_argument("outdir")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--max-iter", type=int, default=layered.MAX_ITER_DEFAULT)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    identifiers = family.all_ids()
    if args.case == "hazard":
        family.install(codes.read_table(codes.HAZARD_TABLE))
        runs = codes_case(identifiers, args.max_iter, rng)
    elif args.case == "codes":
        runs = codes_case(identifiers, args.max_iter, rng)
    elif args.case == "alone":
        runs = alone_case(identifiers, args.max_iter, rng)
    else:
        runs = limits_case(identifiers, rng)
    vectors.write_engine(args.outdir, runs)
    print(f"{args.case}: {len(runs)} runs, {sum(run[1] for run in runs)} codewords in {args.outdir}")


if __name__ == "__main__":
    main()
