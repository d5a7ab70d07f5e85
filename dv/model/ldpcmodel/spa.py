"""Floating-point sum-product decoder, flooding schedule, over a batch of frames."""

import functools

import numpy as np
from scipy import sparse

MAX_ITERATIONS = 50
# single precision by default, for speed; tanh(x / 2) rounds to 1 from about x = 17, so check
# messages are clipped to 15
MESSAGE_LIMIT = 15.0
# stands in for the missing edges of a short row, which then pass tanh = 1
PAD_LLR = 40.0


class Layout:
    """Edge positions of a code as a (rows, row width, Z) array, rows padded to the widest."""

    def __init__(self, code):
        lift = code.lift
        self.rows = code.layers
        self.width = max(len(columns) for columns in code.layer_columns)
        self.lift = lift
        self.n = code.n
        self.positions = self.rows * self.width * lift
        lanes = np.arange(lift)
        bit_of_position = np.full((self.rows, self.width, lift), code.n, dtype=np.intp)
        present = np.zeros((self.rows, self.width, 1, 1), dtype=bool)
        slot = [0] * self.rows
        for edge in code.edges:
            k = slot[edge.layer]
            slot[edge.layer] += 1
            bit_of_position[edge.layer, k] = edge.column * lift + (lanes + edge.shift) % lift
            present[edge.layer, k] = True
        self.bit_of_position = bit_of_position.reshape(-1)
        self.present = present

        # sums every bit's incoming messages, the last position always holds zero
        flat = self.bit_of_position
        real = np.flatnonzero(flat < code.n)
        self.gather = sparse.csr_matrix(
            (np.ones(real.size), (flat[real], real)), shape=(code.n, self.positions + 1))


@functools.lru_cache(maxsize=None)
def layout(code):
    return Layout(code)


def _syndrome_clear(hard, grid):
    """True per frame when the hard decisions (N, frames) satisfy every check."""
    frames = hard.shape[1]
    padded = np.concatenate([hard, np.zeros((1, frames), dtype=hard.dtype)])
    parity = padded[grid.bit_of_position].reshape(grid.rows, grid.width, grid.lift, frames)
    return ~np.bitwise_xor.reduce(parity, axis=1).any(axis=(0, 1))


def _check_update(v2c, grid, dtype):
    t = np.tanh(dtype(0.5) * v2c).reshape(grid.rows, grid.width, grid.lift, -1)

    # product of the other edges, from prefix and suffix products
    others = np.empty_like(t)
    running = np.ones_like(t[:, 0])
    for k in range(grid.width):
        others[:, k] = running
        running *= t[:, k]
    running.fill(1)
    for k in reversed(range(grid.width)):
        others[:, k] *= running
        running *= t[:, k]

    limit = np.tanh(dtype(0.5 * MESSAGE_LIMIT))
    np.clip(others, -limit, limit, out=others)
    messages = np.log((1 + others) / (1 - others))
    messages *= grid.present
    return messages.reshape(grid.positions, -1)


def decode(code, llr, max_iterations=MAX_ITERATIONS, dtype=np.float32):
    """Decode channel LLRs (frames, N), positive for bit 0.

    Returns (bits, iterations, converged): hard decisions (frames, N) as uint8, the
    iterations each frame ran, and whether its syndrome is zero. A frame stops after
    the first iteration whose decisions satisfy every check (iteration 0 being the
    channel's own decisions) or after max_iterations. Check nodes use the tanh rule,
    with the product of the other edges formed from prefix and suffix products.
    """
    grid = layout(code)
    gather = grid.gather.astype(dtype)
    llr = np.atleast_2d(np.asarray(llr, dtype=dtype))
    frames = llr.shape[0]
    bits = (llr < 0).astype(np.uint8)
    iterations = np.zeros(frames, dtype=np.int64)
    converged = _syndrome_clear(bits.T, grid)

    # frames run along the last axis, so that every gather moves whole rows
    active = np.flatnonzero(~converged)
    channel = np.ascontiguousarray(llr[active].T)
    messages = np.zeros((grid.positions + 1, active.size), dtype=dtype)
    total = channel.copy()
    for iteration in range(1, max_iterations + 1):
        if active.size == 0:
            break
        count = active.size

        # variable to check, then check to variable
        padded = np.concatenate([total, np.full((1, count), PAD_LLR, dtype=dtype)])
        v2c = padded[grid.bit_of_position] - messages[:-1]
        messages[:-1] = _check_update(v2c, grid, dtype)

        # totals and decisions
        total = channel + gather @ messages
        hard = (total < 0).astype(np.uint8)
        done = _syndrome_clear(hard, grid)
        iterations[active] = iteration
        finished = done if iteration < max_iterations else np.ones_like(done)
        if finished.any():
            bits[active[finished]] = hard[:, finished].T
            converged[active[done]] = True
            keep = ~finished
            active = active[keep]
            channel = channel[:, keep]
            messages = messages[:, keep]
            total = total[:, keep]
    return bits, iterations, converged
