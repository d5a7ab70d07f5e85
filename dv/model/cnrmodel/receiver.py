from dataclasses import dataclass, replace

import numpy as np

from . import acquisition, demod, frontend, generator, params

REASONS = {
    0: "none", 1: "no_peak", 2: "timing", 3: "training", 4: "carrier", 5: "frequency",
    6: "ambiguity", 7: "overlap", 8: "field", 9: "too_close", 10: "order",
    11: "carrier_range", 12: "late", 13: "flush", 14: "realign", 15: "disabled",
}
REASON_NO_PEAK = 1

OUTCOME_FOUND = 0
OUTCOME_MISSED = 1
OUTCOME_ABORTED = 2


def front_end(x, alpha, acq_shift=params.ACQ_SHIFT, restarts=()):
    """DC blocker and matched filter. Returns the float output on the input scale
    and the acquisition history. Both start afresh at each sample index in
    restarts, as after a reset of the block."""
    edges = [0] + sorted(r for r in restarts if 0 < r < x.shape[-1]) + [x.shape[-1]]
    y = np.concatenate([frontend.matched_filter(frontend.dc_block(x[..., low:high]), alpha)
                        for low, high in zip(edges, edges[1:])], axis=-1)
    hist = frontend.history(frontend.mf_word(y), acq_shift)
    return y, hist


def gain_word(amplitude):
    """Q4.12 derotator gain that brings an input-scale amplitude to UNIT on the
    sample words."""
    radius = np.maximum(amplitude * frontend.mf_word_scale(), 1e-9)
    word = np.floor(params.UNIT / radius * (1 << params.GAIN_FRAC) + 0.5)
    return np.clip(word, 1, (1 << 16) - 1)


def history_scale(acq_shift=params.ACQ_SHIFT):
    """Input-scale amplitude of one history LSB."""
    return 2.0 ** acq_shift / frontend.mf_word_scale()


@dataclass
class WindowResult:
    outcome: np.ndarray
    reason: np.ndarray
    search: acquisition.Search
    arrival: np.ndarray          # carrier samples, at the matched-filter input
    freq: np.ndarray             # coarse + fine, cycles per sample
    detail: demod.Result = None
    launch: np.ndarray = None
    launch_sample: np.ndarray = None   # the launch sample as derotated and scaled for this burst


def receive(y, hist, first, count, frame, settings, acq_shift=params.ACQ_SHIFT,
            trace=False, ideal=None, cut=None, search=None):
    """Search windows and demodulate what is found, for a batch of carrier streams.

    y and hist are (B, n). Candidates are the matched-filter output samples
    first .. first + count - 1 of each row (first may be an array). cut, where
    given, is (launch, sample) of the next burst on each row's carrier: its
    launch sample index in y and that sample as the next burst's derotator gives
    it. The burst then ends at that launch. search, where given, is the result of an
    earlier call on the same y and hist, and the window search is skipped.
    """
    batch = y.shape[0]
    first = np.broadcast_to(np.asarray(first), (batch,))
    preamble_bits = ((1.0 - frame.known[:, :frame.preamble].real) / 2.0).round()

    if search is not None:
        searches = [search]
    elif np.all(first == first[0]) and np.all(preamble_bits == preamble_bits[0]):
        searches = [acquisition.search(hist, preamble_bits[0], int(first[0]), count,
                                       settings.alpha,
                                       halfway_candidates=settings.halfway_candidates)]
    else:
        searches = [acquisition.search(hist[row:row + 1], preamble_bits[row], int(first[row]),
                                       count, settings.alpha,
                                       halfway_candidates=settings.halfway_candidates)
                    for row in range(batch)]
    search = acquisition.Search(*[np.concatenate([getattr(s, f) for s in searches])
                                  for f in acquisition.Search.__dataclass_fields__])

    launch = search.peak - params.LAUNCH_LEAD
    launch = np.where(search.found, launch, first)
    if not np.any(search.found):
        reason = np.full(batch, REASON_NO_PEAK)
        return WindowResult(np.full(batch, OUTCOME_MISSED), reason, search,
                            np.full(batch, np.nan), np.full(batch, np.nan), None, launch)
    needed = frame.symbols * params.SPS + 8 * params.SPS + 2 * params.LAUNCH_LEAD
    rows = np.arange(batch)[:, None]
    index = np.clip(launch[:, None] + np.arange(needed)[None, :], 0, y.shape[1] - 1)
    segment = y[rows, index]

    gain = gain_word(search.amplitude * history_scale(acq_shift))
    n = np.arange(needed)
    cycles = 1 << params.PHASE_W
    phase = (np.floor(search.freq * cycles + 0.5)[:, None] * n) % cycles
    derotate = np.exp(-2j * np.pi * phase / cycles)
    scale = frontend.mf_word_scale() * gain / (1 << params.GAIN_FRAC) / params.UNIT
    if settings.fixed_point:
        segment = frontend.mf_word(segment) / frontend.mf_word_scale()
    segment = segment * derotate * scale[:, None]
    if settings.fixed_point:
        segment = demod.to_sample(segment)
    launch_sample = segment[:, 0].copy()

    # the derotator turns the next launch's own sample for the next burst
    offset = None
    if cut is not None:
        offset = np.asarray(cut[0]) - launch
        inside = (offset >= 0) & (offset < needed)
        segment[inside, offset[inside]] = np.asarray(cut[1])[inside]

    start = params.LAUNCH_LEAD + search.frac
    coarse = search.freq * params.SPS
    truth = None if ideal is None else ideal(launch, np.floor(search.freq * cycles + 0.5) / cycles)
    result = demod.demodulate(segment, start, frame, settings, coarse=coarse, trace=trace,
                              ideal=truth, cut=offset)

    reason = np.where(search.found, result.reason, REASON_NO_PEAK)
    outcome = np.where(reason == 0, OUTCOME_FOUND, OUTCOME_MISSED)
    arrival = launch + result.arrival - params.MF_DELAY
    freq = search.freq + result.fine_freq / params.SPS
    return WindowResult(outcome, reason, search, arrival, freq, result, launch, launch_sample)


def default_noise(esn0_db, amplitude=200.0, ceiling=64.0):
    """Noise per rail (input LSBs) that puts the constellation near amplitude."""
    return min(ceiling, amplitude / np.sqrt(2.0 * 10.0 ** (esn0_db / 10.0)))


@dataclass
class Batch:
    """A batch of single-burst streams for the measurement scripts."""
    specs: list
    truths: list
    x: np.ndarray
    first: np.ndarray            # first candidate, MF output samples
    count: int
    frame: demod.Frame


def make_batch(template, count, rng, noise_rms=None, freq_range=0.0, ppm_range=0.0,
               echo_db=None, random_phase=True, window=16, carrier=5, esn0_db=None,
               with_burst=True, fixed_freq=None, phase_jump=None):
    """count streams, one burst each, with offsets drawn uniformly. carrier, one for every
    burst or one per burst, selects the preamble."""
    if noise_rms is None:
        noise_rms = default_noise(template.esn0_db if esn0_db is None else esn0_db)
    carriers = np.broadcast_to(np.asarray(carrier, dtype=np.int64), (count,))
    tables = {c: generator.preamble_table(c) for c in set(carriers.tolist())}
    specs, truths, streams = [], [], []
    window_samples = params.SPS * window
    lead = 64 + window_samples
    duration = generator.burst_duration(replace(template, ppm=ppm_range))
    length = int(lead + duration + window_samples + 96)
    firsts = []
    for row in range(count):
        arrival = lead + rng.uniform(0.0, 1.0) + rng.integers(-window // 2, window // 2)
        spec = replace(
            template,
            carrier=int(carriers[row]),
            esn0_db=template.esn0_db if esn0_db is None else esn0_db,
            freq=rng.uniform(-freq_range, freq_range) if fixed_freq is None else fixed_freq,
            ppm=rng.uniform(-ppm_range, ppm_range),
            phase=rng.uniform(-np.pi, np.pi) if random_phase else 0.0,
            echo_db=echo_db,
            echo_phase=rng.uniform(-np.pi, np.pi),
            arrival=arrival,
            seed=int(rng.integers(1 << 31)),
            phase_jump=phase_jump,
        )
        wave, truth = generator.burst_signal(spec, tables[spec.carrier], noise_rms, length,
                                             np.random.default_rng(spec.seed))
        if not with_burst:
            wave[:] = 0.0
        wave = wave + generator.noise(length, noise_rms, rng)
        i, q = generator.quantize_input(wave)
        streams.append(i + 1j * q)
        specs.append(spec)
        truths.append(truth)
        window_first = lead - window_samples // 2
        firsts.append(window_first + params.MF_DELAY)
    layout = truths[0].layout
    known = np.zeros((count, len(layout.kinds)), dtype=complex)
    for row, truth in enumerate(truths):
        mask = truth.layout.kinds != generator.KIND_DATA
        known[row, mask] = truth.layout.symbols[mask]
    frame = demod.Frame(template.modulation, layout.kinds, known, template.preamble,
                        template.pilot_len)
    return Batch(specs, truths, np.array(streams), np.array(firsts), window_samples, frame)


def run_batch(batch, settings, acq_shift=params.ACQ_SHIFT, trace=False, ideal=None):
    y, hist = front_end(batch.x, settings.alpha, acq_shift)
    return receive(y, hist, batch.first, batch.count, batch.frame, settings, acq_shift,
                   trace=trace, ideal=ideal)


def symbol_errors(batch, result):
    """Data symbol errors per burst against the transmitted indices."""
    errors = []
    for row, truth in enumerate(batch.truths):
        sent = truth.layout.data_index
        errors.append(int(np.sum(result.detail.decisions[row] != sent)))
    return np.array(errors)
