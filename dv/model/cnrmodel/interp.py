import functools
import importlib.util
import pathlib

import numpy as np

from . import params
from .pulses import raised_cosine


def lagrange(mu):
    """Cubic Lagrange weights on samples b-1, b, b+1, b+2 for the point b + mu."""
    mu = np.asarray(mu, dtype=float)
    return np.stack([
        -mu * (mu - 1.0) * (mu - 2.0) / 6.0,
        (mu + 1.0) * (mu - 1.0) * (mu - 2.0) / 2.0,
        -(mu + 1.0) * mu * (mu - 2.0) / 2.0,
        (mu + 1.0) * mu * (mu - 1.0) / 6.0,
    ], axis=-1)


def lagrange_derivative(mu):
    """Derivative of the cubic Lagrange polynomial, per sample."""
    mu = np.asarray(mu, dtype=float)
    return np.stack([
        -(3.0 * mu ** 2 - 6.0 * mu + 2.0) / 6.0,
        (3.0 * mu ** 2 - 4.0 * mu - 1.0) / 2.0,
        -(3.0 * mu ** 2 - 2.0 * mu - 2.0) / 2.0,
        (3.0 * mu ** 2 - 1.0) / 6.0,
    ], axis=-1)


LAGRANGE_OFFSET = -1   # first sample relative to the base index


@functools.lru_cache(maxsize=None)
def differentiator_table(alpha, taps=params.DIFF_TAPS, order=params.DIFF_ORDER, grid=64):
    """Farrow coefficients of a fractional-delay differentiator.

    Returns an array [order + 1, taps]: the weight of sample b + first + j at
    fraction mu is sum_p table[p, j] mu^p. The design is a weighted least-squares
    fit of j*omega over the raised-cosine spectrum of roll-off alpha (frequencies
    in radians per sample, band edge pi (1 + alpha) / 2).
    """
    first = -(taps // 2 - 1)
    band = np.pi * (1.0 + alpha) / params.SPS
    omega = np.linspace(0.0, band, 96)
    f_sym = omega / (2 * np.pi) * params.SPS
    edge_lo = (1.0 - alpha) / 2.0
    weight = np.where(f_sym <= edge_lo, 1.0,
                      0.5 * (1.0 + np.cos(np.pi / alpha * (f_sym - edge_lo))))
    weight = np.sqrt(np.maximum(weight, 0.02))
    mus = (np.arange(grid) + 0.5) / grid
    rows, rhs = [], []
    for mu in mus:
        powers = mu ** np.arange(order + 1)
        offsets = np.arange(taps) + first - mu
        cos_part = np.cos(np.outer(omega, offsets))
        sin_part = np.sin(np.outer(omega, offsets))
        rows.append((weight[:, None, None] * cos_part[:, None, :] * powers[None, :, None])
                    .reshape(len(omega), -1))
        rhs.append(np.zeros(len(omega)))
        rows.append((weight[:, None, None] * sin_part[:, None, :] * powers[None, :, None])
                    .reshape(len(omega), -1))
        rhs.append(weight * omega)
    a = np.concatenate(rows)
    b = np.concatenate(rhs)
    solution, *_ = np.linalg.lstsq(a, b, rcond=None)
    return solution.reshape(order + 1, taps), first


@functools.lru_cache(maxsize=None)
def farrow_tables():
    """The constant tables that rtl/gen_farrow_tables.py writes for the RTL."""
    path = pathlib.Path(__file__).resolve().parents[3] / "rtl" / "gen_farrow_tables.py"
    spec = importlib.util.spec_from_file_location("gen_farrow_tables", path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


@functools.lru_cache(maxsize=None)
def shared_differentiator():
    """The one differentiator of every roll-off, coefficients as the RTL holds them."""
    tables = farrow_tables()
    table = tables.quantized_table() / float(1 << tables.DIFF_FRAC)
    return table, tables.DIFF_FIRST


@functools.lru_cache(maxsize=None)
def shared_kappa_lags():
    """g(0..8), mean over the roll-offs, as the RTL holds them."""
    tables = farrow_tables()
    lags = tables.kappa_lags(tables.quantized_table())
    scale = float(1 << tables.KAPPA_FRAC)
    return tuple(float(v) for v in np.round(lags * scale) / scale)


@functools.lru_cache(maxsize=None)
def shared_frac_correction():
    """(c1, c3, c5) of the acquisition fraction, as the RTL holds them."""
    tables = farrow_tables()
    c1, c3, c5 = tables.frac_correction()
    return (round(c1 * (1 << tables.FRAC_C1_FRAC)) / float(1 << tables.FRAC_C1_FRAC),
            round(c3 * (1 << tables.FRAC_C3_FRAC)) / float(1 << tables.FRAC_C3_FRAC),
            round(c5 * (1 << tables.FRAC_C5_FRAC)) / float(1 << tables.FRAC_C5_FRAC))


def differentiator(mu, alpha=None):
    """Weights of the shared differentiator at fraction mu. With alpha, the
    design for that roll-off alone, which only the bias study uses."""
    if alpha is None:
        table, first = shared_differentiator()
    else:
        table, first = differentiator_table(alpha)
    mu = np.asarray(mu, dtype=float)
    powers = mu[..., None] ** np.arange(table.shape[0])
    return powers @ table, first


def sample_pulse_derivative(alpha, mu, method):
    """Derivative estimate at the peak of a lone raised-cosine pulse sampled at
    2 samples per symbol, peak at b + mu, returned per sample."""
    mu = np.asarray(mu, dtype=float)
    if method == "lagrange":
        weights = lagrange_derivative(mu)
        first = LAGRANGE_OFFSET
    else:
        weights, first = differentiator(mu, alpha)
    offsets = np.arange(weights.shape[-1]) + first
    t = (offsets[None, :] - mu[:, None]) / params.SPS
    return np.sum(weights * raised_cosine(t, alpha), axis=-1)


def raised_cosine_curvature(alpha):
    """Second derivative of the raised cosine at its peak, per sample squared."""
    h = 1e-3
    t = np.array([-h, 0.0, h]) / params.SPS
    v = raised_cosine(t, alpha)
    return (v[0] - 2 * v[1] + v[2]) / h ** 2
