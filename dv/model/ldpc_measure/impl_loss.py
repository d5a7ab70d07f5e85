#!/usr/bin/env python3
"""Implementation loss of the bit-exact decoder at FER 1e-3.

For every code with QPSK and 8PSK, the Eb/N0 at FER 1e-3 of the bit-exact layered
decoder at 12 iterations, fed through the soft format and the demapper at the
register scales, against the floating-point sum-product decoder at 50 iterations fed
exact LLRs. Each crossing is interpolated log-linearly between two points that
bracket 1e-3, each with at least 100 frame errors.
"""
import os

# one thread a process, the parallelism is over curves
for _name in ("OMP_NUM_THREADS", "OPENBLAS_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(_name, "1")

import argparse  # noqa: E402
import json  # noqa: E402
import multiprocessing  # noqa: E402
import sys  # noqa: E402
import time  # noqa: E402

import numpy as np  # noqa: E402

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from ldpcmodel import demapper, encoder, family, layered, mapper  # noqa: E402

TARGET_FER = 1e-3
LOSS_LIMIT = 0.4
MIN_ERRORS = 100
FIXED_ITERATIONS = 12
FLOAT_ITERATIONS = 50
GRID = 0.05

MODULATIONS = {"qpsk": mapper.QPSK, "8psk": mapper.PSK8}

# first guesses of the crossing (Eb/N0 dB) per rate, QPSK, and the extra for 8PSK
GUESS = {0: 2.0, 1: 2.8, 2: 3.4, 3: 4.1}
GUESS_8PSK = 1.6


def float_decoder():
    from ldpcmodel import spa
    return spa


def frame_errors(identifier, modulation, ebn0, frames, seed, kind, scale):
    """Frame errors among frames codewords at one Eb/N0."""
    rng = np.random.default_rng(seed)
    code = family.code(identifier)
    n, k, z = family.sizes(identifier)
    info = rng.integers(0, 2, (frames, k), dtype=np.uint8)
    words = encoder.encode(code, info)
    symbols = mapper.map_bits(words, modulation)
    esn0 = mapper.esn0_of(ebn0, modulation, family.rate(identifier))
    received = mapper.awgn(symbols, esn0, rng)
    if kind == "fixed":
        soft_i, soft_q = mapper.quantize(received)
        llr = demapper.demap(soft_i, soft_q, modulation, scale)
        bits, _, _ = layered.decode(code, llr, FIXED_ITERATIONS)
    else:
        llr = demapper.exact_llr(received, mapper.n0_of(esn0), modulation)
        bits = float_decoder().decode(code, llr, FLOAT_ITERATIONS)[0][:, :k]
    return int(np.count_nonzero((bits != info).any(axis=1)))


def measure_point(curve, ebn0, min_errors, max_frames, start=(0, 0, 0)):
    """(errors, frames, batches) at ebn0, adding batches to start until min_errors or
    max_frames."""
    identifier, modulation, kind, scale, seed = curve
    n, _, _ = family.sizes(identifier)
    batch = max(250, 1_500_000 // n) if kind == "fixed" else max(100, 300_000 // n)
    errors, frames, number = start
    step = int(round(ebn0 / GRID))
    while errors < min_errors and frames < max_frames:
        size = min(batch, max_frames - frames)
        errors += frame_errors(identifier, modulation, ebn0, size,
                               [seed, identifier, modulation, step & 0xFFFF, number],
                               kind, scale)
        frames += size
        number += 1
    return errors, frames, number


def scan_scales(identifier, modulation, ebn0, scales, frames, seed):
    """Frame errors of the bit-exact decoder at one Eb/N0 for every scale, on the same frames."""
    rng = np.random.default_rng([seed, identifier, modulation, 0x5CA1E])
    code = family.code(identifier)
    n, k, _ = family.sizes(identifier)
    batch = max(250, 1_500_000 // n)
    errors = dict.fromkeys(scales, 0)
    done = 0
    esn0 = mapper.esn0_of(ebn0, modulation, family.rate(identifier))
    while done < frames:
        size = min(batch, frames - done)
        info = rng.integers(0, 2, (size, k), dtype=np.uint8)
        received = mapper.awgn(mapper.map_bits(encoder.encode(code, info), modulation), esn0, rng)
        soft_i, soft_q = mapper.quantize(received)
        for scale in scales:
            bits, _, _ = layered.decode(code, demapper.demap(soft_i, soft_q, modulation, scale), FIXED_ITERATIONS)
            errors[scale] += int(np.count_nonzero((bits != info).any(axis=1)))
        done += size
    return errors


def _scan_job(arguments):
    identifier, modulation, ebn0, scales, frames, seed = arguments
    return arguments, scan_scales(identifier, modulation, ebn0, scales, frames, seed)


def interpolate(low, high):
    """Eb/N0 where log10 FER crosses the target between two points (ebn0, errors, frames)."""
    (x0, e0, f0), (x1, e1, f1) = low, high
    y0, y1 = np.log10(e0 / f0), np.log10(e1 / f1)
    target = np.log10(TARGET_FER)
    return float(x0 + (target - y0) * (x1 - x0) / (y1 - y0))


def snap(value):
    return round(round(value / GRID) * GRID, 2)


def measure_curve(curve, coarse_errors, max_frames, log):
    """Crossing of one curve: a coarse walk in 0.25 dB steps, then two fine points."""
    identifier, modulation, kind, scale, seed = curve
    guess = GUESS[identifier >> 2] + (GUESS_8PSK if modulation == mapper.PSK8 else 0.0)
    coarse_cap = int(coarse_errors / TARGET_FER)
    points = {}

    def run(ebn0, min_errors, cap):
        ebn0 = snap(ebn0)
        known = points.get(ebn0, (0, 0, 0))
        if known[2] == 0 or (known[0] < min_errors and known[1] < cap):
            errors, frames, batches = measure_point(curve, ebn0, min_errors, cap, known)
            points[ebn0] = (errors, frames, batches)
            log(f"{label(curve)} {ebn0:5.2f} dB {errors:5d} / {frames:8d}  FER {errors / frames:.2e}")
        return points[ebn0]

    def fer(ebn0):
        errors, frames, _ = points[snap(ebn0)]
        return errors / frames

    # coarse bracket
    x = snap(guess)
    run(x, coarse_errors, coarse_cap)
    direction = 1 if fer(x) > TARGET_FER else -1
    for _ in range(40):
        step = snap(x + 0.25 * direction)
        run(step, coarse_errors, coarse_cap)
        if (fer(step) > TARGET_FER) != (fer(x) > TARGET_FER):
            break
        x = step
    else:
        return {"crossing": None, "points": sorted(points.items())}
    high_x, low_x = (x, step) if direction == 1 else (step, x)

    # fine points near the coarse crossing, spaced by the coarse slope
    errors_high, frames_high, _ = points[high_x]
    errors_low, frames_low, _ = points[low_x]
    if errors_low > 0:
        slope = (np.log10(errors_high / frames_high) - np.log10(errors_low / frames_low)) / 0.25
        estimate = interpolate((high_x, errors_high, frames_high), (low_x, errors_low, frames_low))
    else:
        slope = 4.0
        estimate = high_x + (np.log10(errors_high / frames_high) - np.log10(TARGET_FER)) / slope
    spacing = float(np.clip(0.18 / max(slope, 0.1), GRID, 0.3))
    upper = snap(estimate - spacing)
    lower = snap(estimate + spacing)
    if lower == upper:
        lower = snap(upper + GRID)

    run(upper, MIN_ERRORS, max_frames)
    while fer(upper) <= TARGET_FER:
        upper = snap(upper - GRID)
        run(upper, MIN_ERRORS, max_frames)
    lower = max(lower, snap(upper + GRID))
    run(lower, MIN_ERRORS, max_frames)
    while fer(lower) > TARGET_FER:
        upper = lower
        lower = snap(lower + GRID)
        run(lower, MIN_ERRORS, max_frames)

    # the closest pair that brackets the target, each point with enough errors
    good = sorted((x, e, f) for x, (e, f, _) in points.items() if e >= MIN_ERRORS)
    above = [p for p in good if p[1] / p[2] > TARGET_FER]
    below = [p for p in good if p[1] / p[2] <= TARGET_FER]
    if not above or not below:
        return {"crossing": None, "points": sorted(points.items())}
    high_point = max(above)
    low_point = min(p for p in below if p[0] > high_point[0]) if any(p[0] > high_point[0] for p in below) \
        else None
    if low_point is None:
        return {"crossing": None, "points": sorted(points.items())}
    return {"crossing": interpolate(high_point, low_point), "bracket": [high_point, low_point],
            "points": sorted(points.items())}


def label(curve):
    identifier, modulation, kind, scale, _ = curve
    name = {mapper.QPSK: "qpsk", mapper.PSK8: "8psk"}[modulation]
    return f"code {identifier:2d} {name} {kind}" + (f" scale {scale}" if kind == "fixed" else "")


def _job(arguments):
    curve, coarse_errors, max_frames = arguments
    started = time.time()
    lines = []
    result = measure_curve(curve, coarse_errors, max_frames, lambda text: lines.append(text))
    result["seconds"] = time.time() - started
    return curve, result, lines


def scan(args, identifiers):
    jobs = []
    for item in args.scan:
        name, offset, scales = item.split(":")
        modulation = MODULATIONS[name]
        scales = [int(value) for value in scales.split(",")]
        for identifier in identifiers:
            guess = GUESS[identifier >> 2] + (GUESS_8PSK if modulation == mapper.PSK8 else 0.0)
            jobs.append((identifier, modulation, snap(guess + float(offset)), scales, args.scan_frames, args.seed))
    with multiprocessing.Pool(max(1, args.jobs)) as pool:
        for (identifier, modulation, ebn0, scales, frames, _), errors in pool.imap(_scan_job, jobs):
            name = {mapper.QPSK: "qpsk", mapper.PSK8: "8psk"}[modulation]
            print(f"code {identifier:2d} {name} {ebn0:5.2f} dB {frames} frames: "
                  + " ".join(f"{scale}:{errors[scale]}" for scale in scales), flush=True)
    return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--codes", default="all", help="comma-separated code ids, or all")
    parser.add_argument("--modulations", default="qpsk,8psk")
    parser.add_argument("--kinds", default="fixed,float")
    parser.add_argument("--scale-qpsk", type=int, default=demapper.RESET_SCALES[mapper.QPSK])
    parser.add_argument("--scale-8psk", type=int, default=demapper.RESET_SCALES[mapper.PSK8])
    parser.add_argument("--coarse-errors", type=int, default=20)
    parser.add_argument("--max-frames", type=int, default=2_000_000)
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", default="build/ldpc_impl_loss.json")
    parser.add_argument("--scan", nargs="+", metavar="MOD:EBN0_OFFSET:SCALES",
                        help="instead of the crossings, FER per scale at the guessed crossing plus an offset, "
                        "for example qpsk:0.3:48,64,96")
    parser.add_argument("--scan-frames", type=int, default=20000)
    args = parser.parse_args()

    identifiers = family.all_ids() if args.codes == "all" else [int(c, 0) for c in args.codes.split(",")]
    if args.scan:
        return scan(args, identifiers)
    scales = {mapper.QPSK: args.scale_qpsk, mapper.PSK8: args.scale_8psk}
    curves = []
    for identifier in identifiers:
        family.check(identifier)
        for name in args.modulations.split(","):
            modulation = MODULATIONS[name]
            for kind in args.kinds.split(","):
                curves.append((identifier, modulation, kind, scales[modulation] if kind == "fixed" else 0,
                               args.seed))

    # the longest curves first, so that the two workers finish together
    curves.sort(key=lambda c: (-family.sizes(c[0])[0], c[2] != "float", c[0], c[1]))
    jobs = [(curve, args.coarse_errors, args.max_frames) for curve in curves]
    results = {}
    if args.jobs > 1:
        with multiprocessing.Pool(args.jobs) as pool:
            for curve, result, lines in pool.imap_unordered(_job, jobs):
                print("\n".join(lines), flush=True)
                results[curve] = result
    else:
        for job in jobs:
            curve, result, lines = _job(job)
            print("\n".join(lines), flush=True)
            results[curve] = result

    rows = []
    failed = False
    for identifier in identifiers:
        for name in args.modulations.split(","):
            modulation = MODULATIONS[name]
            fixed = results.get((identifier, modulation, "fixed", scales[modulation], args.seed))
            floating = results.get((identifier, modulation, "float", 0, args.seed))
            a = fixed["crossing"] if fixed else None
            b = floating["crossing"] if floating else None
            loss = a - b if a is not None and b is not None else None
            verdict = "-" if fixed is None or floating is None else \
                ("pass" if loss is not None and loss <= LOSS_LIMIT else "FAIL")
            failed |= verdict == "FAIL"
            rows.append({"code": identifier, "modulation": name, "fixed": a, "float": b, "loss": loss,
                         "verdict": verdict})

    print(f"\n{'code':>4} {'mod':>5} {'bit-exact':>9} {'float':>7} {'loss':>6}")
    for row in rows:
        def show(value):
            return f"{value:.2f}" if value is not None else "n/a"
        print(f"{row['code']:4d} {row['modulation']:>5} {show(row['fixed']):>9} {show(row['float']):>7} "
              f"{show(row['loss']):>6} {row['verdict']}")

    os.makedirs(os.path.dirname(os.path.abspath(args.out)), exist_ok=True)
    with open(args.out, "w") as handle:
        json.dump({"rows": rows, "scales": {"qpsk": args.scale_qpsk, "8psk": args.scale_8psk},
                   "curves": [{"curve": label(curve), "result": result} for curve, result in results.items()]},
                  handle, indent=1, default=float)
    if any(row["fixed"] is None or row["float"] is None for row in rows
           if row["verdict"] != "-"):
        print("a crossing could not be bracketed")
        return 1
    print(f"implementation loss limit {LOSS_LIMIT} dB: {'FAIL' if failed else 'pass'}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
