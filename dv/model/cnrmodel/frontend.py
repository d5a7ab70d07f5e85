import numpy as np
from scipy.signal import lfilter

from . import params
from .pulses import mf_coefficients


def dc_block(x, shift=params.DC_SHIFT):
    """First-order DC tracker, output taken against the estimate before its update."""
    step = 2.0 ** -shift
    dc = lfilter([0.0, step], [1.0, -(1.0 - step)], x, axis=-1)
    return x - dc


def matched_filter(x, alpha):
    """Causal RRC matched filter on the input scale (no output rounding).

    Output n holds sum over i of h[i] x[n - i], so a pulse centred on input
    sample t peaks at output t + MF_DELAY.
    """
    taps = mf_coefficients(alpha) / float(1 << params.MF_COEF_FRAC)
    return lfilter(taps, [1.0], x, axis=-1)


def mf_word(y):
    """16-bit matched-filter word for an input-scale output (MF_OUT_SHIFT rounding)."""
    scale = float(1 << (params.MF_COEF_FRAC - params.MF_OUT_SHIFT))
    limit = (1 << (params.MF_W - 1)) - 1
    return (np.clip(np.round(y.real * scale), -limit - 1, limit)
            + 1j * np.clip(np.round(y.imag * scale), -limit - 1, limit))


def mf_word_scale():
    return float(1 << (params.MF_COEF_FRAC - params.MF_OUT_SHIFT))


def history(word, shift=params.ACQ_SHIFT, width=params.ACQ_W):
    """Reduced-precision acquisition history from the matched-filter word."""
    limit = (1 << (width - 1)) - 1
    scale = 2.0 ** -shift
    return (np.clip(np.round(word.real * scale), -limit, limit)
            + 1j * np.clip(np.round(word.imag * scale), -limit, limit))
