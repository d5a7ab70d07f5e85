import numpy as np

import results
from cnrmodel import generator, params, receiver
from cnrmodel.generator import BurstSpec
from impl_loss import theory_esn0_db, theory_ser

NUM_CARRIERS = 32
FIRST_START = 320
GUARD = 64
COMMAND_LEAD = 256

# miss causes in the order the burst meets them
CAUSES = ("detector", "timing", "training", "carrier", "capture", "ambiguity", "other")
CAUSE_OF_REASON = {1: "detector", 2: "timing", 3: "training", 4: "carrier", 5: "capture",
                   6: "ambiguity"}
REASON_FREQUENCY = 5

# a found burst counts as detected when its arrival lies within one sample of the truth
LOCATE_LIMIT = 128


class Plan:
    """Bursts and empty windows laid out one after the other on every carrier."""

    def __init__(self, seed):
        self.rng = np.random.default_rng(seed)
        self.cursor = [FIRST_START] * NUM_CARRIERS
        self.carriers = {}
        self.bursts = []
        self.commands = []
        self.meta = {}
        self.tag = 0

    def carrier(self, carrier, esn0_db=None, rolloff=0.25, pilot_pattern=0, noise_rms=None):
        if noise_rms is None:
            noise_rms = receiver.default_noise(esn0_db)
        self.carriers[carrier] = {"rolloff": rolloff, "noise_rms": round(float(noise_rms), 3),
                                  "pilot_pattern": pilot_pattern}

    def next_tag(self, info):
        self.tag += 1
        self.meta[self.tag] = info
        return self.tag

    def burst(self, carrier, info, modulation="qpsk", preamble=64, payload=32, esn0_db=10.0,
              freq=None, freq_range=0.02, ppm_range=100.0, echo_db=None, pilot_len=0,
              pilot_spacing=16, window=16):
        rng = self.rng
        start = self.cursor[carrier]
        middle = start + params.SPS * window // 2
        arrival = middle + int(rng.integers(-window // 2, window // 2)) + rng.uniform()
        spec = {
            "carrier": carrier, "modulation": modulation, "preamble": preamble,
            "payload": payload, "pilot_len": pilot_len, "pilot_spacing": pilot_spacing,
            "esn0_db": esn0_db,
            "freq": float(rng.uniform(-freq_range, freq_range)) if freq is None else freq,
            "phase": float(rng.uniform(-np.pi, np.pi)),
            "ppm": float(rng.uniform(-ppm_range, ppm_range)),
            "echo_db": echo_db, "echo_phase": float(rng.uniform(-np.pi, np.pi)),
            "arrival": float(arrival), "window": window, "window_start": start,
            "seed": int(rng.integers(1 << 31)),
        }
        info = dict(info, modulation=modulation, preamble=preamble, payload=payload,
                    esn0_db=esn0_db, freq=spec["freq"], pilots=pilot_len > 0, seed=spec["seed"])
        spec["tag"] = self.next_tag(info)
        self.bursts.append(spec)
        duration = generator.burst_duration(BurstSpec(
            preamble=preamble, payload=payload, pilot_len=pilot_len, pilot_spacing=pilot_spacing,
            ppm=spec["ppm"]))
        self.cursor[carrier] = int(np.ceil(arrival + duration)) + window + GUARD

    def empty_window(self, carrier, info, preamble, window=64):
        start = self.cursor[carrier]
        tag = self.next_tag(dict(info, preamble=preamble, positions=2 * window))
        self.commands.append({
            "carrier": carrier, "start": start, "window": window,
            "segments": preamble // params.SEGMENT, "modulation": 1, "payload": 16,
            "pilot_len": 0, "pilot_spacing": 0, "tag": tag,
            "cycle": max(0, start - COMMAND_LEAD) * NUM_CARRIERS + carrier,
        })
        self.cursor[carrier] = start + 2 * window

    def scenario(self):
        frames = max(self.cursor) + params.REPLAY_DEPTH + 512
        return {
            "num_carriers": NUM_CARRIERS, "frames": frames, "seed": int(self.rng.integers(1 << 31)),
            "fill": "noise", "command_lead": COMMAND_LEAD,
            "carriers": {str(c): value for c, value in sorted(self.carriers.items())},
            "bursts": self.bursts, "commands": self.commands,
        }


def spread(count):
    """Carrier of the n-th of count items, filling every carrier in turn."""
    return [index % NUM_CARRIERS for index in range(count)]


# scenario builders, each returning a Plan

def plan_arrival(count, seed):
    plan = Plan(seed)
    rolloffs = params.ROLLOFFS
    for carrier in range(NUM_CARRIERS):
        plan.carrier(carrier, 10.0, rolloff=rolloffs[carrier % len(rolloffs)])
    for carrier in spread(count):
        plan.burst(carrier, {"rolloff": rolloffs[carrier % len(rolloffs)]}, preamble=64,
                   payload=32, esn0_db=10.0)
    return plan


DETECT_LENGTHS = (32, 64, 128)


def plan_detect(count, seed):
    plan = Plan(seed)
    for carrier in range(NUM_CARRIERS):
        plan.carrier(carrier, 3.0)
    lengths = plan.rng.permutation(np.repeat(DETECT_LENGTHS, count))
    for length, carrier in zip(lengths, spread(len(lengths))):
        plan.burst(carrier, {}, preamble=int(length), payload=16, esn0_db=3.0)
    return plan


FALSE_ALARM_NOISE = (64.0, 24.0)


def plan_false_alarm(per_carrier, seed):
    plan = Plan(seed)
    for carrier in range(NUM_CARRIERS):
        plan.carrier(carrier, noise_rms=FALSE_ALARM_NOISE[carrier % 2])
    for number in range(per_carrier * len(DETECT_LENGTHS)):
        for carrier in range(NUM_CARRIERS):
            length = DETECT_LENGTHS[(number + carrier) % len(DETECT_LENGTHS)]
            plan.empty_window(carrier, {"noise": FALSE_ALARM_NOISE[carrier % 2]}, length)
    return plan


LOSS_POINTS = {"qpsk": 1e-3, "8psk": 1e-2}
PILOT_CARRIERS = range(24, 32)
PILOT_PATTERN = 0b0110


def plan_loss(modulation, per_carrier, seed):
    plan = Plan(seed)
    esn0 = theory_esn0_db(modulation, LOSS_POINTS[modulation]) + 0.5
    for carrier in range(NUM_CARRIERS):
        pilots = carrier in PILOT_CARRIERS
        plan.carrier(carrier, esn0, pilot_pattern=PILOT_PATTERN if pilots else 0)
    for _ in range(per_carrier):
        for carrier in range(NUM_CARRIERS):
            pilots = carrier in PILOT_CARRIERS
            plan.burst(carrier, {}, modulation=modulation, preamble=64, payload=2048,
                       esn0_db=esn0, echo_db=-12.0, pilot_len=1 if pilots else 0,
                       pilot_spacing=16)
    return plan


CAPTURE_FOUND = 0.02
CAPTURE_MISSED = 0.025
CAPTURE_POINTS = [(preamble, freq) for preamble in (64, 32)
                  for freq in (CAPTURE_FOUND, -CAPTURE_FOUND, CAPTURE_MISSED, -CAPTURE_MISSED)]
CAPTURE_LEVELS = (10.0, 3.0)
# outcomes that passed carrier lock, so the capture check judged their frequency
TRACKED = (0, 5, 6)


def plan_capture(per_point, seed):
    plan = Plan(seed)
    half = NUM_CARRIERS // len(CAPTURE_LEVELS)
    for carrier in range(NUM_CARRIERS):
        plan.carrier(carrier, CAPTURE_LEVELS[carrier // half])
    for round_ in range(per_point * len(CAPTURE_POINTS) // half):
        for carrier in range(NUM_CARRIERS):
            preamble, freq = CAPTURE_POINTS[(round_ + carrier) % len(CAPTURE_POINTS)]
            esn0 = CAPTURE_LEVELS[carrier // half]
            plan.burst(carrier, {}, preamble=preamble, payload=256, esn0_db=esn0, freq=freq)
    return plan


# Es/N0 of a screen and its noise per rail, which put the constellation at 128, 161, 76 and 107 LSB
SCREEN_LEVELS = {3: (3.0, 64.0), 5: (5.0, 64.0), 7: (7.0, 24.0), 10: (10.0, 24.0)}
SCREEN_LENGTHS = tuple(range(32, params.MAX_PREAMBLE + 1, params.SEGMENT))
SCREEN_PAYLOAD = 128
SCREEN_WINDOW = 8
# level from which the screen at the capture limit holds the found share at every preamble length
SCREEN_FOUND_EVERY_LENGTH_DB = 10.0


def plan_capture_screen(per_sign, seed, offset, preamble=64, level=3, uniform=False):
    """Bursts at +offset and -offset in turn on every carrier, at one preamble length or one drawn per
    burst (preamble None). With uniform, each burst's offset is drawn uniformly up to offset in size."""
    if per_sign % (NUM_CARRIERS // 2):
        raise ValueError(f"{per_sign} bursts per sign do not fill the {NUM_CARRIERS} carriers evenly")
    esn0, noise = SCREEN_LEVELS[level]
    plan = Plan(seed)
    for carrier in range(NUM_CARRIERS):
        plan.carrier(carrier, noise_rms=noise)
    for round_ in range(2 * per_sign // NUM_CARRIERS):
        for carrier in range(NUM_CARRIERS):
            size = float(plan.rng.uniform(0.0, offset)) if uniform else offset
            freq = size if (round_ + carrier) % 2 == 0 else -size
            length = preamble
            if length is None:
                length = SCREEN_LENGTHS[int(plan.rng.integers(len(SCREEN_LENGTHS)))]
            plan.burst(carrier, {}, preamble=length, payload=SCREEN_PAYLOAD, esn0_db=esn0,
                       freq=freq, window=SCREEN_WINDOW)
    return plan


def plan_capture_beyond(per_sign, seed, **options):
    return plan_capture_screen(per_sign, seed, CAPTURE_MISSED, **options)


def plan_capture_limit(per_sign, seed, **options):
    return plan_capture_screen(per_sign, seed, CAPTURE_FOUND, **options)


def plan_capture_decode(per_sign, seed, **options):
    return plan_capture_screen(per_sign, seed, CAPTURE_FOUND, uniform=True, **options)


# evaluation, each returning (passed, report lines)

def check_lines(checks):
    """One line per check, PASS or FAIL, as the known-failures list names them."""
    return [f"{'PASS' if ok else 'FAIL'} {label}: {detail}" for ok, label, detail in checks]


def has_model(windows):
    return windows[0].truth.get("model", True)


def model_detected(window):
    record = window.truth
    if record["outcome"] != 0 or record.get("arrival_model") is None:
        return False
    return abs(record["arrival_model"] - record["arrival_truth"]) * 128 <= LOCATE_LIMIT


def rtl_detected(window):
    return window.found and abs(window.arrival_error()) * 256 <= LOCATE_LIMIT


def rtl_cause(window):
    if window.found:
        return None if rtl_detected(window) else "detector"
    return CAUSE_OF_REASON.get(window.desc.reason, "other")


def model_cause(window):
    record = window.truth
    if record["outcome"] == 0:
        return None if model_detected(window) else "detector"
    codes = {name: code for code, name in receiver.REASONS.items()}
    return CAUSE_OF_REASON.get(codes.get(record["reason"]), "other")


def breakdown(windows, cause):
    counts = {}
    for window in windows:
        name = cause(window)
        if name is not None:
            counts[name] = counts.get(name, 0) + 1
    return ", ".join(f"{name} {counts[name]}" for name in CAUSES if name in counts) or "none"


def evaluate_arrival(windows, model_soft, full, limit=0.02):
    lines = []
    found = [window for window in windows if window.found]
    errors = np.array([window.arrival_error() for window in found])
    rms, low, high = results.rms_interval(errors)
    model = np.array([error for error in (window.model_arrival_error() for window in windows)
                      if error is not None])
    lines.append(f"bursts {len(windows)}, found {len(found)}, mean error {np.mean(errors):+.5f} symbol")
    for rolloff in params.ROLLOFFS:
        part = [window.arrival_error() for window in found if window.info["rolloff"] == rolloff]
        if part:
            lines.append(f"  roll-off {rolloff:.2f}: RMS {results.rms_interval(part)[0]:.5f} symbol "
                         f"over {len(part)} bursts")
    if has_model(windows):
        lines.append(f"model on the same bursts: RMS {results.rms_interval(model)[0]:.5f} symbol over "
                     f"{len(model)} found")
    lines.append(f"arrival RMS {rms:.5f} symbol, {results.CONFIDENCE:.0%} chi-square interval "
                 f"{low:.5f} to {high:.5f}, {len(found)} bursts, target {limit}")
    return rms <= limit and len(found) == len(windows), lines


def evaluate_detect(windows, model_soft, full, target=0.99):
    lines = ["   L  bursts  found    Wilson interval      model    misses by cause (RTL | model)"]
    checks = []
    for length in DETECT_LENGTHS:
        part = [window for window in windows if window.info["preamble"] == length]
        hits = sum(rtl_detected(window) for window in part)
        low, high = results.wilson(hits, len(part))
        model, model_causes = "-", "-"
        if has_model(windows):
            model = results.percent(sum(model_detected(window) for window in part) / len(part))
            model_causes = breakdown(part, model_cause)
        lines.append(f"{length:4d}  {len(part):6d}  {results.percent(hits / len(part)):>8s}  "
                     f"{results.percent(low)} to {results.percent(high)}  {model:>8s}   "
                     f"{breakdown(part, rtl_cause)} | {model_causes}")
        checks.append((hits / len(part) >= target, f"detect L = {length}",
                       f"{results.percent(hits / len(part))} found, target {target:.0%}"))
    lines.append(f"detection at Es/N0 3 dB, target {target:.0%} at every length")
    return all(ok for ok, _, _ in checks), lines + check_lines(checks)


def false_detection(outcome, reason):
    return outcome == results.OUTCOME_FOUND or (outcome == results.OUTCOME_MISSED and reason != 1)


def evaluate_false_alarm(windows, model_soft, full, limit=2):
    lines = ["   L  noise  positions  false  per 1e6   Clopper-Pearson per 1e6   model false"]
    aborted = [window.tag for window in windows if window.desc.outcome == results.OUTCOME_ABORTED]
    passed = not aborted
    if aborted:
        lines.append(f"{len(aborted)} windows ended aborted (first tag {aborted[0]})")
    for length in DETECT_LENGTHS:
        for noise in FALSE_ALARM_NOISE:
            part = [window for window in windows
                    if window.info["preamble"] == length and window.info["noise"] == noise]
            positions = sum(window.info["positions"] for window in part)
            false = sum(false_detection(window.desc.outcome, window.desc.reason) for window in part)
            model = sum(window.truth["outcome"] == 0 or window.truth["reason"] != "no_peak"
                        for window in part) if has_model(windows) else "-"
            low, high = results.clopper_pearson(false, positions)
            lines.append(f"{length:4d}  {noise:5.0f}  {positions:9d}  {false:5d}  "
                         f"{1e6 * false / positions:7.2f}   {1e6 * low:.2f} to {1e6 * high:.2f}"
                         f"              {model}")
        part = [window for window in windows if window.info["preamble"] == length]
        positions = sum(window.info["positions"] for window in part)
        false = sum(false_detection(window.desc.outcome, window.desc.reason) for window in part)
        low, high = results.clopper_pearson(false, positions)
        passed &= false <= limit * positions / 1e6
        lines.append(f"{length:4d}    all  {positions:9d}  {false:5d}  {1e6 * false / positions:7.2f}   "
                     f"{1e6 * low:.2f} to {1e6 * high:.2f}")
    lines.append(f"false detections with the reset thresholds, target at most {limit} in 10^6 positions "
                 "at every length")
    return passed, lines


def evaluate_loss(windows, model_soft, full, target, margin_db=0.5):
    lines = ["pilots  bursts  missed  symbols    errors  SER        Wilson interval          "
             "model SER"]
    passed = True
    modulation = windows[0].info["modulation"]
    esn0 = windows[0].info["esn0_db"]
    for pilots in (False, True):
        part = [window for window in windows if window.info["pilots"] == pilots]
        found = [window for window in part if window.found]
        errors = sum(window.symbol_errors() for window in found)
        symbols = sum(len(window.soft) for window in found)
        erasures = sum(window.desc.erasures for window in found)
        model = "-"
        if has_model(windows):
            model = fraction(model_ser(part, model_soft), 3)
        ser = errors / max(symbols, 1)
        low, high = results.wilson(errors, symbols)
        lines.append(f"{'P=1' if pilots else 'none':6s}  {len(part):6d}  {len(part) - len(found):6d}  "
                     f"{symbols:8d}  {errors:7d}  {ser:.3e}  {low:.3e} to {high:.3e}   "
                     f"{model}")
        if erasures:
            lines.append(f"        {erasures} erasures")
        if not pilots:
            decided = "met" if high < target else "missed" if low > target else "undecided"
            # a reduced run cannot decide, so there the point figure gives the verdict
            met = decided == "met" if full else ser <= target
            passed = met and len(found) == len(part) and not erasures
            verdict_line = (f"{modulation.upper()} without pilots at Es/N0 {esn0:.2f} dB (theory "
                            f"+ {margin_db} dB): SER {ser:.3e} over {symbols} symbols, target "
                            f"{target:g}, {decided}")
    lines.append(verdict_line)
    return passed, lines


def fraction(value, digits):
    return "-" if value is None else f"{value:.{digits}e}"


def model_ser(windows, model_soft):
    """Symbol error rate of the model's soft values for the same bursts."""
    errors = symbols = 0
    for window in windows:
        soft = model_soft.get((window.info["run_seed"], window.carrier, window.tag))
        if soft is not None:
            errors += results.Window(window.tag, window.carrier, window.info, window.truth, soft=soft,
                                   sent=window.sent).symbol_errors()
            symbols += len(soft)
    return errors / symbols if symbols else None


def evaluate_capture(windows, model_soft, full, share=0.99, margin_db=0.5):
    lines = ["Es/N0     L  offset  bursts  found (Wilson interval)    missed(freq)  full count  "
             "SER (limit)          freq RMS   model found / missed(freq) / SER"]
    checks = []
    for esn0 in CAPTURE_LEVELS:
        for preamble, freq in CAPTURE_POINTS:
            part = [window for window in windows if window.info["esn0_db"] == esn0
                    and window.info["preamble"] == preamble and window.info["freq"] == freq]
            found = [window for window in part if window.found]
            located = sum(rtl_detected(window) for window in part)
            frequency = sum(not window.found and window.desc.reason == REASON_FREQUENCY
                            for window in part)
            complete = sum(len(window.soft) == window.info["payload"] and window.desc.erasures == 0
                           for window in found)
            errors = sum(window.symbol_errors() for window in found)
            symbols = sum(len(window.soft) for window in found)
            model = "-"
            if has_model(windows):
                model_found = sum(window.truth["outcome"] == 0 for window in part) / len(part)
                model_frequency = sum(window.truth["reason"] == "frequency" for window in part)
                model = (f"{model_found:6.4f} / {model_frequency / len(part):6.4f} / "
                         f"{fraction(model_ser(part, model_soft), 2)}")
            # decoded: the SER of the found bursts within the 0.5 dB loss of theory
            limit = theory_ser("qpsk", 10 ** ((esn0 - margin_db) / 10))
            decoded = symbols == 0 or errors / symbols <= limit
            ser = f"{errors / symbols:.2e}" if symbols else "-"
            tracked = [window.desc.frequency * params.SPS / 65536 - freq for window in part
                       if window.desc.reason in TRACKED]
            frequency_rms = f"{100 * np.sqrt(np.mean(np.square(tracked))):.3f} %" if tracked else "-"
            low, high = results.wilson(len(found), len(part))
            lines.append(f"{esn0:5.1f}  {preamble:4d}  {100 * freq:+5.2f}%  {len(part):6d}  "
                         f"{len(found) / len(part):6.4f} ({low:6.4f} to {high:6.4f})  "
                         f"{frequency / len(part):6.4f}        "
                         f"{complete:5d}     {ser} ({limit:.2e})   {frequency_rms:>9s}  {model}")
            # beyond the capture range no burst may be found at any length
            if preamble != 64:
                if abs(freq) == CAPTURE_MISSED:
                    short = f"capture L = {preamble} {esn0:.1f} dB {100 * freq:+.2f} %"
                    checks.append((not found, f"{short} none found", f"{len(found)} of {len(part)} found, "
                                   "target none"))
                    # none found means nothing unless some burst reached the frequency test
                    checks.append((frequency > 0, f"{short} at the frequency test",
                                   f"{frequency} of {len(part)} missed (frequency), target at least one"))
                continue
            label = f"capture {esn0:.1f} dB {100 * freq:+.2f} %"
            if abs(freq) == CAPTURE_FOUND:
                checks.append((located / len(part) >= share, f"{label} found",
                               f"{located} of {len(part)} found near the truth, target {share:.0%}"))
                checks.append((complete == len(found), f"{label} full count",
                               f"{complete} of {len(found)} found bursts whole without erasures"))
                checks.append((decoded, f"{label} SER", f"{ser} against {limit:.2e}"))
            else:
                checks.append((not found and frequency / len(part) >= share, f"{label} missed",
                               f"{len(found)} found, {frequency} of {len(part)} missed (frequency), "
                               f"target none found and {share:.0%} missed"))
    lines.append(f"capture at L = 64: at least {share:.0%} found at 2.0 % with the SER within "
                 f"{margin_db} dB of theory, at least {share:.0%} missed (frequency) and none found "
                 "at 2.5 %. At L = 32 none found at 2.5 % and at least one missed (frequency)")
    return all(ok for ok, _, _ in checks), lines + check_lines(checks)


def frequency_error(window):
    """Descriptor frequency against the truth, as a fraction of the symbol rate."""
    return window.desc.frequency * params.SPS / 65536 - window.info["freq"]


def symbol_error_rate(window):
    return window.symbol_errors() / len(window.soft) if window.found and len(window.soft) else None


def window_table(windows):
    """One line per window of a screening run, for its record."""
    lines = ["# run_seed tag carrier preamble offset_% burst_seed outcome reason frequency "
             "frequency_error_% tlock clock count SER slips"]
    for window in windows:
        desc = window.desc
        ser = symbol_error_rate(window)
        lines.append(f"{window.info['run_seed']} {window.tag} {window.carrier} {window.info['preamble']} "
                     f"{100 * window.info['freq']:+.4f} {window.info['seed']} {desc.outcome} "
                     f"{receiver.REASONS.get(desc.reason, desc.reason)} {desc.frequency} "
                     f"{100 * frequency_error(window):+.4f} {desc.tlock} {desc.clock} {desc.count} "
                     f"{'-' if ser is None else f'{ser:.4f}'} {desc.slips}")
    return lines


def miss_reasons(windows):
    """Windows not found, counted by reason, with aborted windows apart."""
    reasons = {}
    for window in windows:
        if not window.found:
            name = receiver.REASONS.get(window.desc.reason, str(window.desc.reason))
            if window.desc.outcome == results.OUTCOME_ABORTED:
                name = "aborted " + name
            reasons[name] = reasons.get(name, 0) + 1
    return reasons


def evaluate_capture_screen(windows, model_soft, full, share=0.99, lengths=None):
    offset = abs(windows[0].info["freq"])
    esn0 = windows[0].info["esn0_db"]
    beyond = offset > CAPTURE_FOUND
    lines = ["   L  offset   bursts  found  near truth (Wilson interval)     missed by reason"
             "                               freq error RMS  bias       over"]
    checks, found_lines = [], []
    judged = 0
    lengths = sorted(set(lengths or ()) | {window.info["preamble"] for window in windows})
    for preamble in lengths:
        for freq in (offset, -offset):
            label = f"capture screen {esn0:.1f} dB L = {preamble} {100 * freq:+.2f} %"
            part = [window for window in windows
                    if window.info["preamble"] == preamble and window.info["freq"] == freq]
            judged += len(part)
            # every rule is taken per length and sign, so a group without bursts leaves one unapplied
            if not part:
                checks.append((False, f"{label} bursts", "no burst in the run, target at least one"))
                continue
            found = [window for window in part if window.found]
            located = sum(rtl_detected(window) for window in part)
            complete = sum(len(window.soft) == window.info["payload"] and window.desc.erasures == 0
                           for window in found)
            reasons = miss_reasons(part)
            tested = [frequency_error(window) for window in part
                      if window.found or window.desc.reason == REASON_FREQUENCY]
            rms = 100 * np.sqrt(np.mean(np.square(tested))) if tested else float("nan")
            bias = 100 * np.mean(tested) if tested else float("nan")
            missed = ", ".join(f"{name} {count}" for name, count in sorted(reasons.items())) or "none"
            low, high = results.wilson(located, len(part))
            lines.append(f"{preamble:4d}  {100 * freq:+5.2f}%  {len(part):6d}  {len(found):5d}  "
                         f"{located:5d} {located / len(part):6.4f} ({low:6.4f} to {high:6.4f})  "
                         f"{missed:45s}  {rms:.4f} %      {bias:+.4f} %  {len(tested)}")
            for window in found if beyond else []:
                ser = symbol_error_rate(window)
                found_lines.append(
                    f"  found at L = {preamble}, {100 * freq:+.2f} %: run seed {window.info['run_seed']}, "
                    f"tag {window.tag}, carrier {window.carrier}, burst seed {window.info['seed']}, "
                    f"frequency {window.desc.frequency} "
                    f"({100 * window.desc.frequency * params.SPS / 65536:+.3f} %), tlock "
                    f"{window.desc.tlock}, clock {window.desc.clock}, count {len(window.soft)}, "
                    f"SER {ser:.3f}")
            frequency = reasons.get("frequency", 0)

            # commands lead their windows by far more than a window, so an abort is an error
            aborted = sum(window.desc.outcome == results.OUTCOME_ABORTED for window in part)
            checks.append((aborted == 0, f"{label} aborted", f"{aborted} of {len(part)} aborted, target none"))

            # a group that no burst brings to the frequency test judges nothing
            checks.append((len(tested) > 0, f"{label} at the frequency test",
                           f"{len(found)} found and {frequency} missed (frequency) of {len(part)}, "
                           "target at least one"))
            # every length finds none beyond the range, and at L = 64 the frequency test itself must
            # reject them, while shorter preambles lose many to the detector before it
            if beyond and preamble == 64:
                checks.append((not found and frequency / len(part) >= share, f"{label} missed",
                               f"{len(found)} found, {frequency} of {len(part)} missed (frequency), "
                               f"target none found and {share:.0%} missed"))
            if beyond and preamble != 64:
                checks.append((not found, f"{label} none found",
                               f"{len(found)} found, {frequency} of {len(part)} missed (frequency), "
                               "target none found"))
            if beyond:
                continue
            errors = sum(window.symbol_errors() for window in found)
            symbols = sum(len(window.soft) for window in found)
            lines.append(f"        SER of the found bursts {errors / max(symbols, 1):.3e} over "
                         f"{symbols} symbols")
            # the capture limit holds its share at L = 64, and at 10 dB at every length, because
            # shorter preambles at 3 dB are rejected more
            if preamble == 64 or esn0 >= SCREEN_FOUND_EVERY_LENGTH_DB:
                checks.append((located / len(part) >= share, f"{label} found",
                               f"{located} of {len(part)} found near the truth, target {share:.0%}"))
            checks.append((complete == len(found), f"{label} full count",
                           f"{complete} of {len(found)} found bursts whole without erasures"))
    rule = (f"at L = {', '.join(str(preamble) for preamble in lengths)} and each sign: bursts in the run, none "
            "aborted and at least one found or missed (frequency)")
    if beyond:
        rule += ", none found"
        if 64 in lengths:
            rule += f", and at L = 64 at least {share:.0%} missed (frequency)"
        lines.append(f"beyond the capture range at Es/N0 {esn0:.0f} dB {rule}")
    else:
        rule += ", every found burst whole"
        if esn0 >= SCREEN_FOUND_EVERY_LENGTH_DB:
            rule += f", and at least {share:.0%} found near the truth"
            lines.append(f"at the capture limit at Es/N0 {esn0:.0f} dB {rule}")
        else:
            if 64 in lengths:
                rule += f", and at L = 64 at least {share:.0%} found near the truth"
            lines.append(f"at the capture limit at Es/N0 {esn0:.0f} dB {rule}. The found share at other "
                         "lengths is reported only")
    if beyond:
        found = sum(window.found for window in windows)
        low, high = results.clopper_pearson(found, len(windows))
        lines.append(f"found beyond the capture range: {found} of {len(windows)} bursts, "
                     f"{results.CONFIDENCE:.0%} Clopper-Pearson interval {low:.2e} to {high:.2e}")
    checks.append((judged == len(windows), "capture screen windows judged",
                   f"{judged} of {len(windows)} windows in a length and sign of the run"))
    return all(ok for ok, _, _ in checks), lines + found_lines + check_lines(checks)


# bands of the descriptor's frequency error, in its own units, for the decoding screen's breakdown
DECODE_ERROR_BANDS = (20, 40, 60, 80)


def frequency_error_units(window):
    return abs(frequency_error(window)) * 65536 / params.SPS


def error_band(window):
    error = frequency_error_units(window)
    return next((index for index, edge in enumerate(DECODE_ERROR_BANDS) if error < edge),
                len(DECODE_ERROR_BANDS))


def band_names():
    edges = (0,) + DECODE_ERROR_BANDS
    names = [f"{low}-{high}" for low, high in zip(edges, edges[1:])]
    return names + [f">={DECODE_ERROR_BANDS[-1]}"]


# level of the specification's detection figure, at which the decoding screen of a full run holds the found
# share at every length
DETECT_LEVEL_DB = 3.0


def evaluate_capture_decode(windows, model_soft, full, lengths=None, noise_ser=0.4, share=0.99):
    """Decoding of found bursts with offsets inside the capture range: a found burst with both lock
    flags set must not decode at an SER above noise_ser against the sent symbols. A full run at the
    detection figure's level must also find share of the bursts of every length near the truth."""
    esn0 = windows[0].info["esn0_db"]
    detection = full and esn0 == DETECT_LEVEL_DB
    lines = [f"   L  bursts  found  near truth (Wilson interval)     both locks of found (Wilson)      "
             f"SER both locks  SER > {noise_ser}: clock 1 (tlock 1)  clock 0  missed by reason"]
    checks, detail = [], []
    judged = 0
    lengths = sorted(set(lengths or ()) | {window.info["preamble"] for window in windows})
    for preamble in lengths:
        label = f"decode screen {esn0:.1f} dB L = {preamble}"
        part = [window for window in windows if window.info["preamble"] == preamble]
        judged += len(part)
        if not part:
            checks.append((False, f"{label} bursts", "no burst in the run, target at least one"))
            continue
        found = [window for window in part if window.found]
        located = sum(rtl_detected(window) for window in part)
        locked = [window for window in found if window.desc.tlock and window.desc.clock]
        noisy = [window for window in found if (symbol_error_rate(window) or 0.0) > noise_ser]
        noisy_locked = [window for window in noisy if window.desc.tlock and window.desc.clock]
        noisy_clock = sum(window.desc.clock == 1 for window in noisy)
        complete = sum(len(window.soft) == window.info["payload"] and window.desc.erasures == 0
                       for window in found)
        reasons = miss_reasons(part)
        missed = ", ".join(f"{name} {count}" for name, count in sorted(reasons.items())) or "none"
        errors = sum(window.symbol_errors() for window in locked)
        symbols = sum(len(window.soft) for window in locked)
        ser = f"{errors / symbols:.3e}" if symbols else "-"
        low, high = results.wilson(located, len(part))
        locked_low, locked_high = results.wilson(len(locked), len(found))
        locked_share = len(locked) / len(found) if found else 0.0
        lines.append(f"{preamble:4d}  {len(part):6d}  {len(found):5d}  {located:5d} "
                     f"{located / len(part):6.4f} ({low:6.4f} to {high:6.4f})  {len(locked):5d} "
                     f"{locked_share:6.4f} ({locked_low:6.4f} to {locked_high:6.4f})  {ser:>14s}  "
                     f"{noisy_clock:15d} ({len(noisy_locked):5d})  {len(noisy) - noisy_clock:7d}  {missed}")

        # the share that decodes as noise follows the error of the descriptor's frequency
        bands = []
        for index, name in enumerate(band_names()):
            band = [window for window in found if error_band(window) == index]
            bad = sum((symbol_error_rate(window) or 0.0) > noise_ser for window in band)
            bands.append(f"{name} {bad}/{len(band)}")
        tested = [frequency_error_units(window) for window in found]
        rms = np.sqrt(np.mean(np.square(tested))) if tested else float("nan")
        detail.append(f"  L = {preamble}: found bursts above SER {noise_ser} by frequency error "
                      f"(2^-16 cycle per sample): {', '.join(bands)}, error RMS {rms:.1f}")
        if has_model(windows):
            model_found = [window for window in part if window.truth["outcome"] == 0]
            model_noisy = sum((model_ser([window], model_soft) or 0.0) > noise_ser
                              for window in model_found)
            detail.append(f"  L = {preamble}: the model finds {len(model_found)} of the same bursts, of "
                          f"which {model_noisy} decode above SER {noise_ser}")

        aborted = sum(window.desc.outcome == results.OUTCOME_ABORTED for window in part)
        checks.append((aborted == 0, f"{label} aborted", f"{aborted} of {len(part)} aborted, target none"))
        checks.append((complete == len(found), f"{label} full count",
                       f"{complete} of {len(found)} found bursts whole without erasures"))
        checks.append((not noisy_locked, f"{label} decoded with both locks",
                       f"{len(noisy_locked)} of {len(locked)} found bursts with tlock and clock set "
                       f"decode at an SER above {noise_ser}, target none"))
        if detection:
            checks.append((located / len(part) >= share, f"{label} detection",
                           f"{located} of {len(part)} found near the truth "
                           f"({results.percent(located / len(part))}), target {share:.0%}"))
    rule = (f"offsets uniform over +-{100 * CAPTURE_FOUND:.0f} % at Es/N0 {esn0:.0f} dB: at every length no "
            f"found burst with tlock and clock set above SER {noise_ser}, none aborted and every found "
            "burst whole")
    if detection:
        lines.append(f"{rule}, and at least {share:.0%} found near the truth")
    else:
        lines.append(f"{rule}. The found shares are reported only")
    checks.append((judged == len(windows), "decode screen windows judged",
                   f"{judged} of {len(windows)} windows in a length of the run"))
    return all(ok for ok, _, _ in checks), lines + detail + check_lines(checks)
