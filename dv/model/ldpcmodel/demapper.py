import numpy as np

from .layered import LLR_MAX
from .mapper import BITS, BPSK, PSK8, QPSK, points

SCALE_SHIFT = 16
SCALE_ROUND = 1 << (SCALE_SHIFT - 1)

RESET_SCALES = {BPSK: 32, QPSK: 64, PSK8: 200}

_R = 181
_INTEGER_POINTS = {
    BPSK: [(256, 0), (-256, 0)],
    QPSK: [(_R, _R), (-_R, _R), (_R, -_R), (-_R, -_R)],
}
_8PSK_BY_POSITION = [(256, 0), (_R, _R), (0, 256), (-_R, _R), (-256, 0), (-_R, -_R), (0, -256), (_R, -_R)]
_INTEGER_POINTS[PSK8] = [None] * 8
for _position, _point in enumerate(_8PSK_BY_POSITION):
    _INTEGER_POINTS[PSK8][_position ^ (_position >> 1)] = _point


def integer_points(modulation):
    """(px, py) by label at 256 per unit radius."""
    return np.array(_INTEGER_POINTS[modulation], dtype=np.int64)


def distances(soft_i, soft_q, modulation):
    """D_b (..., bits) of integer soft values."""
    table = integer_points(modulation)
    correlation = (np.asarray(soft_i, dtype=np.int64)[..., None] * table[:, 0]
                   + np.asarray(soft_q, dtype=np.int64)[..., None] * table[:, 1])
    label = np.arange(len(table))
    out = []
    for bit in range(BITS[modulation]):
        clear = (label >> bit) & 1 == 0
        out.append(correlation[..., clear].max(axis=-1) - correlation[..., ~clear].max(axis=-1))
    return np.stack(out, axis=-1)


def demap(soft_i, soft_q, modulation, scale, erasure=None, llr_max=LLR_MAX):
    """Channel LLRs (..., S bits) in bit order of the symbols, saturated to the LLR width.
    Erased symbols give zeros."""
    d = distances(soft_i, soft_q, modulation)
    llr = np.clip((d * int(scale) + SCALE_ROUND) >> SCALE_SHIFT, -llr_max, llr_max)
    if erasure is not None:
        llr = np.where(np.asarray(erasure, dtype=bool)[..., None], 0, llr)
    return llr.reshape(llr.shape[:-2] + (-1,))


def exact_llr(received, n0, modulation):
    """log P(b = 0 | z) / P(b = 1 | z) of every bit, from the unquantized symbols."""
    table = points(modulation)
    metric = -np.abs(received[..., None] - table) ** 2 / n0
    label = np.arange(len(table))
    out = []
    for bit in range(BITS[modulation]):
        clear = (label >> bit) & 1 == 0
        out.append(np.logaddexp.reduce(metric[..., clear], axis=-1)
                   - np.logaddexp.reduce(metric[..., ~clear], axis=-1))
    llr = np.stack(out, axis=-1)
    return llr.reshape(llr.shape[:-2] + (-1,))
