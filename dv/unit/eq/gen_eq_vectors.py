#!/usr/bin/env python3
"""Record streams and expected results for the equalizer unit bench.

The expected symbols come from a floating-point LMS of the same algorithm,
written here from the equalizer description, or from the worked example of
"Symbol Timing, Carrier Recovery & Inter-Symbol Interference", section
"Worked ISI cancellation".
"""

import math
import os
import sys

import numpy as np

UNIT = 4096
KIND_PREAMBLE, KIND_PILOT, KIND_DATA = 0, 1, 2
STATE_IDLE, STATE_TIMING, STATE_TRAINING = 0, 1, 2
MOD_BPSK, MOD_QPSK, MOD_8PSK = 0, 1, 2
CENTRE = 2
LEAD = 6

FIELDS = ("count i0 q0 i1 q1 sym sel kind known pre_end last state launch abort qidx mod payload "
          "freq gap end end_qidx outcome reason tlock")


def point(position):
    return np.exp(1j * np.pi * position / 4)


def slice_position(z, mod):
    if mod == MOD_BPSK:
        return 4 if z.real < 0 else 0
    if mod == MOD_QPSK:
        if z.real >= 0:
            return 1 if z.imag >= 0 else 7
        return 3 if z.imag >= 0 else 5
    return int(np.round(np.angle(z) / (np.pi / 4))) % 8


def raised_cosine(t, alpha):
    t = np.asarray(t, dtype=float)
    out = np.sinc(t)
    denom = 1.0 - (2.0 * alpha * t) ** 2
    edge = np.abs(denom) < 1e-9
    safe = np.where(edge, 1.0, denom)
    out = out * np.cos(np.pi * alpha * t) / safe
    return np.where(edge, np.pi / 4 * np.sinc(1.0 / (2.0 * alpha)), out)


def half_stream(symbols, echo, alpha, noise_rms, rng, phase_steps=None):
    """T/2 samples of the received signal, on-time sample of symbol k at LEAD + 2k."""
    count = LEAD + 2 * len(symbols)
    t = (np.arange(count) - LEAD) / 2.0
    wave = np.zeros(count, dtype=complex)
    echoes = np.broadcast_to(echo, len(symbols))
    for k, a in enumerate(symbols):
        wave += a * raised_cosine(t - k, alpha)
        if echoes[k]:
            wave += echoes[k] * a * raised_cosine(t - k - 0.5, alpha)
    if noise_rms:
        wave += noise_rms * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
    if phase_steps is not None:
        wave *= np.exp(1j * phase_steps)
    return quantize(wave)


def quantize(wave):
    i = np.clip(np.round(wave.real * UNIT), -32768, 32767).astype(int)
    q = np.clip(np.round(wave.imag * UNIT), -32768, 32767).astype(int)
    return i + 1j * q


class Burst:
    def __init__(self, stream, kinds, known, mod, states, qidx=1, freq=0):
        self.stream = stream          # quantized T/2 samples, unit 4096
        self.kinds = kinds
        self.known = known            # 1 means -1
        self.mod = mod
        self.states = states          # timing state of the record of each strobe
        self.qidx = qidx
        self.freq = freq


def visits(burst, idle_before=2, idle_after=4, pre_end=None):
    """One interpolant per visit, strobe every second one, end with the last strobe."""
    rows = []
    blank = dict.fromkeys(FIELDS.split(), 0)
    for _ in range(idle_before):
        rows.append(dict(blank))
    row = dict(blank)
    row.update(launch=1, qidx=burst.qidx, mod=burst.mod, payload=len(burst.kinds), freq=burst.freq,
               state=STATE_TIMING)
    rows.append(row)
    nsym = len(burst.kinds)
    for m, x in enumerate(burst.stream):
        row = dict(blank)
        row.update(count=1, i0=int(x.real) & 0xFFFF, q0=int(x.imag) & 0xFFFF, qidx=burst.qidx, mod=burst.mod)
        k = (m - LEAD) // 2
        strobe = m >= LEAD and (m - LEAD) % 2 == 0
        row["state"] = burst.states[max(k, 0)] if k < nsym else STATE_IDLE
        if strobe:
            row.update(sym=1, kind=burst.kinds[k], known=burst.known[k],
                       pre_end=int(pre_end is not None and k == pre_end), last=int(k == nsym - 1))
            if k == nsym - 1:
                row.update(end=1, end_qidx=burst.qidx, outcome=0, tlock=1)
        rows.append(row)
        if strobe and k == nsym - 1:
            break
    for _ in range(idle_after):
        rows.append(dict(blank))
    return rows


def write_rows(path, rows):
    with open(path, "w") as f:
        for row in rows:
            f.write(" ".join(f"{row[name]:x}" for name in FIELDS.split()) + "\n")


def model(burst, taps, rot, mu_train, mu_dd, thr, hi, lo, dfe_init=(0.0, 0.0)):
    """Floating-point LMS of the equalizer, one entry per symbol."""
    x = burst.stream / UNIT
    nsym = len(burst.kinds)
    last_sample = LEAD + 2 * (nsym - 1)
    w = np.zeros(taps, dtype=complex)
    w[CENTRE] = 1.0
    b = np.array(dfe_init, dtype=complex)
    past = [0j, 0j]
    power, frozen, ever, trained = 1.0, False, False, False
    out = []
    for k in range(nsym):
        on = LEAD + 2 * k
        window = np.zeros(taps, dtype=complex)
        for j in range(taps):
            idx = on + CENTRE - j
            if 0 <= idx <= last_sample:
                window[j] = x[idx]
        # the last symbol leaves with the end, after the burst state is idle
        state = burst.states[k + 1] if k + 1 < nsym else STATE_IDLE
        y = np.dot(w, window)
        z = y * rot - (b[0] * past[0] + b[1] * past[1])
        kind = burst.kinds[k]
        if kind == KIND_DATA:
            position = slice_position(z, burst.mod)
        else:
            position = 4 if burst.known[k] else 0
        ref = point(position)
        e = ref - z
        locked = state >= STATE_TRAINING
        payload = kind != KIND_PREAMBLE
        lms = locked and (not payload or not frozen)
        if locked:
            power = power + (abs(e) ** 2 - power) / 16.0
        if lms:
            mu = 2.0 ** -(mu_dd if payload else mu_train)
            centre = w[CENTRE].imag
            w = w + mu * e * np.conj(rot) * np.conj(window)
            w[CENTRE] = w[CENTRE].real + 1j * centre
            b = b - 2 * mu * e * np.conj(np.array(past))
        if locked and payload:
            frozen = power >= lo if frozen else power > hi
        ever = ever or frozen
        if locked and state == STATE_TRAINING and not payload and power < thr:
            trained = True
        past = [ref, past[0]]
        out.append(dict(z=z, y=y, position=position, frozen=frozen, power=power, centre=window[CENTRE]))
    return out, w, b


def write_expected(path, burst, out, truth):
    with open(path, "w") as f:
        for k, entry in enumerate(out):
            z = entry["z"]
            f.write(f"{int(round(z.real * UNIT)) & 0xFFFFFFFF:x} {int(round(z.imag * UNIT)) & 0xFFFFFFFF:x} "
                    f"{entry['position']:x} {truth[k]:x} {int(entry['frozen']):x} "
                    f"{int(round(entry['y'].real * UNIT)) & 0xFFFFFFFF:x} {burst.kinds[k]:x} "
                    f"{int(round(entry['centre'].real * UNIT)) & 0xFFFFFFFF:x} "
                    f"{int(round(entry['centre'].imag * UNIT)) & 0xFFFFFFFF:x}\n")


def postcursor(out_dir):
    """Symbol-rate channel y[k] = a[k] + 0.45 a[k-1] with the feedback tap at 0.45."""
    a = np.array([1.0, -1.0, -1.0, 1.0])
    y = a + 0.45 * np.concatenate(([0.0], a[:-1]))
    stream = np.zeros(LEAD + 2 * len(a), dtype=complex)
    stream[LEAD::2] = y
    burst = Burst(quantize(stream), [KIND_DATA] * 4, [0] * 4, MOD_BPSK, [STATE_TIMING] * 4)
    write_rows(os.path.join(out_dir, "postcursor_stim.txt"), visits(burst))
    # the document's table, and z = a when the decisions are right
    with open(os.path.join(out_dir, "postcursor_exp.txt"), "w") as f:
        for k in range(4):
            f.write(f"{y[k]:+.2f} {a[k]:+.2f}\n")


def echo_burst(rng, preamble, payload, mod, noise_rms, noise_span=None, noisy_rms=0.0):
    points = {MOD_BPSK: 2, MOD_QPSK: 4, MOD_8PSK: 8}[mod]
    known = rng.integers(0, 2, preamble)
    symbols = list(1.0 - 2.0 * known)
    truth = [4 if bit else 0 for bit in known]
    for _ in range(payload):
        index = rng.integers(0, points)
        if mod == MOD_BPSK:
            position = 4 * index
        elif mod == MOD_QPSK:
            position = 2 * index + 1
        else:
            position = index
        symbols.append(point(position))
        truth.append(position)
    symbols = np.array(symbols)
    kinds = [KIND_PREAMBLE] * preamble + [KIND_DATA] * payload
    states = [STATE_TRAINING] * len(kinds)
    return symbols, kinds, list(known) + [0] * payload, states, truth


def lms_case(out_dir, name, taps, rot_angle, noise_rms, noisy=None, seed=1):
    rng = np.random.default_rng(seed)
    symbols, kinds, known, states, truth = echo_burst(rng, 64, 512, MOD_QPSK, noise_rms)
    stream = half_stream(symbols, 10 ** (-12 / 20), 0.25, noise_rms, rng)
    if noisy is not None:
        start, stop, rms = noisy
        extra = rms * (rng.standard_normal(len(stream)) + 1j * rng.standard_normal(len(stream)))
        extra[: LEAD + 2 * start] = 0
        extra[LEAD + 2 * stop:] = 0
        stream = stream + quantize(extra)
    stream = quantize(stream / UNIT * np.exp(1j * rot_angle))
    burst = Burst(stream, kinds, known, MOD_QPSK, states)
    cos_q = int(round(UNIT * math.cos(rot_angle)))
    sin_q = int(round(UNIT * math.sin(rot_angle)))
    rot = (cos_q - 1j * sin_q) / UNIT
    out, _, _ = model(burst, taps, rot, 5, 7, 0.35, 0.45, 0.30)
    write_rows(os.path.join(out_dir, f"{name}_stim.txt"), visits(burst))
    write_expected(os.path.join(out_dir, f"{name}_exp.txt"), burst, out, truth)
    with open(os.path.join(out_dir, f"{name}_rot.txt"), "w") as f:
        f.write(f"{cos_q & 0xFFFF:x} {sin_q & 0xFFFF:x}\n")
    return out


def pilot_case(out_dir, taps, seed=4):
    """Pilot blocks of 2 after every 6 data symbols, and an echo that changes sign after the preamble.

    Pilots are adapted on with their known values as the reference and the decision-directed step."""
    rng = np.random.default_rng(seed)
    preamble, blocks, spacing, pilot_len = 64, 60, 6, 2
    known = list(rng.integers(0, 2, preamble))
    truth = [4 if bit else 0 for bit in known]
    kinds = [KIND_PREAMBLE] * preamble
    for block in range(blocks):
        for _ in range(spacing):
            known.append(0)
            truth.append(int(2 * rng.integers(0, 4) + 1))
            kinds.append(KIND_DATA)
        if block < blocks - 1:
            for _ in range(pilot_len):
                bit = int(rng.integers(0, 2))
                known.append(bit)
                truth.append(4 if bit else 0)
                kinds.append(KIND_PILOT)
    symbols = point(np.array(truth))
    echo = np.where(np.arange(len(symbols)) < preamble, 1.0, -1.0) * 10 ** (-10 / 20)
    stream = half_stream(symbols, echo, 0.25, 0.01, rng)
    burst = Burst(stream, kinds, known, MOD_QPSK, [STATE_TRAINING] * len(kinds))
    out, _, _ = model(burst, taps, 1.0, 5, 7, 0.35, 0.45, 0.30)
    write_rows(os.path.join(out_dir, "pilots_stim.txt"), visits(burst))
    write_expected(os.path.join(out_dir, "pilots_exp.txt"), burst, out, truth)
    with open(os.path.join(out_dir, "pilots_rot.txt"), "w") as f:
        f.write(f"{UNIT:x} 0\n")


def back_to_back(out_dir, taps, seed=3):
    """Burst 2 launched on the record that carries the last symbol and the end of burst 1.

    The timing unit sends no interpolant on the two visits after a launch, so burst 2's stream
    starts on the third. Each burst is expected as if it ran alone."""
    rng = np.random.default_rng(seed)
    bursts = []
    for qidx, (preamble, payload) in ((1, (32, 48)), (2, (32, 40))):
        symbols, kinds, known, states, truth = echo_burst(rng, preamble, payload, MOD_QPSK, 0.01)
        stream = half_stream(symbols, 10 ** (-12 / 20), 0.25, 0.01, rng)
        bursts.append((Burst(stream, kinds, known, MOD_QPSK, states, qidx=qidx), truth))
    first, second = bursts[0][0], bursts[1][0]
    rows = visits(first, idle_after=0)
    rows[-1].update(launch=1, qidx=second.qidx, mod=second.mod, payload=len(second.kinds),
                    state=STATE_TIMING)
    blank = dict.fromkeys(FIELDS.split(), 0)
    later = visits(second, idle_before=0)
    rows += [dict(blank, qidx=second.qidx, mod=second.mod, state=STATE_TIMING) for _ in range(2)]
    rows += later[1:]
    write_rows(os.path.join(out_dir, "back_to_back_stim.txt"), rows)
    with open(os.path.join(out_dir, "back_to_back_exp.txt"), "w") as f:
        for burst, truth in bursts:
            out, _, _ = model(burst, taps, 1.0, 5, 7, 0.35, 0.45, 0.30)
            for k, entry in enumerate(out):
                z = entry["z"]
                f.write(f"{burst.qidx:x} {int(k == len(out) - 1):x} {int(round(z.real * UNIT)) & 0xFFFFFFFF:x} "
                        f"{int(round(z.imag * UNIT)) & 0xFFFFFFFF:x} {entry['position']:x}\n")


def main():
    out_dir = sys.argv[1]
    taps = int(sys.argv[2]) if len(sys.argv) > 2 else 8
    os.makedirs(out_dir, exist_ok=True)
    postcursor(out_dir)
    lms_case(out_dir, "lms", taps, 0.3, 0.01)
    out = lms_case(out_dir, "freeze", taps, -0.7, 0.01, noisy=(200, 320, 1.0), seed=2)
    back_to_back(out_dir, taps)
    pilot_case(out_dir, taps)
    frozen = [entry["frozen"] for entry in out]
    if not any(frozen) or frozen[-1]:
        raise SystemExit("freeze case does not freeze and recover in the model")


if __name__ == "__main__":
    main()
