from dataclasses import dataclass

import numpy as np

from . import params
from .pulses import raised_cosine, rrc

ORDER = {"bpsk": 2, "qpsk": 4, "8psk": 8}

KIND_PREAMBLE = 0
KIND_PILOT = 1
KIND_DATA = 2


def constellation(modulation):
    """Points indexed by the Gray-coded bit pattern."""
    if modulation == "bpsk":
        return np.array([1.0, -1.0], dtype=complex)
    if modulation == "qpsk":
        bits = np.arange(4)
        return ((1 - 2 * (bits & 1)) + 1j * (1 - 2 * (bits >> 1))) / np.sqrt(2.0)
    if modulation == "8psk":
        points = np.empty(8, dtype=complex)
        for position in range(8):
            points[position ^ (position >> 1)] = np.exp(1j * np.pi * position / 4)
        return points
    raise ValueError(modulation)


# slope of the arrival estimator against the lag-n autocorrelation, n = 1..4,
# relative to the lag-0 term (raised cosine, roll-off 0.20 to 0.35)
_TIMING_WEIGHTS = (-0.62, 0.17, -0.08, 0.04)


def preamble_score(symbols):
    """(largest aperiodic sidelobe over the 32, 64 and 128 prefixes, smallest
    relative timing information over the same prefixes)."""
    sidelobe, timing = 0.0, np.inf
    for prefix in (32, 64, 128):
        if prefix > len(symbols):
            continue
        seq = symbols[:prefix]
        corr = np.correlate(seq, seq, mode="full")[prefix:]
        sidelobe = max(sidelobe, np.max(np.abs(corr[1:])) / prefix)
        gain = 1.0 + 2.0 * np.dot(_TIMING_WEIGHTS, corr[:4]) / prefix
        timing = min(timing, gain)
    return sidelobe, timing


def preamble_table(carrier, length=params.MAX_PREAMBLE, candidates=256):
    """Per-carrier BPSK preamble bits (1 means -1).

    Among a fixed set of random candidates whose sidelobes stay within 0.25 of
    the peak for every prefix of 32, 64 and 128 symbols, the one with the most
    timing information is kept. Negative lag-1 autocorrelation raises the
    arrival estimator's gain against its noise.
    """
    rng = np.random.default_rng(0x5EED0000 + carrier)
    best, best_key = None, None
    for _ in range(candidates):
        bits = rng.integers(0, 2, length)
        sidelobe, timing = preamble_score(1.0 - 2.0 * bits)
        key = (sidelobe <= 0.25, timing)
        if best_key is None or key > best_key:
            best, best_key = bits, key
    return best.astype(np.int64)


def pilot_symbols(pattern, length):
    return np.array([-1.0 if (pattern >> i) & 1 else 1.0 for i in range(length)])


@dataclass
class BurstLayout:
    symbols: np.ndarray
    kinds: np.ndarray
    data_index: np.ndarray       # constellation index of every data symbol, in order


def burst_layout(preamble_bits, modulation, payload, pilot_len, pilot_spacing,
                 pilot_pattern, rng):
    points = constellation(modulation)
    data_index = rng.integers(0, len(points), payload)
    preamble = 1.0 - 2.0 * np.asarray(preamble_bits, dtype=float)
    pilots = pilot_symbols(pilot_pattern, pilot_len)

    symbols = [preamble.astype(complex)]
    kinds = [np.full(len(preamble), KIND_PREAMBLE)]
    position = 0
    while position < payload:
        block = data_index[position:position + (pilot_spacing if pilot_len else payload)]
        symbols.append(points[block])
        kinds.append(np.full(len(block), KIND_DATA))
        position += len(block)
        if pilot_len and position < payload:
            symbols.append(pilots.astype(complex))
            kinds.append(np.full(pilot_len, KIND_PILOT))
    return BurstLayout(np.concatenate(symbols), np.concatenate(kinds), data_index)


def pulse_train(symbols, start, period, alpha, length, span=16):
    """Sum of RRC pulses a_k g(n - start - k period) on samples n = 0..length-1."""
    out = np.zeros(length, dtype=complex)
    if len(symbols) == 0:
        return out
    centres = start + np.arange(len(symbols)) * period
    offsets = np.arange(-int(span * period) - 2, int(span * period) + 3)
    index = np.floor(centres).astype(np.int64)[:, None] + offsets[None, :]
    keep = (index >= 0) & (index < length)
    t = (index - centres[:, None]) / period
    values = symbols[:, None] * rrc(t, alpha) / np.sqrt(period)
    np.add.at(out, index[keep], values[keep])
    return out


@dataclass
class BurstSpec:
    carrier: int = 0
    modulation: str = "qpsk"
    preamble: int = 64
    payload: int = 256
    pilot_len: int = 0
    pilot_spacing: int = 16
    pilot_pattern: int = 0
    esn0_db: float = 20.0
    freq: float = 0.0             # fraction of the nominal symbol rate
    phase: float = 0.0            # carrier phase at the arrival instant, rad
    ppm: float = 0.0              # symbol period is 2 (1 + ppm 1e-6) samples
    echo_db: float = None         # half-symbol echo power relative to the direct path
    echo_phase: float = 0.0
    arrival: float = 0.0          # symbol 0 pulse centre, carrier samples
    window: int = 16              # search window, symbols
    window_start: int = None      # first candidate, carrier samples
    phase_jump: tuple = None      # (symbol index, radians), carrier phase step
    rolloff: float = 0.25
    tag: int = 0
    seed: int = 0


@dataclass
class BurstTruth:
    spec: BurstSpec
    layout: BurstLayout
    amplitude: float              # constellation radius on the input scale
    period: float                 # samples per symbol
    freq_cps: float               # cycles per sample
    arrival: float                # carrier samples
    arrival_frame: float = None   # on the frame counter


def burst_signal(spec, preamble_bits, noise_rms, length, rng=None):
    """Noise-free signal of one burst on a carrier's sample grid, with its truth."""
    if rng is None:
        rng = np.random.default_rng(spec.seed)
    layout = burst_layout(preamble_bits[:spec.preamble], spec.modulation, spec.payload,
                          spec.pilot_len, spec.pilot_spacing, spec.pilot_pattern, rng)
    n0 = 2.0 * noise_rms ** 2
    amplitude = np.sqrt(10.0 ** (spec.esn0_db / 10.0) * n0)
    period = params.SPS * (1.0 + spec.ppm * 1e-6)
    freq_cps = spec.freq / params.SPS

    wave = pulse_train(layout.symbols, spec.arrival, period, spec.rolloff, length)
    if spec.echo_db is not None:
        # Es counts the echo: the two paths are scaled to unit energy together
        echo = 10.0 ** (spec.echo_db / 20.0) * np.exp(1j * spec.echo_phase)
        overlap = float(raised_cosine(np.array([0.5]), spec.rolloff)[0])
        wave += echo * pulse_train(layout.symbols, spec.arrival + period / 2, period,
                                   spec.rolloff, length)
        wave /= np.sqrt(1.0 + abs(echo) ** 2 + 2.0 * echo.real * overlap)
    n = np.arange(length)
    wave *= amplitude * np.exp(1j * (2 * np.pi * freq_cps * (n - spec.arrival) + spec.phase))
    if spec.phase_jump is not None:
        symbol, step = spec.phase_jump
        wave[n >= spec.arrival + symbol * period] *= np.exp(1j * step)
    truth = BurstTruth(spec, layout, amplitude, period, freq_cps, spec.arrival)
    return wave, truth


def noise(length, noise_rms, rng):
    return noise_rms * (rng.standard_normal(length) + 1j * rng.standard_normal(length))


def quantize_input(wave):
    limit = 1 << (params.IN_W - 1)
    i = np.clip(np.round(wave.real), -limit, limit - 1).astype(np.int64)
    q = np.clip(np.round(wave.imag), -limit, limit - 1).astype(np.int64)
    return i, q


def burst_duration(spec):
    pilots = 0
    if spec.pilot_len:
        pilots = ((spec.payload - 1) // spec.pilot_spacing) * spec.pilot_len
    return (spec.preamble + spec.payload + pilots) * params.SPS * (1.0 + spec.ppm * 1e-6)
