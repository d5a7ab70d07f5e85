import collections

import numpy as np

from . import demapper, family, layered
from .mapper import BITS, BPSK, PSK8, QPSK

DECODED = 0
FAILED = 1
NOT_RECEIVED = 2
ABORTED = 3
ORPHAN = 4
REJECTED = 5

RESERVED_MASK = 0xFFFF_FFE0_0000_C000

REG_CONTROL = 0x000C
REG_MAX_ITER = 0x0010
REG_SCALE = {0x0014: BPSK, 0x0018: QPSK, 0x001C: PSK8}
SCALE_MAX = 0xFFF

COUNTERS = ("BURSTS", "CODEWORDS", "FAILURES", "ORPHANS", "SKIPPED", "DROPPED_BITS", "REJECTED")
COUNTER_ADDRESS = dict(zip(COUNTERS, range(0x0020, 0x003C, 4)))


class ModelError(Exception):
    """A stimulus that the ports could not have accepted in this order."""


def status_word(carrier, tag, index=0, last=1, code=0, modulation=0, outcome=DECODED, truncated=0,
                iterations=0, erasures=0):
    return ((carrier & 0xFF) | (tag & 0xFFFF) << 8 | (index & 0x1F) << 24 | (last & 1) << 29
            | (code & 0xF) << 30 | (modulation & 3) << 34 | (outcome & 7) << 36 | (truncated & 1) << 39
            | (iterations & 0x1F) << 40 | (erasures & 0xFFF) << 48)


def status_fields(word):
    return {"carrier": word & 0xFF, "tag": (word >> 8) & 0xFFFF, "index": (word >> 24) & 0x1F,
            "last": (word >> 29) & 1, "code": (word >> 30) & 0xF, "modulation": (word >> 34) & 3,
            "outcome": (word >> 36) & 7, "truncated": (word >> 39) & 1, "iterations": (word >> 40) & 0x1F,
            "erasures": (word >> 48) & 0xFFF}


def command_word(carrier, modulation, rate, lifting, tag, count, reserved=0):
    return ((carrier & 0xFF) | (modulation & 3) << 8 | (rate & 3) << 10 | (lifting & 3) << 12
            | (tag & 0xFFFF) << 16 | (count & 0x1F) << 32 | reserved)


def beat_user(carrier, tag, erasure=0, abort=0, no_data=0):
    return (carrier & 0x3F) | (erasure & 1) << 6 | (abort & 1) << 7 | (no_data & 1) << 8 | (tag & 0xFFFF) << 9


def soft_data(soft_i, soft_q):
    return (soft_i & 0xFF) | (soft_q & 0xFF) << 8


def pack_words(bits):
    """Bits in order into 64-bit words, bit k at bit k mod 64 of word k // 64."""
    bits = np.asarray(bits, dtype=np.uint64)
    words = []
    for start in range(0, len(bits), 64):
        chunk = bits[start:start + 64]
        words.append(int((chunk << np.arange(len(chunk), dtype=np.uint64)).sum()))
    return words


def keep_of(k):
    """tkeep of the last beat of a K-bit packet."""
    tail = (k % 64) // 8
    return 0xFF if tail == 0 else (1 << tail) - 1


def packet(bits, carrier):
    """Data beats (tdata, tkeep, tuser, tlast) of a codeword's information bits."""
    words = pack_words(bits)
    beats = []
    for number, word in enumerate(words):
        last = number == len(words) - 1
        beats.append((word, keep_of(len(bits)) if last else 0xFF, carrier, int(last)))
    return beats


class Command:
    def __init__(self, word):
        self.word = word
        self.carrier = word & 0xFF
        self.modulation = (word >> 8) & 3
        self.code = (word >> 10) & 0xF
        self.tag = (word >> 16) & 0xFFFF
        self.count = (word >> 32) & 0x1F
        self.rejected = (self.modulation == 3 or not family.valid(self.code) or self.count == 0
                         or word & RESERVED_MASK != 0)
        if not self.rejected:
            self.n = family.sizes(self.code)[0]
        self.bits = 0
        self.beats = 0
        self.llrs = []
        self.erasures = 0


class Burst:
    def __init__(self, tag, command=None):
        self.tag = tag
        self.command = command


class Entry:
    """One status beat of a carrier's output and, for a decoded codeword, its data packet."""

    def __init__(self, status, job=None):
        self.status = status
        self.job = job
        self.data = []


class Carrier:
    def __init__(self):
        self.queue = collections.deque()
        self.burst = None


class Bank:
    def __init__(self, num_carriers=32, cmd_depth=16):
        self.num_carriers = num_carriers
        self.cmd_depth = cmd_depth
        self.epochs = []
        self.reset()

    def reset(self):
        """The decoder's reset: queues, slots, runs, counters and registers are cleared, and the
        outputs still owed are lost, so the epoch before it ends cut."""
        if self.epochs:
            self.resolve()
            self.epochs[-1]["cut"] = True
        self.outputs = collections.defaultdict(list)
        self.epochs.append({"outputs": self.outputs, "cut": False})
        self.carriers = [Carrier() for _ in range(self.num_carriers)]
        self.counters = dict.fromkeys(COUNTERS, 0)
        self.max_iter = layered.MAX_ITER_DEFAULT
        self.scales = dict(demapper.RESET_SCALES)
        self.pending = []

    # registers

    def write(self, address, value):
        """A register write. Returns False where the port answers SLVERR."""
        if address == REG_CONTROL:
            if value & 1:
                self.resolve()
                self.counters = dict.fromkeys(COUNTERS, 0)
            return True
        if address == REG_MAX_ITER:
            if not 1 <= value <= 31:
                return False
            self.max_iter = value
            return True
        if address in REG_SCALE:
            if value > SCALE_MAX:
                return False
            self.scales[REG_SCALE[address]] = value
            return True
        return False

    # commands

    def command(self, word):
        command = Command(word)
        if command.carrier >= self.num_carriers:
            self.counters["REJECTED"] += 1
            self._emit(command.carrier, self._rejected_status(command))
            return
        state = self.carriers[command.carrier]
        if len(state.queue) >= self.cmd_depth:
            raise ModelError(f"command for carrier {command.carrier} taken while its queue is full")
        if command.rejected:
            self.counters["REJECTED"] += 1
        state.queue.append(command)

    # soft beats

    def beat(self, data, user, last):
        carrier = user & 0x3F
        erasure = (user >> 6) & 1
        abort = (user >> 7) & 1
        no_data = (user >> 8) & 1
        tag = (user >> 9) & 0xFFFF
        carries_bits = not abort and not no_data

        if carrier >= self.num_carriers:
            if carries_bits:
                self.counters["DROPPED_BITS"] += 1
            return
        state = self.carriers[carrier]

        # a tag change closes the open burst before the beat is taken
        if state.burst is not None and state.burst.tag != tag:
            self._close(carrier, state, truncate=True)
        if state.burst is None:
            head = state.queue[0] if state.queue else None
            state.burst = Burst(tag, head if head is not None and head.tag == tag else None)
        burst = state.burst

        if burst.command is None:
            if carries_bits:
                self.counters["DROPPED_BITS"] += 1
            if last or abort or no_data:
                self._close(carrier, state)
            return

        command = burst.command
        if carries_bits:
            self._take(carrier, command, data, erasure)
        if abort:
            self._close(carrier, state, aborted=True)
        elif last or no_data:
            self._close(carrier, state, truncate=True)

    def _take(self, carrier, command, data, erasure):
        command.beats += 1
        if command.rejected:
            width = BITS.get(command.modulation, 1)
            self.counters["DROPPED_BITS"] += width
            return
        width = BITS[command.modulation]
        if command.bits >= command.count * command.n:
            self.counters["DROPPED_BITS"] += width
            return
        if erasure:
            llrs = np.zeros(width, dtype=np.int64)
            command.erasures += width
        else:
            soft_i = np.int64(((data & 0xFF) ^ 0x80) - 0x80)
            soft_q = np.int64((((data >> 8) & 0xFF) ^ 0x80) - 0x80)
            llrs = demapper.demap(soft_i[None], soft_q[None], command.modulation,
                                  self.scales[command.modulation])
        command.llrs.append(llrs)
        command.bits += width
        if command.bits % command.n == 0:
            self._complete(carrier, command, truncated=False)

    def _complete(self, carrier, command, truncated):
        """Hand the codeword being filled to the decoder, padded with zero LLRs."""
        index = (command.bits - 1) // command.n
        llrs = np.concatenate(command.llrs)
        llrs = np.concatenate([llrs, np.zeros(command.n - len(llrs), dtype=np.int64)])
        job = {"code": command.code, "llrs": llrs, "max_iter": self.max_iter}
        status = self._command_status(command, index, DECODED, truncated=int(truncated),
                                      erasures=command.erasures)
        entry = Entry(status, job)
        self.pending.append((carrier, entry))
        self._emit(carrier, entry)
        command.llrs = []
        command.erasures = 0

    def _close(self, carrier, state, truncate=False, aborted=False):
        burst = state.burst
        state.burst = None
        command = burst.command
        if command is None:
            self.counters["ORPHANS"] += 1
            self._emit(carrier, status_word(carrier, burst.tag, outcome=ORPHAN))
            return

        state.queue.popleft()
        if command.beats:
            self.counters["BURSTS"] += 1
        if command.rejected:
            self._emit(carrier, self._rejected_status(command))
            return

        complete = command.bits // command.n
        partial = command.bits % command.n != 0
        if aborted:
            first = complete
            reason = ABORTED
        else:
            if command.bits == 0:
                self.counters["SKIPPED"] += 1
            if partial and complete < command.count:
                self._complete(carrier, command, truncated=True)
                complete += 1
            first = complete
            reason = NOT_RECEIVED
        for index in range(first, command.count):
            self._emit(carrier, self._command_status(command, index, reason))

    def _command_status(self, command, index, outcome, truncated=0, erasures=0):
        return status_word(command.carrier, command.tag, index, int(index == command.count - 1),
                           command.code, command.modulation, outcome, truncated, 0, erasures)

    def _rejected_status(self, command):
        return status_word(command.carrier, command.tag, 0, 1, command.code, command.modulation, REJECTED)

    def _emit(self, carrier, item):
        self.outputs[carrier].append(item if isinstance(item, Entry) else Entry(item))

    # decoding

    def resolve(self):
        """Decode every codeword handed over so far, in batches of one code and MAX_ITER."""
        groups = collections.defaultdict(list)
        for carrier, entry in self.pending:
            groups[(entry.job["code"], entry.job["max_iter"])].append((carrier, entry))
        for (code, max_iter), items in groups.items():
            llrs = np.stack([entry.job["llrs"] for _, entry in items])
            bits, iterations, outcome = layered.decode(family.code(code), llrs, max_iter)
            for (carrier, entry), word_bits, count, result in zip(items, bits, iterations, outcome):
                entry.status |= (int(result) & 7) << 36 | (int(count) & 0x1F) << 40
                entry.data = packet(word_bits, carrier)
                entry.job = None
                self.counters["CODEWORDS"] += 1
                if result == FAILED:
                    self.counters["FAILURES"] += 1
        self.pending = []

    def results(self):
        """Per epoch, {'cut': ended by a reset, 'outputs': {carrier: [Entry]}}."""
        self.resolve()
        return self.epochs


def run(events, num_carriers=32, cmd_depth=16):
    """Run an event list: ('command', word), ('beat', tdata, tuser, tlast),
    ('write', address, value) and ('reset',), in the order the ports accept them."""
    bank = Bank(num_carriers, cmd_depth)
    for event in events:
        kind = event[0]
        if kind == "command":
            bank.command(event[1])
        elif kind == "beat":
            bank.beat(*event[1:4])
        elif kind == "write":
            bank.write(event[1], event[2])
        elif kind == "reset":
            bank.reset()
        else:
            raise ValueError(kind)
    bank.resolve()
    return bank
