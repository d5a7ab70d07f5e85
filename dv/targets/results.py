import json
from dataclasses import dataclass, field

import numpy as np
from scipy.stats import beta, chi2, norm

CONFIDENCE = 0.95

OUTCOME_FOUND = 0
OUTCOME_MISSED = 1
OUTCOME_ABORTED = 2

# constellation angle of index 0 and points per turn
PSK = {"bpsk": (0.0, 2), "qpsk": (np.pi / 4, 4), "8psk": (0.0, 8)}


class LogError(ValueError):
    pass


def field_value(word, lsb, width, signed=False):
    value = (word >> lsb) & ((1 << width) - 1)
    if signed and value >> (width - 1):
        value -= 1 << width
    return value


# descriptor fields as (lsb, width, signed), as the interface specifies them
DESCRIPTOR_FIELDS = {
    "outcome": (0, 2, False),
    "reason": (4, 4, False),
    "carrier": (8, 8, False),
    "tag": (16, 16, False),
    "arrival": (32, 55, False),       # 1/256 symbol on the sample counter
    "frequency": (96, 16, True),      # cycles per sample x 2^16
    "tlock": (200, 1, False),
    "clock": (201, 1, False),
    "slips": (208, 4, False),
    "count": (216, 13, False),
    "erasures": (232, 13, False),
}


@dataclass
class Descriptor:
    outcome: int
    reason: int
    carrier: int
    tag: int
    arrival: int
    frequency: int
    tlock: int
    clock: int
    slips: int
    count: int
    erasures: int

    @classmethod
    def parse(cls, text):
        word = int(text, 16)
        return cls(**{name: field_value(word, *position)
                      for name, position in DESCRIPTOR_FIELDS.items()})


@dataclass
class Window:
    tag: int
    carrier: int
    info: dict
    truth: dict                  # the export's record: truth and the model's result
    desc: Descriptor = None
    soft: np.ndarray = None      # complex soft values, erasures as nan
    sent: np.ndarray = field(default=None, repr=False)

    @property
    def found(self):
        return self.desc.outcome == OUTCOME_FOUND

    def arrival_error(self):
        """Descriptor arrival against the generator's, in symbols."""
        return (self.desc.arrival - 128.0 * self.truth["arrival_truth"]) / 256.0

    def model_arrival_error(self):
        if self.truth.get("arrival_model") is None:
            return None
        return (self.truth["arrival_model"] - self.truth["arrival_truth"]) / 2.0

    def symbol_errors(self):
        offset, order = PSK[self.info["modulation"]]
        step = 2 * np.pi / order
        sent = np.round((np.angle(self.sent) - offset) / step).astype(np.int64) % order
        soft = np.nan_to_num(self.soft, nan=0.0)
        decided = np.round((np.angle(soft) - offset) / step).astype(np.int64) % order
        wrong = (decided != sent) | np.isnan(self.soft.real) | (soft == 0)
        return int(np.sum(wrong))


def read_lines(path):
    try:
        return path.read_text().splitlines()
    except OSError as error:
        raise LogError(f"cannot read {path}: {error}")


def read_soft(path):
    """Per carrier, the windows' bursts in stream order, each closed by its tlast beat, as (tag, kind,
    beats) with kind data, abort or marker."""
    bursts, open_ = {}, {}
    for number, line in enumerate(read_lines(path), 1):
        words = line.split()
        if len(words) != 4:
            raise LogError(f"{path.name}:{number}: unparsed line {line!r}")
        carrier, data, user, last = int(words[0]), int(words[1], 16), int(words[2], 16), int(words[3])
        soft_i = field_value(data, 0, 8, signed=True)
        soft_q = field_value(data, 8, 8, signed=True)
        erasure, abort, marker = (user >> 6) & 1, (user >> 7) & 1, (user >> 8) & 1
        tag = (user >> 9) & 0xFFFF
        burst = open_.setdefault(carrier, {"tag": tag, "kind": "data", "beats": []})
        if tag != burst["tag"]:
            raise LogError(f"{path.name}:{number}: tag {tag} inside the burst of tag {burst['tag']}")
        if marker:
            if burst["beats"] or not last:
                raise LogError(f"{path.name}:{number}: no-data marker inside a burst or without tlast")
            burst["kind"] = "marker"
        elif abort:
            burst["kind"] = "abort"
            burst["beats"].append(None)
        else:
            burst["beats"].append(complex(np.nan, np.nan) if erasure else complex(soft_i, soft_q))
        if last:
            bursts.setdefault(carrier, []).append((burst["tag"], burst["kind"], burst["beats"]))
            del open_[carrier]
    if open_:
        raise LogError(f"{path.name}: bursts without tlast on carriers {sorted(open_)}")
    return bursts


def read_truth_symbols(path):
    symbols = {}
    lines = read_lines(path)
    position = 0
    while position < len(lines):
        words = lines[position].split()
        if len(words) != 4 or words[0] != "burst":
            raise LogError(f"{path.name}:{position + 1}: expected a burst header")
        carrier, tag, length = int(words[1]), int(words[2]), int(words[3])
        rows = [line.split() for line in lines[position + 1:position + 1 + length]]
        symbols[(carrier, tag)] = np.array([float(i) + 1j * float(q) for i, q in rows])
        position += 1 + length
    return symbols


def collect(outdir, vectors, meta):
    """Join the bench's descriptor and soft logs with the generator's truth, window by window."""
    truth = {(item["carrier"], item["tag"]): item
             for item in json.loads((vectors / "truth.json").read_text())}
    sent = read_truth_symbols(vectors / "truth_symbols.txt")
    soft = read_soft(outdir / "soft.log")
    windows = {}
    for (carrier, tag), record in truth.items():
        windows[(carrier, tag)] = Window(tag, carrier, meta[tag], record,
                                         sent=sent.get((carrier, tag)))

    closed = {}
    for carrier, carrier_bursts in soft.items():
        for tag, kind, beats in carrier_bursts:
            if (carrier, tag) in closed:
                raise LogError(f"soft.log: second tlast for carrier {carrier} tag {tag}")
            closed[(carrier, tag)] = (kind, beats)
    for number, line in enumerate(read_lines(outdir / "desc.log"), 1):
        try:
            desc = Descriptor.parse(line.strip())
        except ValueError:
            raise LogError(f"desc.log:{number}: unparsed line {line!r}")
        window = windows.get((desc.carrier, desc.tag))
        if window is None:
            raise LogError(f"desc.log:{number}: no window for carrier {desc.carrier} tag {desc.tag}")
        if window.desc is not None:
            raise LogError(f"desc.log:{number}: second descriptor for tag {desc.tag}")
        window.desc = desc
        kind, beats = closed.pop((desc.carrier, desc.tag), (None, None))
        if kind is None:
            raise LogError(f"desc.log:{number}: window tag {desc.tag} has no tlast on the soft stream")
        if desc.outcome == OUTCOME_FOUND:
            if kind != "data":
                raise LogError(f"desc.log:{number}: found burst tag {desc.tag} ends in a {kind} beat")
            window.soft = np.array(beats)
        elif kind == "data":
            raise LogError(f"desc.log:{number}: window tag {desc.tag} is not found but sent data")
    silent = [tag for (_, tag), window in windows.items() if window.desc is None]
    if silent:
        raise LogError(f"{len(silent)} windows without a descriptor (first tag {silent[0]})")
    if closed:
        raise LogError(f"soft bursts without a descriptor: carrier and tag {sorted(closed)[:4]}")
    return sorted(windows.values(), key=lambda window: window.tag)


# intervals at CONFIDENCE, two-sided

def wilson(successes, total):
    if total == 0:
        return 0.0, 1.0
    z = norm.isf((1 - CONFIDENCE) / 2)
    p = successes / total
    centre = (p + z * z / (2 * total)) / (1 + z * z / total)
    half = z * np.sqrt(p * (1 - p) / total + z * z / (4 * total * total)) / (1 + z * z / total)
    return max(0.0, centre - half), min(1.0, centre + half)


def clopper_pearson(successes, total):
    tail = (1 - CONFIDENCE) / 2
    low = 0.0 if successes == 0 else float(beta.ppf(tail, successes, total - successes + 1))
    high = 1.0 if successes == total else float(beta.ppf(1 - tail, successes + 1, total - successes))
    return low, high


def rms_interval(errors):
    """RMS and its chi-square interval, taking the errors as zero-mean Gaussian."""
    errors = np.asarray(errors, dtype=float)
    count = len(errors)
    total = float(np.sum(errors ** 2))
    tail = (1 - CONFIDENCE) / 2
    return (np.sqrt(total / count), np.sqrt(total / chi2.isf(tail, count)),
            np.sqrt(total / chi2.ppf(tail, count)))


def percent(value):
    return f"{100 * value:.2f} %"
