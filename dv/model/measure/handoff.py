import argparse
import sys

from common import demod, np, receiver, verdict

from cnrmodel.generator import BurstSpec, constellation

HEAD = 16

EIGHTH = dict(ambiguity_sector="eighth")
MODULATION = dict(ambiguity_sector="modulation")

# lock test, ambiguity sum and its sectors
RULES = {
    "A": dict(carrier_lock_rule="end", ambiguity_span="lock", **EIGHTH),
    "B": dict(carrier_lock_rule="first", ambiguity_span="lock", **EIGHTH),
    "C": dict(carrier_lock_rule="first", ambiguity_span="preamble", **EIGHTH),
    "D": dict(carrier_lock_rule="end", ambiguity_span="lock", **MODULATION),
    "E": dict(carrier_lock_rule="first", ambiguity_span="lock", **MODULATION),
    "F": dict(carrier_lock_rule="none", ambiguity_span="half", **MODULATION),
}
IN_FORCE = "E"
WITHOUT_LOCK = ("F",)


def main():
    parser = argparse.ArgumentParser(description="end-of-preamble handoff rules: misses against wrong sectors")
    parser.add_argument("--bursts", type=int, default=1000)
    parser.add_argument("--preambles", type=int, nargs="*", default=[32, 64, 128])
    parser.add_argument("--esn0", type=float, nargs="*", default=[3.0, 10.0])
    parser.add_argument("--rules", nargs="*", default=list(RULES))
    parser.add_argument("--seed", type=int, default=89)
    args = parser.parse_args()

    defaults = demod.Settings()
    ok = all(getattr(defaults, key) == value for key, value in RULES[IN_FORCE].items())
    points = constellation("qpsk")
    print(f"QPSK, {args.bursts} bursts per point, {HEAD} data symbols, frequency uniform over +-2 %, "
          f"+-100 ppm, roll-off 0.25")
    print("   L  Es/N0  rule  found   detector  training  carrier  "
          "frequency  ambiguity  wrong sector  fine RMS")
    for preamble in args.preambles:
        for esn0 in args.esn0:
            template = BurstSpec(modulation="qpsk", preamble=preamble, payload=HEAD, esn0_db=esn0,
                                 rolloff=0.25)
            found_by_rule = {}
            for name in args.rules:
                settings = demod.Settings(alpha=0.25, **RULES[name])
                rng = np.random.default_rng(args.seed + preamble + int(esn0))
                found = wrong = total = 0
                reasons = np.zeros(16, dtype=np.int64)
                errors = []
                done = 0
                while done < args.bursts:
                    count = min(250, args.bursts - done)
                    batch = receiver.make_batch(template, count, rng, freq_range=0.02, ppm_range=100.0)
                    result = receiver.run_batch(batch, settings)
                    passed = result.outcome == 0
                    reasons += np.bincount(result.reason[~passed], minlength=16)
                    found += int(np.sum(passed))
                    truth = np.array([spec.freq for spec in batch.specs])
                    errors.append((result.freq * 2.0 - truth)[result.search.found])
                    # a found burst is in the wrong sector when its first 16 data symbols sit nearer
                    # another QPSK rotation
                    for row in np.flatnonzero(passed):
                        sent = points[batch.truths[row].layout.data_index[:HEAD]]
                        angle = np.angle(np.sum(result.detail.soft[row, :HEAD] * np.conj(sent)))
                        wrong += int(abs(angle) > np.pi / 4)
                    done += count
                    total += count
                rms = np.sqrt(np.mean(np.concatenate(errors) ** 2))
                found_by_rule[name] = found
                print(f"{preamble:4d}  {esn0:5.1f}  {name:4s}  {found / total:6.4f}  {reasons[1]:8d}  "
                      f"{reasons[2] + reasons[3]:8d}  {reasons[4]:7d}  "
                      f"{reasons[5]:9d}  {reasons[6]:9d}  {wrong:12d}  {100 * rms:7.4f} %")
            if IN_FORCE in found_by_rule:
                ok &= all(found_by_rule[IN_FORCE] >= found for name, found in found_by_rule.items()
                          if name not in WITHOUT_LOCK)
    return verdict(ok, f"the model's rule {IN_FORCE} finds at least as many bursts as every rule with a lock test")


if __name__ == "__main__":
    sys.exit(main())
