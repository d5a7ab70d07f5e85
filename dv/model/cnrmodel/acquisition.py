from dataclasses import dataclass

import numpy as np
from scipy.stats import beta

from . import params
from . import interp


def eta(segments, pfa=params.ETA_PFA):
    """Threshold on S / (8 E) for K segments (L = 8K) from the Beta(K, L - K) law."""
    length = params.SEGMENT * segments
    return float(beta.isf(pfa, segments, length - segments))


def eta_table(pfa=params.ETA_PFA):
    """eta_K for K = 4..MAX_PREAMBLE/8 as (float, register code)."""
    table = {}
    for k in range(4, params.MAX_PREAMBLE // params.SEGMENT + 1):
        value = eta(k, pfa)
        table[k] = (value, params.eta_code(value))
    return table


def eta_register(segments):
    """The threshold exactly as the register holds it."""
    return params.eta_code(eta(segments)) / float(1 << params.ETA_W)


def frac_correction(alpha=None):
    """Odd polynomial (c1, c3, c5) mapping the parabola vertex to the pulse offset.

    The vertex through S at the peak and its two neighbours is biased because S
    follows the squared pulse, not a parabola. One compromise fit over the three
    roll-offs serves every carrier, so alpha is not used.
    """
    return interp.shared_frac_correction()


def segment_correlations(hist, preamble, first, count):
    """C_k(m) for candidates m = first .. first + count - 1.

    hist has shape (..., n). Returns an array (..., K, count).
    """
    length = len(preamble)
    segments = length // params.SEGMENT
    symbols = 1.0 - 2.0 * np.asarray(preamble, dtype=float)
    shape = hist.shape[:-1] + (segments, count)
    corr = np.zeros(shape, dtype=complex)
    for k in range(segments):
        for i in range(params.SEGMENT):
            n = params.SEGMENT * k + i
            start = first + params.SPS * n
            corr[..., k, :] += symbols[n] * hist[..., start:start + count]
    return corr


def energies(hist, length, first, count):
    power = np.abs(hist) ** 2
    total = np.zeros(hist.shape[:-1] + (count,))
    for n in range(length):
        start = first + params.SPS * n
        total += power[..., start:start + count]
    return total


def halfway(hist, preamble, first, count, corr):
    """S and E of the candidates halfway between m and m + 1, m = first .. first + count - 2.

    Their samples are the means of the two sample phases, so their segment
    correlations are the means of corr at m and m + 1. Returns (S, E).
    """
    mid_corr = 0.5 * (corr[..., :-1] + corr[..., 1:])
    s = np.sum(np.abs(mid_corr) ** 2, axis=-2)
    mid = 0.5 * (hist[..., :-1] + hist[..., 1:])
    e = energies(mid, len(preamble), first, count - 1)
    return s, e


def halfway_pass(hist, preamble, first, count, corr, s, eta_value):
    """Candidates first + 1 .. first + count - 2 that take a passing halfway point on either side,
    each halfway point going to the neighbour with the larger S."""
    s_mid, e_mid = halfway(hist, preamble, first, count, corr)
    mid_pass = s_mid >= eta_value * params.SEGMENT * e_mid
    inner = s[..., 1:-1]
    left = mid_pass[..., :-1] & (inner >= s[..., :-2])
    right = mid_pass[..., 1:] & (inner > s[..., 2:])
    return left | right


@dataclass
class Search:
    found: np.ndarray       # bool per window
    peak: np.ndarray        # candidate index of the peak (MF output sample)
    peak_s: np.ndarray
    runner_s: np.ndarray
    threshold: np.ndarray   # eta * 8 * E at the peak
    frac: np.ndarray        # fractional timing, samples, multiple of 1/128
    freq: np.ndarray        # coarse frequency, cycles per sample, on the 16-bit grid
    amplitude: np.ndarray   # preamble amplitude on the history scale, sqrt((S - E) / 56 K)
    phase: np.ndarray       # carrier phase at the peak candidate, rad


def search(hist, preamble, first, count, alpha, eta_value=None, halfway_candidates=False):
    """Window search over candidates first .. first + count - 1 of hist (..., n).

    The history must hold samples up to first + count + 2 L. With
    halfway_candidates, a candidate also passes when the point halfway to a
    neighbour passes and the candidate's S is the larger of the two, so the
    estimators still work on the sample candidates.
    """
    length = len(preamble)
    segments = length // params.SEGMENT
    if eta_value is None:
        eta_value = eta_register(segments)

    corr = segment_correlations(hist, preamble, first - 1, count + 2)
    s_all = np.sum(np.abs(corr) ** 2, axis=-2)
    e_all = energies(hist, length, first - 1, count + 2)
    s_win = s_all[..., 1:-1]
    threshold_win = eta_value * params.SEGMENT * e_all[..., 1:-1]
    passing = s_win >= threshold_win
    if halfway_candidates:
        passing = passing | halfway_pass(hist, preamble, first - 1, count + 2, corr, s_all, eta_value)

    masked = np.where(passing, s_win, -1.0)
    peak = np.argmax(masked, axis=-1)
    found = np.take_along_axis(masked, peak[..., None], -1)[..., 0] >= 0.0

    offsets = np.arange(count)
    far = np.abs(offsets - peak[..., None]) > params.SPS
    runner = np.max(np.where(far, s_win, 0.0), axis=-1)

    take = lambda a, i: np.take_along_axis(a, i[..., None], -1)[..., 0]
    s_prev = take(s_all, peak)
    s_peak = take(s_all, peak + 1)
    s_next = take(s_all, peak + 2)
    curvature = s_prev - 2.0 * s_peak + s_next
    with np.errstate(divide="ignore", invalid="ignore"):
        frac = np.where(curvature < 0.0, 0.5 * (s_prev - s_next) / curvature, 0.0)
    frac = np.clip(frac, -0.5, 0.5)
    c1, c3, c5 = frac_correction(alpha)
    frac = frac * (c1 + frac ** 2 * (c3 + c5 * frac ** 2))
    steps = 1 << (params.ACQ_FRAC_W - 1)
    frac = np.clip(np.floor(frac * steps + 0.5), -steps // 2, steps // 2) / steps

    c_peak = np.take_along_axis(corr, (peak + 1)[..., None, None], -1)[..., 0]
    phasor = np.sum(c_peak[..., 1:] * np.conj(c_peak[..., :-1]), axis=-1)
    freq = np.angle(phasor) / (2 * np.pi * params.SEGMENT * params.SPS)
    freq = np.floor(freq * (1 << params.PHASE_W) + 0.5) / (1 << params.PHASE_W)

    e_peak = take(e_all, peak + 1)
    spread = params.SEGMENT * (params.SEGMENT - 1) * segments
    amplitude = np.sqrt(np.maximum(s_peak - e_peak, 0.0) / spread)

    centre = params.SPS * (params.SEGMENT * np.arange(segments) + (params.SEGMENT - 1) / 2.0)
    unwind = np.exp(-2j * np.pi * freq[..., None] * centre)
    phase = np.angle(np.sum(c_peak * unwind, axis=-1)) / (2 * np.pi)
    phase = 2 * np.pi * np.floor(phase * (1 << params.PHASE_W) + 0.5) / (1 << params.PHASE_W)

    return Search(found, first + peak, s_peak, runner, take(threshold_win, peak), frac,
                  freq, amplitude, phase)
