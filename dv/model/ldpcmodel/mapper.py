import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from cnrmodel.generator import constellation  # noqa: E402

BPSK = 0
QPSK = 1
PSK8 = 2

NAMES = {BPSK: "bpsk", QPSK: "qpsk", PSK8: "8psk"}
BITS = {BPSK: 1, QPSK: 2, PSK8: 3}

SOFT_ONE = 32
SOFT_MAX = 127


def points(modulation):
    """Unit-energy points indexed by label."""
    return constellation(NAMES[modulation])


def map_bits(bits, modulation):
    """Symbols (F, S) of code bits (F, B), bit m j + b being bit b of symbol j's label."""
    bits = np.atleast_2d(np.asarray(bits, dtype=np.int64))
    width = BITS[modulation]
    if bits.shape[1] % width:
        raise ValueError("the bits do not fill whole symbols")
    groups = bits.reshape(bits.shape[0], -1, width)
    label = (groups << np.arange(width)).sum(axis=2)
    return points(modulation)[label]


def n0_of(esn0_db):
    return 10.0 ** (-esn0_db / 10.0)


def esn0_of(ebn0_db, modulation, rate):
    return ebn0_db + 10.0 * np.log10(BITS[modulation] * rate)


def awgn(symbols, esn0_db, rng):
    """Complex Gaussian noise of N0 / 2 per rail at unit symbol energy."""
    sigma = np.sqrt(n0_of(esn0_db) / 2.0)
    noise = rng.standard_normal(symbols.shape) + 1j * rng.standard_normal(symbols.shape)
    return symbols + sigma * noise


def quantize(received):
    """The demodulator's soft values floor(32 z + 1/2), saturated, as (I, Q) int arrays."""
    def rail(x):
        return np.clip(np.floor(SOFT_ONE * x + 0.5), -SOFT_MAX - 1, SOFT_MAX).astype(np.int64)
    return rail(received.real), rail(received.imag)
