import argparse
import sys
from common import demod, np, receiver, verdict
from impl_loss import theory_esn0_db

from cnrmodel.generator import BurstSpec


def run(template, count, seed, jump=None, freq=0.02, ppm=100.0, echo=-12.0):
    rng = np.random.default_rng(seed)
    batch = receiver.make_batch(template, count, rng, freq_range=freq, ppm_range=ppm,
                                echo_db=echo)
    if jump is not None:
        rng = np.random.default_rng(seed)
        batch = receiver.make_batch(template, count, rng, freq_range=freq, ppm_range=ppm,
                                    echo_db=echo, phase_jump=jump)
    result = receiver.run_batch(batch, demod.Settings(alpha=template.rolloff))
    return batch, result


def main():
    parser = argparse.ArgumentParser(description="pilot slip detection: false slips and a pi/4 step")
    parser.add_argument("--full", action="store_true")
    parser.add_argument("--bursts", type=int, default=None)
    parser.add_argument("--seed", type=int, default=61)
    args = parser.parse_args()
    if args.bursts is None:
        args.bursts = 400 if args.full else 40

    ok = True
    print("false slips at the implementation-loss points (theory + 0.5 dB), 2,048 symbols, "
          "pilots every 16")
    print("mod    P   Es/N0   blocks    false slips   per block   SER")
    for modulation, ser in (("qpsk", 1e-3), ("8psk", 1e-2)):
        esn0 = theory_esn0_db(modulation, ser) + 0.5
        for pilots in (1, 2):
            template = BurstSpec(modulation=modulation, preamble=64, payload=2048,
                                 esn0_db=esn0, rolloff=0.25, pilot_len=pilots,
                                 pilot_spacing=16, pilot_pattern=0b0101)
            batch, result = run(template, args.bursts, args.seed)
            found = result.outcome == 0
            blocks = int(np.sum(found)) * ((template.payload - 1) // 16)
            slips = int(np.sum(result.detail.slips[found]))
            errors = receiver.symbol_errors(batch, result)[found].sum()
            measured = errors / max(1, np.sum(found) * template.payload)
            print(f"{modulation:5s}  {pilots}  {esn0:6.2f}  {blocks:7d}    {slips:6d}       "
                  f"{slips / max(blocks, 1):.1e}    {measured:.2e}")
            ok &= slips / max(blocks, 1) <= 0.1 * ser

    print("8PSK carrier phase step of pi/4 at burst symbol 1,000, Es/N0 16 dB")
    print("P   slips counted   SER before   SER from 1,100")
    for pilots in (1, 2):
        template = BurstSpec(modulation="8psk", preamble=64, payload=2048, esn0_db=16.0,
                             rolloff=0.25, pilot_len=pilots, pilot_spacing=16,
                             pilot_pattern=0b0101)
        batch, result = run(template, max(8, args.bursts // 4), args.seed + pilots,
                            jump=(1000, np.pi / 4))
        sent = np.array([t.layout.data_index for t in batch.truths])
        wrong = result.detail.decisions != sent
        data_at = np.cumsum(batch.truths[0].layout.kinds == 2) - 1
        step_data = int(data_at[1000])
        before = wrong[:, :step_data].mean()
        after = wrong[:, step_data + 100:].mean()
        counted = result.detail.slips
        print(f"{pilots}   {np.mean(counted == 1):.3f} of bursts    {before:.2e}     {after:.2e}")
        ok &= bool(np.all(counted == 1)) and after < 3 * max(before, 1e-4)
    return verdict(ok, "false slips per block below a tenth of the SER and the pi/4 step undone")


if __name__ == "__main__":
    sys.exit(main())
