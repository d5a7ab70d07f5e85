import numpy as np
from scipy.signal import lfilter

from . import params
from .pulses import mf_coefficients


DC_FRAC = 15                     # tracker fraction bits, Q11.15


def _dc_rail(rail, shift):
    """One rail of the DC blocker on integer samples, rows of a 2-D array."""
    rows = [list(map(int, row)) for row in rail]
    out = np.zeros(rail.shape)
    low, high = -(1 << (params.IN_W - 1)), (1 << (params.IN_W - 1)) - 1
    half = 1 << (DC_FRAC - 1)
    for r, row in enumerate(rows):
        dc = 0
        blocked = out[r]
        for n, x in enumerate(row):
            blocked[n] = min(high, max(low, x - ((dc + half) >> DC_FRAC)))
            dc += ((x << DC_FRAC) - dc) >> shift
    return out


def dc_block(x, shift=params.DC_SHIFT):
    """DC blocker as the ingest unit computes it, on the integer input words.

    The Q11.15 tracker is taken before its update: the output is
    sat12(x - floor((dc + 2^14) / 2^15)), then dc += floor((x 2^15 - dc) / 2^shift).
    A shift of 0 passes the samples through.
    """
    x = np.asarray(x)
    if shift == 0:
        return x.astype(complex)
    shape = x.shape
    flat = x.reshape(-1, shape[-1])
    real = _dc_rail(np.rint(flat.real).astype(np.int64), shift)
    imag = _dc_rail(np.rint(flat.imag).astype(np.int64), shift)
    return (real + 1j * imag).reshape(shape)


def matched_filter(x, alpha):
    """Causal RRC matched filter on the input scale (no output rounding).

    Output n holds sum over i of h[i] x[n - i], so a pulse centred on input
    sample t peaks at output t + MF_DELAY.
    """
    taps = mf_coefficients(alpha) / float(1 << params.MF_COEF_FRAC)
    return lfilter(taps, [1.0], x, axis=-1)


def mf_word(y):
    """16-bit matched-filter word for an input-scale output, rounded half up."""
    scale = float(1 << (params.MF_COEF_FRAC - params.MF_OUT_SHIFT))
    limit = (1 << (params.MF_W - 1)) - 1
    return (np.clip(np.floor(y.real * scale + 0.5), -limit - 1, limit)
            + 1j * np.clip(np.floor(y.imag * scale + 0.5), -limit - 1, limit))


def mf_word_scale():
    return float(1 << (params.MF_COEF_FRAC - params.MF_OUT_SHIFT))


def history(word, shift=params.ACQ_SHIFT, width=params.ACQ_W):
    """Reduced-precision acquisition history from the matched-filter word, rounded half up."""
    limit = (1 << (width - 1)) - 1
    scale = 2.0 ** -shift
    return (np.clip(np.floor(word.real * scale + 0.5), -limit, limit)
            + 1j * np.clip(np.floor(word.imag * scale + 0.5), -limit, limit))
