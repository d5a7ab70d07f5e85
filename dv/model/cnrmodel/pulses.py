import functools

import numpy as np

from . import params


def rrc(t, alpha):
    """Root-raised-cosine with unit energy, t in symbols."""
    t = np.asarray(t, dtype=float)
    out = np.empty_like(t)
    near_zero = np.abs(t) < 1e-9
    near_edge = np.abs(np.abs(4.0 * alpha * t) - 1.0) < 1e-9
    rest = ~(near_zero | near_edge)

    out[near_zero] = 1.0 - alpha + 4.0 * alpha / np.pi
    out[near_edge] = (alpha / np.sqrt(2.0)) * (
        (1.0 + 2.0 / np.pi) * np.sin(np.pi / (4.0 * alpha))
        + (1.0 - 2.0 / np.pi) * np.cos(np.pi / (4.0 * alpha)))
    tr = t[rest]
    num = (np.sin(np.pi * tr * (1.0 - alpha))
           + 4.0 * alpha * tr * np.cos(np.pi * tr * (1.0 + alpha)))
    den = np.pi * tr * (1.0 - (4.0 * alpha * tr) ** 2)
    out[rest] = num / den
    return out


def raised_cosine(t, alpha):
    """Raised-cosine, unit peak, t in symbols."""
    t = np.asarray(t, dtype=float)
    out = np.sinc(t)
    edge = np.abs(np.abs(2.0 * alpha * t) - 1.0) < 1e-9
    rest = ~edge
    out[rest] *= np.cos(np.pi * alpha * t[rest]) / (1.0 - (2.0 * alpha * t[rest]) ** 2)
    out[edge] = (np.pi / 4.0) * np.sinc(1.0 / (2.0 * alpha))
    return out


def rolloff_code(alpha):
    for code, value in enumerate(params.ROLLOFFS):
        if abs(value - alpha) < 1e-9:
            return code
    raise ValueError(f"roll-off {alpha} not supported")


@functools.lru_cache(maxsize=None)
def mf_coefficients(alpha):
    """Integer matched-filter coefficients (Q1.15), unit energy before rounding."""
    index = np.arange(params.MF_TAPS) - params.MF_DELAY
    taps = rrc(index / params.SPS, alpha)
    taps /= np.sqrt(np.sum(taps ** 2))
    return np.round(taps * (1 << params.MF_COEF_FRAC)).astype(np.int64)


def mf_taps(alpha):
    """Matched filter as float, on the input scale (gain 1 on unit-energy pulses)."""
    return mf_coefficients(alpha) / float(1 << params.MF_COEF_FRAC)


@functools.lru_cache(maxsize=None)
def composite_pulse(alpha, resolution=64, span=12):
    """Transmit RRC through the matched filter, sampled every 1/resolution sample.

    Returns (times in samples, response). The peak of the response is near 1.
    """
    times = np.arange(-span * params.SPS * resolution,
                      span * params.SPS * resolution + 1) / resolution
    taps = mf_taps(alpha)
    response = np.zeros_like(times)
    for i, tap in enumerate(taps):
        shifted = times - (i - params.MF_DELAY)
        response += tap * rrc(shifted / params.SPS, alpha) / np.sqrt(params.SPS)
    return times, response
