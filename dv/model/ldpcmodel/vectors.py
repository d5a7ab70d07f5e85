import argparse
import os

import numpy as np

from . import bank, demapper, encoder, family, layered, mapper, streams
from .bank import pack_words
from .streams import EBN0_RANGE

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
    stimulus = [f"{len(runs):x}"]
    expected = []
    history = [f"{len(runs):x}"]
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


def bank_events(case, rng, num_carriers, cmd_depth, bursts):
    if case == "random":
        return streams.RandomStream(rng, num_carriers, cmd_depth).events(bursts)
    if case == "reset":
        return streams.RandomStream(rng, num_carriers, cmd_depth, resets=2, writes=False).events(bursts)
    if case == "directed":
        return streams.directed(num_carriers)[0]
    raise SystemExit(f"no bank case {case}")


def write_bank(outdir, events, model):
    os.makedirs(outdir, exist_ok=True)
    stimulus = [f"{len(events):x}"]
    for event in events:
        if event[0] == "command":
            stimulus.append(f"0 {event[1]:016x}")
        elif event[0] == "beat":
            stimulus.append(f"1 {event[1]:04x} {event[2]:07x} {event[3]:x}")
        elif event[0] == "write":
            stimulus.append(f"2 {event[1]:04x} {event[2]:08x}")
        else:
            stimulus.append("3")

    epochs = model.results()
    expected = [f"{len(epochs):x}"]
    for epoch in epochs:
        entries = [entry for carrier in sorted(epoch["outputs"]) for entry in epoch["outputs"][carrier]]
        expected.append(f"{int(epoch['cut']):x} {len(entries):x}")
        for entry in entries:
            expected.append(f"{entry.status:016x} {len(entry.data):x}")
            for word, keep, _, _ in entry.data:
                expected.append(f"{word:016x} {keep:02x}")

    with open(os.path.join(outdir, "bank_stim.hex"), "w") as handle:
        handle.write("\n".join(stimulus) + "\n")
    with open(os.path.join(outdir, "bank_expect.hex"), "w") as handle:
        handle.write("\n".join(expected) + "\n")
    with open(os.path.join(outdir, "bank_counters.hex"), "w") as handle:
        handle.write(" ".join(f"{model.counters[name]:08x}" for name in bank.COUNTERS) + "\n")
    return epochs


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

    bank_parser = sub.add_parser("bank", help="commands and soft beats with expected status and data")
    bank_parser.add_argument("outdir")
    bank_parser.add_argument("--case", choices=("random", "reset", "directed"), default="random")
    bank_parser.add_argument("--bursts", type=int, default=40)
    bank_parser.add_argument("--num-carriers", type=int, default=32)
    bank_parser.add_argument("--cmd-depth", type=int, default=16)
    bank_parser.add_argument("--seed", type=int, default=1)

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
    else:
        rng = np.random.default_rng(args.seed)
        events = bank_events(args.case, rng, args.num_carriers, args.cmd_depth, args.bursts)
        model = bank.run(events, args.num_carriers, args.cmd_depth)
        epochs = write_bank(args.outdir, events, model)
        statuses = sum(len(entries) for epoch in epochs for entries in epoch["outputs"].values())
        print(f"bank {args.case}: {len(events)} events, {len(epochs)} epochs, {statuses} status beats "
              f"in {args.outdir}")


if __name__ == "__main__":
    main()
