#!/usr/bin/env python3
"""Implementation loss of the fixed-point search against double precision.

For each snapshot the peak-to-mean ratio of the true cell (the best of it and
its two neighbours) is found by the fixed-point arithmetic of the
specification and by a double-precision search of the same snapshot, in the
true Doppler bin. The loss is the mean of their ratio in dB over all
snapshots, and the run fails above the specification's 0.5 dB.
"""
import argparse
import sys

import numpy as np

import acq_common as common
import acq_model as model

LIMIT_DB = 0.5


def measure(seed, snapshots):
    """Loss in dB of each snapshot, from 35 to 45 dB-Hz."""
    rng = np.random.default_rng(seed)
    losses = []
    for index in range(snapshots):
        cn0 = 35.0 + 10.0 * index / max(1, snapshots - 1)
        code = rng.integers(0, 2, common.CODE_CHIPS)
        doppler = common.BIN_STEP_HZ * rng.integers(-40, 41)
        delay = rng.uniform(0, common.CODE_CHIPS / common.CODE_RATE)
        qi, qq, cell = common.snapshot(rng, cn0, doppler, delay, code)
        job = common.job(code, bins=1, first_hz=doppler)
        ratios = []
        for fixed in (True, False):
            cells = model.search(qi, qq, job, fixed=fixed)[0].astype(float)
            near = [(cell + d) % common.N for d in (-1, 0, 1)]
            ratios.append(cells[near].max() / cells.mean())
        loss = 10 * np.log10(ratios[1] / ratios[0])
        losses.append(loss)
        print(f"snapshot {index + 1}/{snapshots}: {cn0:.1f} dB-Hz, peak-to-mean "
              f"fixed {ratios[0]:.2f} double {ratios[1]:.2f}, loss {loss:+.3f} dB", flush=True)
    return losses


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--snapshots", type=int, default=20)
    args = parser.parse_args()
    losses = measure(args.seed, args.snapshots)
    mean_loss = float(np.mean(losses))
    print(f"implementation loss over {len(losses)} snapshots: mean {mean_loss:+.3f} dB, "
          f"worst {max(losses):+.3f} dB (limit {LIMIT_DB} dB)")
    if not np.isfinite(mean_loss) or mean_loss > LIMIT_DB:
        print("TEST FAILED: implementation loss above the limit")
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
