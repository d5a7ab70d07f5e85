#!/usr/bin/env python3
"""Stimulus and expected records for the replay ring and derotator bench.

Every carrier is busy. The replayed sample is the carrier's live sample
REPLAY_DEPTH valid samples earlier, and the derotated value is computed in
floating point with the per-record error bound written beside it.
"""

import argparse
import math
import os

import numpy as np

NUM = 32
DEPTH = 512
TAG = 3
FRAMES = 1400
FIRST_FRAME = 0x0000_0012_FF00


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=3)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    os.makedirs(args.out, exist_ok=True)

    rate = np.ones(NUM)
    rate[3::8] = 0.6
    history = {c: [] for c in range(NUM)}
    live = []
    for f in range(FRAMES):
        for c in range(NUM):
            valid = rng.random() < rate[c]
            rec = {"carrier": c, "valid": int(valid), "gap": 0, "frame": FIRST_FRAME + f,
                   "num": len(history[c]) & 0xFFFF, "i": 0, "q": 0}
            if valid:
                rec["gap"] = int(rng.random() < 0.03)
                rec["i"] = int(rng.integers(-16000, 16000))
                rec["q"] = int(rng.integers(-16000, 16000))
                history[c].append(rec)
            live.append(rec)

    # launch tags, each on a visit with a live sample
    tags = []
    for t, rec in enumerate(live):
        tag = {"launch": 0, "abort": 0,
               "qidx": int(rng.integers(0, 32)), "mod": int(rng.integers(0, 4)),
               "seg": int(rng.integers(0, 64)), "pay": int(rng.integers(0, 8192)),
               "plen": int(rng.integers(0, 8)), "pspace": int(rng.integers(0, 512)),
               "frac": int(rng.integers(0, 256)), "freq": int(rng.integers(0, 65536)),
               "gain": int(rng.integers(1, 65536))}
        if rec["valid"] and t > 15000 and rng.random() < 0.004:
            tag["launch"] = 1
            tag["gain"] = int(rng.integers(1 << 11, 1 << 14)) if rng.random() < 0.85 else int(rng.integers(1 << 15, 1 << 16))
            tag["freq"] = int(rng.integers(-1500, 1500)) & 0xFFFF
        elif rec["valid"] and rng.random() < 0.001:
            tag["abort"] = 1
        tags.append(tag)

    state = {c: [0, 0, 0] for c in range(NUM)}
    count = {c: 0 for c in range(NUM)}
    expect = []
    worst = 0.0
    for t, rec in enumerate(live):
        c = rec["carrier"]
        tag = tags[t]
        replay = None
        if rec["valid"]:
            n = count[c]
            count[c] += 1
            if n >= DEPTH:
                replay = history[c][n - DEPTH]
        if tag["launch"]:
            state[c] = [0, tag["freq"], tag["gain"]]
        phase, freq, gain = state[c]
        out = (0.0, 0.0, 0.0)
        if replay is not None:
            g = gain / 4096.0
            angle = 2.0 * math.pi * phase / 65536.0
            y = complex(replay["i"], replay["q"])
            x = g * y * complex(math.cos(angle), -math.sin(angle))
            xi = min(32767.0, max(-32768.0, x.real))
            xq = min(32767.0, max(-32768.0, x.imag))
            # the table and weight roundings, and at a phase other than zero that of the residual turn
            weight = 7.0e-4 if phase else 3.5e-4
            bound = abs(y) * (g * 1.0e-4 + weight) + 1.0
            worst = max(worst, bound)
            out = (xi, xq, bound)
            state[c][0] = (phase + freq) & 0xFFFF
        fields = (c, int(replay is not None), replay["gap"] if replay else 0,
                  (replay["frame"] & 0xFFFF) if replay else 0,
                  tag["launch"], tag["abort"], tag["qidx"], tag["mod"], tag["seg"], tag["pay"], tag["plen"],
                  tag["pspace"], tag["frac"], tag["freq"])
        expect.append(fields + tuple(int(round(v * 1000)) for v in out))

    with open(os.path.join(args.out, "replay_stim.txt"), "w") as f:
        for t in range(len(live) + TAG):
            rec = live[t] if t < len(live) else {"carrier": 0, "valid": 0, "gap": 0, "frame": 0, "num": 0,
                                                 "i": 0, "q": 0}
            mv = int(t < len(live))
            if t >= TAG:
                tag = tags[t - TAG]
                rv, rc = 1, live[t - TAG]["carrier"]
            else:
                tag = {k: 0 for k in tags[0]}
                rv, rc = 0, 0
            f.write(f"{mv} {rec['carrier']:02x} {rec['valid']} {rec['gap']} {rec['frame']:012x} {rec['num']:04x} "
                    f"{rec['i'] & 0xFFFF:04x} {rec['q'] & 0xFFFF:04x} {rv} {rc:02x} {tag['launch']} {tag['abort']} "
                    f"{tag['qidx']:02x} {tag['mod']:x} {tag['seg']:02x} {tag['pay']:04x} {tag['plen']:x} "
                    f"{tag['pspace']:03x} {tag['frac']:02x} {tag['freq']:04x} {tag['gain']:04x}\n")
    with open(os.path.join(args.out, "replay_expect.txt"), "w") as f:
        for e in expect:
            f.write(" ".join(f"{v:x}" for v in e[:14]) + f" {e[14]} {e[15]} {e[16]}\n")
    launches = sum(tag["launch"] for tag in tags)
    replayed = sum(e[1] for e in expect)
    print(f"replay: {len(live)} records, {replayed} replayed samples, {launches} launches, "
          f"largest bound {worst:.1f} LSB")


if __name__ == "__main__":
    main()
