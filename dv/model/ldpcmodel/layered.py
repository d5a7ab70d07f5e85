import numpy as np

COLUMNS = 24
LANES = 96
LLR_W = 5
APP_W = 8
MSG_W = 6
NORM_NUM = 15
NORM_SHIFT = 4
MAX_ITER_DEFAULT = 12

APP_MAX = (1 << (APP_W - 1)) - 1
MSG_MAX = (1 << (MSG_W - 1)) - 1
LLR_MAX = (1 << (LLR_W - 1)) - 1

DECODED = 0
FAILED = 1


def code_parts(code):
    """(layers, Z, mb) of a code of the table (codes.Code), or of a tuple in that form, with
    layers a list of (column, shift) lists in processing order."""
    if isinstance(code, tuple):
        return code
    layers = [[] for _ in range(code.layers)]
    for edge in code.edges:
        layers[edge.layer].append((edge.column, edge.shift))
    return layers, code.lift, code.layers


def run_size(z):
    """Codewords that one run holds at lifting size z."""
    return LANES // z


def _gather_index(layers, z, groups):
    """Flat index into a (COLUMNS, groups z) APP array of every edge and lane, one array
    per layer. Lane g z + i of edge (c, s) reads bit (i + s) mod z of codeword g."""
    lanes = groups * z
    lane = np.arange(lanes)
    base = (lane // z) * z
    offset = lane % z
    index = []
    for layer in layers:
        rows = [column * lanes + base + (offset + shift) % z for column, shift in layer]
        index.append(np.array(rows, dtype=np.intp))
    return index


def _layer(app, message, index, active):
    """One layer on every frame: app (COLUMNS lanes, F), message (d, lanes, F), frames last
    so that a gather copies whole rows. Returns the failed-check and changed-decision flags
    per (lane, frame)."""
    read = app[index]
    q = read - message
    np.clip(q, -APP_MAX, APP_MAX, out=q)
    magnitude = np.abs(q)
    negative = q < 0

    # two smallest magnitudes and the sign product. The edge that holds the smallest takes the
    # second smallest; where two edges tie at the smallest, both values are equal, so it does
    # not matter which of them is the first.
    min1 = magnitude[0].copy()
    min2 = np.full_like(min1, APP_MAX + 1)
    for edge in range(1, len(magnitude)):
        np.minimum(min2, np.maximum(min1, magnitude[edge]), out=min2)
        np.minimum(min1, magnitude[edge], out=min1)
    parity = np.bitwise_xor.reduce(negative, axis=0)

    chosen = np.where(magnitude == min1, min2, min1)
    new_magnitude = np.minimum((NORM_NUM * chosen) >> NORM_SHIFT, MSG_MAX)
    new_message = np.where(negative ^ parity, -new_magnitude, new_magnitude).astype(message.dtype)
    written = q + new_message
    np.clip(written, -APP_MAX, APP_MAX, out=written)

    read_sign = read < 0
    failed = np.bitwise_xor.reduce(read_sign, axis=0)
    changed = ((written < 0) != read_sign).any(axis=0)
    if active is None:
        app[index] = written
        message[...] = new_message
    else:
        app[index] = np.where(active, written, read)
        message[...] = np.where(active, new_message, message)
    return failed, changed


def decode(code, llr, max_iter, final_app=False):
    """Decode F codewords of one code independently, llr (F, N) integer channel LLRs.
    A codeword leaves the working set when it stops, which freezes it.
    Returns (info bits (F, K) uint8, iterations (F,), outcome (F,)), and the final APP
    values (F, N) after them with final_app."""
    layers, z, mb = code_parts(code)
    llr = np.asarray(llr)
    frames = llr.shape[0]
    n = COLUMNS * z
    k = (COLUMNS - mb) * z
    if llr.shape[1] != n:
        raise ValueError(f"expected {n} LLRs a codeword, got {llr.shape[1]}")

    index = _gather_index(layers, z, 1)
    app = np.ascontiguousarray(np.clip(llr, -LLR_MAX, LLR_MAX).astype(np.int16).T)
    messages = [np.zeros((len(layer), z, frames), dtype=np.int16) for layer in layers]
    live = np.arange(frames)
    final = np.empty((n, frames), dtype=np.int16)
    iterations = np.full(frames, max_iter, dtype=np.int64)
    outcome = np.full(frames, FAILED, dtype=np.int64)

    for iteration in range(1, max_iter + 1):
        failed = np.zeros(len(live), dtype=bool)
        changed = np.zeros(len(live), dtype=bool)
        for layer_index, message in zip(index, messages):
            layer_failed, layer_changed = _layer(app, message, layer_index, None)
            failed |= layer_failed.any(axis=0)
            changed |= layer_changed.any(axis=0)

        stop = ~failed & ~changed
        outcome[live[stop]] = DECODED
        iterations[live[stop]] = iteration
        if iteration == max_iter:
            stop[:] = True
        if not stop.any():
            continue
        final[:, live[stop]] = app[:, stop]
        keep = ~stop
        live = live[keep]
        if len(live) == 0:
            break
        app = np.ascontiguousarray(app[:, keep])
        messages = [np.ascontiguousarray(message[:, :, keep]) for message in messages]

    final = final.T
    bits = (final[:, :k] < 0).astype(np.uint8)
    if final_app:
        return bits, iterations, outcome, final
    return bits, iterations, outcome


class RunResult:
    def __init__(self, bits, iterations, outcome, trace, app):
        self.bits = bits
        self.app = app
        self.iterations = iterations
        self.outcome = outcome
        self.trace = trace


def decode_run(code, llrs, max_iter, trace=False):
    """Decode one engine run: up to LANES / Z codewords of one code side by side in lanes,
    codeword g in lanes g Z .. g Z + Z - 1. A codeword that stops is frozen by masking its
    lanes while the others go on. With trace, the APP array (COLUMNS, G Z) after every
    iteration is kept."""
    layers, z, mb = code_parts(code)
    llrs = [np.asarray(word) for word in llrs]
    groups = len(llrs)
    if not 1 <= groups <= run_size(z):
        raise ValueError(f"a run at Z = {z} holds 1 to {run_size(z)} codewords, got {groups}")
    lanes = groups * z
    k = (COLUMNS - mb) * z

    # codeword g, bit c z + i sits at column c, lane g z + i
    app = np.empty((COLUMNS, lanes), dtype=np.int16)
    for group, word in enumerate(llrs):
        app[:, group * z:(group + 1) * z] = np.clip(word, -LLR_MAX, LLR_MAX).reshape(COLUMNS, z)
    app = app.reshape(COLUMNS * lanes, 1)

    index = _gather_index(layers, z, groups)
    messages = [np.zeros((len(layer), lanes, 1), dtype=np.int16) for layer in layers]
    running = np.ones(groups, dtype=bool)
    iterations = np.full(groups, max_iter, dtype=np.int64)
    outcome = np.full(groups, FAILED, dtype=np.int64)
    history = []

    for iteration in range(1, max_iter + 1):
        active = np.repeat(running, z)[:, None]
        failed = np.zeros(groups, dtype=bool)
        changed = np.zeros(groups, dtype=bool)
        for layer_index, message in zip(index, messages):
            layer_failed, layer_changed = _layer(app, message, layer_index, active)
            failed |= layer_failed.reshape(groups, z).any(axis=1)
            changed |= layer_changed.reshape(groups, z).any(axis=1)
        if trace:
            history.append(app.reshape(COLUMNS, lanes).copy())

        stop = running & ~failed & ~changed
        outcome[stop] = DECODED
        iterations[stop] = iteration
        running &= ~stop
        if not running.any():
            break

    grid = app.reshape(COLUMNS, lanes)
    bits = []
    final = []
    for group in range(groups):
        word = grid[:, group * z:(group + 1) * z].reshape(-1)
        bits.append((word[:k] < 0).astype(np.uint8))
        final.append(word.copy())
    return RunResult(bits, iterations, outcome, history, final)
