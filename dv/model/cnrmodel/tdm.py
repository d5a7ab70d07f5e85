from dataclasses import dataclass

import numpy as np


def valid_frames(rate, frames):
    """Frames in which a carrier of rate p/q has a sample, evenly spread."""
    p, q = rate
    f = np.arange(frames)
    return (f * p) % q < p


@dataclass
class SlotStream:
    num_carriers: int
    valid: np.ndarray      # per clock
    slot: np.ndarray       # tuser slot index per clock
    i: np.ndarray
    q: np.ndarray

    @property
    def clocks(self):
        return len(self.valid)


def interleave(num_carriers, frames, carriers):
    """carriers maps index to (valid frame mask, i samples, q samples)."""
    clocks = frames * num_carriers
    valid = np.zeros(clocks, dtype=bool)
    slot = np.tile(np.arange(num_carriers), frames)
    i = np.zeros(clocks, dtype=np.int64)
    q = np.zeros(clocks, dtype=np.int64)
    for carrier, (mask, ci, cq) in carriers.items():
        clock = np.nonzero(mask)[0] * num_carriers + carrier
        valid[clock] = True
        i[clock] = ci
        q[clock] = cq
    return SlotStream(num_carriers, valid, slot, i, q)


def inject_errors(stream, errors):
    for error in errors:
        clock = error["frame"] * stream.num_carriers + error["slot"]
        if error["type"] == "drop":
            stream.valid[clock] = False
            stream.i[clock] = 0
            stream.q[clock] = 0
        elif error["type"] == "bad_slot":
            stream.valid[clock] = True
            stream.slot[clock] = error["value"]
        else:
            raise ValueError(f"unknown error {error['type']}")


@dataclass
class CarrierSamples:
    frame: np.ndarray      # frame index of every valid sample
    x: np.ndarray          # complex input sample, input LSBs
    gap: np.ndarray        # zero sample standing for a misaligned beat


def deinterleave(stream):
    """Per-carrier valid-sample streams as ingest sees them.

    The slot counter aligns to clock 0. A valid beat with the wrong slot index
    is dropped and the expected slot's carrier receives a zero sample.
    """
    n = stream.num_carriers
    clocks = np.arange(stream.clocks)
    expected = clocks % n
    present = stream.valid
    matched = present & (stream.slot == expected)
    out = {}
    for carrier in range(n):
        sel = present & (expected == carrier)
        idx = clocks[sel]
        ok = matched[idx]
        x = np.where(ok, stream.i[idx] + 1j * stream.q[idx], 0.0)
        out[carrier] = CarrierSamples(idx // n, x, ~ok)
    return out
