import argparse
import sys
import time
from dataclasses import replace

from common import demod, np, receiver
from impl_loss import POINTS, theory_esn0_db

from cnrmodel import params
from cnrmodel.generator import KIND_DATA, BurstSpec

CASES = ("model", "rounded", "timing", "carrier", "frequency", "equalizer", "all")
IDEAL = {"model": (), "rounded": (), "timing": ("strobe",), "carrier": ("phase",),
         "frequency": ("freq",), "equalizer": ("taps",), "all": ("strobe", "phase", "taps")}


def truth_of(batch):
    """Strobe positions, carrier phase of every symbol and residual frequency per
    symbol on the receiver's grid."""
    nsym = len(batch.frame.kinds)
    symbols = np.arange(nsym)
    arrival = np.array([t.arrival for t in batch.truths])
    period = np.array([t.period for t in batch.truths])
    freq = np.array([t.freq_cps for t in batch.truths])
    phase = np.array([t.spec.phase for t in batch.truths])
    sent = np.array([t.layout.symbols for t in batch.truths])

    def ideal(launch, coarse):
        strobe = (arrival - launch + params.MF_DELAY)[:, None] + symbols[None, :] * period[:, None]
        elapsed = symbols[None, :] * period[:, None]
        carrier = (2 * np.pi * freq[:, None] * elapsed + phase[:, None]
                   - 2 * np.pi * coarse[:, None] * strobe)
        residual = 2 * np.pi * (freq - coarse) * period
        return {"strobe": strobe, "phase": carrier, "freq": residual}
    return ideal, sent


def least_squares_taps(result, sent, settings, phase):
    """Fixed taps that minimize the squared error over the whole burst, with the
    true phase and the true symbols in the feedback line."""
    values = result.trace["values"]
    taps, centre = settings.ff_taps, settings.ff_centre
    pre = params.TIMING_PRE_INTERPOLANTS
    nsym = sent.shape[1]
    k = np.arange(params.DFE_TAPS, nsym - 1)
    newest = pre + 2 * k + centre
    index = newest[:, None] - taps + 1 + np.arange(taps)[None, :]
    w = np.zeros((len(sent), taps), dtype=complex)
    dfe = np.zeros((len(sent), params.DFE_TAPS), dtype=complex)
    for row in range(len(sent)):
        x = values[row][index] * np.exp(-1j * phase[row, k])[:, None]
        past = np.stack([sent[row, k - 1 - lag] for lag in range(params.DFE_TAPS)], axis=-1)
        solution = np.linalg.lstsq(np.concatenate([x, -past], axis=-1), sent[row, k], rcond=None)[0]
        w[row], dfe[row] = solution[:taps], solution[taps:]
    return w, dfe


def run_case(case, batch, settings, ideal, sent, freq_error=None):
    keys = IDEAL[case]
    if case == "rounded":
        settings = replace(settings, fixed_point=True)
    if not keys:
        return receiver.run_batch(batch, settings)

    # a first pass with the case's own timing gives the interpolants and loop phases
    def strobe_only(launch, coarse):
        return {key: value for key, value in ideal(launch, coarse).items()
                if key == "strobe" and key in keys}

    first = receiver.run_batch(batch, settings, trace=True, ideal=strobe_only)
    cycles = 1 << params.PHASE_W
    truth = ideal(first.launch, np.floor(first.search.freq * cycles + 0.5) / cycles)
    picked = {key: truth[key] for key in keys if key != "taps"}
    if "freq" in keys and freq_error is not None:
        picked["freq"] = picked["freq"] + freq_error
    if "taps" in keys:
        picked["taps"] = least_squares_taps(first.detail, sent, settings, truth["phase"])
    elif "phase" in keys:
        # the echo turns the equalized main path by a constant, so the ideal phase
        # is the true drift plus that turn, measured over the whole burst
        data = batch.frame.kinds == KIND_DATA
        drift = first.detail.trace["loop_phase"][:, data] - truth["phase"][:, data]
        turn = np.angle(np.sum(first.detail.soft * np.conj(sent[:, data]) * np.exp(1j * drift),
                               axis=-1))
        picked["phase"] = truth["phase"] + turn[:, None]
    return receiver.run_batch(batch, settings, ideal=lambda launch, coarse: picked)


def main():
    parser = argparse.ArgumentParser(description="implementation loss budget, one loop ideal at a time")
    parser.add_argument("--modulation", default="8psk")
    parser.add_argument("--bursts", type=int, default=40)
    parser.add_argument("--payload", type=int, default=2048)
    parser.add_argument("--offset", type=float, default=0.5, help="dB above theory at the target SER")
    parser.add_argument("--esn0", type=float, help="Es/N0 in dB in place of the offset from theory")
    parser.add_argument("--freq", type=float, nargs="*",
                        help="fixed frequency offsets, fraction of symbol rate, in place of +-2 %% uniform")
    parser.add_argument("--echo", type=float, default=-12.0, help="echo at T/2 in dB, 0 for none")
    parser.add_argument("--frequency-error", type=float, default=0.0,
                        help="RMS Gaussian error added to the true frequency, %% of symbol rate")
    parser.add_argument("--cases", nargs="*", default=list(CASES))
    parser.add_argument("--seed", type=int, default=23)
    parser.add_argument("--set", nargs="*", default=[], metavar="NAME=VALUE",
                        help="receiver settings in place of the register reset values")
    args = parser.parse_args()

    target = POINTS[args.modulation]
    esn0 = args.esn0 if args.esn0 is not None else theory_esn0_db(args.modulation, target) + args.offset
    template = BurstSpec(modulation=args.modulation, preamble=64, payload=args.payload,
                         esn0_db=esn0, rolloff=0.25)
    settings = demod.Settings(alpha=0.25)
    for item in args.set:
        name, value = item.split("=")
        setattr(settings, name, type(getattr(settings, name))(float(value)))
    echo = args.echo if args.echo else None
    print(f"{args.modulation}, Es/N0 {esn0:.2f} dB, {args.bursts} bursts of {args.payload} symbols, "
          f"+-100 ppm, echo {args.echo} dB at T/2, frequency error {args.frequency_error} % "
          f"{' '.join(args.set)}")
    print("frequency  case        SER        errors  missed  slipped  loss at this SER")
    # the same bursts, noise and data at every frequency
    for freq in args.freq if args.freq else [None]:
        batch = receiver.make_batch(template, args.bursts, np.random.default_rng(args.seed),
                                    freq_range=0.02, ppm_range=100.0, echo_db=echo, fixed_freq=freq)
        ideal, sent = truth_of(batch)
        sent_index = np.array([t.layout.data_index for t in batch.truths])
        error = (np.random.default_rng(args.seed + 1).standard_normal(args.bursts)
                 * 2 * np.pi * args.frequency_error / 100)
        label = "+-2 %" if freq is None else f"{100 * freq:+.1f} %"
        for case in args.cases:
            start = time.time()
            result = run_case(case, batch, settings, ideal, sent, error)
            found = result.outcome == 0
            wrong = (result.detail.decisions != sent_index)[found]
            errors = int(np.sum(wrong))
            ser = errors / max(1, int(np.sum(found)) * args.payload)
            # a burst whose last quarter is mostly wrong has slipped
            slipped = int(np.sum(np.mean(wrong[:, -args.payload // 4:], axis=-1) > 0.5))
            loss = esn0 - theory_esn0_db(args.modulation, ser) if ser > 0 else float("nan")
            print(f"{label:9s}  {case:10s}  {ser:.3e}  {errors:7d}  {int(np.sum(~found)):6d}  "
                  f"{slipped:7d}  {loss:5.2f} dB   ({time.time() - start:.0f} s)", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
