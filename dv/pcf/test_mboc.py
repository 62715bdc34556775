#!/usr/bin/env python3
"""MBOC S-curves with a sine-BOC(1,1) replica."""

import argparse
import os
import sys
import time
from pathlib import Path

# Run single-threaded, because the test runner runs tests in parallel
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
os.environ.setdefault("OMP_NUM_THREADS", "1")

import numpy as np  # noqa: E402

sys.path.insert(0, str(Path(__file__).resolve().parent))
import pcf_model as pm  # noqa: E402
from test_scurve import Checker, crossing_case  # noqa: E402

SIGNALS = {"cboc": ("cboc_data", "cboc_pilot"), "tmboc": ("tmboc",)}
TITLES = {"cboc_data": "CBOC(+) data", "cboc_pilot": "CBOC(-) pilot", "tmboc": "TMBOC"}
KAPPAS = np.round(np.arange(0.0, 0.5001, 0.05), 2)
GRID = 2400
SPAN = 1.0


def spectrum(d, f):
    """Fourier transform of one chip symbol of sub-chip levels d, chip time 1, f in chip rates."""
    M = len(d)
    k = np.arange(M)
    phase = np.exp(-2j * np.pi * np.outer(f, (k + 0.5) / M))
    return (phase @ np.asarray(d, float)) * np.sinc(f / M) / M


def band_correlation(d, d_local, tau, half_band, points=40001):
    """Received symbol d through an ideal low-pass of the given half band (chip rates)
    against d_local, as the integral of conj(D) L exp(j 2 pi f tau) over the band."""
    f = np.linspace(-half_band, half_band, points)
    product = np.conj(spectrum(d, f)) * spectrum(d_local, f)
    integrand = np.real(np.exp(2j * np.pi * np.outer(np.asarray(tau, float), f)) * product[None, :])
    return np.sum(0.5 * (integrand[:, 1:] + integrand[:, :-1]) * np.diff(f)[None, :], axis=1)


def check_shapes(check, kinds):
    print("== chip symbols", flush=True)
    boc11 = pm.lift_shape(pm.boc_shape(2), pm.MBOC_M)
    boc61 = pm.boc_shape(pm.MBOC_M)
    check.expect(abs(np.dot(boc11, boc61)) < 1e-12, "BOC(1,1) and BOC(6,1) are orthogonal over a chip")
    for kind in kinds:
        if kind.startswith("cboc"):
            d = pm.cboc_shape(kind == "cboc_pilot")
            check.close(f"{TITLES[kind]} has unit power", np.mean(d ** 2), 1.0, 1e-12)
            sign = -1.0 if kind == "cboc_pilot" else 1.0
            check.close(f"{TITLES[kind]} is sqrt(10/11) BOC(1,1) {'-' if sign < 0 else '+'} sqrt(1/11) BOC(6,1)",
                        [np.dot(d, boc11) / pm.MBOC_M, np.dot(d, boc61) / pm.MBOC_M],
                        [np.sqrt(10.0 / 11.0), sign * np.sqrt(1.0 / 11.0)], 1e-12)
        else:
            shapes = pm.tmboc_chip_shapes(pm.TMBOC_PERIOD)
            count = int(np.sum(np.all(shapes == boc61, axis=1)))
            check.expect(count == 4, "TMBOC has BOC(6,1) on 4 chips of 33", f"{count} chips")
            weights = [w for w, _ in pm.mboc_components(kind)]
            check.close("TMBOC weights 29/33 and 4/33", weights, [29.0 / 33.0, 4.0 / 33.0], 1e-12)


def check_lift(check, front_end_11, front_end_mboc):
    print("== BOC(1,1) written on 12 sub-chips against the model's BOC(1,1)", flush=True)
    tau = np.linspace(-1.5, 1.5, 3001)
    boc = pm.boc_shape(2)
    lifted = pm.lift_shape(boc, pm.MBOC_M)
    for label, d_local in zip(("gate 1", "gate 2"), pm.gate_shapes(2)):
        check.close(f"unfiltered, {label}", pm.correlation(lifted, pm.lift_shape(d_local, pm.MBOC_M), tau),
                    pm.correlation(boc, d_local, tau), 1e-12)
        check.close(f"{front_end_11.bandwidth / 1e6:g} MHz, {label}",
                    front_end_mboc.correlation(lifted, pm.lift_shape(d_local, pm.MBOC_M), tau),
                    front_end_11.correlation(boc, d_local, tau), 1e-9)


def check_sampled(check, rng, kinds):
    print("== MBOC correlation against sampled waveforms", flush=True)
    samples = 24
    lags = np.arange(-int(1.5 * samples), int(1.5 * samples) + 1)
    tau = lags / samples
    gates = pm.gate_shapes(2)
    for kind in kinds:
        if kind.startswith("cboc"):
            # One symbol on every chip: the code's sidelobes bound the difference, as for equation (14)
            code = rng.choice([-1.0, 1.0], 4096)
            code_corr = pm.code_correlation(code)
            sidelobe = np.max(np.abs(code_corr[[1, 2, -1, -2]]))
            d = pm.cboc_shape(kind == "cboc_pilot")
            received = pm.sampled_waveform(code, d, samples)
            for label, gate in zip(("gate 1", "gate 2"), gates):
                local_shape = pm.lift_shape(gate, pm.MBOC_M)
                local = pm.sampled_waveform(code, local_shape, samples)
                sampled = pm.sampled_correlation(received, local, lags)
                bound = 2.0 * sidelobe * np.max(np.abs(pm.shape_correlation(d, local_shape,
                                                                            np.arange(-12, 13))))
                check.close(f"{TITLES[kind]} random code, {label}", sampled,
                            pm.mboc_correlation(kind, gate, tau), bound + 1e-12)
        else:
            # Isolated chips of each kind, weighted by their count in the 33-chip pattern
            shapes = pm.tmboc_chip_shapes(pm.TMBOC_PERIOD)
            for label, gate in zip(("gate 1", "gate 2"), gates):
                local = np.repeat(pm.lift_shape(gate, pm.MBOC_M), samples // pm.MBOC_M)
                padded_local = np.concatenate((np.zeros(2 * samples), local, np.zeros(2 * samples)))
                total = np.zeros(len(lags))
                for shape in shapes:
                    chip = np.repeat(shape, samples // pm.MBOC_M)
                    padded = np.concatenate((np.zeros(2 * samples), chip, np.zeros(2 * samples)))
                    total += np.array([np.dot(padded, np.roll(padded_local, -lag)) for lag in lags]) / samples
                check.close(f"TMBOC isolated chips of the 33-chip pattern, {label}",
                            total / pm.TMBOC_PERIOD, pm.mboc_correlation(kind, gate, tau), 1e-12)


def check_filtered(check, kinds, front_end):
    half_band = front_end.bandwidth / 2.0 / front_end.chip_rate
    print(f"== {front_end.bandwidth / 1e6:g} MHz front end against the band integral of the spectra",
          flush=True)
    tau = np.linspace(-1.5, 1.5, 241)
    for kind in kinds:
        for label, gate in zip(("gate 1", "gate 2"), pm.gate_shapes(2)):
            local = pm.lift_shape(gate, pm.MBOC_M)
            want = sum(w * band_correlation(shape, local, tau, half_band)
                       for w, shape in pm.mboc_components(kind))
            got = pm.mboc_correlation(kind, gate, tau, front_end)
            check.close(f"{TITLES[kind]} {label}", got, want, 1e-5 * np.max(np.abs(want)))


def check_scurves(check, kinds, front_end, delta):
    print(f"== S-curves of a sine-BOC(1,1) replica, delta {delta:g} chip, over +/-{SPAN:g} chip", flush=True)
    tau = np.arange(-int(SPAN * GRID), int(SPAN * GRID) + 1) / GRID
    table = []
    for kind in kinds:
        for kappa in KAPPAS:
            word = pm.kappa_word(kappa)
            used = word / 256.0
            head = f"{TITLES[kind]} delta={delta:.4f} kappa={kappa:.2f} (Q0.8 {word})"
            if not pm.spacing_allowed(2, delta, kappa):
                check.expect(False, f"{head} spacing refused by the commit rule")
                continue
            plain = crossing_case(check, f"{head} unfiltered", tau, pm.mboc_s_curve(kind, used, delta, tau))
            filtered = crossing_case(check, f"{head} {front_end.bandwidth / 1e6:g} MHz", tau,
                                     pm.mboc_s_curve(kind, used, delta, tau, front_end))
            table.append((kind, kappa, plain, filtered))
    return table


def main():
    parser = argparse.ArgumentParser(description="MBOC S-curves with a sine-BOC(1,1) replica")
    parser.add_argument("--signal", choices=sorted(SIGNALS), required=True)
    parser.add_argument("--delta", type=float, default=0.2, help="early-late spacing in chips")
    parser.add_argument("--filter-mhz", type=float, default=4.0, help="double-sided bandwidth")
    parser.add_argument("--seed", type=int, default=1)
    options = parser.parse_args()

    start = time.monotonic()
    print(f"test_mboc: {options.signal}, numpy {np.__version__}, seed {options.seed}", flush=True)
    check = Checker()
    rng = np.random.default_rng(options.seed)
    kinds = SIGNALS[options.signal]
    bandwidth = options.filter_mhz * 1e6
    front_end = pm.mboc_front_end(bandwidth)

    check_shapes(check, kinds)
    check_lift(check, pm.FrontEnd(1, 1, bandwidth), front_end)
    check_sampled(check, rng, kinds)
    check_filtered(check, kinds, front_end)
    table = check_scurves(check, kinds, front_end, options.delta)

    print("== stable/unstable crossings (unfiltered | filtered)")
    for kind, kappa, plain, filtered in table:
        print(f"  {TITLES[kind]:<14} kappa={kappa:.2f}  {plain[0]}/{plain[1]} | {filtered[0]}/{filtered[1]}")
    print(f"{check.checks} checks, {len(check.failures)} failed, {time.monotonic() - start:.1f} s")
    if check.failures:
        print(f"TEST FAILED: {len(check.failures)} checks, first: {check.failures[0]}")
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
