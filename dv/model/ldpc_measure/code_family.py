#!/usr/bin/env python3
"""Frame error rate of every code at 50 sum-product iterations against the normal approximation.

The all-zero codeword is sent. The code is linear, the channel symmetric and the
decoder treats both signs alike, so the frame error rate is that of random
codewords.
"""

import argparse
import math
import multiprocessing
import os
import sys
import time

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

import numpy as np  # noqa: E402
from scipy import integrate, optimize, stats  # noqa: E402

from ldpcmodel import codes, spa  # noqa: E402

TARGET_FER = 1e-3
GAP_LIMIT = 1.2
COARSE_ERRORS = 20
COARSE_FRAMES = 20000
COARSE_STEP = 0.2
FRAME_LIMIT = 4_000_000


def capacity_dispersion(sigma2):
    """Capacity and dispersion of BPSK over AWGN with noise variance sigma2, in bits."""
    mean = 2.0 / sigma2
    deviation = 2.0 / math.sqrt(sigma2)

    def density(llr):
        return math.exp(-0.5 * ((llr - mean) / deviation) ** 2) / (deviation * math.sqrt(2.0 * math.pi))

    def information(llr):
        return 1.0 - np.logaddexp(0.0, -llr) / math.log(2.0)

    low, high = mean - 12.0 * deviation, mean + 12.0 * deviation
    first = integrate.quad(lambda x: density(x) * information(x), low, high, limit=200)[0]
    second = integrate.quad(lambda x: density(x) * information(x) ** 2, low, high, limit=200)[0]
    return first, second - first * first


def normal_approximation(n, k, fer=TARGET_FER):
    """Eb/N0 in dB at which K = N C - sqrt(N V) Q^-1(fer) + log2(N) / 2."""
    rate = k / n

    def excess(ebn0_db):
        sigma2 = 1.0 / (2.0 * rate * 10.0 ** (ebn0_db / 10.0))
        capacity, dispersion = capacity_dispersion(sigma2)
        return n * capacity - math.sqrt(n * dispersion) * stats.norm.isf(fer) + 0.5 * math.log2(n) - k

    return optimize.brentq(excess, -3.0, 12.0, xtol=1e-4)


def run_point(code, ebn0_db, seed, errors_wanted, frame_limit, batch):
    """Frames, frame errors, undetected errors and mean iterations at one Eb/N0."""
    rate = code.k / code.n
    sigma = math.sqrt(1.0 / (2.0 * rate * 10.0 ** (ebn0_db / 10.0)))
    rng = np.random.default_rng([seed, code.id, int(round(ebn0_db * 1000)) + 10000])
    frames = errors = undetected = iterations = 0
    while errors < errors_wanted and frames < frame_limit:
        received = 1.0 + sigma * rng.standard_normal((batch, code.n), dtype=np.float32)
        bits, used, converged = spa.decode(code, (2.0 / sigma ** 2) * received)
        wrong = bits.any(axis=1)
        frames += batch
        errors += int(wrong.sum())
        undetected += int((wrong & converged).sum())
        iterations += int(used.sum())
    return {"ebn0": ebn0_db, "frames": frames, "errors": errors, "undetected": undetected,
            "iterations": iterations / frames}


def fer_of(point):
    return point["errors"] / point["frames"]


def crossing(points):
    """Eb/N0 at TARGET_FER between adjacent points that bracket it, or None."""
    ordered = sorted(points, key=lambda p: p["ebn0"])
    best = None
    for low, high in zip(ordered, ordered[1:]):
        if fer_of(low) >= TARGET_FER > fer_of(high) and high["errors"] > 0:
            slope = (math.log10(fer_of(high)) - math.log10(fer_of(low))) / (high["ebn0"] - low["ebn0"])
            value = low["ebn0"] + (math.log10(TARGET_FER) - math.log10(fer_of(low))) / slope
            if best is None or high["ebn0"] - low["ebn0"] < best[1]:
                best = (value, high["ebn0"] - low["ebn0"], low, high)
    return best


def measure(code_id, args):
    code = codes.load(code_id)
    started = time.time()
    reference = normal_approximation(code.n, code.k)
    batch = max(128, 65536 // code.lift // 4)

    # coarse search for the bracket
    coarse = {}
    ebn0 = round(reference + 0.6, 2)
    while True:
        coarse[ebn0] = run_point(code, ebn0, args.seed, COARSE_ERRORS, COARSE_FRAMES, batch)
        above = [x for x in coarse if fer_of(coarse[x]) >= TARGET_FER]
        below = [x for x in coarse if fer_of(coarse[x]) < TARGET_FER]
        if above and below:
            break
        ebn0 = round(ebn0 + (COARSE_STEP if not below else -COARSE_STEP), 2)
        if not reference - 1.0 < ebn0 < reference + 3.0:
            return {"code": code_id, "name": code.name, "n": code.n, "k": code.k, "reference": reference,
                    "points": sorted(coarse.values(), key=lambda p: p["ebn0"]), "value": None, "gap": None,
                    "complete": False, "seconds": time.time() - started}
    low, high = coarse[max(above)], coarse[min(below)]
    floor = 0.5 / high["frames"]
    slope = (math.log10(max(fer_of(high), floor)) - math.log10(fer_of(low))) / (high["ebn0"] - low["ebn0"])
    estimate = low["ebn0"] + (math.log10(TARGET_FER) - math.log10(fer_of(low))) / slope
    step = max(0.02, round(0.3 / abs(slope), 2))

    # points on either side, each to the wanted error count
    points = []
    wanted = [round(estimate - step, 2), round(estimate + step, 2)]
    while wanted:
        ebn0 = wanted.pop(0)
        if any(abs(p["ebn0"] - ebn0) < 1e-6 for p in points):
            continue
        point = run_point(code, ebn0, args.seed, args.errors, FRAME_LIMIT, batch)
        points.append(point)
        if point["errors"] < args.errors:
            break
        if not wanted and crossing(points) is None:
            fers = [fer_of(p) for p in points]
            if min(fers) >= TARGET_FER:
                wanted.append(round(max(p["ebn0"] for p in points) + step, 2))
            elif max(fers) < TARGET_FER:
                wanted.append(round(min(p["ebn0"] for p in points) - step, 2))
    found = crossing(points)
    value = found[0] if found else None
    complete = found is not None and all(p["errors"] >= args.errors for p in (found[2], found[3]))
    return {
        "code": code_id,
        "name": code.name,
        "n": code.n,
        "k": code.k,
        "reference": reference,
        "points": sorted(points, key=lambda p: p["ebn0"]),
        "value": value,
        "gap": None if value is None else value - reference,
        "complete": complete,
        "seconds": time.time() - started,
    }


def report(result):
    lines = [f"code {result['code']} ({result['name']}, N {result['n']}, K {result['k']}): "
             f"normal approximation {result['reference']:.2f} dB"]
    for p in result["points"]:
        lines.append(f"  Eb/N0 {p['ebn0']:.2f} dB: {p['errors']} frame errors in {p['frames']} frames, "
                     f"FER {fer_of(p):.3g}, {p['undetected']} undetected, {p['iterations']:.1f} iterations")
    if result["value"] is None or not result["complete"]:
        lines.append("  no bracket of FER 1e-3 with enough errors on both sides: FAIL")
    else:
        verdict = "PASS" if result["gap"] <= GAP_LIMIT else "FAIL"
        lines.append(f"  FER 1e-3 at {result['value']:.2f} dB, gap {result['gap']:.2f} dB "
                     f"(limit {GAP_LIMIT} dB): {verdict}")
    lines.append(f"  {result['seconds']:.0f} s")
    return "\n".join(lines)


def work(task):
    code_id, args = task
    return measure(code_id, args)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--codes", type=int, nargs="*", default=codes.code_ids())
    parser.add_argument("--errors", type=int, default=100, help="frame errors at every reported point")
    parser.add_argument("--seed", type=int, default=7)
    parser.add_argument("--processes", type=int, default=2)
    parser.add_argument("--output", help="also write the results here")
    args = parser.parse_args()

    # the longest codes first, so that the two processes end together
    order = sorted(args.codes, key=lambda c: (-codes.lift_index(c), c))
    failures = 0
    texts = {}
    with multiprocessing.Pool(args.processes) as pool:
        for result in pool.imap_unordered(work, [(c, args) for c in order]):
            text = report(result)
            print(text, flush=True)
            texts[result["code"]] = (text, result)
            if not result["complete"] or result["gap"] > GAP_LIMIT:
                failures += 1

    summary = ["", "code  N     K     normal approx.  FER 1e-3  gap   verdict"]
    for code_id in sorted(texts):
        result = texts[code_id][1]
        if result["complete"]:
            summary.append(f"{code_id:<5} {result['n']:<5} {result['k']:<5} {result['reference']:6.2f} dB"
                           f"       {result['value']:5.2f} dB  {result['gap']:.2f}  "
                           f"{'PASS' if result['gap'] <= GAP_LIMIT else 'FAIL'}")
        else:
            summary.append(f"{code_id:<5} {result['n']:<5} {result['k']:<5} {result['reference']:6.2f} dB"
                           "       -         -     FAIL")
    print("\n".join(summary))
    if args.output:
        with open(args.output, "w", encoding="ascii") as out:
            out.write("\n".join(texts[c][0] for c in sorted(texts)) + "\n" + "\n".join(summary) + "\n")
    print(f"code family: {'PASS' if failures == 0 else 'FAIL'}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
