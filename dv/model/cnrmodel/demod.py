import functools
from dataclasses import dataclass, field

import numpy as np
from scipy.special import ndtr

from . import params
from .generator import KIND_DATA, KIND_PILOT, KIND_PREAMBLE, ORDER, constellation
from .interp import (LAGRANGE_OFFSET, differentiator, lagrange, lagrange_derivative,
                     shared_kappa_lags)
from .pulses import composite_pulse

STATE_TIMING = 1
STATE_TRAINING = 2
STATE_TRACKING = 3
STATE_PAYLOAD = 4


@dataclass
class Settings:
    alpha: float = 0.25
    derivative: str = "differentiator"    # or "lagrange"
    kappa: float = None                   # arrival estimator gain, None to use the table
    timing_kp_acq: float = params.TIMING_KP_ACQ
    timing_ki_acq: float = params.TIMING_KI_ACQ
    timing_kp_trk: float = params.TIMING_KP_TRK
    timing_ki_trk: float = params.TIMING_KI_TRK
    timing_lock_thresh: float = params.TIMING_LOCK_THRESH
    timing_lock_span: int = params.TIMING_LOCK_SPAN
    timing_lock_timeout: int = params.TIMING_LOCK_TIMEOUT
    ff_taps: int = params.FF_TAPS
    ff_centre: int = params.FF_CENTRE
    eq_mu_train: float = params.EQ_MU_TRAIN
    eq_mu_dd: float = params.EQ_MU_DD
    eq_mu_dfe_scale: float = params.EQ_MU_DFE_SCALE
    eq_power_shift: int = params.EQ_POWER_SHIFT
    eq_train_thresh: float = params.EQ_TRAIN_THRESH
    eq_freeze_on: float = params.EQ_FREEZE_ON
    eq_freeze_off: float = params.EQ_FREEZE_OFF
    carrier_kp_acq: float = params.CARRIER_KP_ACQ
    carrier_ki_acq: float = params.CARRIER_KI_ACQ
    carrier_kp_trk: float = params.CARRIER_KP_TRK
    carrier_ki_trk: float = params.CARRIER_KI_TRK
    carrier_lock_shift: int = params.CARRIER_LOCK_SHIFT
    carrier_lock_start: float = params.CARRIER_LOCK_START
    carrier_lock_thresh: float = params.CARRIER_LOCK_THRESH
    carrier_lock_rule: str = "first"      # "first": locked at any preamble symbol, "end": at the last
    ambiguity_span: str = "lock"          # sum of z a "lock": from the first lock, "preamble": symbols 1
                                          # to L-1, "half": the last L/2 symbols
    late_lock_coarse: bool = True         # a lock in the second half also needs abs(coarse) <= the limit
    fine_segment: int = params.FINE_SEGMENT   # symbols per segment of the fine estimate, 8 in the RTL
    ambiguity_sector: str = "modulation"  # multiples of 2 pi / M, or "eighth": 1/8-cycle sectors
    capture_limit: float = params.CAPTURE_LIMIT
    capture_guard: bool = True            # the frequency test takes G off the limit, False for one limit
    hold_rule: bool = True                # the clock flag also needs the class q >= Q_HOLD
    halfway_candidates: bool = False      # acquisition also tests the points between sample phases
    pin_centre: bool = True
    load_fine: bool = True
    fixed_point: bool = False
    zero_after_last: bool = True


@dataclass
class Frame:
    """Symbol sequence of one burst configuration, shared by a batch."""
    modulation: str
    kinds: np.ndarray          # per symbol
    known: np.ndarray          # (B, nsym) known value at preamble and pilot symbols
    preamble: int
    pilot_len: int

    @property
    def symbols(self):
        return len(self.kinds)


@dataclass
class Result:
    state: np.ndarray          # last in-band state reached
    reason: np.ndarray         # 0 or the reason a burst was missed
    arrival: np.ndarray        # MF output samples after the launch sample
    fine_freq: np.ndarray      # cycles per symbol, after coarse derotation
    soft: np.ndarray           # (B, data symbols) equalized, derotated z
    decisions: np.ndarray      # (B, data symbols) constellation index
    slips: np.ndarray
    timing_lock: np.ndarray
    carrier_lock: np.ndarray   # the descriptor's clock flag
    frozen: np.ndarray
    clock: np.ndarray          # samples per symbol at the end of the burst
    trace: dict = field(default_factory=dict)
    # burst symbol of the timing lock, of the end of training and of the carrier lock (-1 for
    # none), and the seed's 1/8-cycle sector
    states: dict = field(default_factory=dict)
    # the preamble's Es/N0 terms s and n and its class q
    esn0: tuple = None
    hold: np.ndarray = None    # q >= Q_HOLD at the last preamble symbol
    last: np.ndarray = None    # the burst's last symbol, at which its clock flag is taken
    last_strobe: np.ndarray = None    # the last symbol whose strobe the burst formed
    # (B, nsym) carrier lock, latched and with the metric below the threshold, and the metric,
    # each after the symbol's update
    lock_flag: np.ndarray = None
    lock_metric: np.ndarray = None
    error_shifts: np.ndarray = None    # (B, updates) the Gardner error shift after each update
    centre: np.ndarray = None          # (B, L) centre samples of the preamble symbols


REASON_TIMING = 2
REASON_TRAINING = 3
REASON_CARRIER = 4
REASON_FREQUENCY = 5
REASON_AMBIGUITY = 6


TAP_FRAC = 14
# fraction bits of the derotator's weight, rounded twice per component
WEIGHT_FRAC = 11
# the timing loop on sample words places its preamble strobes apart from the float loop's by up to
# 3.4e-4 sample RMS (at the largest gain word), and a signal of roll-off 0.35 has an RMS slope of
# 0.94 rad per sample
STROBE_SPREAD = 4e-4
SLOPE_RMS = 0.94
# probability on either side outside the bounds of the class margin in the RTL's sample words
CLASS_TAIL = 1e-6

# range of a sample word, to which the Gardner difference and error saturate
SAMPLE_MAX = (2 ** 15 - 1) / params.UNIT
SAMPLE_MIN = -2 ** 15 / params.UNIT

# limits of the timing loop's step deviation and integrator, in samples per interpolant
STEP_LIMIT = 2.0 ** -2
OMEGA_LIMIT = 2.0 ** -5
NCO_LSB = 2.0 ** -28

# preamble symbols after which the first block's power sets the Gardner error shift
SHIFT_SYMBOLS = (0, 1, 3, 7)


def error_shift(block_sum, count):
    """Gardner error shift from the coherent sum of count (1, 2, 4, 8 or 16) preamble symbols
    in sample LSB, with the RTL's roundings: 0 while the power lies in [1/2, 2) of the unit
    radius squared."""
    power = np.floor(block_sum.real / count) ** 2 + np.floor(block_sum.imag / count) ** 2
    _, exponent = np.frexp(power)
    lead = exponent - 1
    shift = np.where(lead >= 24, lead - 24, np.where(lead == 23, 0, -1))
    return np.where(lead >= 22, shift, -2)


def to_sample(value):
    """Round to a sample word (UNIT per unit radius)."""
    scale = float(params.UNIT)
    return (np.floor(value.real * scale + 0.5) + 1j * np.floor(value.imag * scale + 0.5)) / scale


def to_tap(value):
    scale = float(1 << TAP_FRAC)
    return (np.floor(value.real * scale + 0.5) + 1j * np.floor(value.imag * scale + 0.5)) / scale


def _gather(y, base, count):
    rows = np.arange(y.shape[0])[:, None]
    index = base[:, None] + np.arange(count)[None, :]
    index = np.clip(index, 0, y.shape[1] - 1)
    return y[rows, index]


def saturate_sample(value):
    if np.iscomplexobj(value):
        return (np.clip(value.real, SAMPLE_MIN, SAMPLE_MAX)
                + 1j * np.clip(value.imag, SAMPLE_MIN, SAMPLE_MAX))
    return np.clip(value, SAMPLE_MIN, SAMPLE_MAX)


def interpolate(y, t):
    base = np.floor(t).astype(np.int64)
    mu = t - base
    samples = _gather(y, base + LAGRANGE_OFFSET, 4)
    return np.sum(lagrange(mu) * samples, axis=-1)


def derivative(y, t, settings):
    base = np.floor(t).astype(np.int64)
    mu = t - base
    if settings.derivative == "lagrange":
        weights, first = lagrange_derivative(mu), LAGRANGE_OFFSET
    else:
        weights, first = differentiator(mu)
    samples = _gather(y, base + first, weights.shape[-1])
    return np.sum(weights * samples, axis=-1)


ESTIMATOR_LAGS = 8


@functools.lru_cache(maxsize=None)
def curvature_table(alpha, method):
    """g(n): slope of the derivative estimate against strobe offset for a pulse
    n symbols away, n = 0..ESTIMATOR_LAGS, averaged over the fraction mu. The
    receiver uses the table of the shared differentiator, the mean over the
    roll-offs (shared_kappa_lags); this one is for a single roll-off."""
    times, response = composite_pulse(alpha, resolution=256, span=20)
    shape = lambda t: np.interp(t, times, response, left=0.0, right=0.0)
    mus = (np.arange(32) + 0.5) / 32
    if method == "lagrange":
        weights, first = lagrange_derivative(mus), LAGRANGE_OFFSET
    else:
        weights, first = differentiator(mus)
    taps = np.arange(weights.shape[-1]) + first
    step = 1e-3
    table = []
    for lag in range(ESTIMATOR_LAGS + 1):
        x = taps[None, :] - mus[:, None] + params.SPS * lag
        upper = np.sum(weights * shape(x + step), axis=-1)
        lower = np.sum(weights * shape(x - step), axis=-1)
        table.append(float(np.mean((upper - lower) / (2 * step))))
    return tuple(table)


def estimator_gain(symbols, alpha, method):
    """Arrival estimator gain for a preamble, per sample of strobe offset.

    Neighbouring preamble symbols add their own curvature through the
    preamble's autocorrelation R(n), so the gain is
    g(0) + 2 sum over n of g(n) R(n) / L.
    """
    if method == "lagrange":
        table = curvature_table(alpha, method)
    else:
        table = shared_kappa_lags()
    symbols = np.asarray(symbols, dtype=float)
    length = symbols.shape[-1]
    gain = np.full(symbols.shape[:-1], table[0])
    for lag in range(1, ESTIMATOR_LAGS + 1):
        autocorrelation = np.sum(symbols[..., :-lag] * symbols[..., lag:], axis=-1)
        gain = gain + 2.0 * table[lag] * autocorrelation / length
    return gain


# slicer modes and its boundary lines at odd multiples of pi/8, cos(pi/8) and sin(pi/8) at 4096
SLICE_BPSK = 0
SLICE_QPSK = 1
SLICE_8PSK = 2
SLICE_AXES = 3
SLICER_COS = 3784
SLICER_SIN = 1567

# the slicer's mode for the data and for the pilot and ambiguity sectors
DATA_SLICE = {"bpsk": SLICE_BPSK, "qpsk": SLICE_QPSK, "8psk": SLICE_8PSK}
SECTOR_SLICE = {"bpsk": SLICE_BPSK, "qpsk": SLICE_AXES, "8psk": SLICE_8PSK}

# sign pattern of the four boundary lines against the position it selects
EIGHTH_SIDES = {0b0000: 0, 0b0001: 1, 0b0011: 2, 0b0111: 3, 0b1111: 4, 0b1110: 5, 0b1100: 6, 0b1000: 7}


def rails(value, shift=0):
    """Integer rails of a sum of sample words, shifted right by shift bits as the slicer takes them."""
    scale = float(params.UNIT)
    real = np.rint(np.real(value) * scale).astype(np.int64) >> shift
    imag = np.rint(np.imag(value) * scale).astype(np.int64) >> shift
    return real, imag


def saturate_word(value):
    """Sample words saturated to 16 bits, as the equalizer's output register holds them."""
    scale = float(params.UNIT)
    return (np.clip(np.rint(value.real * scale), -2 ** 15, 2 ** 15 - 1)
            + 1j * np.clip(np.rint(value.imag * scale), -2 ** 15, 2 ** 15 - 1)) / scale


def slice_position(real, imag, mode):
    """Position k (angle k pi/4) that the RTL's slicer gives for integer rails, on its boundary
    products and with a product of zero on the upper side of its line."""
    if mode == SLICE_BPSK:
        return np.where(real < 0, 4, 0)
    if mode == SLICE_QPSK:
        return np.where(real < 0, np.where(imag < 0, 5, 3), np.where(imag < 0, 7, 1))
    if mode == SLICE_AXES:
        below = real - imag < 0
        return np.where(real + imag < 0, np.where(below, 4, 6), np.where(below, 2, 0))
    sides = ((imag * SLICER_COS - real * SLICER_SIN >= 0).astype(np.int64)
             | (imag * SLICER_SIN - real * SLICER_COS >= 0) << 1
             | (-imag * SLICER_SIN - real * SLICER_COS >= 0) << 2
             | (-imag * SLICER_COS - real * SLICER_SIN >= 0) << 3)
    table = np.zeros(16, dtype=np.int64)
    for pattern, position in EIGHTH_SIDES.items():
        table[pattern] = position
    return table[sides]


def position_index(points):
    """Constellation index of each slicer position, -1 where the constellation has no point."""
    table = np.full(8, -1, dtype=np.int64)
    positions = np.round(np.angle(points) / (np.pi / 4)).astype(np.int64) % 8
    table[positions] = np.arange(len(points))
    return table


CORDIC_ATAN = tuple(int(np.floor(np.arctan(2.0 ** -i) / (2 * np.pi) * (1 << params.FINE_ANGLE_W) + 0.5))
                    for i in range(params.FINE_CORDIC_STEPS))


def vector_angle(real, imag):
    """Angle of integer vectors in cycles * 2^FINE_ANGLE_W, as the RTL's vectoring CORDIC forms it: a
    half turn for a negative real part, then one iteration per table step with shifts rounding down."""
    half = 1 << (params.FINE_ANGLE_W - 1)
    negative = real < 0
    x = np.where(negative, -real, real)
    y = np.where(negative, -imag, imag)
    z = np.where(negative, half, 0)
    for step, angle in enumerate(CORDIC_ATAN):
        up = y >= 0
        x, y = (np.where(up, x + (y >> step), x - (y >> step)),
                np.where(up, y - (x >> step), y + (x >> step)))
        z = np.where(up, z + angle, z - angle)
    return z & ((1 << params.FINE_ANGLE_W) - 1)


def fine_weight(segments):
    """Sum of the slope weights j (J - j) over j = 1 .. J - 1."""
    return segments * (segments * segments - 1) // 6


def fine_scale(segments):
    """Pre-shift and 16-bit mantissa that turn the weighted sum of J segment increments into the slope in
    cycles per sample * 2^16: ((sum >> shift) * mantissa + 2^21) >> 22 = sum / (64 W(J))."""
    weight = fine_weight(segments)
    shift = weight.bit_length() - 1
    return shift, int(np.floor((1 << (shift + 16)) / weight + 0.5))


def fine_estimate(centre, known, fixed_point, segment=params.FINE_SEGMENT):
    """Fine frequency of each row in cycles per symbol, from the equalizer's centre samples of the preamble
    symbols before the carrier rotation (B, L) and the known values (B, L): the least-squares slope of the
    unwrapped phases of the sums of x conj(a) over segments of segment symbols, formed from the phase
    increments between neighbouring segments. In fixed point it is the RTL's word, whose unit is 2^-16 cycle
    per sample."""
    batch, length = centre.shape
    segments = length // segment
    if not fixed_point:
        order = np.arange(1, segments)
        weights = order * (segments - order)
        product = centre[:, :segments * segment] * np.conj(known[:, :segments * segment])
        sums = product.reshape(batch, segments, segment).sum(axis=-1)
        steps = np.angle(sums[:, 1:] * np.conj(sums[:, :-1]))
        return np.sum(weights * steps, axis=-1) / fine_weight(segments) / segment / (2 * np.pi)
    return fine_word(fine_sum(centre, known, segment), segments) * params.SPS / 65536.0


def preamble_rails(centre, known, segment=params.FINE_SEGMENT):
    """Integer rails of the centre sample words (saturated, UNIT per unit radius) and of their
    segment sums with the sign of the real known symbol, over the J whole segments."""
    batch, length = centre.shape
    segments = length // segment
    word = saturate_word(centre[:, :segments * segment]) * params.UNIT
    real = np.rint(word.real).astype(np.int64)
    imag = np.rint(word.imag).astype(np.int64)
    sign = np.where(np.real(known[:, :segments * segment]) < 0, -1, 1)
    sums_re = (real * sign).reshape(batch, segments, segment).sum(axis=-1)
    sums_im = (imag * sign).reshape(batch, segments, segment).sum(axis=-1)
    return real, imag, sums_re, sums_im


def fine_sum(centre, known, segment=params.FINE_SEGMENT):
    """Fixed-point weighted sum of the J segments' phase increments, sum j (J - j) d_j, in cycles *
    2^FINE_ANGLE_W, from the same inputs as fine_estimate."""
    segments = centre.shape[1] // segment
    order = np.arange(1, segments)
    weights = order * (segments - order)
    _, _, sums_re, sums_im = preamble_rails(centre, known, segment)
    angles = vector_angle(sums_re, sums_im)
    half = 1 << (params.FINE_ANGLE_W - 1)
    steps = ((angles[:, 1:] - angles[:, :-1] + half) & ((1 << params.FINE_ANGLE_W) - 1)) - half
    return np.sum(weights * steps, axis=-1)


def esn0_class(centre, known, segment=params.FINE_SEGMENT):
    """Signal and noise terms s = C - E and n = 8 E - C of the preamble and its Es/N0 class q, the
    count of thresholds T with 64 s >= T n, from the same words as fine_sum."""
    real, imag, sums_re, sums_im = preamble_rails(centre, known, segment)
    shift = params.CLASS_SHIFT
    energy = np.sum((real >> shift) ** 2 + (imag >> shift) ** 2, axis=-1)
    coherent = np.sum((sums_re >> shift) ** 2 + (sums_im >> shift) ** 2, axis=-1)
    signal = coherent - energy
    noise = segment * energy - coherent
    classes = sum((64 * signal >= threshold * noise).astype(np.int64)
                  for threshold in params.CLASS_THRESHOLDS)
    return signal, noise, classes


def class_margin(signal, noise, hold):
    """Margin in dB of the class test q >= hold, 10 log10(64 s / (T n)) with T the threshold
    that a class of hold passes. nan where hold is 0 or 13, which set no threshold, or where s
    or n is not positive."""
    signal = np.asarray(signal, dtype=float)
    noise = np.asarray(noise, dtype=float)
    if not 1 <= hold <= len(params.CLASS_THRESHOLDS):
        return np.full(signal.shape, np.nan)
    threshold = params.CLASS_THRESHOLDS[hold - 1]
    valid = (signal > 0) & (noise > 0)
    ratio = np.where(valid, 64 * signal / (threshold * np.where(valid, noise, 1.0)), 1.0)
    return np.where(valid, 10 * np.log10(ratio), np.nan)


def _steps(value, base, sigma):
    """Changes of floor((value + d) / 2^CLASS_SHIFT)^2 from base^2 for a step of -1, 0 and +1 bin
    and their probabilities for a normal d of standard deviation sigma, stacked on a last axis.
    Steps of two bins are left out."""
    width = 1 << params.CLASS_SHIFT
    lower = np.floor(value / width)
    up = ndtr((value - width * (lower + 1)) / sigma)
    down = ndtr((width * lower - value) / sigma)
    changes = np.stack([(lower + step) ** 2 - base ** 2 for step in (-1, 0, 1)], axis=-1)
    shares = np.stack([down, 1 - down - up, up], axis=-1)
    return changes, shares


def _chernoff_quantiles(changes, shares, tail):
    """Bounds on the tail quantiles of a sum of independent terms, each taking changes[..., j]
    with probability shares[..., j], summed over the second-last axis: the sum lies below the
    lower bound, and above the upper one, each with probability under tail."""
    mean = np.sum(changes * shares, axis=-1)
    deviation = np.sqrt(np.sum(np.sum(changes ** 2 * shares, axis=-1) - mean ** 2, axis=-1))
    deviation = np.maximum(deviation, 1e-30)
    with np.errstate(divide="ignore"):
        logs = np.log(shares)
    cost = np.log(1 / tail)
    lower = np.full(deviation.shape, -np.inf)
    upper = np.full(deviation.shape, np.inf)
    for factor in np.logspace(-2, 2, 400):
        theta = factor / deviation
        for sign in (1, -1):
            exponent = sign * theta[:, None, None] * changes + logs
            cumulant = np.sum(np.logaddexp.reduce(exponent, axis=-1), axis=-1)
            bound = (cumulant + cost) / theta
            if sign > 0:
                upper = np.minimum(upper, bound)
            else:
                lower = np.maximum(lower, -bound)
    return lower, upper


def class_rounding(centre, known, hold, gain, segment=params.FINE_SEGMENT):
    """Bounds on the change of the class test's value 64 s - T n at the threshold of hold, from
    the model's sample words to the RTL's, which the change passes below the lower and above the
    upper bound each with a probability under CLASS_TAIL. They are formed from the model's centre
    samples (B, L) before they are rounded to words and the roundings that separate the two
    (doc/model.rst, class margin). gain is the Q4.12 gain word. nan where hold sets no
    threshold."""
    batch, length = centre.shape
    segments = length // segment
    if not 1 <= hold <= len(params.CLASS_THRESHOLDS):
        return np.full(batch, np.nan), np.full(batch, np.nan)
    threshold = params.CLASS_THRESHOLDS[hold - 1]
    unrounded = centre[:, :segments * segment] * params.UNIT
    word = (np.clip(unrounded.real, -2 ** 15, 2 ** 15 - 1)
            + 1j * np.clip(unrounded.imag, -2 ** 15, 2 ** 15 - 1))
    real, imag, sums_re, sums_im = preamble_rails(centre, known, segment)
    sign = np.where(np.real(known[:, :segments * segment]) < 0, -1, 1)

    # per-rail difference of the RTL's word: matched-filter word, derotator output and weights
    # through the interpolator, the interpolator's output and the strobe position
    scale = np.asarray(gain, dtype=float) / (1 << params.GAIN_FRAC)
    power = np.mean(np.abs(word) ** 2, axis=-1)
    variance = ((scale ** 2 + 1 + power / scale ** 2 * 2.0 ** -(2 * WEIGHT_FRAC - 1)) / 12 + 1 / 12
                + (STROBE_SPREAD * SLOPE_RMS) ** 2 * power / 2)
    sigma = np.sqrt(variance)[:, None]

    # the test is (64 + T) C - (64 + 8 T) E >= 0
    shift = params.CLASS_SHIFT
    sums = [(part * sign).reshape(batch, segments, segment).sum(axis=-1)
            for part in (word.real, word.imag)]
    terms = [_steps(word.real, real >> shift, sigma), _steps(word.imag, imag >> shift, sigma),
             _steps(sums[0], sums_re >> shift, np.sqrt(segment) * sigma),
             _steps(sums[1], sums_im >> shift, np.sqrt(segment) * sigma)]
    weights = (-(64 + segment * threshold),) * 2 + (64 + threshold,) * 2
    changes = np.concatenate([weight * change for weight, (change, _) in zip(weights, terms)],
                             axis=1)
    shares = np.concatenate([share for _, share in terms], axis=1)
    return _chernoff_quantiles(changes, shares, CLASS_TAIL)


def class_window(signal, noise, hold, lower, upper):
    """The margin in dB that the class test takes with its value 64 s - T n moved by lower and by
    upper, taken as a change of 64 s. Its sign is that of the moved test, and near the threshold
    it is the margin. -inf where the moved 64 s is not positive, nan where the margin is."""
    margin = class_margin(signal, noise, hold)
    valid = ~np.isnan(margin)
    threshold = params.CLASS_THRESHOLDS[hold - 1] if valid.any() else 1
    bounds = []
    for change in (lower, upper):
        moved = 64 * np.asarray(signal, dtype=float) + change
        base = threshold * np.where(valid, noise, 1.0)
        with np.errstate(divide="ignore", invalid="ignore"):
            value = np.where(moved > 0, 10 * np.log10(np.where(moved > 0, moved, 1.0) / base),
                             -np.inf)
        bounds.append(np.where(valid, value, np.nan))
    return tuple(bounds)


def fine_word(total, segments):
    """The fine-frequency word, in cycles per sample * 2^16, of a weighted sum of J = segments increments."""
    shift, mantissa = fine_scale(segments)
    post = params.FINE_POST_SHIFT
    return ((total >> shift) * mantissa + (1 << (post - 1))) >> post


def demodulate(y, start, frame, settings, coarse=None, trace=False, ideal=None, cut=None):
    """Replay-lane demodulation of a batch.

    y is (B, n): matched-filter output from the launch sample on, derotated by the
    coarse frequency and scaled to unit radius. start (B,) is the strobe of
    preamble symbol 0 in samples after the launch sample. coarse (B,) is the
    coarse frequency already removed, in cycles per symbol, for the capture check.
    ideal, for the loss budget only, replaces loop outputs with the generator's
    truth: "strobe" (B, nsym) strobe positions, "phase" (B, nsym) carrier phase,
    "freq" (B,) the residual frequency loaded at the end of the preamble in place
    of the fit, and "taps" a pair of fixed feed-forward and feedback taps.
    cut (B,), where given, is the launch sample of the next burst on the carrier:
    the burst has only the interpolants whose newest sample lies at or before it.
    """
    if ideal is None:
        ideal = {}
    batch = y.shape[0]
    if coarse is None:
        coarse = np.zeros(batch)
    nsym = frame.symbols
    preamble = frame.preamble
    kinds = frame.kinds
    known = frame.known
    points = constellation(frame.modulation)

    # interpolant i sits at symbol (i - pre) / 2, so symbol k is interpolant pre + 2k
    pre = params.TIMING_PRE_INTERPOLANTS
    taps = settings.ff_taps
    centre = settings.ff_centre
    count = pre + 2 * (nsym - 1) + centre + 1
    values = np.zeros((batch, count), dtype=complex)
    position = np.zeros((batch, count))
    gardner = np.zeros((batch, nsym))

    ref = known[:, :preamble]
    kappa = settings.kappa
    if kappa is None:
        kappa = estimator_gain(ref.real, settings.alpha, settings.derivative)
    coherent = np.zeros(batch, dtype=complex)
    slope_sum = np.zeros(batch, dtype=complex)

    # timing loop, per interpolant
    step = np.ones(batch)
    next_step = np.ones(batch)
    switch = -1
    omega = np.zeros(batch)
    lock_at = np.full(batch, -1)
    shift = np.zeros(batch)
    span = settings.timing_lock_span
    shift_trace = []
    for i in range(count):
        if i == 0:
            position[:, 0] = start - pre * params.SPS / 2
        else:
            # the interpolant after a strobe is already placed when the strobe's
            # update is written, so the new step starts one interpolant later
            if i == switch:
                step = next_step
            position[:, i] = position[:, i - 1] + step
        if "strobe" in ideal:
            symbol = (i - pre) / 2
            lower = int(np.clip(np.floor(symbol), 0, nsym - 2))
            spacing = ideal["strobe"][:, lower + 1] - ideal["strobe"][:, lower]
            position[:, i] = ideal["strobe"][:, lower] + (symbol - lower) * spacing
        values[:, i] = interpolate(y, position[:, i])
        if settings.fixed_point:
            values[:, i] = to_sample(values[:, i])
        if (i - pre) % 2 or i < pre:
            continue
        k = (i - pre) // 2
        if k >= nsym:
            continue
        if k < preamble:
            coherent += known[:, k] * values[:, i]
            slope = derivative(y, position[:, i], settings)
            if settings.fixed_point:
                slope = to_sample(slope)
            slope_sum += known[:, k] * slope
        difference = saturate_sample(values[:, i - 2] - values[:, i])
        error = saturate_sample(np.real(np.conj(values[:, i - 1]) * difference) * 2.0 ** -shift)
        gardner[:, k] = error
        # symbol 0's error is formed but the loop starts at symbol 1
        if k >= 1:
            tracking = (lock_at >= 0) & (lock_at < k)
            kp = np.where(tracking, settings.timing_kp_trk, settings.timing_kp_acq) / 2
            ki = np.where(tracking, settings.timing_ki_trk, settings.timing_ki_acq) / 2
            integrated = omega + ki * error
            omega = np.clip(integrated, -OMEGA_LIMIT, OMEGA_LIMIT - NCO_LSB)
            next_step = 1.0 + np.clip(integrated + kp * error, -STEP_LIMIT, STEP_LIMIT - NCO_LSB)
            switch = i + 2
        # the shift follows the first block's power after 1, 2, 4 and 8 symbols and
        # every block end up to the one on which the lock asserts
        within = k % span
        if k < preamble and ((k < span and within in SHIFT_SYMBOLS) or within == span - 1):
            index = pre + 2 * np.arange(k - within, k + 1)
            block_sum = np.sum(known[:, k - within:k + 1] * values[:, index], axis=-1) * params.UNIT
            measured = error_shift(block_sum, within + 1)
            shift = np.where(lock_at < 0, measured, shift)
            shift_trace.append(shift.copy())
        if k < preamble and k % span == span - 1:
            index = pre + 2 * np.arange(k - span + 1, k + 1)
            block = known[:, k - span + 1:k + 1]
            energy = np.sum(np.abs(values[:, index]) ** 2, axis=-1)
            correlation = np.abs(np.sum(block * values[:, index], axis=-1)) ** 2
            newly = (lock_at < 0) & (correlation >= settings.timing_lock_thresh * span * energy)
            lock_at = np.where(newly, k, lock_at)

    # a burst produces interpolants up to its last symbol, and a cut ends it at the
    # next launch, whose own sample is the newest Farrow point of its last strobe
    produced = np.broadcast_to(np.arange(count) <= pre + 2 * (nsym - 1), (batch, count))
    if cut is not None:
        newest_sample = np.floor(position).astype(np.int64) + 2
        produced = produced & (newest_sample <= np.asarray(cut)[:, None])
    strobe_made = produced[:, pre:pre + 2 * nsym:2]
    last_symbol = np.where(np.any(strobe_made, axis=-1),
                           nsym - 1 - np.argmax(strobe_made[:, ::-1], axis=-1), -1)

    on_time = values[:, pre:pre + 2 * nsym:2]
    strobe = position[:, pre:pre + 2 * nsym:2]

    # arrival: the preamble strobes referred back to symbol 0 at the nominal
    # spacing of 2 samples, corrected by the data-aided estimate
    with np.errstate(divide="ignore", invalid="ignore"):
        offset = (np.real(np.conj(coherent) * slope_sum)
                  / np.maximum(np.abs(coherent) ** 2, 1e-30) / np.abs(kappa))
    mean_strobe = np.mean(strobe[:, :preamble] - params.SPS * np.arange(preamble), axis=-1)
    arrival = mean_strobe + offset
    tracked = nsym - 1 - preamble
    clock_at_end = ((strobe[:, -1] - strobe[:, preamble]) / tracked if tracked > 0
                    else np.full(batch, float(params.SPS)))

    # equalizer and carrier loop
    w = np.zeros((batch, taps), dtype=complex)
    oldest_centre = taps - 1 - centre
    w[:, oldest_centre] = 1.0
    dfe = np.zeros((batch, params.DFE_TAPS), dtype=complex)
    past = np.zeros((batch, params.DFE_TAPS), dtype=complex)
    theta = np.zeros(batch)
    freq = np.zeros(batch)
    lock_metric = np.full(batch, settings.carrier_lock_start)
    locked = np.zeros(batch, dtype=bool)
    lock_symbol = np.full(batch, preamble)
    training_end = np.full(batch, -1)
    seed_sector = np.zeros(batch, dtype=np.int64)
    centre_history = np.zeros((batch, preamble), dtype=complex)
    power = np.ones(batch)
    frozen = np.zeros(batch, dtype=bool)
    ever_frozen = np.zeros(batch, dtype=bool)
    state = np.full(batch, STATE_TIMING)
    reason = np.zeros(batch, dtype=np.int64)
    slips = np.zeros(batch, dtype=np.int64)
    previous_multiple = np.zeros(batch, dtype=np.int64)
    pilot_sum = np.zeros(batch, dtype=complex)
    pilot_count = 0
    ambiguity_sum = np.zeros(batch, dtype=complex)
    fine = np.zeros(batch)
    esn0 = (np.zeros(batch, dtype=np.int64),) * 3
    hold = np.zeros(batch, dtype=bool)
    lock_flag = np.zeros((batch, nsym), dtype=bool)
    metric_trace = np.zeros((batch, nsym))
    timed_out = np.zeros(batch, dtype=bool)
    data_count = int(np.sum(kinds == KIND_DATA))
    soft = np.zeros((batch, data_count), dtype=complex)
    decisions = np.zeros((batch, data_count), dtype=np.int64)
    smooth_power = 2.0 ** -settings.eq_power_shift
    smooth_lock = 2.0 ** -settings.carrier_lock_shift
    sector_step = np.pi / 4
    order = ORDER[frame.modulation]
    point_index = position_index(points)

    # the float model slices its own values on the same lines
    def slicer_rails(value, shift):
        if settings.fixed_point:
            return rails(value, shift)
        return np.real(value) * params.UNIT, np.imag(value) * params.UNIT

    sector_mode = SECTOR_SLICE[frame.modulation]
    slip_step = 2 * np.pi / order
    traces = {"theta": [], "power": [], "lock": [], "freq": [], "taps": [], "loop_phase": [],
              "detector": [], "centre": []} if trace else None

    if "taps" in ideal:
        w, dfe = ideal["taps"]

    data_index = 0
    for k in range(nsym):
        if "phase" in ideal:
            theta = ideal["phase"][:, k].copy()
        newest = pre + 2 * k + centre
        index = np.clip(newest - taps + 1 + np.arange(taps), 0, count - 1)
        x = values[:, index]
        # the last symbol leaves with zeros in place of the interpolants its burst did not produce
        if settings.zero_after_last:
            missing = (k == last_symbol)[:, None] & ~produced[:, index]
            x = np.where(missing, 0.0, x)
        rotation = np.exp(-1j * theta)
        r = np.sum(w * x, axis=-1)
        if settings.fixed_point:
            rotation = np.exp(-2j * np.pi * np.floor(theta / (2 * np.pi) * 65536 + 0.5) / 65536)
            r = to_sample(r)
        z = r * rotation - np.sum(dfe * past, axis=-1)
        if settings.fixed_point:
            z = to_sample(z)
        kind = kinds[k]
        if kind == KIND_DATA:
            word = saturate_word(z) if settings.fixed_point else z
            sliced = slice_position(*slicer_rails(word, 0), DATA_SLICE[frame.modulation])
            index = point_index[sliced]
            decision = points[index]
        else:
            decision = known[:, k]
        error = decision - z

        # in-band state
        if kind == KIND_PREAMBLE:
            timing_now = (state == STATE_TIMING) & (lock_at >= 0) & (lock_at <= k)
            state = np.where(timing_now, STATE_TRAINING, state)
        if k == settings.timing_lock_timeout:
            late = (state == STATE_TIMING) & (reason == 0)
            reason = np.where(late, REASON_TIMING, reason)
            timed_out = late

        # adaptation
        adapt = (state >= STATE_TRAINING) & ~frozen & ("taps" not in ideal)
        mu = settings.eq_mu_train if kind == KIND_PREAMBLE else settings.eq_mu_dd
        gain = np.where(adapt, mu, 0.0)
        update = (gain * error * np.conj(rotation))[:, None] * np.conj(x)
        if settings.pin_centre:
            update[:, oldest_centre] = update[:, oldest_centre].real
        w = w + update
        dfe = dfe - (settings.eq_mu_dfe_scale * gain * error)[:, None] * np.conj(past)
        if settings.fixed_point:
            w = to_tap(w)
            dfe = to_tap(dfe)
        past = np.concatenate([decision[:, None], past[:, :-1]], axis=-1)
        training = state >= STATE_TRAINING
        power = np.where(training, power + smooth_power * (np.abs(error) ** 2 - power), power)
        if kind != KIND_PREAMBLE:
            frozen = np.where(power > settings.eq_freeze_on, True,
                              np.where(power < settings.eq_freeze_off, False, frozen))
            ever_frozen |= frozen
        if kind == KIND_PREAMBLE:
            training_done = (state == STATE_TRAINING) & (power < settings.eq_train_thresh)
            training_end = np.where(training_done, k, training_end)
            state = np.where(training_done, STATE_TRACKING, state)

        # carrier loop, seeded with the sector of the first preamble symbol
        # the seed replaces the phase, and the first update still applies on top
        phase_error = np.imag(z * np.conj(decision))
        if traces is not None:
            traces["loop_phase"].append(theta.copy())
            traces["detector"].append(phase_error)
            traces["centre"].append(x[:, oldest_centre].copy())
        if k == 0:
            # the seed's slicer takes the one-symbol sum z a shifted right by one bit
            word = saturate_word(z) if settings.fixed_point else z
            sliced = slice_position(*slicer_rails(word * np.conj(decision), 1), SLICE_8PSK)
            sector = (sliced + 4) % 8 - 4
            seed_sector = sector % 8
            theta = sector * sector_step
        # the metric holds at most its start value, so a larger squared error counts as that value
        squared = np.minimum(phase_error ** 2, settings.carrier_lock_start)
        lock_metric = lock_metric + smooth_lock * (squared - lock_metric)
        kp = np.where(locked, settings.carrier_kp_trk, settings.carrier_kp_acq)
        ki = np.where(locked, settings.carrier_ki_trk, settings.carrier_ki_acq)
        freq = freq + ki * phase_error
        theta = theta + freq + kp * phase_error
        newly = ~locked & (lock_metric < settings.carrier_lock_thresh)
        if kind == KIND_PREAMBLE:
            lock_symbol = np.where(newly, k, lock_symbol)
        locked |= newly
        if kind == KIND_PREAMBLE:
            centre_history[:, k] = x[:, oldest_centre]
            if settings.ambiguity_span == "lock":
                ambiguity_sum += np.where(locked, z * np.conj(decision), 0.0)
            elif k >= (preamble // 2 if settings.ambiguity_span == "half" else 1):
                ambiguity_sum += z * np.conj(decision)

        # pilot blocks, in multiples of 2 pi / M
        if kind == KIND_PILOT:
            pilot_sum += z * np.conj(decision)
            pilot_count += 1
            if k + 1 == nsym or kinds[k + 1] != KIND_PILOT:
                # the block sum's top 16 of 18 bits
                sliced = slice_position(*slicer_rails(pilot_sum, 2), sector_mode)
                multiple = sliced // (8 // order)
                multiple = (multiple + order // 2) % order - order // 2
                slip = (multiple != 0) & ((multiple == previous_multiple) | (pilot_count >= 2))
                theta = theta + np.where(slip, multiple * slip_step, 0.0)
                slips += slip
                previous_multiple = np.where(slip, 0, multiple)
                pilot_sum = np.zeros(batch, dtype=complex)
                pilot_count = 0

        if kind == KIND_DATA:
            soft[:, data_index] = np.where(k <= last_symbol, z, 0.0)
            decisions[:, data_index] = index
            data_index += 1

        # end of the preamble: fine frequency and the handoff checks
        if k == preamble - 1:
            fine = fine_estimate(centre_history, known[:, :preamble], settings.fixed_point,
                                 settings.fine_segment)
            esn0 = esn0_class(centre_history, known[:, :preamble], settings.fine_segment)
            hold = esn0[2] >= params.hold_class(frame.modulation, preamble)
            if not settings.hold_rule:
                hold = np.ones(batch, dtype=bool)
            if settings.load_fine:
                freq = 2 * np.pi * fine
            if "freq" in ideal:
                freq = ideal["freq"].copy()
            ok = state == STATE_TRACKING
            reason = np.where((state == STATE_TIMING) & (reason == 0), REASON_TIMING, reason)
            reason = np.where((state == STATE_TRAINING) & (reason == 0), REASON_TRAINING,
                              reason)
            if settings.carrier_lock_rule == "end":
                lock_now = lock_metric < settings.carrier_lock_thresh
            elif settings.carrier_lock_rule == "none":
                lock_now = np.ones(batch, dtype=bool)
            else:
                lock_now = locked
            lock_fail = ok & ~lock_now
            reason = np.where(lock_fail & (reason == 0), REASON_CARRIER, reason)
            ok &= ~lock_fail
            # the limit is negative when G exceeds it, and then no burst passes
            limit = settings.capture_limit
            if settings.capture_guard:
                limit = limit - params.capture_guard(preamble, esn0[2])
            freq_fail = ok & (np.abs(coarse + fine) > limit)
            # a lock in the second half of the preamble follows a long pull-in, so the coarse
            # estimate must then lie within the limit as well
            if settings.late_lock_coarse:
                late_lock = 2 * (preamble - lock_symbol) < preamble
                freq_fail |= ok & late_lock & (np.abs(coarse) > settings.capture_limit)
            reason = np.where(freq_fail & (reason == 0), REASON_FREQUENCY, reason)
            ok &= ~freq_fail
            # the ambiguity sum's top 16 of 24 bits
            mode = sector_mode if settings.ambiguity_sector == "modulation" else SLICE_8PSK
            ambiguity = slice_position(*slicer_rails(ambiguity_sum, 8), mode)
            amb_fail = ok & (ambiguity != 0)
            reason = np.where(amb_fail & (reason == 0), REASON_AMBIGUITY, reason)
            state = np.where(reason == 0, STATE_PAYLOAD, state)

        lock_flag[:, k] = locked & (lock_metric < settings.carrier_lock_thresh)
        metric_trace[:, k] = lock_metric

        if traces is not None:
            traces["theta"].append(theta.copy())
            traces["power"].append(power.copy())
            traces["lock"].append(lock_metric.copy())
            traces["freq"].append(freq.copy())
            traces["taps"].append(np.concatenate([w[:, ::-1], dfe], axis=-1))

    # a found burst ends at its last strobe, a missed one where it failed, and one that ends
    # before its last preamble symbol has no class and reports no clock
    last = np.where(reason == 0, last_symbol,
                    np.where(timed_out, settings.timing_lock_timeout, preamble - 1))
    last = np.minimum(last, last_symbol)
    at_last = lock_flag[np.arange(batch), np.maximum(last, 0)]
    carrier_lock = at_last & hold & (last >= preamble - 1)
    # a burst that times out ends at the timeout symbol, and the loops run on past it only in the
    # model, so a lock or handoff after that symbol is never reached
    def reached(symbol):
        return np.where(timed_out & (symbol > settings.timing_lock_timeout), -1, symbol)
    timing_locked = reached(lock_at) >= 0
    result = Result(state, reason, arrival, fine, soft, decisions, slips,
                    timing_locked, carrier_lock, ever_frozen, clock_at_end)
    result.esn0 = esn0
    result.hold = hold
    result.last = last
    result.last_strobe = last_symbol
    result.lock_flag = lock_flag
    result.lock_metric = metric_trace
    result.centre = centre_history
    result.error_shifts = (np.stack(shift_trace, axis=1) if shift_trace
                           else np.zeros((batch, 0), dtype=np.int64))
    result.states = {"timing_lock": reached(np.where(lock_at < preamble, lock_at, -1)),
                     "training_end": reached(training_end),
                     "carrier_lock": reached(np.where(lock_symbol < preamble, lock_symbol, -1)),
                     "seed_sector": seed_sector}
    if trace:
        taps_trace = np.stack(traces.pop("taps"), axis=1)
        result.trace = {k: np.array(v).T for k, v in traces.items()}
        result.trace["taps"] = taps_trace
        result.trace.update(strobe=strobe, gardner=gardner, on_time=on_time, w=w, dfe=dfe,
                            position=position, values=values, lock_symbol=lock_symbol)
    return result
