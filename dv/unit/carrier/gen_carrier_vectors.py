#!/usr/bin/env python3
"""Record streams and expected outcomes for the carrier unit bench.

Every case is a burst after coarse derotation: the record carries the coarse
frequency, the samples carry a residual frequency and phase that the carrier
loop must find. Expected outcomes follow from the capture limit less the
guard of the preamble length and the preamble's Es/N0 class, the known residual
and the slip rule, and the clock flag from the class and Q_HOLD, never from the
design. The class is formed here from the stimulus' own centre samples. The
fine frequency must also equal the reference model's fixed-point estimate from
the same samples.
"""

import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "eq"))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))
import gen_eq_vectors as eqv  # noqa: E402
from cnrmodel import demod, params  # noqa: E402

CAPTURE_LIMIT = 737
# G and Q_HOLD of doc/interface.rst, from the reference model
CAPTURE_GUARD = params.CAPTURE_GUARD
HOLD_CLASS = {eqv.MOD_BPSK: params.HOLD_CLASS["bpsk"], eqv.MOD_QPSK: params.HOLD_CLASS["qpsk"],
              eqv.MOD_8PSK: params.HOLD_CLASS["8psk"]}
# class thresholds round(64 x 10^(i / 10)), i = 3 to 14, on rails shifted right by CLASS_SHIFT
CLASS_THRESHOLDS = (128, 161, 202, 255, 321, 404, 508, 640, 806, 1014, 1277, 1608)
CLASS_SHIFT = 6
SEGMENT = 8
TIMING_SYMBOLS = 8
GUARD_RESIDUAL = 13
# the bench's tolerance on the fine word against the residual
FINE_TOLERANCE = 16
# guard cases: preamble length, sign, seed, Es/N0 and margin to the limit at a low class, the same at a zero
# guard, and preamble length, sign, seed and frequency at class 12
LOW_CLASS_CASES = ((32, 1, 72, 6.0, 9), (40, -1, 58, 4.0, 9), (48, 1, 54, 3.0, 7), (56, -1, 46, 3.0, 5))
ZERO_GUARD_CASE = (64, -1, 43, 3.0, 8)
HIGH_CLASS_CASES = ((32, 1, 40, 680), (40, -1, 41, 712), (48, 1, 42, 728), (56, -1, 43, 730), (64, 1, 44, 727))
# class boundary and level cases
EDGE_INDEX = 7
EDGE_ESN0_DB = 10.0
EDGE_SEED = 79
LOUD_LEVEL = 2.75
LOUD_TARGET = 727
LOUD_SEED = 46
LOUD_MIDDLE_ESN0_DB = 10.0
LOUD_MIDDLE_SEED = 73
# low class from L = 64 on: preamble length and seed
NOISY_ESN0_DB = 3.0
NOISY_TARGET = 733
NOISY_CASES = ((64, 43), (128, 49))
LOW_CAPTURE_SEED = 72
ZERO_CLASS = 12
ZERO_ESN0_DB = 20.0
ZERO_SEED = 16
# clock flag cases: name, modulation, preamble length, Es/N0, seed and the threshold index of a placed class,
# and name, modulation, preamble length, Es/N0, seed and the expected flag
HOLD_EDGE_CASES = (("clock32", eqv.MOD_QPSK, 32, 14.0, 72, 11), ("clock48", eqv.MOD_QPSK, 48, 12.0, 54, 9))
HOLD_CASES = (("clock8psk32", eqv.MOD_8PSK, 32, 20.0, 43, 0), ("clockbpsk40", eqv.MOD_BPSK, 40, 3.0, 58, 0),
              ("clockbpsk48", eqv.MOD_BPSK, 48, 3.0, 54, 1), ("clock160", eqv.MOD_QPSK, 160, 3.0, 42, 0),
              ("clock168", eqv.MOD_QPSK, 168, 3.0, 42, 1))
PILOT_PATTERN = 0b0110
CARE, OFF_BY_ONE, IGNORE = 0, 1, 2


def expected_clock(burst, preamble):
    """The descriptor's clock flag. Every burst here passes the carrier lock test, which latches, and ends
    found or missed after it, so the flag is the class test alone."""
    return int(esn0_class(burst, preamble) >= hold_class(burst.mod, preamble))


def capture_limit(preamble, esn0_class, capture=CAPTURE_LIMIT):
    return capture - CAPTURE_GUARD.get(preamble, (0,) * (len(CLASS_THRESHOLDS) + 1))[esn0_class]


def hold_class(mod, preamble):
    return [hold for first, hold in HOLD_CLASS[mod] if preamble >= first][-1]


def class_sums(burst, preamble):
    """E from the centre samples that the equalizer passes on and C from the segment sums of x a, both in
    integers on rails shifted right by 6."""
    centre = burst.stream[eqv.LEAD:eqv.LEAD + 2 * preamble:2]
    rails = [(int(x.real), int(x.imag)) for x in centre]
    signs = [-1 if bit else 1 for bit in burst.known[:preamble]]
    energy = sum((re >> CLASS_SHIFT) ** 2 + (im >> CLASS_SHIFT) ** 2 for re, im in rails)
    coherent = 0
    for first in range(0, preamble, SEGMENT):
        span = range(first, first + SEGMENT)
        sum_re = sum(signs[k] * rails[k][0] for k in span)
        sum_im = sum(signs[k] * rails[k][1] for k in span)
        coherent += (sum_re >> CLASS_SHIFT) ** 2 + (sum_im >> CLASS_SHIFT) ** 2
    return energy, coherent


def esn0_class(burst, preamble):
    """The Es/N0 class q of the burst's preamble."""
    energy, coherent = class_sums(burst, preamble)
    signal = coherent - energy
    noise = 8 * energy - coherent
    return sum(1 for threshold in CLASS_THRESHOLDS if 64 * signal >= threshold * noise)


def scale(level):
    """Shaping of a burst's samples: the whole stream at level times the unit radius."""
    def shape(burst, preamble):
        burst.stream = eqv.quantize(burst.stream / eqv.UNIT * level)
    return shape


def place_class(index, above):
    """Shaping of a burst's samples that puts its class statistic next to threshold T = T_i, i = index + 3:
    64 s - T n in [0, 64 + T) when above, else in [-(64 + T), 0). Each centre sample of the preamble moves within its
    step of 2^6, so E stays, and the segment sums take values within their reach whose C gives that
    statistic."""
    threshold = CLASS_THRESHOLDS[index]
    step = 1 << CLASS_SHIFT

    def shape(burst, preamble):
        energy, coherent = class_sums(burst, preamble)

        # (64 + T) C - (64 + 8 T) E, smallest C at or above zero
        target = -(-(64 + 8 * threshold) * energy // (64 + threshold))
        target -= 0 if above else 1

        # reach of each rail of each segment sum with its samples kept in their steps
        signs = [-1 if bit else 1 for bit in burst.known[:preamble]]
        places = [eqv.LEAD + 2 * k for k in range(preamble)]
        rails = []
        for first in range(0, preamble, SEGMENT):
            span = range(first, first + SEGMENT)
            for part in (np.real, np.imag):
                bottoms = [int(part(burst.stream[places[k]])) // step * step for k in span]
                ends = [(signs[k] * b, signs[k] * (b + step - 1)) for k, b in zip(span, bottoms)]
                low = sum(min(end) for end in ends) >> CLASS_SHIFT
                high = sum(max(end) for end in ends) >> CLASS_SHIFT
                now = sum(signs[k] * int(part(burst.stream[places[k]])) for k in span) >> CLASS_SHIFT
                rails.append((span, part, sorted(range(low, high + 1), key=lambda v: abs(v - now))))

        # reachable C
        reach = {0: ()}
        for _, _, options in rails:
            following = {}
            for total, picks in reach.items():
                for value in options:
                    following.setdefault(total + value * value, picks + (value,))
            reach = following
        if target not in reach:
            raise SystemExit(f"no segment sums give C = {target} next to threshold {threshold}")

        # move the samples of each sum towards the middle of its new step
        stream = burst.stream.copy()
        for (span, part, _), value in zip(rails, reach[target]):
            need = step * value + step // 2 - sum(signs[k] * int(part(stream[places[k]])) for k in span)
            for k in span:
                old = int(part(stream[places[k]]))
                bottom = old // step * step
                new = min(max(old + signs[k] * need, bottom), bottom + step - 1)
                need -= signs[k] * (new - old)
                stream[places[k]] += (new - old) if part is np.real else 1j * (new - old)
        burst.stream = stream
        assert class_sums(burst, preamble) == (energy, target)
    return shape


def layout(rng, preamble, payload, mod, pilot_len, spacing):
    points = {eqv.MOD_BPSK: (0, 4), eqv.MOD_QPSK: (1, 3, 5, 7), eqv.MOD_8PSK: tuple(range(8))}[mod]
    kinds, known, truth = [], [], []
    bits = rng.integers(0, 2, preamble)
    for bit in bits:
        kinds.append(eqv.KIND_PREAMBLE)
        known.append(int(bit))
        truth.append(4 if bit else 0)
    for n in range(payload):
        kinds.append(eqv.KIND_DATA)
        known.append(0)
        truth.append(int(rng.choice(points)))
        if pilot_len and (n + 1) % spacing == 0 and n + 1 < payload:
            for i in range(pilot_len):
                bit = (PILOT_PATTERN >> i) & 1
                kinds.append(eqv.KIND_PILOT)
                known.append(bit)
                truth.append(4 if bit else 0)
    return kinds, known, truth


def make_burst(rng, symbols, kinds, known, mod, coarse, phase, esn0_db, qidx, timing_symbols=TIMING_SYMBOLS):
    noise_rms = np.sqrt(10 ** (-esn0_db / 10) / 2)
    stream = eqv.half_stream(symbols, 0.0, 0.25, noise_rms, rng, phase_steps=phase)
    states = [eqv.STATE_TIMING if k < timing_symbols else eqv.STATE_TRAINING for k in range(len(kinds))]
    return eqv.Burst(stream, kinds, known, mod, states, qidx=qidx, freq=coarse & 0xFFFF)


def shared_launch(out_dir, name, bursts, seed=13):
    """Two bursts in capture range, the second launched on the record that carries the last symbol and the
    end of the first. Both must end found, each with the clock flag of its own class, modulation and
    preamble length. Each burst is given as queue index, modulation, preamble length, coarse frequency,
    residual and Es/N0."""
    rng = np.random.default_rng(seed)
    made = []
    for qidx, mod, preamble, coarse, residual, esn0_db in bursts:
        kinds, known, truth = layout(rng, preamble, 64, mod, 0, 32)
        count = eqv.LEAD + 2 * len(truth)
        phase = 0.5 + 2 * np.pi * residual * (np.arange(count) - eqv.LEAD) / 2.0
        made.append((make_burst(rng, eqv.point(np.array(truth)), kinds, known, mod, coarse, phase, esn0_db,
                                qidx), preamble))
    (first, first_preamble), (second, second_preamble) = made
    rows = eqv.visits(first, idle_after=0, pre_end=first_preamble - 1)
    rows[-1].update(launch=1, qidx=second.qidx, mod=second.mod, payload=len(second.kinds), freq=second.freq,
                    state=eqv.STATE_TIMING)
    blank = dict.fromkeys(eqv.FIELDS.split(), 0)
    rows += [dict(blank, qidx=second.qidx, mod=second.mod, state=eqv.STATE_TIMING) for _ in range(2)]
    rows += eqv.visits(second, idle_before=0, pre_end=second_preamble - 1)[1:]
    eqv.write_rows(os.path.join(out_dir, f"{name}_stim.txt"), rows)
    with open(os.path.join(out_dir, f"{name}_exp.txt"), "w") as f:
        for burst, preamble in made:
            f.write(f"{burst.qidx} 1 {expected_clock(burst, preamble)} {model_fine(burst, preamble) & 0xFFFF:x} "
                    f"{len(burst.kinds)}\n")


def preamble_centres(burst, preamble):
    """The burst's preamble strobes, the centre samples that the equalizer passes on, and their known
    values, as one row each."""
    centre = burst.stream[eqv.LEAD:eqv.LEAD + 2 * preamble:2] / eqv.UNIT
    known = 1.0 - 2.0 * np.array(burst.known[:preamble])
    return centre[None, :], known[None, :]


def model_fine(burst, preamble):
    """The model's fixed-point fine frequency from the burst's preamble, in cycles per sample * 2^16."""
    estimate = demod.fine_estimate(*preamble_centres(burst, preamble), True)[0]
    return int(round(estimate * 65536 / 2))


def make_case(out_dir, name, mod, coarse, residual, esn0_db=20.0, preamble=64, payload=256, pilot_len=0,
              spacing=32, step_at=None, step=np.pi / 4, pilot_turn=None, seed=3, phase0=1.0, ambiguous=False,
              open_loop=False, timing_symbols=TIMING_SYMBOLS, capture=CAPTURE_LIMIT, decisions=True, shape=None):
    rng = np.random.default_rng(seed)
    kinds, known, truth = layout(rng, preamble, payload, mod, pilot_len, spacing)
    if step_at is not None:
        # the step falls eight symbols ahead of a pilot block, clear of the feed-forward span
        following = next(k for k in range(step_at, len(kinds)) if kinds[k] == eqv.KIND_PILOT)
        step_at = following - 8
    symbols = eqv.point(np.array(truth))
    count = eqv.LEAD + 2 * len(symbols)
    t = (np.arange(count) - eqv.LEAD) / 2.0
    phase = phase0 + 2 * np.pi * residual * t
    if step_at is not None:
        phase = phase + np.where(np.arange(count) >= eqv.LEAD + 2 * step_at - 1, step, 0.0)

    # the pilot blocks alone are turned, from the mid-point ahead of each pilot to its centre
    if pilot_turn is not None:
        for k in range(len(kinds)):
            if kinds[k] == eqv.KIND_PILOT:
                phase[eqv.LEAD + 2 * k - 1:eqv.LEAD + 2 * k + 1] += pilot_turn

    burst = make_burst(rng, symbols, kinds, known, mod, coarse, phase, esn0_db, qidx=3,
                       timing_symbols=timing_symbols)
    if shape is not None:
        shape(burst, preamble)
    rows = eqv.visits(burst, pre_end=preamble - 1)
    eqv.write_rows(os.path.join(out_dir, f"{name}_stim.txt"), rows)

    # expected outcome
    fine = residual / 2 * 65536
    limit = capture_limit(preamble, esn0_class(burst, preamble), capture)
    found = abs(coarse + fine) <= limit and not ambiguous
    classes = [IGNORE if kind == eqv.KIND_PREAMBLE else CARE for kind in kinds]
    if pilot_turn is not None:
        classes = [IGNORE if kind != eqv.KIND_DATA else CARE for kind in kinds]
    if open_loop or not decisions:
        classes = [IGNORE] * len(kinds)

    # a step is a slip when it rounds to a non-zero multiple of 2 pi / M
    order = {eqv.MOD_BPSK: 2, eqv.MOD_QPSK: 4, eqv.MOD_8PSK: 8}[mod]
    multiple = int(np.round(step / (2 * np.pi / order))) if step_at is not None else 0
    offset = multiple * 8 // order
    slips = 0
    if multiple != 0:
        slips = 1
        snap = None
        blocks = []
        k = step_at + 3
        while k < len(kinds):
            if kinds[k] == eqv.KIND_PILOT and kinds[k - 1] != eqv.KIND_PILOT:
                blocks.append(k)
            k += 1
        # averaged over two pilots, or confirmed by the second block
        snap = blocks[0] + 1 if pilot_len >= 2 else blocks[1]
        for k in range(step_at - 3, step_at + 3):
            classes[k] = IGNORE
        for k in range(step_at + 3, snap + 1):
            classes[k] = OFF_BY_ONE
        for k in range(snap + 1, min(snap + 3, len(kinds))):
            classes[k] = IGNORE
    with open(os.path.join(out_dir, f"{name}_exp.txt"), "w") as f:
        reason = 0 if found else (6 if ambiguous else 5)
        f.write(f"{int(found)} {reason} {int(round(fine)) & 0xFFFF:x} {slips} {len(kinds)} "
                f"{kinds.count(eqv.KIND_DATA)} {offset} {model_fine(burst, preamble) & 0xFFFF:x} "
                f"{expected_clock(burst, preamble)}\n")
        for k in range(len(kinds)):
            f.write(f"{kinds[k]} {truth[k]} {classes[k]}\n")
    return burst


def guard_case(out_dir, name, preamble, target, seed, esn0_db, shape=None, capture=CAPTURE_LIMIT, beyond=False):
    """A burst whose coarse plus residual frequency is target, and whose model estimate must fall on the same
    side of the limit as the truth. Decisions are checked at 20 dB and up. Both lie within CAPTURE unless
    beyond is set."""
    sign = 1 if target >= 0 else -1
    coarse = target - sign * GUARD_RESIDUAL
    burst = make_case(out_dir, name, eqv.MOD_QPSK, coarse, sign * GUARD_RESIDUAL / 32768, esn0_db=esn0_db,
                      preamble=preamble, payload=64, seed=seed, decisions=esn0_db >= 20, shape=shape,
                      capture=capture)
    limit = capture_limit(preamble, esn0_class(burst, preamble), capture)
    fine = model_fine(burst, preamble)
    estimate = coarse + fine
    assert abs(fine - sign * GUARD_RESIDUAL) <= FINE_TOLERANCE, f"{name}: fine word {fine}"
    if (abs(estimate) <= limit) != (abs(target) <= limit):
        raise SystemExit(f"{name}: the estimate {estimate} lies on the other side of {limit} from {target}")
    assert beyond or (abs(target) <= CAPTURE_LIMIT and abs(estimate) <= CAPTURE_LIMIT)
    return burst, estimate


def main():
    out_dir = sys.argv[1]
    os.makedirs(out_dir, exist_ok=True)
    shared_launch(out_dir, "shared", ((3, eqv.MOD_QPSK, 64, 200, 0.0005, 20.0),
                                      (4, eqv.MOD_QPSK, 64, -200, -0.0005, 20.0)))
    make_case(out_dir, "plus2", eqv.MOD_QPSK, 655, 0.001)
    make_case(out_dir, "minus2", eqv.MOD_8PSK, -655, -0.001, seed=4)
    make_case(out_dir, "over", eqv.MOD_QPSK, 819, 0.0005, seed=5)
    make_case(out_dir, "slip2", eqv.MOD_8PSK, 100, 0.0, pilot_len=2, spacing=32, step_at=64 + 100, seed=6)
    make_case(out_dir, "slip1", eqv.MOD_8PSK, 100, 0.0, pilot_len=1, spacing=16, step_at=64 + 100, seed=7)
    make_case(out_dir, "clean", eqv.MOD_8PSK, -300, 0.0003, esn0_db=18.0, payload=1024, pilot_len=1, spacing=16,
              seed=8)

    # QPSK: a 3 pi / 16 turn rounds to the 1/8-cycle sector at pi / 4 but to no multiple of pi / 2
    make_case(out_dir, "qturn1", eqv.MOD_QPSK, 100, 0.0, payload=512, pilot_len=1, spacing=16,
              pilot_turn=3 * np.pi / 16, seed=9)
    make_case(out_dir, "qturn2", eqv.MOD_QPSK, 100, 0.0, payload=512, pilot_len=2, spacing=32,
              pilot_turn=3 * np.pi / 16, seed=10)
    make_case(out_dir, "qslip2", eqv.MOD_QPSK, 100, 0.0, pilot_len=2, spacing=32, step_at=64 + 100,
              step=np.pi / 2, seed=11)
    make_case(out_dir, "qslip1", eqv.MOD_QPSK, 100, 0.0, pilot_len=1, spacing=16, step_at=64 + 100,
              step=np.pi / 2, seed=12)

    # open loop: the seed leaves about 15 degrees and the phase drifts 30 more over the preamble, so the
    # locked preamble sits about 30 degrees off, inside a QPSK sector but past an 8PSK sector edge
    drift = 30 / 360 / 63
    start = np.deg2rad(58)
    make_case(out_dir, "openq", eqv.MOD_QPSK, 100, drift, phase0=start, open_loop=True, seed=14)
    make_case(out_dir, "open8", eqv.MOD_8PSK, 100, drift, phase0=start, open_loop=True, ambiguous=True, seed=15)

    # timing lock on the last preamble symbol: a symbol leaves the equalizer on the record of the next one,
    # so the records are in the timing state up to the first data symbol's. TRAIN_THR and the freeze
    # thresholds are at their reset values (TRAIN_THR is 1). The error power starts at 1, and the last
    # preamble symbol's own error at 20 dB brings it below, so training ends there and the burst is found
    make_case(out_dir, "lastlock", eqv.MOD_QPSK, 200, 0.0005, timing_symbols=64, seed=16)

    # 32-symbol preambles whose slope sum lies within J = 4 units of a step of the fine word, above the step
    # in stepdown and below the next one in stepup, so that a bias of J in the running sums changes the word
    for name, seed, direction in (("stepdown", 159, -1), ("stepup", 438, 1)):
        burst = make_case(out_dir, name, eqv.MOD_QPSK, 100, 0.0004, preamble=32, payload=64, seed=seed)
        total = demod.fine_sum(*preamble_centres(burst, 32))[0]
        if demod.fine_word(total + direction * 4, 4) == demod.fine_word(total, 4):
            raise SystemExit(f"{name}: slope sum {total} is not next to a step of the fine word")

    # a low class: coarse plus residual just inside and just outside the limit of the preamble's own class.
    # Each margin is about half the amount by which the guard grew from 3.5 to 4 standard deviations, so the
    # outer case lies within CAPTURE and would pass the smaller guard. Each length runs at an Es/N0 whose class
    # has a guard. The class depends on the samples alone, which the coarse frequency does not change, so a
    # first pass finds it. The estimate spreads by 23 to 37 units RMS here, several times these margins, so the
    # seeds are ones whose estimate falls on the truth's side, and within the bench's 16 units of it
    for preamble, sign, seed, esn0_db, margin in LOW_CLASS_CASES:
        burst = make_case(out_dir, f"guard{preamble}in", eqv.MOD_QPSK, 0, sign * GUARD_RESIDUAL / 32768,
                          esn0_db=esn0_db, preamble=preamble, payload=64, seed=seed, decisions=False)
        esn0 = esn0_class(burst, preamble)
        limit = capture_limit(preamble, esn0)
        assert 0 < margin < CAPTURE_LIMIT - limit, f"guard{preamble}: class {esn0}, guard {CAPTURE_LIMIT - limit}"
        for side, offset in (("in", -margin), ("out", margin)):
            guard_case(out_dir, f"guard{preamble}{side}", preamble, sign * (limit + offset), seed, esn0_db)

    # the first length without a guard, where the limit is CAPTURE at every class, just beyond it. The case
    # just inside it is guard64noisy
    preamble, sign, seed, esn0_db, margin = ZERO_GUARD_CASE
    burst, _ = guard_case(out_dir, f"guard{preamble}out", preamble, sign * (CAPTURE_LIMIT + margin), seed, esn0_db,
                          beyond=True)
    assert esn0_class(burst, preamble) <= 1 and capture_limit(preamble, 0) == CAPTURE_LIMIT

    # 30 dB, class 12: beyond the limit of class 0 where the length has a guard, and within the limit of the
    # preamble's class, which is CAPTURE less 9 at L = 32 and CAPTURE from 40 on. The estimate's error is a
    # few units here
    for preamble, sign, seed, target in HIGH_CLASS_CASES:
        name = f"guard{preamble}high" if preamble < 64 else f"guard{preamble}in"
        burst, estimate = guard_case(out_dir, name, preamble, sign * target, seed, 30.0)
        esn0 = esn0_class(burst, preamble)
        if preamble in CAPTURE_GUARD and abs(estimate) <= capture_limit(preamble, 0):
            raise SystemExit(f"{name}: the estimate {estimate} lies within the limit of class 0")
        assert esn0 == len(CLASS_THRESHOLDS)

    # 10 dB at L = 32: the class statistic just below T_10 = 640 (class 7) and at or just above it (class 8),
    # with the estimate on the limit of class 8. The first is missed and the second found
    for name, above in (("guardedgeout", False), ("guardedgein", True)):
        shape = place_class(EDGE_INDEX, above)
        burst = make_case(out_dir, name, eqv.MOD_QPSK, 0, GUARD_RESIDUAL / 32768, esn0_db=EDGE_ESN0_DB, preamble=32,
                          payload=64, seed=EDGE_SEED, decisions=False, shape=shape)
        assert esn0_class(burst, 32) == EDGE_INDEX + int(above)
        estimate = capture_limit(32, EDGE_INDEX + 1)
        target = estimate - model_fine(burst, 32) + GUARD_RESIDUAL
        guard_case(out_dir, name, 32, target, EDGE_SEED, EDGE_ESN0_DB, shape=shape)
    assert capture_limit(32, EDGE_INDEX) < capture_limit(32, EDGE_INDEX + 1)

    # 3 dB at L = 48 with the samples at 2.75 times the unit radius, which takes n past 2^22 and into the top
    # chunk of the class compare, and a frequency beyond the limit of the preamble's class
    burst, _ = guard_case(out_dir, "guardloud", 48, LOUD_TARGET, LOUD_SEED, 3.0, shape=scale(LOUD_LEVEL))
    energy, coherent = class_sums(burst, 48)
    assert 8 * energy - coherent >= 1 << 22 and capture_limit(48, esn0_class(burst, 48)) < LOUD_TARGET

    # the same level at 10 dB and L = 32, a middle class, with the estimate midway between the limit of the
    # preamble's class and that of the class below (found) or above (missed)
    shape = scale(LOUD_LEVEL)
    burst = make_case(out_dir, "guardloudin", eqv.MOD_QPSK, 0, GUARD_RESIDUAL / 32768,
                      esn0_db=LOUD_MIDDLE_ESN0_DB, preamble=32, payload=64, seed=LOUD_MIDDLE_SEED, decisions=False,
                      shape=shape)
    esn0 = esn0_class(burst, 32)
    assert 4 <= esn0 < len(CLASS_THRESHOLDS)
    fine = model_fine(burst, 32)
    for name, lower in (("guardloudin", esn0 - 1), ("guardloudout", esn0)):
        below, above = capture_limit(32, lower), capture_limit(32, lower + 1)
        placed = (below + above + 1) // 2
        assert below < placed <= above
        _, estimate = guard_case(out_dir, name, 32, placed - fine + GUARD_RESIDUAL, LOUD_MIDDLE_SEED,
                                 LOUD_MIDDLE_ESN0_DB, shape=shape)
        assert estimate == placed

    # CAPTURE 0 (set by the bench) lies below the guard of the preamble's class, so a burst at the nominal
    # frequency is missed
    burst = make_case(out_dir, "guardlow", eqv.MOD_QPSK, 0, GUARD_RESIDUAL / 32768, esn0_db=6.0, preamble=32,
                      payload=64, seed=LOW_CAPTURE_SEED, decisions=False, capture=0)
    assert CAPTURE_GUARD[32][esn0_class(burst, 32)] > 0

    # no coarse frequency or residual and a fine word of 0 at L = 32 and class 12, whose guard is the
    # smallest of that length and not zero, with CAPTURE one below G (missed) and equal to it, a limit of 0
    # (found). The coarse word is kept at 0 so that the coarse test after a late lock passes at either CAPTURE
    guard = CAPTURE_GUARD[32][ZERO_CLASS]
    for name, capture in (("guardbelow", guard - 1), ("guardequal", guard)):
        burst = make_case(out_dir, name, eqv.MOD_QPSK, 0, 0.0, esn0_db=ZERO_ESN0_DB, preamble=32, payload=64,
                          seed=ZERO_SEED, decisions=False, capture=capture)
        assert model_fine(burst, 32) == 0 and esn0_class(burst, 32) == ZERO_CLASS
    assert guard > 0 and ZERO_CLASS == len(CLASS_THRESHOLDS)

    # 3 dB from L = 64 on, a class of 1 or less, and the estimate inside CAPTURE but outside it less the
    # guard of L = 56 at that class
    for preamble, seed in NOISY_CASES:
        burst, estimate = guard_case(out_dir, f"guard{preamble}noisy", preamble, NOISY_TARGET, seed, NOISY_ESN0_DB)
        esn0 = esn0_class(burst, preamble)
        if not (esn0 <= 1 and capture_limit(56, esn0) < estimate <= CAPTURE_LIMIT):
            raise SystemExit(f"guard{preamble}noisy: class {esn0}, estimate {estimate}")

    # the clock flag at Q_HOLD (at) and one class below it (below), with the class statistic placed next to
    # its threshold and the frequency well inside the limit. Both are found with the loop locked
    for name, mod, preamble, esn0_db, seed, index in HOLD_EDGE_CASES:
        assert hold_class(mod, preamble) == index + 1
        for side, above in (("below", False), ("at", True)):
            burst = make_case(out_dir, f"{name}{side}", mod, 0, GUARD_RESIDUAL / 32768, esn0_db=esn0_db,
                              preamble=preamble, payload=64, seed=seed, decisions=False,
                              shape=place_class(index, above))
            assert esn0_class(burst, preamble) == index + int(above)
            assert abs(model_fine(burst, preamble) - GUARD_RESIDUAL) <= FINE_TOLERANCE
        assert GUARD_RESIDUAL + FINE_TOLERANCE <= capture_limit(preamble, index)

    # Q_HOLD by modulation and length: 8PSK at L = 32 never holds, BPSK from 48 and QPSK from 168 hold at
    # every class, BPSK at 40 from class 6 and QPSK at 160 from class 4. Each is found, and the 3 dB cases lie
    # below class 2
    for name, mod, preamble, esn0_db, seed, clock in HOLD_CASES:
        burst = make_case(out_dir, name, mod, 0, GUARD_RESIDUAL / 32768, esn0_db=esn0_db, preamble=preamble,
                          payload=64, seed=seed, decisions=esn0_db >= 20)
        esn0 = esn0_class(burst, preamble)
        assert abs(model_fine(burst, preamble) - GUARD_RESIDUAL) <= FINE_TOLERANCE
        assert GUARD_RESIDUAL + FINE_TOLERANCE <= capture_limit(preamble, esn0)
        assert esn0_db >= 20 or esn0 < 2, f"{name}: class {esn0}"
        assert expected_clock(burst, preamble) == clock, f"{name}: Q_HOLD {hold_class(mod, preamble)}"

    # a launch on the end record of a burst of the other side of Q_HOLD, so the earlier flag must be
    # taken before the launch clears the class test, and from the earlier burst's modulation and length
    shared_launch(out_dir, "sharedhigh", ((3, eqv.MOD_QPSK, 64, 200, 0.0005, 20.0),
                                          (4, eqv.MOD_8PSK, 32, -200, -0.0005, 20.0)))
    shared_launch(out_dir, "sharedlow", ((3, eqv.MOD_8PSK, 32, 200, 0.0005, 20.0),
                                         (4, eqv.MOD_QPSK, 64, -200, -0.0005, 20.0)))


if __name__ == "__main__":
    main()
