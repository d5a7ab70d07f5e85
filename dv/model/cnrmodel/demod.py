import functools
from dataclasses import dataclass, field

import numpy as np

from . import params
from .generator import KIND_DATA, KIND_PILOT, KIND_PREAMBLE, ORDER, constellation
from .interp import LAGRANGE_OFFSET, differentiator, lagrange, lagrange_derivative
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
    use_clock_estimate: bool = True
    timing_kp_acq: float = params.TIMING_KP_ACQ
    timing_ki_acq: float = params.TIMING_KI_ACQ
    timing_kp_trk: float = params.TIMING_KP_TRK
    timing_ki_trk: float = params.TIMING_KI_TRK
    timing_acq_symbols: int = params.TIMING_ACQ_SYMBOLS
    timing_lock_thresh: float = params.TIMING_LOCK_THRESH
    timing_lock_timeout: int = params.TIMING_LOCK_TIMEOUT
    ff_taps: int = params.FF_TAPS
    ff_centre: int = None
    eq_mu_train: float = params.EQ_MU_TRAIN
    eq_mu_dd: float = params.EQ_MU_DD
    eq_mu_dd_fast: float = params.EQ_MU_DD_FAST
    eq_dd_fast_symbols: int = params.EQ_DD_FAST_SYMBOLS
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
    carrier_lock_thresh: float = params.CARRIER_LOCK_THRESH
    carrier_lock_min: int = params.CARRIER_LOCK_MIN
    capture_limit: float = params.CAPTURE_LIMIT
    pin_centre: bool = True
    timing_jump: bool = True
    load_fine: bool = True
    fixed_point: bool = False
    clock_min_symbols: int = params.CLOCK_MIN_SYMBOLS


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
    carrier_lock: np.ndarray
    frozen: np.ndarray
    clock: np.ndarray          # samples per symbol at the end of the burst
    trace: dict = field(default_factory=dict)


REASON_TIMING = 2
REASON_TRAINING = 3
REASON_CARRIER = 4
REASON_FREQUENCY = 5
REASON_AMBIGUITY = 6


TAP_FRAC = 14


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
        weights, first = differentiator(mu, settings.alpha)
    samples = _gather(y, base + first, weights.shape[-1])
    return np.sum(weights * samples, axis=-1)


ESTIMATOR_LAGS = 8


@functools.lru_cache(maxsize=None)
def curvature_table(alpha, method):
    """g(n): slope of the derivative estimate against strobe offset for a pulse
    n symbols away, n = 0..ESTIMATOR_LAGS, averaged over the fraction mu."""
    times, response = composite_pulse(alpha, resolution=256, span=20)
    shape = lambda t: np.interp(t, times, response, left=0.0, right=0.0)
    mus = (np.arange(32) + 0.5) / 32
    if method == "lagrange":
        weights, first = lagrange_derivative(mus), LAGRANGE_OFFSET
    else:
        weights, first = differentiator(mus, alpha)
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
    table = curvature_table(alpha, method)
    symbols = np.asarray(symbols, dtype=float)
    length = symbols.shape[-1]
    gain = np.full(symbols.shape[:-1], table[0])
    for lag in range(1, ESTIMATOR_LAGS + 1):
        autocorrelation = np.sum(symbols[..., :-lag] * symbols[..., lag:], axis=-1)
        gain = gain + 2.0 * table[lag] * autocorrelation / length
    return gain


def demodulate(y, start, frame, settings, coarse=None, trace=False):
    """Replay-lane demodulation of a batch.

    y is (B, n): matched-filter output from the launch sample on, derotated by the
    coarse frequency and scaled to unit radius. start (B,) is the first strobe
    (symbol 0) in samples after the launch sample. coarse (B,) is the coarse
    frequency already removed, in cycles per symbol, for the capture-range check.
    """
    batch = y.shape[0]
    if coarse is None:
        coarse = np.zeros(batch)
    nsym = frame.symbols
    preamble = frame.preamble
    kinds = frame.kinds
    order = ORDER[frame.modulation]
    points = constellation(frame.modulation)

    # timing: strobes held on the acquisition's grid over the preamble, which
    # feeds the arrival estimator, then the Gardner loop from the first payload
    # symbol on, started from the estimator's correction
    lead = 2
    span = nsym + lead + 2
    on_time = np.zeros((batch, span), dtype=complex)
    mid = np.zeros((batch, span), dtype=complex)
    strobe = np.zeros((batch, span))
    gardner = np.zeros((batch, span)) if trace else None
    known = frame.known
    ref = known[:, :preamble]
    kappa = settings.kappa
    if kappa is None:
        kappa = estimator_gain(ref.real, settings.alpha, settings.derivative)

    tau = start - lead * params.SPS
    acc = np.zeros(batch)
    corr = np.zeros(batch)
    a = np.zeros(batch, dtype=complex)
    b = np.zeros(batch, dtype=complex)
    offset = np.zeros(batch)
    lock_at = np.full(batch, -1)
    for j in range(span):
        k = j - lead
        interval = params.SPS + acc + corr
        if j > 0:
            mid_t = tau + 0.5 * interval
            tau = tau + interval
            mid[:, j] = interpolate(y, mid_t)
            if settings.fixed_point:
                mid[:, j] = to_sample(mid[:, j])
        on_time[:, j] = interpolate(y, tau)
        if settings.fixed_point:
            on_time[:, j] = to_sample(on_time[:, j])
        strobe[:, j] = tau
        corr = np.zeros(batch)
        if 0 <= k < preamble:
            a += known[:, k] * on_time[:, j]
            slope = derivative(y, tau, settings)
            if settings.fixed_point:
                slope = to_sample(slope)
            b += known[:, k] * slope
        if k == preamble - 1:
            offset = np.real(b * np.conj(a)) / np.maximum(np.abs(a) ** 2, 1e-30) / kappa
            if settings.timing_jump:
                corr = -offset
        if preamble <= k < nsym:
            error = np.real(np.conj(mid[:, j]) * (on_time[:, j - 1] - on_time[:, j]))
            if gardner is not None:
                gardner[:, j] = error
            if k < preamble + settings.timing_acq_symbols:
                kp, ki = settings.timing_kp_acq, settings.timing_ki_acq
            else:
                kp, ki = settings.timing_kp_trk, settings.timing_ki_trk
            corr = corr + kp * error
            acc = acc + ki * error
        if params.SEGMENT - 1 <= k < preamble:
            window = slice(j - params.SEGMENT + 1, j + 1)
            block = known[:, k - params.SEGMENT + 1:k + 1]
            coherent = np.abs(np.sum(block * on_time[:, window], axis=-1)) ** 2
            total = np.sum(np.abs(on_time[:, window]) ** 2, axis=-1)
            newly = (lock_at < 0) & (coherent >= settings.timing_lock_thresh
                                     * params.SEGMENT * total)
            lock_at = np.where(newly, k, lock_at)

    # arrival, corrected by the loop's mean symbol period over the payload once
    # that is long enough to beat the nominal period
    pre = slice(lead, lead + preamble)
    tracked = nsym - 1 - preamble
    if settings.use_clock_estimate and tracked >= settings.clock_min_symbols:
        period = (strobe[:, lead + nsym - 1] - strobe[:, lead + preamble]) / tracked
    else:
        period = np.full(batch, float(params.SPS))
    clock_at_end = period
    arrival = np.mean(strobe[:, pre], axis=-1) - offset - 0.5 * (preamble - 1) * period

    # fine frequency, linear regression of the preamble phase
    u = ref * on_time[:, pre]
    centred = np.arange(preamble) - 0.5 * (preamble - 1)
    num = np.sum(centred * np.imag(u * np.conj(a)[:, None]), axis=-1)
    fine = preamble * num / (2 * np.pi * np.maximum(np.abs(a) ** 2, 1e-30)
                             * np.sum(centred ** 2))

    # equalizer and carrier loop
    taps = settings.ff_taps
    centre = taps // 2 if settings.ff_centre is None else settings.ff_centre
    w = np.zeros((batch, taps), dtype=complex)
    w[:, centre] = 1.0
    dfe = np.zeros((batch, params.DFE_TAPS), dtype=complex)
    past = np.zeros((batch, params.DFE_TAPS), dtype=complex)
    theta = np.zeros(batch)
    omega = np.zeros(batch)
    lock_metric = np.zeros(batch)
    power = np.ones(batch)
    frozen = np.zeros(batch, dtype=bool)
    ever_frozen = np.zeros(batch, dtype=bool)
    carrier_locked = np.zeros(batch, dtype=bool)
    lock_lost = np.zeros(batch, dtype=bool)
    state = np.full(batch, STATE_TIMING)
    reason = np.zeros(batch, dtype=np.int64)
    slips = np.zeros(batch, dtype=np.int64)
    pending = np.zeros(batch, dtype=np.int64)
    pilot_sum = np.zeros(batch, dtype=complex)
    ambiguity_sum = np.zeros(batch, dtype=complex)
    data_count = int(np.sum(kinds == KIND_DATA))
    soft = np.zeros((batch, data_count), dtype=complex)
    decisions = np.zeros((batch, data_count), dtype=np.int64)
    mu_dfe = settings.eq_mu_dfe_scale
    smooth_power = 2.0 ** -settings.eq_power_shift
    smooth_lock = 2.0 ** -settings.carrier_lock_shift
    step = 2 * np.pi / order
    traces = {"theta": [], "power": [], "lock": []} if trace else None

    data_index = 0
    for k in range(nsym):
        x = on_time_half(on_time, mid, lead, k, taps, centre)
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
            index = np.argmin(np.abs(z[:, None] - points[None, :]), axis=-1)
            decision = points[index]
        else:
            decision = known[:, k]
        error = decision - z

        # in-band state
        if kind == KIND_PREAMBLE:
            timing_now = (state == STATE_TIMING) & (lock_at >= 0) & (lock_at < k)
            state = np.where(timing_now, STATE_TRAINING, state)
            if k == settings.timing_lock_timeout:
                late = (state == STATE_TIMING) & (reason == 0)
                reason = np.where(late, REASON_TIMING, reason)

        # adaptation
        adapt = (state >= STATE_TRAINING) & ~frozen
        if kind == KIND_PREAMBLE:
            mu = settings.eq_mu_train
        elif k < preamble + settings.eq_dd_fast_symbols:
            mu = settings.eq_mu_dd_fast
        else:
            mu = settings.eq_mu_dd
        gain = np.where(adapt, mu, 0.0)
        update = (gain * error * np.conj(rotation))[:, None] * np.conj(x)
        if settings.pin_centre:
            update[:, centre] = update[:, centre].real
        w = w + update
        dfe = dfe - (mu_dfe * gain * error)[:, None] * np.conj(past)
        if settings.fixed_point:
            w = to_tap(w)
            dfe = to_tap(dfe)
        past = np.concatenate([decision[:, None], past[:, :-1]], axis=-1)
        power = power + smooth_power * (np.abs(error) ** 2 - power)
        if kind == KIND_DATA:
            frozen = np.where(power > settings.eq_freeze_on, True,
                              np.where(power < settings.eq_freeze_off, False, frozen))
            ever_frozen |= frozen

        if kind == KIND_PREAMBLE:
            training_done = (state == STATE_TRAINING) & (power < settings.eq_train_thresh)
            state = np.where(training_done, STATE_TRACKING, state)

        # carrier loop
        phase_error = np.imag(z * np.conj(decision))
        lock_metric = lock_metric + smooth_lock * (np.real(z * np.conj(decision)) - lock_metric)
        locked_now = (lock_metric > settings.carrier_lock_thresh) & (k >= settings.carrier_lock_min)
        carrier_locked |= locked_now
        if kind == KIND_DATA:
            lock_lost |= ~locked_now
        kp = np.where(carrier_locked, settings.carrier_kp_trk, settings.carrier_kp_acq)
        ki = np.where(carrier_locked, settings.carrier_ki_trk, settings.carrier_ki_acq)
        theta = theta + omega + kp * phase_error
        omega = omega + ki * phase_error

        if kind == KIND_PREAMBLE and k >= preamble // 2:
            ambiguity_sum += z * np.conj(decision)

        # pilots
        if kind == KIND_PILOT:
            pilot_sum += z * np.conj(decision)
            if k + 1 == nsym or kinds[k + 1] != KIND_PILOT:
                steps = np.round(np.angle(pilot_sum) / step).astype(np.int64)
                steps = (steps + order // 2) % order - order // 2
                confirmed = (steps != 0) & (steps == pending)
                pending = np.where(confirmed, 0, steps)
                theta = theta + np.where(confirmed, steps * step, 0.0)
                slips += confirmed
                pilot_sum = np.zeros(batch, dtype=complex)

        if kind == KIND_DATA:
            soft[:, data_index] = z
            decisions[:, data_index] = index
            data_index += 1

        # end-of-preamble checks
        if k == preamble - 1:
            if settings.load_fine:
                omega = 2 * np.pi * fine
            ok = state == STATE_TRACKING
            reason = np.where((state == STATE_TIMING) & (reason == 0), REASON_TIMING, reason)
            reason = np.where((state == STATE_TRAINING) & (reason == 0), REASON_TRAINING,
                              reason)
            lock_fail = ok & ~locked_now
            reason = np.where(lock_fail & (reason == 0), REASON_CARRIER, reason)
            ok &= ~lock_fail
            freq_fail = ok & (np.abs(coarse + fine) > settings.capture_limit)
            reason = np.where(freq_fail & (reason == 0), REASON_FREQUENCY, reason)
            ok &= ~freq_fail
            amb_fail = ok & (np.abs(np.angle(ambiguity_sum)) >= np.pi / order)
            reason = np.where(amb_fail & (reason == 0), REASON_AMBIGUITY, reason)
            state = np.where(reason == 0, STATE_PAYLOAD, state)

        if traces is not None:
            traces["theta"].append(theta.copy())
            traces["power"].append(power.copy())
            traces["lock"].append(lock_metric.copy())

    result = Result(state, reason, arrival, fine, soft, decisions, slips,
                    lock_at >= 0, carrier_locked & ~lock_lost, ever_frozen, clock_at_end)
    if trace:
        result.trace = {k: np.array(v).T for k, v in traces.items()}
        result.trace.update(strobe=strobe, gardner=gardner, on_time=on_time, w=w, dfe=dfe)
    return result


def on_time_half(on_time, mid, lead, k, taps, centre):
    """Feed-forward input of symbol k: half-symbol interpolants at offsets
    -centre .. taps - 1 - centre around its strobe, oldest first."""
    values = []
    for i in range(taps):
        offset = i - centre
        j = k + lead
        if offset % 2 == 0:
            values.append(on_time[:, j + offset // 2])
        else:
            values.append(mid[:, j + (offset + 1) // 2])
    return np.stack(values, axis=-1)
