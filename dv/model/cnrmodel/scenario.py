import json
import os
from dataclasses import dataclass, field

import numpy as np

from . import demod, generator, params, receiver, stream as soft_stream, tdm
from .generator import BurstSpec
from .pulses import rolloff_code

MOD_CODES = {"bpsk": 0, "qpsk": 1, "8psk": 2}


@dataclass
class CarrierConfig:
    rolloff: float = 0.25
    rate: tuple = (1, 1)
    noise_rms: float = 16.0
    pilot_pattern: int = 0
    active: bool = True


@dataclass
class Command:
    carrier: int
    start: int                   # frame counter
    window: int                  # symbols
    segments: int
    modulation: int
    pilot_len: int
    payload: int
    pilot_spacing: int
    tag: int
    cycle: int = 0
    reserved: int = 0
    burst: int = None            # index into the scenario's bursts

    def word(self):
        value = (self.carrier & 0xFF)
        value |= (self.start & ((1 << 48) - 1)) << 8
        value |= (self.window & 0xFF) << 56
        value |= (self.segments & 0xFF) << 64
        value |= (self.modulation & 0x3) << 72
        value |= (self.pilot_len & 0x7) << 76
        value |= (self.payload & 0x1FFF) << 80
        value |= (self.pilot_spacing & 0x1FF) << 96
        value |= (self.tag & 0xFFFF) << 112
        return value | self.reserved


@dataclass
class Scenario:
    name: str
    num_carriers: int
    frames: int
    seed: int
    carriers: dict
    bursts: list
    commands: list
    errors: list
    command_lead: int
    acq_shift: int = params.ACQ_SHIFT
    resets: list = field(default_factory=list)   # frames in which the block is reset
    max_preamble: int = params.MAX_PREAMBLE
    ff_taps: int = params.FF_TAPS
    extra: dict = field(default_factory=dict)


def replay_depth(max_preamble):
    """Replay delay D in frames, the next power of two above the interface's bound."""
    bound = params.SPS * params.MAX_WINDOW + params.SPS * max_preamble + 19
    return 1 << (bound - 1).bit_length()


def load(path, num_carriers=None, max_preamble=params.MAX_PREAMBLE, ff_taps=params.FF_TAPS):
    """Scenario of a JSON file for one build of the block."""
    with open(path) as handle:
        data = json.load(handle)
    if num_carriers is None:
        num_carriers = data.get("num_carriers", params.NUM_CARRIERS)
    elif data.get("num_carriers", num_carriers) != num_carriers:
        raise ValueError(f"{path}: num_carriers {data['num_carriers']} against the build's "
                         f"{num_carriers}")
    fill = data.get("fill", "noise")
    default_noise = data.get("noise_rms", 16.0)
    carriers = {}
    for carrier in range(num_carriers):
        carriers[carrier] = CarrierConfig(noise_rms=default_noise, active=(fill == "noise"))
    for key, value in data.get("carriers", {}).items():
        config = carriers[int(key)]
        config.active = True
        config.rolloff = value.get("rolloff", config.rolloff)
        config.rate = tuple(value.get("rate", config.rate))
        config.noise_rms = value.get("noise_rms", config.noise_rms)
        config.pilot_pattern = value.get("pilot_pattern", config.pilot_pattern)

    bursts = []
    for index, item in enumerate(data.get("bursts", [])):
        carrier = item["carrier"]
        spec = BurstSpec(
            carrier=carrier,
            modulation=item.get("modulation", "qpsk"),
            preamble=item.get("preamble", 64),
            payload=item.get("payload", 256),
            pilot_len=item.get("pilot_len", 0),
            pilot_spacing=item.get("pilot_spacing", 16),
            pilot_pattern=carriers[carrier].pilot_pattern,
            esn0_db=item.get("esn0_db", 20.0),
            freq=item.get("freq", 0.0),
            phase=item.get("phase", 0.0),
            ppm=item.get("ppm", 0.0),
            echo_db=item.get("echo_db"),
            echo_phase=item.get("echo_phase", 0.0),
            arrival=float(item["arrival"]),
            window=item.get("window", 16),
            window_start=item.get("window_start"),
            phase_jump=tuple(item["phase_jump"]) if "phase_jump" in item else None,
            rolloff=carriers[carrier].rolloff,
            tag=item.get("tag", index + 1),
            seed=item.get("seed", 1000 + index),
        )
        bursts.append(spec)

    if "random_bursts" in data:
        bursts.extend(_random_bursts(data["random_bursts"], carriers, len(bursts)))

    lead = data.get("command_lead", 256)
    commands = []
    for index, spec in enumerate(bursts):
        commands.append(_burst_command(spec, index, carriers[spec.carrier], lead))
    for item in data.get("commands", []):
        command = Command(
            carrier=item["carrier"], start=item["start"], window=item.get("window", 16),
            segments=item.get("segments", 8), modulation=item.get("modulation", 1),
            pilot_len=item.get("pilot_len", 0), payload=item.get("payload", 16),
            pilot_spacing=item.get("pilot_spacing", 16), tag=item.get("tag", 0),
            reserved=int(str(item.get("reserved", "0")), 0))
        command.cycle = item.get("cycle", max(0, command.start - lead) * num_carriers)
        command.extra_expect = item.get("expect")
        commands.append(command)
    if "noise_windows" in data:
        commands.extend(_noise_windows(data["noise_windows"], num_carriers, lead))

    # replay runs on valid samples, so the stream must carry every burst past
    # the replay delay
    frames = data["frames"]
    for spec in bursts:
        rate = carriers[spec.carrier].rate
        tail = spec.arrival + generator.burst_duration(spec) + replay_depth(max_preamble) + 256
        frames = max(frames, int(np.ceil(tail * rate[1] / rate[0])) + 1)

    return Scenario(
        name=os.path.splitext(os.path.basename(path))[0],
        num_carriers=num_carriers,
        frames=frames,
        seed=data.get("seed", 1),
        carriers=carriers,
        bursts=bursts,
        commands=commands,
        errors=data.get("errors", []),
        command_lead=lead,
        acq_shift=data.get("acq_shift", params.ACQ_SHIFT),
        resets=data.get("resets", []),
        max_preamble=max_preamble,
        ff_taps=ff_taps,
    )


def _random_bursts(rule, carriers, first_index):
    """Bursts spread evenly over carriers, each with its own random offsets."""
    rng = np.random.default_rng(rule.get("seed", 7))
    chosen = rule.get("carriers", sorted(carriers))
    spacing = rule.get("spacing", 320)
    start = rule.get("first_arrival", 400)
    jitter = rule.get("jitter", 8.0)
    ranges = {key: rule.get(key + "_range", 0.0) for key in ("freq", "ppm")}
    bursts = []
    for index in range(rule["count"]):
        carrier = chosen[index % len(chosen)]
        slot = index // len(chosen)
        config = carriers[carrier]
        bursts.append(BurstSpec(
            carrier=carrier,
            modulation=rule.get("modulation", "qpsk"),
            preamble=rule.get("preamble", 64),
            payload=rule.get("payload", 32),
            pilot_len=rule.get("pilot_len", 0),
            pilot_spacing=rule.get("pilot_spacing", 16),
            pilot_pattern=config.pilot_pattern,
            esn0_db=rule.get("esn0_db", 10.0),
            freq=rng.uniform(-ranges["freq"], ranges["freq"]),
            phase=rng.uniform(-np.pi, np.pi),
            ppm=rng.uniform(-ranges["ppm"], ranges["ppm"]),
            echo_db=rule.get("echo_db"),
            echo_phase=rng.uniform(-np.pi, np.pi),
            arrival=start + slot * spacing + rng.uniform(0.0, jitter),
            window=rule.get("window", 16),
            rolloff=config.rolloff,
            tag=(first_index + index + 1) & 0xFFFF,
            seed=int(rng.integers(1 << 31)),
        ))
    return bursts


def _noise_windows(rule, num_carriers, lead):
    """Back-to-back search windows with no burst, for the false-detection count."""
    commands = []
    width = rule.get("window", 64)
    segments = rule.get("preamble", 64) // params.SEGMENT
    per_carrier = rule["per_carrier"]
    first = rule.get("first_start", 300)
    tag = rule.get("first_tag", 0x8000)
    for number in range(per_carrier):
        for carrier in rule.get("carriers", range(num_carriers)):
            start = first + number * width * params.SPS
            command = Command(carrier=carrier, start=start, window=width, segments=segments,
                              modulation=1, pilot_len=0, payload=16, pilot_spacing=0,
                              tag=tag & 0xFFFF)
            command.cycle = max(0, start - lead) * num_carriers + carrier
            tag += 1
            commands.append(command)
    return commands


def _burst_command(spec, index, config, lead):
    if spec.window_start is None:
        window_start = int(np.floor(spec.arrival)) - spec.window
    else:
        window_start = spec.window_start
    command = Command(
        carrier=spec.carrier, start=window_start, window=spec.window,
        segments=spec.preamble // params.SEGMENT, modulation=MOD_CODES[spec.modulation],
        pilot_len=spec.pilot_len, payload=spec.payload,
        pilot_spacing=spec.pilot_spacing if spec.pilot_len else 0, tag=spec.tag, burst=index)
    command.window_sample = window_start
    command.lead = lead
    return command


def build(scenario):
    """Carrier streams, slot stream and per-burst truth."""
    frames = scenario.frames
    preambles = {c: generator.preamble_table(c, scenario.max_preamble)
                 for c in range(scenario.num_carriers)}
    streams = {}
    masks = {}
    for carrier, config in scenario.carriers.items():
        if not config.active:
            continue
        mask = tdm.valid_frames(config.rate, frames)
        length = int(np.sum(mask))
        rng = np.random.default_rng([scenario.seed, carrier])
        wave = generator.noise(length, config.noise_rms, rng)
        streams[carrier] = wave
        masks[carrier] = mask

    for command in scenario.commands:
        if command.burst is None:
            continue
        sample_frames = np.nonzero(masks[command.carrier])[0]
        command.start = int(sample_frames[command.window_sample])
        command.cycle = max(0, command.start - command.lead) * scenario.num_carriers

    truths = []
    for spec in scenario.bursts:
        config = scenario.carriers[spec.carrier]
        length = len(streams[spec.carrier])
        wave, truth = generator.burst_signal(spec, preambles[spec.carrier], config.noise_rms,
                                             length)
        streams[spec.carrier] = streams[spec.carrier] + wave
        sample_frames = np.nonzero(masks[spec.carrier])[0]
        whole = int(np.floor(spec.arrival))
        truth.arrival_frame = sample_frames[whole] + (spec.arrival - whole)
        truths.append(truth)

    quantized = {}
    for carrier, wave in streams.items():
        i, q = generator.quantize_input(wave)
        quantized[carrier] = (masks[carrier], i, q)
    if 0 not in quantized:
        # frame 0 must open with a valid beat in slot 0 so that the slot counter
        # aligns on the first line
        mask = np.zeros(frames, dtype=bool)
        mask[0] = True
        quantized[0] = (mask, np.zeros(1, dtype=np.int64), np.zeros(1, dtype=np.int64))
    stream = tdm.interleave(scenario.num_carriers, frames, quantized)
    tdm.inject_errors(stream, scenario.errors)
    return stream, truths, preambles


def _validate(command, scenario, last_end):
    """Reason code for a command that fails intake validation, or 0."""
    if command.carrier >= scenario.num_carriers:
        return 11
    fields_ok = (
        1 <= command.window <= params.MAX_WINDOW
        and 4 <= command.segments <= scenario.max_preamble // params.SEGMENT
        and command.modulation <= 2
        and command.pilot_len <= 4
        and 1 <= command.payload <= params.MAX_PAYLOAD
        and (command.pilot_len == 0 or 16 <= command.pilot_spacing <= 256)
        and command.reserved == 0
    )
    if not fields_ok:
        return 8
    if last_end.get(command.carrier) is not None and command.start < last_end[command.carrier]:
        return 10
    return 0


# a window rejected at intake or given the aborted outcome by the scenario is never launched
ABORTED_STATUS = {"tlock": 0, "clock": 0, "frozen": 0, "slips": 0}


@dataclass
class Expected:
    command: Command
    outcome: int
    reason: int
    arrival: float = None        # frame counter, samples
    freq: float = None           # cycles per sample
    count: int = 0
    truth_arrival: float = None  # frame counter, samples
    truth_symbols: np.ndarray = None
    soft: np.ndarray = None
    detail: dict = field(default_factory=dict)
    states: dict = None          # decision states of a launched burst


def expected_results(scenario, stream, truths, preambles):
    carriers = tdm.deinterleave(stream)
    fronts = {}
    for carrier, config in scenario.carriers.items():
        samples = carriers[carrier]
        if len(samples.x) == 0:
            continue
        # a reset clears the front end, which takes up again at the frame after it
        restarts = [int(np.searchsorted(samples.frame, frame + 1)) for frame in scenario.resets]
        y, hist = receiver.front_end(samples.x[None, :], config.rolloff, scenario.acq_shift,
                                     restarts)
        fronts[carrier] = (samples, y, hist)

    results = []
    last_end = {}
    for command in sorted(scenario.commands, key=lambda c: c.cycle):
        reason = _validate(command, scenario, last_end)
        expect = getattr(command, "extra_expect", None)
        if expect:
            item = Expected(command, expect["outcome"], expect["reason"])
            if item.outcome == receiver.OUTCOME_ABORTED:
                item.detail.update(ABORTED_STATUS)
            results.append(item)
            continue
        if reason:
            results.append(Expected(command, receiver.OUTCOME_ABORTED, reason,
                                    detail=dict(ABORTED_STATUS, gap=False)))
            continue
        last_end[command.carrier] = command.start + command.window * params.SPS
        results.append(_receive_window(command, scenario, fronts, truths, preambles))

    # a found burst that reaches past the next launch on its carrier ends at that launch
    launched = {}
    for position, item in enumerate(results):
        window = item.detail.get("window")
        if window is not None and window.search.found[0]:
            launched.setdefault(item.command.carrier, []).append(position)
    for positions in launched.values():
        for earlier, later in zip(positions, positions[1:]):
            first, second = results[earlier], results[later]
            reach = first.detail["span"] + int(first.detail["window"].launch[0])
            if first.outcome != receiver.OUTCOME_FOUND or second.detail["window"].launch[0] >= reach:
                continue
            cut = (second.detail["window"].launch, second.detail["window"].launch_sample)
            results[earlier] = _receive_window(first.command, scenario, fronts, truths, preambles,
                                               cut=cut)
    for item in results:
        item.detail.pop("window", None)
        item.detail.pop("span", None)
    return results


def _receive_window(command, scenario, fronts, truths, preambles, cut=None):
    config = scenario.carriers[command.carrier]
    samples, y, hist = fronts[command.carrier]
    # first carrier sample at or after the start frame
    first_sample = int(np.searchsorted(samples.frame, command.start))
    count = command.window * params.SPS
    length = command.segments * params.SEGMENT
    truth = None if command.burst is None else truths[command.burst]

    modulation = {v: k for k, v in MOD_CODES.items()}[command.modulation]
    rng = np.random.default_rng(0)
    layout = generator.burst_layout(preambles[command.carrier][:length], modulation,
                                    command.payload, command.pilot_len, command.pilot_spacing,
                                    config.pilot_pattern, rng)
    known = np.where(layout.kinds != generator.KIND_DATA, layout.symbols, 0.0)[None, :]
    frame = demod.Frame(modulation, layout.kinds, known, length, command.pilot_len)
    settings = demod.Settings(alpha=config.rolloff, ff_taps=scenario.ff_taps)
    result = receiver.receive(y, hist, first_sample + params.MF_DELAY, count, frame, settings,
                              scenario.acq_shift, cut=cut)

    expected = Expected(command, int(result.outcome[0]), int(result.reason[0]))
    expected.detail["window"] = result
    expected.detail["span"] = frame.symbols * params.SPS + 8 * params.SPS + 2 * params.LAUNCH_LEAD
    if truth is not None:
        expected.truth_arrival = truth.arrival_frame
        expected.detail["truth_freq"] = truth.freq_cps
        expected.detail["truth_phase"] = truth.spec.phase
        expected.detail["truth_amplitude"] = truth.amplitude
        expected.detail["truth_ppm"] = truth.spec.ppm
        expected.detail["truth_echo_db"] = truth.spec.echo_db
        expected.truth_symbols = truth.layout.symbols[truth.layout.kinds == generator.KIND_DATA]
    metric_max = float((1 << params.METRIC_W) - 1)
    expected.detail["peak_s"] = min(float(result.search.peak_s[0]), metric_max)
    expected.detail["runner_s"] = min(float(result.search.runner_s[0]), metric_max)
    expected.detail["threshold"] = min(float(result.search.threshold[0]), metric_max)
    if result.search.found[0]:
        expected.detail["coarse_freq"] = float(result.search.freq[0])
        expected.detail["coarse_frac"] = float(result.search.frac[0])
        expected.detail["start_phase"] = float(result.search.phase[0])
        expected.detail["gain_word"] = int(receiver.gain_word(
            result.search.amplitude * receiver.history_scale(scenario.acq_shift))[0])
        expected.detail["peak_frame"] = int(samples.frame[min(result.search.peak[0],
                                                               len(samples.frame) - 1)])
        expected.states = {name: int(value[0]) for name, value in result.detail.states.items()}
        expected.detail.update(_lock_status(result.detail, modulation, length,
                                            expected.outcome == receiver.OUTCOME_FOUND,
                                            expected.detail["gain_word"], known))
        # decisions as positions k of the angle k pi / 4, as the slicer numbers them
        points = generator.constellation(modulation)[result.detail.decisions[0]]
        expected.states["decisions"] = np.round(np.angle(points) / (np.pi / 4)).astype(int) % 8
    else:
        expected.detail.update(tlock=0, clock=0, frozen=0)
    if expected.outcome == receiver.OUTCOME_FOUND:
        arrival = float(result.arrival[0])
        whole = int(np.floor(arrival))
        expected.arrival = samples.frame[whole] + (arrival - whole)
        expected.freq = float(result.freq[0])
        expected.count = command.payload
        expected.soft = result.detail.soft[0]
        expected.detail["slips"] = int(result.detail.slips[0])
    expected.detail["gap"] = _gap(samples.gap, first_sample, count, length,
                                  int(result.search.peak[0]) - params.MF_DELAY
                                  if result.search.found[0] else None, layout.kinds.size)
    return expected


def _lock_status(detail, modulation, length, found, gain, known):
    """Lock flags of a launched burst. Besides its own clock flag, the flag that the burst
    would report if found (taken at its last strobe) and if missed at its last preamble
    symbol, for a test that expects another outcome than the model's, and at each end the
    lock without the class test. The model runs the payload of a missed burst too, so its
    frozen flag is kept only when found, and its slip count as found is given apart. The
    class test's margin, and the bounds within which the margin lies in the RTL's sample words,
    are in dB, None where the test has no threshold."""
    strobe = int(detail.last_strobe[0])
    end = length - 1
    last = int(detail.last[0])
    held = bool(detail.hold[0])
    flags = detail.lock_flag[0]
    metric = detail.lock_metric[0]
    hold = int(params.hold_class(modulation, length))
    signal, noise = detail.esn0[0][:1], detail.esn0[1][:1]
    margin = float(demod.class_margin(signal, noise, hold)[0])
    lower, upper = demod.class_rounding(detail.centre[:1], known[:1, :length], hold,
                                        np.atleast_1d(gain))
    low, high = (float(value[0]) for value in demod.class_window(signal, noise, hold, lower,
                                                                 upper))
    defined = not (np.isnan(margin) or np.isnan(low) or np.isnan(high))
    return {
        "tlock": int(detail.timing_lock[0]),
        "clock": int(detail.carrier_lock[0]),
        "frozen": int(found and bool(detail.frozen[0])),
        "esn0_class": int(detail.esn0[2][0]),
        "q_hold": hold,
        "last_strobe": strobe,
        "clock_found": int(held and strobe >= end and bool(flags[max(strobe, 0)])),
        "lock_metric_found": float(metric[max(strobe, 0)]),
        "clock_missed": int(held and strobe >= end and bool(flags[end])),
        "lock_metric_missed": float(metric[end]),
        "lock": int(last >= end and bool(flags[max(last, 0)])),
        "lock_found": int(strobe >= end and bool(flags[max(strobe, 0)])),
        "lock_missed": int(strobe >= end and bool(flags[end])),
        "slips_found": int(detail.slips[0]),
        "hold_margin": margin if defined else None,
        "hold_low": max(low, -99.0) if defined else None,
        "hold_high": max(high, -99.0) if defined else None,
    }


def _gap(drops, first, count, length, peak, symbols):
    """Gap flag of a window: a dropped beat from its first candidate to 2 (L - 1) samples
    after its last one, or in the footprint of its launched burst, peak - 5 to
    peak + 2 (T - 1) + 5, all in the carrier's input samples."""
    spans = [(first, first + count - 1 + params.SPS * (length - 1))]
    if peak is not None:
        spans.append((peak - 5, peak + params.SPS * (symbols - 1) + 5))
    return any(bool(np.any(drops[max(0, low):max(0, high + 1)])) for low, high in spans)


STATE_DIGITS = 64


def export(path, outdir, **parameters):
    scenario = load(path, **parameters)
    stream, truths, preambles = build(scenario)
    results = expected_results(scenario, stream, truths, preambles)
    os.makedirs(outdir, exist_ok=True)

    with open(os.path.join(outdir, "samples.hex"), "w") as handle:
        mask = (1 << params.IN_W) - 1
        lines = [f"{int(v):x} {int(s):02x} {int(q) & mask:03x} {int(i) & mask:03x}\n"
                 for v, s, q, i in zip(stream.valid, stream.slot, stream.q, stream.i)]
        handle.writelines(lines)

    with open(os.path.join(outdir, "commands.hex"), "w") as handle:
        for command in sorted(scenario.commands, key=lambda c: c.cycle):
            handle.write(f"{command.cycle:010x} {command.word():032x}\n")

    with open(os.path.join(outdir, "pre.hex"), "w") as handle:
        for carrier in range(scenario.num_carriers):
            bits = preambles[carrier]
            for word_index in range(scenario.max_preamble // 32):
                word = 0
                for bit in range(32):
                    word |= int(bits[32 * word_index + bit]) << bit
                handle.write(f"{carrier:02x} {word_index:x} {word:08x}\n")

    with open(os.path.join(outdir, "carriers.txt"), "w") as handle:
        handle.write("# carrier rolloff_code pilot_pattern rate_num rate_den active\n")
        for carrier, config in scenario.carriers.items():
            handle.write(f"{carrier} {rolloff_code(config.rolloff)} {config.pilot_pattern:x} "
                         f"{config.rate[0]} {config.rate[1]} {int(config.active)}\n")
        handle.write(f"# acq_shift {scenario.acq_shift}\n")

    with open(os.path.join(outdir, "expected_desc.txt"), "w") as handle:
        handle.write("# outcome reason tag carrier arrival freq count truth_arrival\n")
        for item in results:
            command = item.command
            steps = 1 << params.ARRIVAL_FRAC_W
            arrival = -1 if item.arrival is None else int(np.floor(item.arrival * steps + 0.5))
            freq = 0 if item.freq is None else int(np.floor(item.freq * 65536 + 0.5))
            truth = "-" if item.truth_arrival is None else f"{item.truth_arrival * steps:.3f}"
            handle.write(f"{item.outcome} {item.reason} {command.tag} {command.carrier} "
                         f"{arrival} {freq} {item.count} {truth}\n")

    with open(os.path.join(outdir, "expected_soft.txt"), "w") as handle:
        for item in results:
            if item.soft is None:
                continue
            handle.write(f"burst {item.command.carrier} {item.command.tag} {len(item.soft)}\n")
            for z in item.soft:
                handle.write(f"{32 * z.real:.4f} {32 * z.imag:.4f}\n")

    with open(os.path.join(outdir, "expected_stream.txt"), "w") as handle:
        handle.write("# per window in command order: carrier tag kind beats\n")
        for window in soft_stream.windows(results, scenario.num_carriers):
            handle.write(f"{window.carrier} {window.tag} {window.kind} {window.beats}\n")

    with open(os.path.join(outdir, "expected_states.txt"), "w") as handle:
        handle.write("# per window in command order: window tag carrier launched timing_lock "
                     "training_end carrier_lock seed_sector decisions, then the data decisions "
                     f"{STATE_DIGITS} to a line\n")
        for item in results:
            command = item.command
            states = item.states
            if states is None:
                handle.write(f"window {command.tag} {command.carrier} 0 -1 -1 -1 -1 0\n")
                continue
            decisions = "".join(str(int(d)) for d in states["decisions"])
            handle.write(f"window {command.tag} {command.carrier} 1 {states['timing_lock']} "
                         f"{states['training_end']} {states['carrier_lock']} "
                         f"{states['seed_sector']} {len(decisions)}\n")
            for first in range(0, len(decisions), STATE_DIGITS):
                handle.write(decisions[first:first + STATE_DIGITS] + "\n")

    with open(os.path.join(outdir, "truth_symbols.txt"), "w") as handle:
        for item in results:
            if item.truth_symbols is None:
                continue
            handle.write(f"burst {item.command.carrier} {item.command.tag} "
                         f"{len(item.truth_symbols)}\n")
            for z in item.truth_symbols:
                handle.write(f"{z.real:+.6f} {z.imag:+.6f}\n")

    with open(os.path.join(outdir, "truth.json"), "w") as handle:
        json.dump([_truth_record(item) for item in results], handle, indent=1)
    return scenario, results


def _truth_record(item):
    record = {
        "tag": item.command.tag,
        "carrier": item.command.carrier,
        "start": item.command.start,
        "outcome": item.outcome,
        "reason": receiver.REASONS.get(item.reason, str(item.reason)),
        "arrival_model": item.arrival,
        "arrival_truth": item.truth_arrival,
        "freq_model": item.freq,
    }
    record.update({k: (float(v) if isinstance(v, (np.floating, float)) else v)
                   for k, v in item.detail.items()})
    return record
