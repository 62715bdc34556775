#!/usr/bin/env python3
"""Detection and false-detection rates of the 4,092-chip search.

Searches of noise alone set the threshold THR (eight fraction bits), the
lowest at which at most 1% of them report a detection by the specification's
rule (256 max >= THR mean in the best bin). Searches of a sine-BOC(1,1)
signal with a random data sign on every period, at 38 dB-Hz less the
implementation loss measured first, then count as detected when the best bin
passes THR and lies within one bin, and its best cell within one cell, of the
truth. The run fails below the specification's 90%.
"""
import argparse
import multiprocessing
import sys

import numpy as np

import acq_common as common
import acq_loss
import acq_model as model

FALSE_LIMIT = 0.01
DETECT_LIMIT = 0.90
CN0 = 38.0


def one_search(task):
    """Best bin, its cell and its max/mean ratio for one trial."""
    seed, signal, cn0 = task
    rng = np.random.default_rng(seed)
    code = rng.integers(0, 2, common.CODE_CHIPS)
    true_bin = int(rng.integers(1, common.BINS - 1))
    doppler = -5000.0 + common.BIN_STEP_HZ * (true_bin + rng.uniform(-0.5, 0.5))
    delay = rng.uniform(0, common.CODE_CHIPS / common.CODE_RATE)
    qi, qq, cell = common.snapshot(rng, cn0, doppler, delay, code, signal=signal)
    cells = model.search(qi, qq, common.job(code), fixed=False)
    best = int(np.argmax(cells.max(axis=1)))
    index = int(np.argmax(cells[best]))
    ratio = cells[best, index] / cells[best].mean()
    return best, index, ratio, true_bin, cell


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--noise-trials", type=int, default=300)
    parser.add_argument("--signal-trials", type=int, default=200)
    parser.add_argument("--loss-snapshots", type=int, default=10)
    parser.add_argument("--jobs", type=int, default=1)
    args = parser.parse_args()

    # Measure the implementation loss first
    losses = acq_loss.measure(args.seed, args.loss_snapshots)
    loss = max(0.0, max(losses))
    cn0 = CN0 - loss
    print(f"implementation loss: worst {max(losses):+.3f} dB over {len(losses)} snapshots, "
          f"signal searches at {cn0:.2f} dB-Hz", flush=True)

    # Run the searches
    base = 1000 * args.seed
    noise_tasks = [(base + k, False, cn0) for k in range(args.noise_trials)]
    signal_tasks = [(base + 500000 + k, True, cn0) for k in range(args.signal_trials)]
    with multiprocessing.Pool(args.jobs) as pool:
        noise = []
        for k, result in enumerate(pool.imap(one_search, noise_tasks), 1):
            noise.append(result[2])
            if k % 25 == 0:
                print(f"noise searches: {k}/{len(noise_tasks)}", flush=True)
        signal = []
        for k, result in enumerate(pool.imap(one_search, signal_tasks), 1):
            signal.append(result)
            if k % 25 == 0:
                print(f"signal searches: {k}/{len(signal_tasks)}", flush=True)

    # Set the threshold from noise alone
    ratios = np.array(noise)
    thr = 256
    while np.mean(256 * ratios >= thr) > FALSE_LIMIT:
        thr += 1
    false_rate = float(np.mean(256 * ratios >= thr))
    print(f"threshold THR = {thr} ({thr / 256:.3f}): {false_rate:.2%} of {len(ratios)} noise searches detect")

    # Count detections of the signal
    hits = 0
    for best, index, ratio, true_bin, cell in signal:
        distance = min(abs(index - cell), common.N - abs(index - cell))
        if 256 * ratio >= thr and abs(best - true_bin) <= 1 and distance <= 1:
            hits += 1
    rate = hits / len(signal)
    print(f"detected within one cell and one bin: {hits} of {len(signal)} ({rate:.1%}) "
          f"at {cn0:.2f} dB-Hz (target at least {DETECT_LIMIT:.0%})")
    if false_rate > FALSE_LIMIT or rate < DETECT_LIMIT:
        print("TEST FAILED: detection target missed")
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
