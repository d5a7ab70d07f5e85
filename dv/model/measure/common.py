import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

import numpy as np  # noqa: E402

from cnrmodel import demod, receiver  # noqa: E402


def run_batches(template, total, seed, batch_size=250, settings=None, **options):
    """Run total bursts in batches and yield (batch, result) pairs."""
    rng = np.random.default_rng(seed)
    if settings is None:
        settings = demod.Settings(alpha=template.rolloff)
    done = 0
    while done < total:
        count = min(batch_size, total - done)
        batch = receiver.make_batch(template, count, rng, **options)
        yield batch, receiver.run_batch(batch, settings)
        done += count


def verdict(ok, label):
    print(f"{label}: {'PASS' if ok else 'FAIL'}")
    return 0 if ok else 1
