import numpy as np

from . import bank, encoder, family, mapper

# Eb/N0 range (dB) of noisy codewords per rate, around each rate's waterfall with QPSK
EBN0_RANGE = {0: (1.0, 3.0), 1: (1.8, 3.8), 2: (2.3, 4.3), 3: (3.0, 5.0)}
EBN0_8PSK = 1.6

# share of each fate of a random burst
FATES = (("normal", 0.50), ("erasures", 0.08), ("truncated", 0.08), ("aborted", 0.07), ("no_data", 0.08),
         ("cut", 0.05), ("extra", 0.05), ("rejected", 0.04), ("orphan", 0.05))


def soft_symbols(bits, modulation, ebn0_db=None, rate=0.5, rng=None):
    """Soft values (I, Q) of a burst's code bits, noiseless without ebn0_db."""
    symbols = mapper.map_bits(np.asarray(bits).reshape(1, -1), modulation)
    if ebn0_db is not None:
        symbols = mapper.awgn(symbols, mapper.esn0_of(ebn0_db, modulation, rate), rng)
    soft_i, soft_q = mapper.quantize(symbols)
    return soft_i[0], soft_q[0]


def beats(carrier, tag, soft_i, soft_q, erased=(), last=True):
    """Beat events of a burst's data symbols, tlast on the last one when last."""
    events = []
    erased = set(erased)
    for symbol, (value_i, value_q) in enumerate(zip(soft_i, soft_q)):
        erasure = symbol in erased
        data = 0 if erasure else bank.soft_data(int(value_i), int(value_q))
        final = int(last and symbol == len(soft_i) - 1)
        events.append(("beat", data, bank.beat_user(carrier, tag, erasure=int(erasure)), final))
    return events


def marker(carrier, tag, abort=False):
    """The no-data marker of an empty window, or the abort beat of a flushed burst."""
    return ("beat", 0, bank.beat_user(carrier, tag, abort=int(abort), no_data=int(not abort)), 1)


class RandomStream:
    """Random bursts on a few carriers, interleaved beat by beat, with every intake error."""

    def __init__(self, rng, num_carriers=32, cmd_depth=16, carriers=6, max_codewords=3, resets=0,
                 writes=True):
        self.rng = rng
        self.num_carriers = num_carriers
        self.cmd_depth = cmd_depth
        self.active = sorted(rng.choice(num_carriers, min(carriers, num_carriers), replace=False).tolist())
        self.max_codewords = max_codewords
        self.resets = resets
        self.writes = writes
        self.tags = {carrier: int(rng.integers(1 << 16)) for carrier in self.active}

    def _tag(self, carrier):
        self.tags[carrier] = (self.tags[carrier] + 1 + int(self.rng.integers(3))) & 0xFFFF
        return self.tags[carrier]

    def _fate(self):
        names = [name for name, _ in FATES]
        weights = np.array([weight for _, weight in FATES])
        return names[self.rng.choice(len(names), p=weights / weights.sum())]

    def burst(self, carrier):
        """(command events, beat events) of one random burst."""
        rng = self.rng
        fate = self._fate()
        code = family.code_id(int(rng.integers(4)), int(rng.integers(3)))
        modulation = int(rng.integers(3))
        count = int(rng.integers(1, self.max_codewords + 1))
        tag = self._tag(carrier)
        n, k, _ = family.sizes(code)
        width = mapper.BITS[modulation]

        if fate == "orphan":
            symbols = int(rng.integers(1, 40))
            soft_i, soft_q = soft_symbols(rng.integers(0, 2, symbols * width), modulation)
            return [], beats(carrier, tag, soft_i, soft_q)
        if fate == "rejected":
            word = bank.command_word(carrier, modulation, code >> 2, code & 3, tag, count,
                                     reserved=1 << 14)
            soft_i, soft_q = soft_symbols(rng.integers(0, 2, 10 * width), modulation)
            return [("command", word)], beats(carrier, tag, soft_i, soft_q)

        word = bank.command_word(carrier, modulation, code >> 2, code & 3, tag, count)
        if fate == "no_data":
            return [("command", word)], [marker(carrier, tag)]
        info = rng.integers(0, 2, (count, k), dtype=np.uint8)
        bits = encoder.encode(family.code(code), info).reshape(-1)
        low, high = EBN0_RANGE[code >> 2]
        offset = EBN0_8PSK if modulation == mapper.PSK8 else 0.0
        ebn0 = rng.uniform(low, high + 1.0) + offset if rng.random() < 0.7 else None
        soft_i, soft_q = soft_symbols(bits, modulation, ebn0, family.rate(code), rng)
        symbols = len(soft_i)
        erased = ()
        if fate == "erasures":
            start = int(rng.integers(symbols))
            erased = range(start, min(symbols, start + int(rng.integers(1, 40))))
        if fate == "truncated":
            keep = int(rng.integers(1, symbols))
            return [("command", word)], beats(carrier, tag, soft_i[:keep], soft_q[:keep])
        if fate == "aborted":
            keep = int(rng.integers(0, symbols))
            return [("command", word)], beats(carrier, tag, soft_i[:keep], soft_q[:keep], last=False) \
                + [marker(carrier, tag, abort=True)]
        if fate == "cut":
            keep = int(rng.integers(1, symbols))
            return [("command", word)], beats(carrier, tag, soft_i[:keep], soft_q[:keep], last=False)
        if fate == "extra":
            extra_i, extra_q = soft_symbols(rng.integers(0, 2, int(rng.integers(1, 9)) * width), modulation)
            soft_i = np.concatenate([soft_i, extra_i])
            soft_q = np.concatenate([soft_q, extra_q])
        return [("command", word)], beats(carrier, tag, soft_i, soft_q, erased)

    def events(self, bursts):
        """Event list of bursts spread over the active carriers, in two halves with register
        writes between them where writes are enabled. A carrier's commands are issued up to
        three bursts ahead within its queue, and beats of different carriers interleave."""
        rng = self.rng
        events = []
        if self.num_carriers < 256:
            stray = self.num_carriers + int(rng.integers(0, 256 - self.num_carriers))
            events.append(("command", bank.command_word(stray, 1, 0, 0, 0xBEEF, 1)))
        halves = [bursts // 2, bursts - bursts // 2] if self.writes else [bursts]
        resets = sorted(rng.choice(max(bursts, 1), self.resets, replace=False).tolist()) if self.resets else []
        done = 0
        for number, share in enumerate(halves):
            if number:
                events.append(("write", 0x0010, int(rng.choice([1, 2, 5, 31]))))
                events.append(("write", 0x0018, int(rng.choice([48, 96]))))
            resets_here = [point - done for point in resets if done <= point < done + share]
            events.extend(self._half(share, resets_here))
            done += share
        return events

    def _half(self, bursts, resets):
        rng = self.rng
        plan = {carrier: [] for carrier in self.active}
        for _ in range(bursts):
            plan[self.active[int(rng.integers(len(self.active)))]].append(None)
        for carrier in self.active:
            plan[carrier] = [self.burst(carrier) for _ in plan[carrier]]
            # a cut burst closes at the next burst's first beat, so none ends a half
            while plan[carrier] and plan[carrier][-1][1][-1][3] == 0:
                plan[carrier][-1] = self.burst(carrier)

        ahead = max(1, min(3, self.cmd_depth - 2))
        events = []
        issued = dict.fromkeys(self.active, 0)
        started = dict.fromkeys(self.active, 0)
        streams = {carrier: [] for carrier in self.active}
        closed = 0
        while any(streams.values()) or any(started[c] < len(plan[c]) for c in self.active):
            for carrier in self.active:
                while issued[carrier] < len(plan[carrier]) and issued[carrier] < started[carrier] + ahead:
                    events.extend(plan[carrier][issued[carrier]][0])
                    issued[carrier] += 1
                if not streams[carrier] and started[carrier] < len(plan[carrier]):
                    streams[carrier] = list(plan[carrier][started[carrier]][1])
                    started[carrier] += 1
            ready = [carrier for carrier in self.active if streams[carrier]]
            carrier = ready[int(rng.integers(len(ready)))]
            for _ in range(int(rng.integers(1, 9))):
                if not streams[carrier]:
                    break
                events.append(streams[carrier].pop(0))
            if not streams[carrier]:
                if closed in resets:
                    events.append(("reset",))
                closed += 1
        return events


DIRECTED_CODE = 0


def _info(rng, count=1):
    return rng.integers(0, 2, (count, family.sizes(DIRECTED_CODE)[1]), dtype=np.uint8)


def _word(info):
    return encoder.encode(family.code(DIRECTED_CODE), info).reshape(-1)


def _first_one_symbol(word):
    """A QPSK symbol whose first bit is 1."""
    return int(np.nonzero(word[0::2])[0][0])


def _merge(*lists):
    """Interleave event lists one event at a time, keeping each list's order."""
    merged = []
    lists = [list(events) for events in lists]
    while any(lists):
        for events in lists:
            if events:
                merged.append(events.pop(0))
    return merged


def directed(num_carriers=32):
    """A short stream with every intake rule on code 0 (rate 1/2, Z = 24), noiseless, and the
    information bits of its codewords by name. Register writes stand where the bank is idle."""
    rng = np.random.default_rng(2024)
    qpsk, psk8 = mapper.QPSK, mapper.PSK8
    zero = np.zeros(family.sizes(DIRECTED_CODE)[0], dtype=np.uint8)
    symbols = family.sizes(DIRECTED_CODE)[0] // 2
    info = {}

    def command(carrier, tag, count, modulation=qpsk):
        return ("command", bank.command_word(carrier, modulation, DIRECTED_CODE >> 2, DIRECTED_CODE & 3,
                                             tag, count))

    def soft(bits, modulation=qpsk):
        return soft_symbols(bits, modulation)

    events = []

    # carrier 2 alone: an erased symbol, then MAX_ITER 1, then a QPSK scale of 0
    for name in ("K", "L"):
        info[name] = _info(rng)[0]
    word_k, word_l = _word(info["K"]), _word(info["L"])
    info["K_erased"] = _first_one_symbol(word_k)
    info["L_erased"] = _first_one_symbol(word_l)
    events += [command(2, 0x0201, 1)] + beats(2, 0x0201, *soft(word_k), erased=[info["K_erased"]])
    events += [("write", 0x0010, 1), command(2, 0x0202, 1)]
    events += beats(2, 0x0202, *soft(word_l), erased=[info["L_erased"]])
    events += [("write", 0x0010, 12), ("write", 0x0018, 0), command(2, 0x0203, 1)]
    info["M"] = _info(rng)[0]
    events += beats(2, 0x0203, *soft(_word(info["M"])))
    events += [("write", 0x0018, 64)]

    # carrier 1: every closing rule
    carrier1 = []
    info["A"] = _info(rng, 2)
    extra_i, extra_q = soft(rng.integers(0, 2, 6))
    a_i, a_q = soft(_word(info["A"]))
    carrier1 += [command(1, 0x0101, 2)] + beats(1, 0x0101, np.concatenate([a_i, extra_i]),
                                                np.concatenate([a_q, extra_q]))
    b_i, b_q = soft(np.concatenate([zero, zero]))
    carrier1 += [command(1, 0x0102, 3)] + beats(1, 0x0102, b_i[:symbols + 100], b_q[:symbols + 100])
    carrier1 += [command(1, 0x0103, 1), marker(1, 0x0103)]
    orphan_i, orphan_q = soft(rng.integers(0, 2, 10))
    carrier1 += [command(1, 0x0104, 2)] + beats(1, 0x01FF, orphan_i, orphan_q)
    carrier1 += beats(1, 0x0104, b_i, b_q, erased=range(10))
    info["F"] = _info(rng)[0]
    f_i, f_q = soft(np.concatenate([_word(info["F"]), zero]))
    carrier1 += [command(1, 0x0105, 3)] + beats(1, 0x0105, f_i[:symbols + 50], f_q[:symbols + 50], last=False)
    carrier1 += [marker(1, 0x0105, abort=True)]
    carrier1 += [command(1, 0x0106, 2), command(1, 0x0107, 1, psk8)]
    carrier1 += beats(1, 0x0106, b_i[:100], b_q[:100], last=False)
    info["H"] = _info(rng)[0]
    carrier1 += beats(1, 0x0107, *soft(_word(info["H"]), psk8))
    carrier1 += [("command", bank.command_word(1, qpsk, 0, 0, 0x0108, 0))]
    carrier1 += beats(1, 0x0108, *soft(rng.integers(0, 2, 8)))

    # carrier 2: an orphan closed by a tag change; carrier 5: an orphan abort on an empty queue
    carrier2 = [command(2, 0x0204, 1)]
    orphan_i, orphan_q = soft(rng.integers(0, 2, 6))
    carrier2 += beats(2, 0x02FF, orphan_i, orphan_q, last=False)
    info["N"] = _info(rng)[0]
    carrier2 += beats(2, 0x0204, *soft(_word(info["N"])))
    others = [marker(5, 0x0009, abort=True), command(40, 0xBEEF, 1),
              ("beat", bank.soft_data(32, 0), bank.beat_user(50 % 64, 0x0050), 1)]
    if num_carriers > 50:
        raise ValueError("the directed stream needs carriers 40 and 50 out of range")
    events += _merge(carrier1, carrier2, others)

    # carrier 3: a decoder reset in mid-burst, then the rest of the burst and a new command
    info["P"] = _info(rng, 2)
    p_i, p_q = soft(_word(info["P"]))
    events += [command(3, 0x0301, 2)] + beats(3, 0x0301, p_i[:symbols + 100], p_q[:symbols + 100], last=False)
    events += [("reset",)]
    events += beats(3, 0x0301, p_i[symbols + 100:], p_q[symbols + 100:])
    info["Q"] = _info(rng)[0]
    events += [command(3, 0x0302, 1)] + beats(3, 0x0302, *soft(_word(info["Q"])))
    return events, info
