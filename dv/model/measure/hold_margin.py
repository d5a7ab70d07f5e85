import argparse
import sys

from common import carrier_label, demod, draw_carriers, np, params, receiver, verdict

from cnrmodel.generator import BurstSpec

# input radii, in input LSB, run beside the default level at one point
LEVELS = (("qpsk", 64, 64.0), ("qpsk", 64, 1000.0))


def points(levels=True):
    """(modulation, L, radius) at every length step of HOLD_CLASS whose Q_HOLD sets a threshold,
    at the default level (radius None), and the points of LEVELS."""
    found = []
    for modulation, steps in params.HOLD_CLASS.items():
        for length, hold in steps:
            if 1 <= hold <= len(params.CLASS_THRESHOLDS) and length <= params.MAX_PREAMBLE:
                found.append((modulation, length, None))
    return found + (list(LEVELS) if levels else [])


def compare(modulation, length, radius, total, seed, batch_size=250):
    """Class tests of the float model and of the model on the RTL's sample words over the same
    bursts, at the Es/N0 of the Q_HOLD threshold. Returns the change of the test's value
    64 s - T n and the bounds that the float model gives for it, each over 64 s of the float
    model in dB (the change of the margin near the threshold), and whether the timing loop took
    the same decisions (error shifts and lock symbol), over the bursts that both launch at the
    same sample, with the RMS difference of their preamble strobes in samples."""
    hold = params.hold_class(modulation, length)
    esn0 = hold + 2.0
    template = BurstSpec(modulation=modulation, preamble=length, payload=16, esn0_db=esn0)
    noise = None if radius is None else radius / np.sqrt(2 * 10 ** (esn0 / 10))
    rng = np.random.default_rng(seed)
    carriers = draw_carriers(total, seed)
    parts = ([], [], [], [], [])
    for first in range(0, total, batch_size):
        count = min(batch_size, total - first)
        batch = receiver.make_batch(template, count, rng, noise_rms=noise, freq_range=0.02,
                                    ppm_range=100.0, carrier=carriers[first:first + count])
        exact = receiver.run_batch(batch, demod.Settings(alpha=template.rolloff), trace=True)
        rounded = receiver.run_batch(batch, demod.Settings(alpha=template.rolloff,
                                                           fixed_point=True), trace=True)
        strobes = exact.detail.trace["strobe"] - rounded.detail.trace["strobe"]
        strobe = np.sqrt(np.mean(strobes[:, :length] ** 2, axis=-1))
        keep = exact.search.found & rounded.search.found & (exact.launch == rounded.launch)
        signal, noise_term, _ = exact.detail.esn0
        gain = receiver.gain_word(exact.search.amplitude * receiver.history_scale())
        threshold = params.CLASS_THRESHOLDS[hold - 1]
        change = (64 * rounded.detail.esn0[0] - threshold * rounded.detail.esn0[1]
                  - (64 * signal - threshold * noise_term))
        lower, upper = demod.class_rounding(exact.detail.centre, batch.frame.known, hold, gain)
        keep &= signal > 0
        scale = 10 / np.log(10) / (64 * np.where(signal > 0, signal, 1))
        timing = (np.all(exact.detail.error_shifts == rounded.detail.error_shifts, axis=-1)
                  & (exact.detail.states["timing_lock"] == rounded.detail.states["timing_lock"]))
        for part, values in zip(parts, (change * scale, lower * scale, upper * scale, timing,
                                        strobe)):
            part.append(values[keep])
    return tuple(np.concatenate(part) for part in parts)


def main():
    parser = argparse.ArgumentParser(description="class margin of the float model against the "
                                     "model on the RTL's sample words")
    parser.add_argument("--bursts", type=int, default=500)
    parser.add_argument("--seed", type=int, default=83)
    parser.add_argument("--no-levels", action="store_true", help="the default level only")
    args = parser.parse_args()

    print(f"QPSK, BPSK and 8PSK at the Es/N0 of each Q_HOLD threshold, {args.bursts} bursts a point,")
    print(f"frequency uniform over +-2 %, +-100 ppm, roll-off 0.25, {carrier_label(None)}")
    print(f"change of the class test from the float model to the rounded one against its bounds at "
          f"a tail of {demod.CLASS_TAIL:g} a side, over 64 s in dB")
    print("mod   L    Es/N0 radius  bursts other-timing  strobe RMS  change RMS  change max"
          "  bound mean  below  above")
    outside = 0
    total = 0
    for modulation, length, radius in points(not args.no_levels):
        change, lower, upper, same, strobe = compare(modulation, length, radius, args.bursts,
                                                     args.seed)
        change, lower, upper, strobe = change[same], lower[same], upper[same], strobe[same]
        below = int(np.sum(change < lower))
        above = int(np.sum(change > upper))
        outside += below + above
        total += len(change)
        label = "default" if radius is None else f"{radius:g}"
        print(f"{modulation:5s} {length:4d} {params.hold_class(modulation, length) + 2:4d} dB "
              f"{label:>7s} {len(change):6d} {int(np.sum(~same)):6d}"
              f"        {np.sqrt(np.mean(strobe ** 2)):9.2e}  {np.sqrt(np.mean(change ** 2)):10.4f}"
              f"  {np.abs(change).max():10.4f}"
              f"  {np.mean((upper - lower) / 2):10.4f}  {below:5d}  {above:5d}", flush=True)
    print(f"{total} bursts with the same timing decisions, {outside} outside their bounds")
    return verdict(outside == 0, "class margin of the rounded model within its bounds")


if __name__ == "__main__":
    sys.exit(main())
