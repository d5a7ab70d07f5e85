#!/usr/bin/env python3
"""Stimulus and expected records for the ingest bench.

The expected records come from a clock-level reading of the ingest rules in
doc/interface.rst, written here without reference to the RTL.
"""

import argparse
import os

import numpy as np

NUM = 32
IN_MAX = 2047
FRAC = 15
MASK48 = (1 << 48) - 1


def sat12(v):
    return max(-IN_MAX - 1, min(IN_MAX, v))


class Ingest:
    def __init__(self, num):
        self.num = num
        self.running = False
        self.slot = 0
        self.frame = 0
        self.count = 0
        self.realign_pending = False
        self.blank = 0
        self.load_pending = False
        self.load_value = 0
        self.dc = {c: [0, 0] for c in range(num)}
        self.sample_num = {c: 0 for c in range(num)}
        self.records = []
        self.drops = 0
        self.realigns = 0

    def dc_block(self, carrier, x, shift, update):
        out = []
        for rail in range(2):
            dc = self.dc[carrier][rail]
            if shift == 0:
                out.append(x[rail])
                new = 0
            else:
                diff = (x[rail] << FRAC) - dc
                new = dc + (diff >> shift)
                out.append(sat12(x[rail] - ((dc + (1 << (FRAC - 1))) >> FRAC)))
            if update:
                self.dc[carrier][rail] = new
        return out

    def clock(self, valid, data_i, data_q, slot_in, realign, load, load_value, shift):
        if realign:
            self.realign_pending = True
        if load:
            self.load_pending = True
            self.load_value = load_value
        align = valid and slot_in < self.num and (not self.running or self.realign_pending)
        first = align and not self.running
        again = align and self.running
        active = self.running or first
        slot = slot_in if align else self.slot
        if align:
            self.realign_pending = False
        # a new frame begins where the slot sequence passes slot 0, also at a realignment
        start = self.running and (self.slot == 0 or (again and slot_in < self.slot))
        self.frame = (self.frame + int(start)) & MASK48
        if self.load_pending and (start or first):
            self.count = self.load_value
            self.load_pending = False
        else:
            self.count = (self.count + int(start)) & MASK48
        if again:
            self.blank = self.num
            self.realigns += 1
        blanked = self.blank > 0
        if blanked:
            self.blank -= 1
        match = valid and slot_in == slot
        drop = active and valid and not match
        self.drops += int(drop)
        if active and not blanked:
            x = (data_i, data_q) if match else (0, 0)
            out = self.dc_block(slot, x, shift, valid)
            num = self.sample_num[slot]
            if valid:
                self.sample_num[slot] = (num + 1) & 0xFFFF
            else:
                out = [0, 0]
            self.records.append((slot, int(valid), int(drop), self.frame, num, out[0], out[1], self.count))
        if active:
            self.slot = 0 if slot == self.num - 1 else slot + 1
            self.running = True


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=11)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    os.makedirs(args.out, exist_ok=True)

    # per-carrier sample rates, several below one sample per frame
    rate = np.ones(NUM)
    rate[1::4] = 0.5
    rate[2::8] = 0.1
    rate[7] = 0.0
    dc_offset = rng.integers(-400, 400, size=(NUM, 2))

    clocks = 200 * NUM
    lead = 13
    slip_at = lead + 90 * NUM + 5
    realign_at = slip_at + 3 * NUM + 9
    # a second realignment while the stream keeps its alignment
    realign_kept_at = lead + 120 * NUM + 11
    realign_idle = 16
    shift_changes = (lead + 150 * NUM, lead + 190 * NUM)
    source_slot = 5
    rows = []
    for t in range(clocks):
        # source slot counter, slipped by one after slip_at
        slot_src = (source_slot + t - lead - (1 if t >= slip_at else 0)) % NUM
        present = t >= lead and t != slip_at and rng.random() < rate[slot_src]
        # the shift changes only while no beats are presented
        if any(abs(t - change) <= 12 for change in shift_changes):
            present = False
        # no beat in the request cycle of the first realignment or for a while after it
        if realign_at <= t < realign_at + realign_idle:
            present = False
        sample = dc_offset[slot_src] + rng.normal(0.0, 500.0, size=2)
        di, dq = (int(v) for v in np.clip(np.round(sample), -IN_MAX - 1, IN_MAX))
        user = slot_src
        if present and t in (lead + 40 * NUM + 3, lead + 41 * NUM + 17):
            user = (slot_src + 9) % NUM
        if present and t == lead + 60 * NUM + 20:
            user = NUM + 3
        realign = int(t in (realign_at, realign_kept_at))
        load = int(t in (lead + 20 * NUM + 7, lead + 50 * NUM, lead + 50 * NUM + 3))
        load_value = {lead + 20 * NUM + 7: 1_000_000_000_000,
                      lead + 50 * NUM: 77,
                      lead + 50 * NUM + 3: 5}.get(t, 0)
        shift = 6 if t < shift_changes[0] else (0 if t < shift_changes[1] else 3)
        rows.append((int(present), di, dq, user, realign, load, load_value, shift))

    model = Ingest(NUM)
    with open(os.path.join(args.out, "ingest_stim.txt"), "w") as f:
        for present, di, dq, user, realign, load, load_value, shift in rows:
            f.write(f"{present} {di & 0xFFF:03x} {dq & 0xFFF:03x} {user:02x} {realign} {load} "
                    f"{load_value:012x} {shift:x}\n")
            model.clock(bool(present), di, dq, user, bool(realign), bool(load), load_value, shift)
    with open(os.path.join(args.out, "ingest_expect.txt"), "w") as f:
        for carrier, sv, gap, frame, num, oi, oq, count in model.records:
            f.write(f"{carrier:02x} {sv} {gap} {frame:012x} {num:04x} {oi & 0xFFF:03x} {oq & 0xFFF:03x} "
                    f"{count:012x}\n")
    with open(os.path.join(args.out, "ingest_totals.txt"), "w") as f:
        f.write(f"{len(model.records):x} {model.drops:x} {model.realigns:x}\n")
    print(f"ingest: {len(rows)} clocks, {len(model.records)} records, {model.drops} drops, "
          f"{model.realigns} realignments")


if __name__ == "__main__":
    main()
