"""Streams of the decoder's top-level tests, built on the model's stream helpers.

Every generator returns the model's event list: ('command', word), ('beat', tdata, tuser, tlast),
('write', address, value) and ('reset',), plus ('idle',), where the bench waits until every status
beat owed so far has left and every data packet has been taken. The model ignores ('idle',).
"""
import numpy as np

from ldpcmodel import bank, encoder, family, mapper, streams, vectors
from ldpcmodel.streams import beats, marker, soft_symbols

QPSK = mapper.QPSK
PSK8 = mapper.PSK8
BPSK = mapper.BPSK
MODULATIONS = (BPSK, QPSK, PSK8)

# codes that random bursts may use (all by default), and bursts without noise, to isolate a fault
CODES = None
NOISELESS = False

# well below every code's waterfall, so that every codeword runs to MAX_ITER
NOISE_EBN0 = -3.0


class Tags:
    def __init__(self, rng):
        self.rng = rng
        self.value = {}

    def next(self, carrier):
        tag = self.value.get(carrier, int(self.rng.integers(1 << 16)))
        tag = (tag + 1 + int(self.rng.integers(3))) & 0xFFFF
        self.value[carrier] = tag
        return tag


def mapped(code):
    """code itself, or a code of CODES in its place where the codes are restricted"""
    if CODES is None or code in CODES:
        return code
    return CODES[code % len(CODES)]


def command(carrier, modulation, code, tag, count, reserved=0):
    code = mapped(code)
    return ("command", bank.command_word(carrier, modulation, code >> 2, code & 3, tag, count, reserved))


def burst_symbols(rng, code, modulation, count, ebn0=None):
    """Soft values of count codewords of random information bits."""
    code = mapped(code)
    n, k, _ = family.sizes(code)
    info = rng.integers(0, 2, (count, k), dtype=np.uint8)
    bits = encoder.encode(family.code(code), info).reshape(-1)
    if NOISELESS:
        ebn0 = None
    return soft_symbols(bits, modulation, ebn0, family.rate(code), rng)


def noise_symbols(rng, symbols, modulation):
    bits = rng.integers(0, 2, symbols * mapper.BITS[modulation])
    return soft_symbols(bits, modulation, NOISE_EBN0, 0.5, rng)


def symbols_per_codeword(code, modulation):
    return family.sizes(mapped(code))[0] // mapper.BITS[modulation]


def noisy_ebn0(rng, code, modulation):
    low, high = streams.EBN0_RANGE[code >> 2]
    offset = streams.EBN0_8PSK if modulation == PSK8 else 0.0
    return rng.uniform(low, high + 1.0) + offset if rng.random() < 0.7 else None


def random_code(rng):
    return mapped(family.code_id(int(rng.integers(4)), int(rng.integers(3))))


class CodeChoice:
    """The model's family module, with code_id drawing from CODES, for the model's own streams."""

    def __getattr__(self, name):
        return getattr(family, name)

    @staticmethod
    def code_id(rate, lifting):
        return mapped(family.code_id(rate, lifting))


def restrict_codes(codes):
    global CODES
    CODES = list(codes)
    streams.family = CodeChoice()


def noiseless():
    """Bursts of the model's streams and of these without noise. Noise bursts stay."""
    global NOISELESS
    NOISELESS = True
    original = streams.soft_symbols

    def soft(bits, modulation, ebn0_db=None, rate=0.5, rng=None):
        return original(bits, modulation)

    streams.soft_symbols = soft


def normal(rng, carrier, tag, code=None, modulation=None, count=None):
    """(commands, beats) of a whole burst of random code, modulation and count where not given."""
    code = random_code(rng) if code is None else code
    modulation = int(rng.integers(3)) if modulation is None else modulation
    count = int(rng.integers(1, 4)) if count is None else count
    soft_i, soft_q = burst_symbols(rng, code, modulation, count, noisy_ebn0(rng, code, modulation))
    return [command(carrier, modulation, code, tag, count)], beats(carrier, tag, soft_i, soft_q)


def interleave(rng, lists, chunk=8):
    """Merge per-carrier event lists in random chunks, keeping each list's order."""
    lists = [list(events) for events in lists if events]
    merged = []
    while lists:
        pick = int(rng.integers(len(lists)))
        take = int(rng.integers(1, chunk + 1))
        merged += lists[pick][:take]
        del lists[pick][:take]
        if not lists[pick]:
            del lists[pick]
    return merged


def background(rng, tags, carriers, bursts):
    """Whole random bursts on other carriers, each command issued before its burst."""
    lists = []
    for carrier in carriers:
        events = []
        for _ in range(bursts):
            commands, data = normal(rng, carrier, tags.next(carrier))
            events += commands + data
        lists.append(events)
    return lists


def peak(rng, num_carriers, cmd_depth, bursts, carriers=None, max_codewords=3):
    """The model's random stream with every intake rule, spread over many carriers."""
    stream = streams.RandomStream(rng, num_carriers, cmd_depth, carriers=carriers or num_carriers,
                                  max_codewords=max_codewords)
    return stream.events(bursts)


def review_l1(rng, num_carriers, cmd_depth):
    """An orphan burst between queued commands, and a reset of the decoder alone in mid-burst with
    the commands after the cut burst issued again."""
    tags = Tags(rng)
    first, second = 3, num_carriers - 2
    others = [1, 7, num_carriers // 2]

    # queued commands, an orphan between them, then their own bursts
    lane = []
    queued = [tags.next(first) for _ in range(3)]
    cmds = [normal(rng, first, tag, count=1) for tag in queued]
    lane += [c for cmd, _ in cmds for c in cmd]
    orphan_i, orphan_q = soft_symbols(rng.integers(0, 2, 40), QPSK)
    lane += beats(first, tags.next(first), orphan_i, orphan_q)
    lane += cmds[0][1]
    lane += beats(first, tags.next(first), orphan_i[:12], orphan_q[:12])
    lane += cmds[1][1] + cmds[2][1]
    events = interleave(rng, [lane] + background(rng, tags, others, 2))

    # bursts 20 to 23 queued, burst 20 cut by the decoder's reset
    tags.value[second] = 19
    queued = [tags.next(second) for _ in range(4)]
    bursts = [normal(rng, second, tag, code=1, modulation=QPSK, count=2) for tag in queued]
    half = len(bursts[0][1]) // 2
    lane = [c for cmd, _ in bursts for c in cmd] + bursts[0][1][:half]
    busy = background(rng, tags, others, 1)
    events += interleave(rng, [lane] + busy)
    events.append(("reset",))

    # the software issues 21 to 23 again, and the rest of burst 20 becomes an orphan
    lane = [c for cmd, _ in bursts[1:] for c in cmd] + bursts[0][1][half:]
    lane += [b for _, data in bursts[1:] for b in data]
    events += interleave(rng, [lane] + background(rng, tags, others, 1))
    return events


def review_l2(rng, num_carriers, cmd_depth, windows=48):
    """Long runs of no-data markers on one carrier, its queue kept full, while others decode."""
    tags = Tags(rng)
    quiet = 5
    lane = []
    pending = []
    for number in range(windows):
        tag = tags.next(quiet)
        code = random_code(rng)
        pending.append((command(quiet, int(rng.integers(3)), code, tag, int(rng.integers(1, 4))), tag))
    issued = 0
    for number in range(windows):
        while issued < windows and issued < number + cmd_depth:
            lane.append(pending[issued][0])
            issued += 1
        lane.append(marker(quiet, pending[number][1]))
    # one decoded burst after the run, then a last missed window
    commands, data = normal(rng, quiet, tags.next(quiet), count=1)
    lane += commands + data
    tag = tags.next(quiet)
    lane += [command(quiet, QPSK, 0, tag, 2), marker(quiet, tag)]
    others = [c for c in range(0, num_carriers, max(1, num_carriers // 6)) if c != quiet][:5]
    return interleave(rng, [lane] + background(rng, tags, others, 3), chunk=4)


def review_l3(rng, num_carriers, cmd_depth):
    """Abort and truncation while earlier codewords of the same burst wait in a full ready queue.
    Every carrier first fills both slots with short codewords that run to MAX_ITER."""
    tags = Tags(rng)
    targets = {2: "abort", 9: "truncate", 14: "boundary", 20: "cut", 27: "abort_first"}
    targets = {c % num_carriers: fate for c, fate in targets.items()}
    lists = []
    for carrier in range(num_carriers):
        lane = []
        tag = tags.next(carrier)
        soft_i, soft_q = noise_symbols(rng, 2 * symbols_per_codeword(0, QPSK), QPSK)
        lane += [command(carrier, QPSK, 0, tag, 2)] + beats(carrier, tag, soft_i, soft_q)
        fate = targets.get(carrier)
        if fate:
            code = 4
            per = symbols_per_codeword(code, QPSK)
            tag = tags.next(carrier)
            soft_i, soft_q = burst_symbols(rng, code, QPSK, 3)
            lane.append(command(carrier, QPSK, code, tag, 3))
            if fate == "abort":
                lane += beats(carrier, tag, soft_i[:per + 40], soft_q[:per + 40], last=False)
                lane.append(marker(carrier, tag, abort=True))
            elif fate == "abort_first":
                lane += beats(carrier, tag, soft_i[:per], soft_q[:per], last=False)
                lane.append(marker(carrier, tag, abort=True))
            elif fate == "truncate":
                lane += beats(carrier, tag, soft_i[:per + 17], soft_q[:per + 17])
            elif fate == "boundary":
                lane += beats(carrier, tag, soft_i[:2 * per], soft_q[:2 * per])
            else:
                lane += beats(carrier, tag, soft_i[:per + 5], soft_q[:per + 5], last=False)
                commands, data = normal(rng, carrier, tags.next(carrier), code=0, modulation=PSK8, count=1)
                lane += commands + data
        lists.append(lane)
    return interleave(rng, lists, chunk=16)


def review_l6(rng, num_carriers, cmd_depth):
    """A burst cut without tlast, then a burst of another modulation and tag on the same carrier."""
    tags = Tags(rng)
    lists = []
    cases = [(QPSK, PSK8, "middle"), (PSK8, BPSK, "first"), (BPSK, QPSK, "boundary"), (QPSK, PSK8, "orphan"),
             (PSK8, QPSK, "one")]
    for number, (before, after, where) in enumerate(cases):
        carrier = (4 + 6 * number) % num_carriers
        lane = []
        code = random_code(rng)
        per = symbols_per_codeword(code, before)
        tag = tags.next(carrier)
        soft_i, soft_q = burst_symbols(rng, code, before, 2)
        cut = {"middle": per + per // 3, "first": per // 2, "boundary": per, "orphan": 30, "one": 1}[where]
        if where != "orphan":
            lane.append(command(carrier, before, code, tag, 2))
        lane += beats(carrier, tag, soft_i[:cut], soft_q[:cut], last=False)
        commands, data = normal(rng, carrier, tags.next(carrier), modulation=after, count=2)
        lane += commands + data
        lists.append(lane)
    lists += background(rng, tags, [c for c in (1, 11, 21) if c < num_carriers], 2)
    return interleave(rng, lists)


def intake_errors(rng, num_carriers, cmd_depth):
    """Every error rule of the intake on its own carrier, with normal bursts around them."""
    tags = Tags(rng)
    lists = []
    carrier = iter(range(num_carriers))

    def lane_of(events):
        lists.append(events)

    def next_carrier():
        return next(carrier)

    # rejected fields: modulation 3, lifting 3, count 0, reserved bits
    c = next_carrier()
    lane = []
    for word_args in ((3, 0, 0, 1, 0), (1, 0, 3, 1, 0), (1, 1, 1, 0, 0), (2, 0, 1, 1, 1 << 14),
                      (0, 2, 0, 1, 1 << 40), (1, 3, 2, 1, 1 << 63)):
        modulation, rate, lifting, count, reserved = word_args
        tag = tags.next(c)
        lane.append(("command", bank.command_word(c, modulation, rate, lifting, tag, count, reserved)))
        soft_i, soft_q = soft_symbols(rng.integers(0, 2, 12), QPSK)
        lane += beats(c, tag, soft_i, soft_q)
        commands, data = normal(rng, c, tags.next(c), count=1)
        lane += commands + data
    lane_of(lane)

    # commands for carriers out of range, and beats of carriers out of range
    lane = []
    for stray in (num_carriers, 63, 200, 255):
        lane.append(("command", bank.command_word(stray, QPSK, 0, 0, tags.next(stray), 1)))
    lane_of(lane)
    if num_carriers < 64:
        soft_i, soft_q = soft_symbols(rng.integers(0, 2, 40), QPSK)
        lane_of(beats(num_carriers, 0x1234, soft_i, soft_q) + beats(63, 0x4321, soft_i[:4], soft_q[:4]))

    # truncation in a codeword, at a codeword boundary, and after one beat
    c = next_carrier()
    lane = []
    for keep in ("middle", "boundary", "single"):
        code = random_code(rng)
        modulation = int(rng.integers(3))
        per = symbols_per_codeword(code, modulation)
        tag = tags.next(c)
        soft_i, soft_q = burst_symbols(rng, code, modulation, 3)
        end = {"middle": per + 7, "boundary": 2 * per, "single": 1}[keep]
        lane += [command(c, modulation, code, tag, 3)] + beats(c, tag, soft_i[:end], soft_q[:end])
    lane_of(lane)

    # bits past the last codeword, and erasures over a whole codeword
    c = next_carrier()
    lane = []
    code = 1
    tag = tags.next(c)
    soft_i, soft_q = burst_symbols(rng, code, QPSK, 2)
    extra_i, extra_q = soft_symbols(rng.integers(0, 2, 60), QPSK)
    lane += [command(c, QPSK, code, tag, 2)] + beats(c, tag, np.concatenate([soft_i, extra_i]),
                                                      np.concatenate([soft_q, extra_q]))
    tag = tags.next(c)
    soft_i, soft_q = burst_symbols(rng, 8, PSK8, 2)
    per = symbols_per_codeword(8, PSK8)
    lane += [command(c, PSK8, 8, tag, 2)] + beats(c, tag, soft_i, soft_q, erased=range(per))
    lane_of(lane)

    # aborts: before any bit, in the first codeword, after a whole codeword
    c = next_carrier()
    lane = []
    for keep in (0, 50, symbols_per_codeword(2, QPSK)):
        tag = tags.next(c)
        soft_i, soft_q = burst_symbols(rng, 2, QPSK, 2)
        lane += [command(c, QPSK, 2, tag, 2)] + beats(c, tag, soft_i[:keep], soft_q[:keep], last=False)
        lane.append(marker(c, tag, abort=True))
    lane_of(lane)

    # no-data markers: on the head, on an empty queue, with another tag, and after bits of the head
    c = next_carrier()
    lane = []
    tag = tags.next(c)
    lane += [command(c, BPSK, 5, tag, 3), marker(c, tag)]
    lane.append(marker(c, tags.next(c)))
    tag = tags.next(c)
    lane += [command(c, QPSK, 0, tag, 1), marker(c, tags.next(c)), marker(c, tag)]
    tag = tags.next(c)
    soft_i, soft_q = burst_symbols(rng, 0, QPSK, 2)
    lane += [command(c, QPSK, 0, tag, 2)] + beats(c, tag, soft_i[:100], soft_q[:100], last=False)
    lane.append(marker(c, tag))
    lane_of(lane)

    # orphans: on an empty queue, with another tag than the head, an orphan abort, cut by a tag change
    c = next_carrier()
    lane = []
    soft_i, soft_q = soft_symbols(rng.integers(0, 2, 30), PSK8)
    lane += beats(c, tags.next(c), soft_i, soft_q)
    tag = tags.next(c)
    lane.append(command(c, PSK8, 6, tag, 1))
    lane += beats(c, tags.next(c), soft_i, soft_q)
    lane.append(marker(c, tags.next(c), abort=True))
    lane += beats(c, tags.next(c), soft_i[:5], soft_q[:5], last=False)
    soft_i, soft_q = burst_symbols(rng, 6, PSK8, 1)
    lane += beats(c, tag, soft_i, soft_q)
    lane_of(lane)

    # a full queue of commands, then its bursts
    c = next_carrier()
    lane = []
    queued = [normal(rng, c, tags.next(c), code=0, count=1) for _ in range(cmd_depth)]
    lane += [e for cmd, _ in queued for e in cmd] + [e for _, data in queued for e in data]
    lane_of(lane)

    lists += background(rng, tags, [next_carrier() for _ in range(3)], 2)
    events = interleave(rng, lists)
    return events + streams.directed(num_carriers)[0] if num_carriers <= 40 else events


def throughput(rng, num_carriers, lifting, mixed, codewords):
    """Every carrier in step with 8PSK bursts of noise, one rate or four rates across the carriers."""
    events = []
    lanes = []
    for carrier in range(num_carriers):
        rate = carrier % 4 if mixed else 0
        code = family.code_id(rate, lifting)
        tag = (0x100 * carrier + 1) & 0xFFFF
        soft_i, soft_q = noise_symbols(rng, codewords * symbols_per_codeword(code, PSK8), PSK8)
        events.append(command(carrier, PSK8, code, tag, codewords))
        lanes.append(beats(carrier, tag, soft_i, soft_q))
    # beats in symbol order across the carriers
    for position in range(max(len(lane) for lane in lanes)):
        for lane in lanes:
            if position < len(lane):
                events.append(lane[position])
    return events


def latency(rng, num_carriers, codes, modulations):
    """Single-codeword bursts of noise, one at a time on an idle bank."""
    events = []
    for number, (code, modulation) in enumerate((c, m) for c in codes for m in modulations):
        carrier = (5 * number) % num_carriers
        tag = 0x7000 + number
        soft_i, soft_q = noise_symbols(rng, symbols_per_codeword(code, modulation), modulation)
        events += [command(carrier, modulation, code, tag, 1)] + beats(carrier, tag, soft_i, soft_q)
        events.append(("idle",))
    return events


def registers(rng, num_carriers, cmd_depth):
    """Writes of every writable register, in and out of range, between short bursts."""
    tags = Tags(rng)
    events = []
    writes = [(0x0010, 1), (0x0010, 31), (0x0010, 0), (0x0010, 32), (0x0010, 12), (0x0014, 0xFFF),
              (0x0014, 0x1000), (0x0014, 32), (0x0018, 100), (0x0018, 64), (0x001C, 0), (0x001C, 200),
              (0x0000, 5), (0x0004, 5), (0x0020, 0), (0x0040, 1), (0x0012, 3), (0x000C, 1)]
    for address, value in writes:
        carrier = int(rng.integers(num_carriers))
        commands, data = normal(rng, carrier, tags.next(carrier), code=0, count=1)
        events += commands + data + [("write", address, value)]
    commands, data = normal(rng, 3, tags.next(3), code=0, count=1)
    return events + commands + data


def exact(rng, num_carriers, code, codewords, modulation, per_burst=4):
    """codewords of one code at the top of the model's Eb/N0 range for its rate, in bursts of per_burst
    codewords spread over every carrier."""
    tags = Tags(rng)
    ebn0 = streams.EBN0_RANGE[code >> 2][1] + (streams.EBN0_8PSK if modulation == PSK8 else 0.0)
    lists = [[] for _ in range(num_carriers)]
    for number in range(0, codewords, per_burst):
        carrier = (number // per_burst) % num_carriers
        count = min(per_burst, codewords - number)
        tag = tags.next(carrier)
        soft_i, soft_q = burst_symbols(rng, code, modulation, count, ebn0)
        lists[carrier] += [command(carrier, modulation, code, tag, count)] + beats(carrier, tag, soft_i, soft_q)
    return interleave(rng, lists, chunk=32)


def generate(spec, num_carriers, cmd_depth):
    rng = np.random.default_rng(spec.get("seed", 1))
    kind = spec["kind"]
    if kind == "model":
        return vectors.bank_events(spec["case"], rng, num_carriers, cmd_depth, spec.get("bursts", 40))
    if kind == "peak":
        return peak(rng, num_carriers, cmd_depth, spec.get("bursts", 60), spec.get("carriers"),
                    spec.get("max_codewords", 3))
    if kind == "l1":
        return review_l1(rng, num_carriers, cmd_depth)
    if kind == "l2":
        return review_l2(rng, num_carriers, cmd_depth, spec.get("windows", 48))
    if kind == "l3":
        return review_l3(rng, num_carriers, cmd_depth)
    if kind == "l6":
        return review_l6(rng, num_carriers, cmd_depth)
    if kind == "exact":
        return exact(rng, num_carriers, spec["code"], spec.get("codewords", 1000), spec.get("modulation", QPSK))
    if kind == "registers":
        return registers(rng, num_carriers, cmd_depth)
    if kind == "errors":
        return intake_errors(rng, num_carriers, cmd_depth)
    if kind == "throughput":
        lifting = {24: 0, 48: 1, 96: 2}[spec["lifting"]]
        return throughput(rng, num_carriers, lifting, spec.get("mixed", False), spec.get("codewords", 4))
    if kind == "latency":
        codes = spec.get("codes", family.all_ids())
        return latency(rng, num_carriers, codes, spec.get("modulations", [QPSK, PSK8]))
    raise ValueError(f"no stream kind {kind}")
