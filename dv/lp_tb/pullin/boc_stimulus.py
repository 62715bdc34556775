#!/usr/bin/env python3
"""Sine-BOC dump stimulus for the loop-processor testbench."""
import argparse
import contextlib
import os
import sys
import tempfile
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "pcf"))
import pcf_model  # noqa: E402

GRID = 64
CHANNELS = 64


@contextlib.contextmanager
def replace_file(path):
    """Write a file under a temporary name and move it into place when complete.

    Runs of the same test and seed share a stimulus folder, so a testbench that is
    still reading a file must keep the whole old copy rather than see it rewritten."""
    fd, temp = tempfile.mkstemp(dir=path.parent, prefix=f".{path.name}.")
    try:
        with os.fdopen(fd, "w") as out:
            yield out
        os.chmod(temp, 0o644)
        os.replace(temp, path)
    except BaseException:
        os.unlink(temp)
        raise


def write_shape(path, M, delta):
    """R(x) of the received signal against the first-Ts gate, the last-Ts gate and the
    BOC replica, for x in [-2, 2] chips on a 1/(M GRID) grid, then a square root of the
    seven-correlator noise covariance at this spacing."""
    first, last = pcf_model.gate_shapes(M)
    boc = pcf_model.boc_shape(M)
    low = -2 * M * GRID
    index = np.arange(low, -low + 1)
    x = index / (M * GRID)
    tables = [pcf_model.received_correlation(shape, x, M) for shape in (first, last, boc)]
    root = pcf_model.NoiseSource(pcf_model.noise_covariance(M, delta)).root
    with replace_file(path) as out:
        out.write(f"shape {M} {GRID} {low} {len(index)}\n")
        for row in zip(*tables):
            out.write(" ".join(f"{v:.9f}" for v in row) + "\n")
        out.write(f"root {delta:.9f}\n")
        for row in root:
            out.write(" ".join(f"{v:.9f}" for v in row) + "\n")


def draw_trials(count, seed, tau_max, freq_max, doppler_max):
    """Per-trial seed and initial errors; each trial's noise follows from its seed."""
    rng = np.random.default_rng(seed)
    seeds = rng.integers(1, 2**31 - 1, count)
    rows = []
    for index, trial_seed in enumerate(seeds):
        trial = np.random.default_rng(trial_seed)
        tau = trial.uniform(-tau_max, tau_max)
        phase = trial.uniform(-0.5, 0.5)
        freq = trial.uniform(-freq_max, freq_max)
        doppler = trial.uniform(-doppler_max, doppler_max)
        rows.append((index, int(trial_seed), tau, phase, freq, doppler))
    return rows


def write_trials(path, rows):
    """Index, seed, code error (chips), carrier phase (cycles), frequency error and Doppler (Hz)."""
    with replace_file(path) as out:
        out.write(f"trials {len(rows)}\n")
        for index, seed, tau, phase, freq, doppler in rows:
            out.write(f"{index} {seed} {tau:.9f} {phase:.9f} {freq:.6f} {doppler:.6f}\n")


def write_noise(path, M, delta, trial_seeds, dumps, sigma):
    """Noise of each trial from its own generator, in accumulator units (prompt variance
    sigma^2), one dump of one channel a line of 14 integers (real and imaginary part of
    E1, E2, L1, L2, P, VE, VL), laid out batch, dump, channel as the testbench reads it."""
    source = pcf_model.NoiseSource(pcf_model.noise_covariance(M, delta))
    lines = []
    for start in range(0, len(trial_seeds), CHANNELS):
        batch = trial_seeds[start:start + CHANNELS]
        noise = np.stack([source.draw(dumps, np.random.default_rng(seed)) for seed in batch],
                         axis=1)
        parts = np.empty(noise.shape[:2] + (14,))
        parts[..., 0::2] = noise.real
        parts[..., 1::2] = noise.imag
        lines.append(np.rint(sigma * parts).astype(np.int64).reshape(-1, 14))
    values = np.concatenate(lines)
    with replace_file(path) as out:
        out.write(f"noise {len(trial_seeds)} {dumps}\n")
        np.savetxt(out, values, fmt="%d")


def main():
    ap = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    ap.add_argument("dir", type=Path)
    ap.add_argument("--seed", type=int, default=1)
    ap.add_argument("--shape", action="append", default=[], metavar="NAME:M:DELTA")
    ap.add_argument("--trials", action="append", default=[],
                    metavar="NAME:COUNT:TAU_MAX:FREQ_MAX:DOPPLER_MAX")
    ap.add_argument("--noise", action="append", default=[],
                    metavar="NAME:TRIALS_NAME:M:DELTA:DUMPS:SIGMA")
    opt = ap.parse_args()
    opt.dir.mkdir(parents=True, exist_ok=True)

    # Correlation tables
    for item in opt.shape:
        name, M, delta = item.split(":")
        write_shape(opt.dir / f"{name}.shape", int(M), float(delta))
        print(f"boc_stimulus: {name}.shape for M = {M}, delta = {delta}")

    # Trials and their noise
    trials = {}
    for item in opt.trials:
        name, count, tau_max, freq_max, doppler_max = item.split(":")
        rows = draw_trials(int(count), opt.seed + sum(map(ord, name)), float(tau_max),
                           float(freq_max), float(doppler_max))
        trials[name] = rows
        write_trials(opt.dir / f"{name}.trials", rows)
        print(f"boc_stimulus: {name}.trials with {count} trials")
    for item in opt.noise:
        name, trials_name, M, delta, dumps, sigma = item.split(":")
        seeds = [row[1] for row in trials[trials_name]]
        write_noise(opt.dir / f"{name}.noise", int(M), float(delta), seeds, int(dumps),
                    float(sigma))
        print(f"boc_stimulus: {name}.noise, {len(seeds)} trials of {dumps} dumps")
    return 0


if __name__ == "__main__":
    sys.exit(main())
