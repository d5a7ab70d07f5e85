import functools

import numpy as np

from .layered import COLUMNS, code_parts


def parity_matrix(code):
    """Dense H (M, N) as uint8, one block row per layer in table order."""
    layers, z, mb = code_parts(code)
    h = np.zeros((len(layers) * z, COLUMNS * z), dtype=np.uint8)
    position = np.arange(z)
    for row, layer in enumerate(layers):
        for column, shift in layer:
            h[row * z + position, column * z + (position + shift) % z] ^= 1
    return h


def _solve_parity(h, k):
    """P (M, K) over GF(2) with H_p P = H_i, so that the parity bits of u are P u.
    Gauss-Jordan on the packed rows of [H_p | H_i]."""
    m = h.shape[0]
    work = np.concatenate([h[:, k:], h[:, :k]], axis=1)
    packed = np.packbits(work, axis=1)
    for column in range(m):
        byte, bit = divmod(column, 8)
        mask = np.uint8(0x80 >> bit)
        rows = np.nonzero(packed[column:, byte] & mask)[0]
        if len(rows) == 0:
            raise ValueError("the parity part of H is singular")
        pivot = column + rows[0]
        if pivot != column:
            packed[[column, pivot]] = packed[[pivot, column]]
        hits = np.nonzero(packed[:, byte] & mask)[0]
        hits = hits[hits != column]
        packed[hits] ^= packed[column]
    solved = np.unpackbits(packed, axis=1)[:, :m + k]
    return solved[:, m:]


@functools.lru_cache(maxsize=None)
def _generator(key):
    code = _CODES[key]
    layers, z, mb = code_parts(code)
    k = (COLUMNS - mb) * z
    h = parity_matrix(code)
    return h, _solve_parity(h, k).astype(np.float32)


_CODES = {}


def _key(code):
    layers, z, mb = code_parts(code)
    key = (z, mb, tuple(tuple(tuple(edge) for edge in layer) for layer in layers))
    _CODES.setdefault(key, code)
    return key


def encode(code, info):
    """Systematic codewords (F, N) uint8 of the information bits info (F, K)."""
    h, solved = _generator(_key(code))
    info = np.atleast_2d(np.asarray(info, dtype=np.uint8))
    parity = np.mod(info.astype(np.float32) @ solved.T, 2).astype(np.uint8)
    return np.concatenate([info, parity], axis=1)


def syndrome(code, words):
    """H c over GF(2), (F, M)."""
    h, _ = _generator(_key(code))
    words = np.atleast_2d(np.asarray(words, dtype=np.uint8))
    return np.mod(words.astype(np.float32) @ h.T.astype(np.float32), 2).astype(np.uint8)
