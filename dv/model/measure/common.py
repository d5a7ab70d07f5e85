import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

import numpy as np  # noqa: E402

from cnrmodel import demod, params, receiver  # noqa: E402

# stream of the carrier draw, kept apart from the bursts' own draws
CARRIER_STREAM = 0xCA


def draw_carriers(total, seed, carrier=None):
    """Carrier of each burst, which selects its preamble. Without a carrier, every carrier
    takes an equal share to within one burst, in an order shuffled from seed, as the RTL
    target runs spread their bursts."""
    if carrier is not None:
        return np.full(total, carrier, dtype=np.int64)
    rng = np.random.default_rng([seed, CARRIER_STREAM])
    return rng.permutation(np.resize(np.arange(params.NUM_CARRIERS), total))


def carrier_label(carrier):
    return f"preamble of carrier {carrier}" if carrier is not None else \
        f"preambles of all {params.NUM_CARRIERS} carriers"


def run_batches(template, total, seed, batch_size=250, settings=None, carriers=None, **options):
    """Run total bursts in batches and yield (batch, result) pairs. carriers gives the
    carrier of each burst (the model's default carrier without it)."""
    rng = np.random.default_rng(seed)
    if settings is None:
        settings = demod.Settings(alpha=template.rolloff)
    done = 0
    while done < total:
        count = min(batch_size, total - done)
        if carriers is not None:
            options["carrier"] = carriers[done:done + count]
        batch = receiver.make_batch(template, count, rng, **options)
        yield batch, receiver.run_batch(batch, settings)
        done += count


def verdict(ok, label):
    print(f"{label}: {'PASS' if ok else 'FAIL'}")
    return 0 if ok else 1
