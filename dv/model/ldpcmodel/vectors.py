import argparse
import os

import numpy as np

from . import demapper, encoder, family, layered, mapper
from .bank import pack_words

# Eb/N0 range (dB) of the random codewords per rate, around each rate's waterfall
EBN0_RANGE = {0: (1.0, 3.0), 1: (1.8, 3.8), 2: (2.3, 4.3), 3: (3.0, 5.0)}
MODULATIONS = {"bpsk": mapper.BPSK, "qpsk": mapper.QPSK, "8psk": mapper.PSK8}


def hex_signed(values, width):
    mask = (1 << width) - 1
    return " ".join(f"{int(value) & mask:x}" for value in np.ravel(values))


def channel_llrs(identifier, info, modulation, ebn0_db, rng, scale=None):
    """Codewords of info sent through the mapper, AWGN, the soft format and the demapper."""
    code = family.code(identifier)
    words = encoder.encode(code, info)
    symbols = mapper.map_bits(words, modulation)
    esn0 = mapper.esn0_of(np.asarray(ebn0_db, dtype=float), modulation, family.rate(identifier))
    received = mapper.awgn(symbols, np.reshape(esn0, (-1, 1)), rng)
    soft_i, soft_q = mapper.quantize(received)
    if scale is None:
        scale = demapper.RESET_SCALES[modulation]
    return words, demapper.demap(soft_i, soft_q, modulation, scale)


def engine_runs(identifiers, runs_per_code, max_iter, modulation, rng):
    """Runs of every code: one of noiseless codewords, one of all-zero LLRs, then random
    groupings of noisy codewords whose partners stop at different iterations."""
    runs = []
    for identifier in identifiers:
        n, k, z = family.sizes(identifier)
        largest = layered.run_size(z)
        low, high = EBN0_RANGE[identifier >> 2]
        for number in range(runs_per_code):
            count = largest if number < 2 else int(rng.integers(1, largest + 1))
            info = rng.integers(0, 2, (count, k), dtype=np.uint8)
            if number == 0:
                words = encoder.encode(family.code(identifier), info)
                llrs = (1 - 2 * words.astype(np.int64)) * layered.LLR_MAX
            elif number == 1:
                llrs = np.zeros((count, n), dtype=np.int64)
            else:
                ebn0 = rng.uniform(low, high, count)
                _, llrs = channel_llrs(identifier, info, modulation, ebn0, rng)
            runs.append((identifier, count, max_iter, llrs))
    return runs


def write_engine(outdir, runs, trace=False):
    os.makedirs(outdir, exist_ok=True)
    stimulus = [str(len(runs))]
    expected = []
    history = [str(len(runs))]
    for identifier, count, max_iter, llrs in runs:
        result = layered.decode_run(family.code(identifier), list(llrs), max_iter, trace=trace)
        stimulus.append(f"{identifier:x} {count:x} {max_iter:x}")
        for word in llrs:
            stimulus.append(hex_signed(word, layered.LLR_W))
        for group in range(count):
            words = pack_words(result.bits[group])
            expected.append(f"{result.iterations[group]:x} {result.outcome[group]:x} "
                            + " ".join(f"{word:016x}" for word in words))
        if trace:
            history.append(f"{len(result.trace):x}")
            for app in result.trace:
                history.append(hex_signed(app, layered.APP_W))

    with open(os.path.join(outdir, "engine_runs.hex"), "w") as handle:
        handle.write("\n".join(stimulus) + "\n")
    with open(os.path.join(outdir, "engine_expect.hex"), "w") as handle:
        handle.write("\n".join(expected) + "\n")
    if trace:
        with open(os.path.join(outdir, "engine_trace.hex"), "w") as handle:
            handle.write("\n".join(history) + "\n")


def parse_codes(text):
    if text == "all":
        return family.all_ids()
    identifiers = [int(item, 0) for item in text.split(",")]
    for identifier in identifiers:
        if not family.valid(identifier):
            raise SystemExit(f"no code has id {identifier:#x}")
    return identifiers


def main(argv=None):
    parser = argparse.ArgumentParser(prog="ldpcmodel")
    sub = parser.add_subparsers(dest="command", required=True)

    engine = sub.add_parser("engine", help="runs of the layered decoder with expected results")
    engine.add_argument("outdir")
    engine.add_argument("--codes", default="all", help="comma-separated code ids, or all")
    engine.add_argument("--runs", type=int, default=6, help="runs per code, at least 2")
    engine.add_argument("--max-iter", type=int, default=layered.MAX_ITER_DEFAULT)
    engine.add_argument("--modulation", choices=sorted(MODULATIONS), default="qpsk")
    engine.add_argument("--seed", type=int, default=1)
    engine.add_argument("--trace", action="store_true", help="also write the APP after every iteration")

    args = parser.parse_args(argv)
    if args.command == "engine":
        if not 1 <= args.max_iter <= 31:
            raise SystemExit("--max-iter must be 1 to 31")
        rng = np.random.default_rng(args.seed)
        identifiers = parse_codes(args.codes)
        for identifier in identifiers:
            family.check(identifier)
        runs = engine_runs(identifiers, max(args.runs, 2), args.max_iter, MODULATIONS[args.modulation], rng)
        write_engine(args.outdir, runs, trace=args.trace)
        print(f"engine: {len(runs)} runs, {sum(run[1] for run in runs)} codewords in {args.outdir}")


if __name__ == "__main__":
    main()
