"""Turn the model's vector export into the files the testbench reads.

The bench reads integers only: soft values in thousandths of a soft LSB,
arrival times in 1/256 symbol, frequencies in 2^-16 cycle per sample.
"""

import importlib
import json
import pathlib

MODEL_PACKAGE = "cnrmodel"

PREAMBLE_BASE = 0x2000
PREAMBLE_STRIDE = 32
CARRIER_CFG_BASE = 0x1000
CARRIER_CFG_STRIDE = 16
SHIFTS_ADDRESS = 0x0020

# soft LSB against sat8(round(32 z)) of the model, derived in doc/model.rst
SOFT_BOUND = 1

OUTCOMES = {"found": 0, "missed": 1, "aborted": 2}

# descriptor expectations a test file may set per tag, with the bench's value for "no check"
EXPECT_FIELDS = ("outcome", "reason", "count", "truncated", "overflow", "erasures", "abort", "gap", "slips",
                 "clock", "noise")
UNCHECKED = -1
SLIPS_MAX = 15

OUTCOME_FOUND = 0
OUTCOME_MISSED = 1
OUTCOME_ABORTED = 2
REASON_NO_PEAK = 1
# reasons of a burst missed at its last preamble symbol after the tracking state
PREAMBLE_END_REASONS = (4, 5, 6)
# lock metrics go to the bench in 2^-16 rad^2, the register's scale
METRIC_SCALE = 1 << 16
# class margins go to the bench in 10^-4 dB
MARGIN_SCALE = 10000


class VectorError(ValueError):
    pass


def data_lines(path):
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.split("#", 1)[0].strip()
        if line:
            yield number, line.split()


def soft_bound(test):
    if "soft_bound" in test:
        return test["soft_bound"], "test file"
    return SOFT_BOUND, "model derivation"


def convert_commands(source, target):
    lines = []
    for number, words in data_lines(source):
        if len(words) != 2 or len(words[1]) > 32:
            raise VectorError(f"{source.name}:{number}: expected CYCLE HEX128")
        lines.append(f"{int(words[0], 16)} {int(words[1], 16):032x}")
    target.write_text("\n".join(lines) + "\n")
    return len(lines)


def convert_registers(vectors, target, num_carriers, extra_regs):
    """Preamble tables, carrier configuration and shifts as register writes."""
    lines = []
    pre = vectors / "pre.hex"
    for number, words in data_lines(pre):
        if len(words) != 3:
            raise VectorError(f"{pre.name}:{number}: expected CARRIER WORD VALUE")
        carrier, word, value = (int(word, 16) for word in words)
        if carrier < num_carriers:
            lines.append((PREAMBLE_BASE + PREAMBLE_STRIDE * carrier + 4 * word, value))

    carriers = vectors / "carriers.txt"
    acq_shift = None
    if carriers.exists():
        for raw in carriers.read_text().splitlines():
            if raw.startswith("# acq_shift"):
                acq_shift = int(raw.split()[2])
        for number, words in data_lines(carriers):
            if len(words) != 6:
                raise VectorError(f"{carriers.name}:{number}: expected 6 fields")
            carrier, rolloff, pattern = int(words[0]), int(words[1]), int(words[2], 16)
            if carrier < num_carriers:
                lines.append((CARRIER_CFG_BASE + CARRIER_CFG_STRIDE * carrier,
                              1 | rolloff << 1 | pattern << 4))
    if acq_shift is not None:
        params = importlib.import_module(f"{MODEL_PACKAGE}.params")
        lines.append((SHIFTS_ADDRESS, params.DC_SHIFT | acq_shift << 8))

    lines += extra_regs
    target.write_text("".join(f"{address:04x} {value:08x}\n" for address, value in lines))


def window_records(source):
    """The export's record of every window, in command order."""
    if not source.exists():
        raise VectorError(f"model export lacks {source.name}")
    return json.loads(source.read_text())


def lock_flags(record, model_outcome, model_reason, outcome, reason, abort):
    """tlock, clock and the lock without the class test that a window ending with outcome and
    reason reports, from the model's record. A window whose burst sent every soft symbol and
    tlast before an aborted descriptor (abort 0) keeps the flags of the burst as found. Every
    other aborted window was cut or never launched, and it and a window without a peak report
    zero. Otherwise they are the model's own flags where the outcome is the model's, and the
    flags the model gives the burst as found (at its last strobe) or as missed at its last
    preamble symbol. UNCHECKED where the model has no value for that end, and the lock is
    UNCHECKED wherever the flag is zero by rule."""
    if outcome == OUTCOME_ABORTED and abort == 0:
        if "clock_found" not in record:
            return UNCHECKED, UNCHECKED, UNCHECKED
        return int(record["tlock"]), int(record["clock_found"]), int(record["lock_found"])
    if outcome == OUTCOME_ABORTED or (outcome == OUTCOME_MISSED and reason == REASON_NO_PEAK):
        return 0, 0, UNCHECKED
    if "tlock" not in record:
        return UNCHECKED, UNCHECKED, UNCHECKED
    if (outcome, reason) == (model_outcome, model_reason):
        return int(record["tlock"]), int(record["clock"]), int(record.get("lock", UNCHECKED))
    if "clock_found" not in record:
        return UNCHECKED, UNCHECKED, UNCHECKED
    if outcome == OUTCOME_FOUND:
        return int(record["tlock"]), int(record["clock_found"]), int(record["lock_found"])
    if outcome == OUTCOME_MISSED and reason in PREAMBLE_END_REASONS:
        return int(record["tlock"]), int(record["clock_missed"]), int(record["lock_missed"])
    return UNCHECKED, UNCHECKED, UNCHECKED


def model_locks(record):
    """The model's lock terms of a launched burst for the bench's messages and for an RTL outcome
    other than the expected one: timing lock, the clock flag as found and as missed at the last
    preamble symbol, class, Q_HOLD, the lock metric at either end, the last strobe, the lock
    without the class test as found and as missed, and the class margin with the bounds within
    which the model puts the margin of the RTL's sample words (doc/model.rst, class margin), an
    empty window of 1 to -1 where the class test has no threshold."""
    if "clock_found" not in record:
        return [UNCHECKED] * 13
    if record.get("hold_margin") is None:
        margins = [0, 1, -1]
    else:
        margins = [round(record[name] * MARGIN_SCALE)
                   for name in ("hold_margin", "hold_low", "hold_high")]
    return [int(record["tlock"]), int(record["clock_found"]), int(record["clock_missed"]),
            int(record["esn0_class"]), int(record["q_hold"]),
            round(record["lock_metric_found"] * METRIC_SCALE),
            round(record["lock_metric_missed"] * METRIC_SCALE), int(record["last_strobe"]),
            int(record["lock_found"]), int(record["lock_missed"])] + margins


def convert_desc(source, target, expects=(), records=None):
    """One line per window and alternative, in command order:
    index carrier tag outcome reason count arrival truth frequency truth_valid
    truncated overflow erasures_min erasures_max abort gap slips echo alternative clock tlock lock
    model_tlock clock_found clock_missed class q_hold metric_found metric_missed last_strobe
    lock_found lock_missed margin margin_low margin_high noise (arrival and truth in 1/256
    symbol, metrics in 2^-16 rad^2, margins in 10^-4 dB, noise 1 where a found descriptor must
    not have both tlock and clock set). Expectations of the test file replace
    the model's outcome, reason and count, and set the status checks of the window with that
    tag. The slip count of a window the model finds is the model's, as is that of a burst sent
    in full ahead of an aborted descriptor, and an expected count must agree with it, as must an
    expected clock flag with the model's (lock_flags). echo is 1
    for a burst sent with an echo. An expectation 'or' starts another alternative of the window,
    numbered from 0, and one without fields is the model's outcome."""
    by_tag = {}
    for tag, field, values in expects:
        alternatives = by_tag.setdefault(tag, [{}])
        if field == "or":
            alternatives.append({})
            continue
        if field not in EXPECT_FIELDS:
            raise VectorError(f"expect: unknown field {field}")
        alternatives[-1][field] = values
    used = set()
    lines = []
    kept = []
    for index, (number, words) in enumerate(data_lines(source)):
        if len(words) != 8:
            raise VectorError(f"{source.name}:{number}: expected 8 fields")
        model_outcome = OUTCOMES.get(words[0].lower())
        model_outcome = int(words[0]) if model_outcome is None else model_outcome
        model_reason, tag, carrier = int(words[1]), int(words[2]), int(words[3])
        arrival = 0 if words[4] == "-" else int(words[4])
        frequency = 0 if words[5] == "-" else int(words[5])
        model_count = int(words[6])
        truth_valid = words[7] != "-"
        truth = int(round(float(words[7]))) if truth_valid else 0
        model_found = model_outcome == 0
        record = records[index] if records is not None and index < len(records) else {}
        model = record.get("slips")
        echo = int(record.get("truth_echo_db") is not None)
        locks = " ".join(str(value) for value in model_locks(record))

        if tag in by_tag:
            used.add(tag)
        keeps = set()
        for alternative, want in enumerate(by_tag.get(tag, [{}])):
            outcome = int(want.get("outcome", [model_outcome])[0])
            reason = int(want.get("reason", [model_reason])[0])
            count = int(want.get("count", [model_count])[0])
            truncated = int(want.get("truncated", [0])[0])
            overflow = int(want.get("overflow", [UNCHECKED])[0])
            erasures = want.get("erasures", [UNCHECKED, UNCHECKED])
            if len(erasures) == 1:
                erasures = erasures * 2
            abort = int(want.get("abort", [UNCHECKED])[0])
            gap = int(want.get("gap", [UNCHECKED])[0])
            noise = int(want.get("noise", [0])[0])
            if noise not in (0, 1):
                raise VectorError(f"expect: tag {tag} noise must be 0 or 1")
            tlock, clock, lock = lock_flags(record, model_outcome, model_reason, outcome, reason,
                                            abort)
            if "clock" in want:
                wanted = int(want["clock"][0])
                if clock != UNCHECKED and wanted != clock:
                    raise VectorError(f"expect: tag {tag} expects clock {wanted}, the model "
                                      f"gives {clock}")
                clock = wanted
            # the descriptor's 4-bit slip field saturates
            slip_count = UNCHECKED
            if outcome == OUTCOME_FOUND and model_found and model is not None:
                slip_count = min(int(model), SLIPS_MAX)
            elif outcome == OUTCOME_ABORTED and abort == 0 and "slips_found" in record:
                slip_count = min(int(record["slips_found"]), SLIPS_MAX)
            if "slips" in want and int(want["slips"][0]) != slip_count:
                raise VectorError(f"expect: tag {tag} expects {want['slips'][0]} slips, the model "
                                  f"counts {'none' if model is None else model}")

            lines.append(f"{index} {carrier} {tag} {outcome} {reason} {count} {arrival} {truth} "
                         f"{frequency} {int(truth_valid)} {truncated} {overflow} "
                         f"{int(erasures[0])} {int(erasures[1])} {abort} {gap} {slip_count} {echo} "
                         f"{alternative} {clock} {tlock} {lock} {locks} {noise}")
            # the model's soft symbols stay expected where the window is still found, where the
            # burst ends in an abort beat, or where it is sent in full ahead of a descriptor that
            # is not found
            keeps.add(outcome == 0 or abort in (0, 1))
        if len(keeps) != 1:
            raise VectorError(f"expect: the alternatives of tag {tag} disagree on whether the "
                              "model's soft symbols are sent")
        kept.append((model_found, keeps.pop()))
    missing = set(by_tag) - used
    if missing:
        raise VectorError(f"expect: no window with tag {', '.join(map(str, sorted(missing)))}")
    target.write_text("\n".join(lines) + "\n")
    return kept


def first_alternatives(desc_lines):
    """The descriptor lines of alternative 0, one per window."""
    return [line for line in desc_lines if line.split()[18] == "0"]


def convert_soft(source, target, desc_lines, kept):
    """Bursts in command order: a line 'burst INDEX CARRIER N', then N lines 'I Q'
    with the model's soft values (32 z) in thousandths of a soft LSB."""
    found = [(line.split(), keep) for line, (model_found, keep) in zip(desc_lines, kept)
             if model_found]
    lines = []
    rows = list(data_lines(source))
    position = 0
    burst = 0
    while position < len(rows):
        number, words = rows[position]
        if words[0] != "burst" or len(words) != 4:
            raise VectorError(f"{source.name}:{number}: expected 'burst CARRIER TAG N'")
        carrier, tag, length = int(words[1]), int(words[2]), int(words[3])
        if burst >= len(found) or int(found[burst][0][1]) != carrier \
                or int(found[burst][0][2]) != tag:
            raise VectorError(f"{source.name}:{number}: burst {burst} has no found window")
        symbols = rows[position + 1:position + 1 + length]
        if len(symbols) != length or any(len(words) != 2 for _, words in symbols):
            raise VectorError(f"{source.name}:{number}: burst {burst} is short of symbols")
        if found[burst][1]:
            lines.append(f"burst {found[burst][0][0]} {carrier} {length}")
            lines += [f"{round(float(i) * 1000)} {round(float(q) * 1000)}"
                      for _, (i, q) in symbols]
        position += 1 + length
        burst += 1
    target.write_text("\n".join(lines) + "\n")


STREAM_KINDS = {"none": 0, "data": 1, "abort": 2, "marker": 3}


def convert_stream(source, target, desc_lines):
    """One line per window in command order: 'index carrier tag kinds', where kinds has bit 'kind'
    set for each way in which one of the window's alternatives ends on the soft stream (0 no
    stream, 1 data ending in tlast, 2 abort beat, 3 no-data marker). The model gives data or a
    marker. A test expectation that the window is not found gives an abort beat with 'abort 1',
    the full data with 'abort 0' and a marker otherwise."""
    rows = list(data_lines(source))
    windows = {}
    for desc in desc_lines:
        windows.setdefault(desc.split()[0], []).append(desc.split())
    if len(rows) != len(windows):
        raise VectorError(f"{source.name}: {len(rows)} windows, the descriptors have "
                          f"{len(windows)}")
    lines = []
    for (number, words), alternatives in zip(rows, windows.values()):
        if len(words) != 4 or words[2] not in STREAM_KINDS:
            raise VectorError(f"{source.name}:{number}: expected CARRIER TAG KIND BEATS")
        index, carrier, tag = alternatives[0][0:3]
        if (words[0], words[1]) != (carrier, tag):
            raise VectorError(f"{source.name}:{number}: window {index} is not carrier {carrier} "
                              f"tag {tag}")
        kinds = 0
        for fields in alternatives:
            outcome, abort = int(fields[3]), int(fields[14])
            kind = words[2]
            if kind != "none":
                if outcome == 0 or abort == 0:
                    kind = "data"
                elif abort == 1:
                    kind = "abort"
                else:
                    kind = "marker"
            kinds |= 1 << STREAM_KINDS[kind]
        lines.append(f"{index} {carrier} {tag} {kinds}")
    target.write_text("\n".join(lines) + "\n")


def convert_states(source, target, windows):
    """Decision states of every window in command order: a line 'window INDEX CARRIER TAG
    LAUNCHED TIMING_LOCK TRAINING_END CARRIER_LOCK SEED N', then the N data decisions (slicer
    positions 0 to 7) as lines of digits."""
    rows = list(data_lines(source))
    lines = []
    position = 0
    index = 0
    while position < len(rows):
        number, words = rows[position]
        if words[0] != "window" or len(words) != 9:
            raise VectorError(f"{source.name}:{number}: expected 'window TAG CARRIER LAUNCHED "
                              "TIMING TRAINING CARRIER SEED N'")
        count = int(words[8])
        digits = ""
        position += 1
        while len(digits) < count and position < len(rows):
            digits += rows[position][1][0]
            position += 1
        if len(digits) != count or not set(digits) <= set("01234567"):
            raise VectorError(f"{source.name}:{number}: window {index} is short of decisions")
        lines.append(f"window {index} {words[2]} {words[1]} {' '.join(words[3:9])}")
        lines += [digits[first:first + 64] for first in range(0, count, 64)]
        index += 1
    if index != windows:
        raise VectorError(f"{source.name}: {index} windows, the descriptors have {windows}")
    target.write_text("\n".join(lines) + "\n")


def convert_estimates(source, target):
    """Model and truth estimates per window, as text for the estimator log.
    Frequencies become fractions of the symbol rate, arrivals stay in frames."""
    lines = []
    windows = json.loads(source.read_text()) if source.exists() else []

    def value(item, key, scale=1.0, digits=4):
        return "-" if item.get(key) is None else f"{item[key] * scale:.{digits}f}"

    for item in windows:
        lines.append(f"{item['carrier']} {item['tag']} model arrival {value(item, 'arrival_model')} "
                     f"frequency {value(item, 'freq_model', 2.0, 5)} "
                     f"coarse {value(item, 'coarse_freq', 2.0, 5)} "
                     f"peak {value(item, 'peak_s', digits=0)} runner {value(item, 'runner_s', digits=0)} "
                     f"threshold {value(item, 'threshold', digits=0)} "
                     f"truth arrival {value(item, 'arrival_truth')} "
                     f"frequency {value(item, 'truth_freq', 2.0, 5)}")
    target.write_text("".join(line + "\n" for line in lines))


def prepare(test, vectors, outdir):
    vectors = pathlib.Path(vectors)
    outdir = pathlib.Path(outdir)
    need = ["samples.hex", "commands.hex", "pre.hex", "expected_soft.txt", "expected_desc.txt",
            "expected_states.txt", "expected_stream.txt"]
    missing = [name for name in need if not (vectors / name).exists()]
    if missing:
        raise VectorError(f"model export lacks {', '.join(missing)}")
    files = {
        "samples": vectors / "samples.hex",
        "commands": outdir / "cmd.txt",
        "regs": outdir / "regs.txt",
        "events": outdir / "events.txt",
        "exp_desc": outdir / "exp_desc.txt",
        "exp_soft": outdir / "exp_soft.txt",
        "exp_stream": outdir / "exp_stream.txt",
        "estimates": outdir / "model_estimates.txt",
        "states": outdir / "exp_states.txt",
    }
    convert_commands(vectors / "commands.hex", files["commands"])
    convert_registers(vectors, files["regs"], test["params"]["NUM_CARRIERS"], test["regs"])
    kept = convert_desc(vectors / "expected_desc.txt", files["exp_desc"], test.get("expects", ()),
                        window_records(vectors / "truth.json"))
    convert_soft(vectors / "expected_soft.txt", files["exp_soft"],
                 first_alternatives(files["exp_desc"].read_text().splitlines()), kept)
    convert_stream(vectors / "expected_stream.txt", files["exp_stream"],
                   files["exp_desc"].read_text().splitlines())
    convert_states(vectors / "expected_states.txt", files["states"], len(kept))
    convert_estimates(vectors / "truth.json", files["estimates"])
    files["events"].write_text("".join(f"{at} {event}\n" for at, event in test["events"]))
    files["soft_bound"], files["bound_source"] = soft_bound(test)
    return files
