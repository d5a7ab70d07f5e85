#!/usr/bin/env python3
"""Self-checks of the LDPC reference model against the specification."""
import os
import sys
import traceback

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from ldpcmodel import bank, demapper, encoder, family, layered, mapper, streams  # noqa: E402

CHECKS = []


def check(function):
    CHECKS.append(function)
    return function


def fail(text):
    raise AssertionError(text)


@check
def encoder_syndrome():
    """Every code's codewords are systematic and have a zero syndrome."""
    rng = np.random.default_rng(11)
    for identifier in family.all_ids():
        family.check(identifier)
        n, k, _ = family.sizes(identifier)
        info = rng.integers(0, 2, (16, k), dtype=np.uint8)
        words = encoder.encode(family.code(identifier), info)
        if words.shape != (16, n) or not (words[:, :k] == info).all():
            fail(f"code {identifier}: not systematic")
        if encoder.syndrome(family.code(identifier), words).any():
            fail(f"code {identifier}: non-zero syndrome")
        if not words[:, k:].any():
            fail(f"code {identifier}: every parity bit is zero")


@check
def noiseless_first_iteration():
    """Noiseless LLRs of full magnitude decode to the sent codeword in one iteration."""
    rng = np.random.default_rng(12)
    for identifier in family.all_ids():
        code = family.code(identifier)
        n, k, _ = family.sizes(identifier)
        info = rng.integers(0, 2, (8, k), dtype=np.uint8)
        words = encoder.encode(code, info)
        for magnitude in (1, layered.LLR_MAX):
            bits, iterations, outcome = layered.decode(code, (1 - 2 * words.astype(np.int64)) * magnitude, 12)
            if not ((bits == info).all() and (iterations == 1).all() and (outcome == layered.DECODED).all()):
                fail(f"code {identifier} magnitude {magnitude}: iterations {iterations}, outcome {outcome}")


def scalar_decode(layers, z, mb, llr, max_iter):
    """The layered decoder written out per check and edge, as the specification states it."""
    app_max = (1 << (layered.APP_W - 1)) - 1
    msg_max = (1 << (layered.MSG_W - 1)) - 1
    llr_max = (1 << (layered.LLR_W - 1)) - 1

    def sat(value, limit):
        return max(-limit, min(limit, value))

    app = [sat(int(value), llr_max) for value in llr]
    messages = [[[0] * len(layer) for _ in range(z)] for layer in layers]
    for iteration in range(1, max_iter + 1):
        held = True
        changed = False
        for layer, layer_messages in zip(layers, messages):
            for position in range(z):
                variables = [column * z + (position + shift) % z for column, shift in layer]
                read = [app[v] for v in variables]
                q = [sat(a - r, app_max) for a, r in zip(read, layer_messages[position])]
                magnitudes = [abs(value) for value in q]
                smallest = min(magnitudes)
                first = magnitudes.index(smallest)
                second = min(m for e, m in enumerate(magnitudes) if e != first)
                parity = sum(value < 0 for value in q) % 2
                if sum(value < 0 for value in read) % 2:
                    held = False
                for edge, v in enumerate(variables):
                    chosen = second if edge == first else smallest
                    magnitude = min(15 * chosen // 16, msg_max)
                    negative = parity ^ (q[edge] < 0)
                    message = -magnitude if negative else magnitude
                    layer_messages[position][edge] = message
                    app[v] = sat(q[edge] + message, app_max)
                    if (app[v] < 0) != (read[edge] < 0):
                        changed = True
        if held and not changed:
            return app, iteration, layered.DECODED
    return app, max_iter, layered.FAILED


@check
def scalar_reference():
    """The vectorised decoder equals a per-check scalar rendering of the algorithm."""
    rng = np.random.default_rng(13)
    for identifier in (family.code_id(0, 0), family.code_id(3, 0)):
        code = family.code(identifier)
        layers, z, mb = layered.code_parts(code)
        n, k, _ = family.sizes(identifier)
        info = rng.integers(0, 2, (6, k), dtype=np.uint8)
        low, high = streams.EBN0_RANGE[identifier >> 2]
        _, llrs = _noisy(identifier, info, np.linspace(low - 0.5, high, 6), rng)
        bits, iterations, outcome = layered.decode(code, llrs, 12)
        for word in range(len(info)):
            app, count, result = scalar_decode(layers, z, mb, llrs[word], 12)
            hard = (np.array(app[:k]) < 0).astype(np.uint8)
            if count != iterations[word] or result != outcome[word] or not (hard == bits[word]).all():
                fail(f"code {identifier} word {word}: scalar {count}/{result}, vector "
                     f"{iterations[word]}/{outcome[word]}")


def _noisy(identifier, info, ebn0, rng, modulation=mapper.QPSK):
    words = encoder.encode(family.code(identifier), info)
    symbols = mapper.map_bits(words, modulation)
    esn0 = mapper.esn0_of(np.asarray(ebn0, dtype=float), modulation, family.rate(identifier))
    received = mapper.awgn(symbols, esn0.reshape(-1, 1), rng)
    soft_i, soft_q = mapper.quantize(received)
    return words, demapper.demap(soft_i, soft_q, modulation, demapper.RESET_SCALES[modulation])


@check
def run_independence():
    """A codeword decoded alone and in runs of 2 or 4 gives the same bits, iterations, outcome and
    final APP values, with partners that stop earlier and later."""
    rng = np.random.default_rng(14)
    earlier = later = 0
    for identifier in (family.code_id(0, 1), family.code_id(2, 1), family.code_id(1, 0), family.code_id(3, 0)):
        code = family.code(identifier)
        n, k, z = family.sizes(identifier)
        size = layered.run_size(z)
        low, high = streams.EBN0_RANGE[identifier >> 2]
        info = rng.integers(0, 2, (8 * size, k), dtype=np.uint8)
        _, llrs = _noisy(identifier, info, rng.uniform(low - 0.5, high, len(info)), rng)
        for max_iter in (12, 5):
            bits, iterations, outcome, app = layered.decode(code, llrs, max_iter, final_app=True)
            order = rng.permutation(len(info))
            for start in range(0, len(order), size):
                members = order[start:start + size]
                run = layered.decode_run(code, list(llrs[members]), max_iter)
                for lane, word in enumerate(members):
                    if not ((run.bits[lane] == bits[word]).all() and run.iterations[lane] == iterations[word]
                            and run.outcome[lane] == outcome[word] and (run.app[lane] == app[word]).all()):
                        fail(f"code {identifier}: codeword {word} differs in lane {lane} of a run")
                    partners = np.delete(iterations[members], lane)
                    earlier += (partners < iterations[word]).any()
                    later += (partners > iterations[word]).any()
    if earlier == 0 or later == 0:
        fail(f"partners stopping earlier {earlier} and later {later} times: not both exercised")


# constellation of the specification, (px, py) by decision point k at 256 per unit radius
SPEC_POINTS = {
    0: {0: (256, 0), 1: (-256, 0)},
    1: {label: ((1 - 2 * (label & 1)) * 181, (1 - 2 * (label >> 1)) * 181) for label in range(4)},
    2: dict(zip((0, 1, 3, 2, 6, 7, 5, 4),
                ((256, 0), (181, 181), (0, 256), (-181, 181), (-256, 0), (-181, -181), (0, -256), (181, -181)))),
}


@check
def demapper_brute_force():
    """The demapper equals the formula evaluated point by point for every soft value pair."""
    rng = np.random.default_rng(15)
    grid = np.arange(-128, 128)
    soft_i, soft_q = np.meshgrid(grid, grid, indexing="ij")
    soft_i, soft_q = soft_i.ravel(), soft_q.ravel()
    for modulation, table in SPEC_POINTS.items():
        width = {0: 1, 1: 2, 2: 3}[modulation]
        scales = [demapper.RESET_SCALES[modulation], 1, 4095, int(rng.integers(1, 4096))]
        got = {scale: demapper.demap(soft_i[:, None], soft_q[:, None], modulation, scale) for scale in scales}
        for number, (value_i, value_q) in enumerate(zip(soft_i.tolist(), soft_q.tolist())):
            correlation = {label: px * value_i + py * value_q for label, (px, py) in table.items()}
            for bit in range(width):
                clear = max(v for label, v in correlation.items() if not label >> bit & 1)
                set_ = max(v for label, v in correlation.items() if label >> bit & 1)
                for scale in scales:
                    expected = max(-15, min(15, ((clear - set_) * scale + 32768) // 65536))
                    if got[scale][number, bit] != expected:
                        fail(f"modulation {modulation} I {value_i} Q {value_q} bit {bit} scale {scale}: "
                             f"{got[scale][number, bit]} against {expected}")
    erased = demapper.demap(np.array([[100]]), np.array([[-77]]), 2, 4095, erasure=np.array([[True]]))
    if erased.any():
        fail("an erased symbol gave non-zero LLRs")


def spec_status(carrier, tag, index, last, code, modulation, outcome, truncated=0, iterations=0, erasures=0):
    """Status word packed from the field table of the interface specification."""
    fields = ((carrier, 0, 8), (tag, 8, 16), (index, 24, 5), (last, 29, 1), (code, 30, 4), (modulation, 34, 2),
              (outcome, 36, 3), (truncated, 39, 1), (iterations, 40, 5), (erasures, 48, 12))
    word = 0
    for value, low, width in fields:
        assert 0 <= value < 1 << width
        word |= value << low
    return word


def spec_packet(bits):
    """Data beats of K = 288 information bits: four full beats and 32 bits in the fifth."""
    bits = [int(bit) for bit in bits]
    if len(bits) != 288:
        raise ValueError("the directed stream uses code 0")
    words = [sum(bit << position for position, bit in enumerate(bits[start:start + 64]))
             for start in range(0, 288, 64)]
    return [(word, 0xFF if number < 4 else 0x0F) for number, word in enumerate(words)]


@check
def bank_directed():
    """Status, data and counters of the directed stream, worked by hand from the specification."""
    D, F, NR, AB, OR, RJ = 0, 1, 2, 3, 4, 5
    QPSK, PSK8 = 1, 2
    events, info = streams.directed(32)
    zeros = [0] * 288

    # carrier, tag, index, last, modulation, outcome, truncated, iterations, erasures, data
    epoch0 = {
        1: [(0x0101, 0, 0, QPSK, D, 0, 1, 0, info["A"][0]),
            (0x0101, 1, 1, QPSK, D, 0, 1, 0, info["A"][1]),
            (0x0102, 0, 0, QPSK, D, 0, 1, 0, zeros),
            (0x0102, 1, 0, QPSK, D, 1, 1, 0, zeros),
            (0x0102, 2, 1, QPSK, NR, 0, 0, 0, None),
            (0x0103, 0, 1, QPSK, NR, 0, 0, 0, None),
            (0x01FF, 0, 1, 0, OR, 0, 0, 0, None),
            (0x0104, 0, 0, QPSK, D, 0, 1, 20, zeros),
            (0x0104, 1, 1, QPSK, D, 0, 1, 0, zeros),
            (0x0105, 0, 0, QPSK, D, 0, 1, 0, info["F"]),
            (0x0105, 1, 0, QPSK, AB, 0, 0, 0, None),
            (0x0105, 2, 1, QPSK, AB, 0, 0, 0, None),
            (0x0106, 0, 0, QPSK, D, 1, 1, 0, zeros),
            (0x0106, 1, 1, QPSK, NR, 0, 0, 0, None),
            (0x0107, 0, 1, PSK8, D, 0, 1, 0, info["H"]),
            (0x0108, 0, 1, QPSK, RJ, 0, 0, 0, None)],
        2: [(0x0201, 0, 1, QPSK, D, 0, 2, 2, info["K"]),
            (0x0202, 0, 1, QPSK, F, 0, 1, 2, info["L"]),
            (0x0203, 0, 1, QPSK, D, 0, 1, 0, zeros),
            (0x02FF, 0, 1, 0, OR, 0, 0, 0, None),
            (0x0204, 0, 1, QPSK, D, 0, 1, 0, info["N"])],
        3: [(0x0301, 0, 0, QPSK, D, 0, 1, 0, info["P"][0])],
        5: [(0x0009, 0, 1, 0, OR, 0, 0, 0, None)],
        40: [(0xBEEF, 0, 1, QPSK, RJ, 0, 0, 0, None)],
    }
    epoch1 = {
        3: [(0x0301, 0, 1, 0, OR, 0, 0, 0, None),
            (0x0302, 0, 1, QPSK, D, 0, 1, 0, info["Q"])],
    }
    counters_before_reset = {"BURSTS": 11, "CODEWORDS": 14, "FAILURES": 1, "ORPHANS": 3, "SKIPPED": 1,
                             "DROPPED_BITS": 23, "REJECTED": 2}
    counters_after = {"BURSTS": 1, "CODEWORDS": 1, "FAILURES": 0, "ORPHANS": 1, "SKIPPED": 0,
                      "DROPPED_BITS": 188, "REJECTED": 0}

    model = bank.run(events, num_carriers=32, cmd_depth=16)
    epochs = model.results()
    if len(epochs) != 2 or not epochs[0]["cut"] or epochs[1]["cut"]:
        fail("expected one epoch cut by the reset and one after it")
    for number, expected in enumerate((epoch0, epoch1)):
        outputs = epochs[number]["outputs"]
        if sorted(c for c in outputs if outputs[c]) != sorted(expected):
            fail(f"epoch {number}: carriers {sorted(outputs)} against {sorted(expected)}")
        for carrier, rows in expected.items():
            got = outputs[carrier]
            if len(got) != len(rows):
                fail(f"epoch {number} carrier {carrier}: {len(got)} status beats against {len(rows)}")
            for entry, row in zip(got, rows):
                tag, index, last, modulation, outcome, truncated, iterations, erasures, data = row
                code = 0 if outcome == OR else streams.DIRECTED_CODE
                status = spec_status(carrier, tag, index, last, code, modulation, outcome, truncated,
                                     iterations, erasures)
                if entry.status != status:
                    fail(f"epoch {number} carrier {carrier} tag {tag:#x} index {index}: status "
                         f"{entry.status:016x} against {status:016x}")
                packet = [] if data is None else spec_packet(data)
                got_packet = [(word, keep) for word, keep, user, _ in entry.data]
                if got_packet != packet or any(user != carrier for _, _, user, _ in entry.data) \
                        or [last for _, _, _, last in entry.data] != [0] * (len(packet) - 1) + [1] * bool(packet):
                    fail(f"epoch {number} carrier {carrier} tag {tag:#x} index {index}: data packet differs")

    reset_at = events.index(("reset",))
    before = bank.run(events[:reset_at], num_carriers=32, cmd_depth=16)
    for name, counters in (("before the reset", before.counters), ("at the end", model.counters)):
        expected = counters_before_reset if name == "before the reset" else counters_after
        if counters != expected:
            fail(f"counters {name}: {counters} against {expected}")


@check
def bank_queue_full():
    """A command taken into a full queue is a stimulus error, and a closed command frees its entry."""
    model = bank.Bank(num_carriers=8, cmd_depth=4)
    for tag in range(4):
        model.command(bank.command_word(0, 1, 0, 0, tag, 1))
    try:
        model.command(bank.command_word(0, 1, 0, 0, 9, 1))
    except bank.ModelError:
        pass
    else:
        fail("a fifth command was taken into a queue of four")
    model.beat(0, bank.beat_user(0, 0, no_data=1), 1)
    model.command(bank.command_word(0, 1, 0, 0, 9, 1))


def main():
    passed = failed = 0
    for function in CHECKS:
        try:
            function()
        except Exception:
            failed += 1
            print(f"FAIL {function.__name__}: {function.__doc__}")
            traceback.print_exc(limit=2)
        else:
            passed += 1
            print(f"pass {function.__name__}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
