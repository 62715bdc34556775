#!/usr/bin/env python3
"""PCF S-curve and noise checks."""

import argparse
import os
import sys
import time
import traceback
from pathlib import Path

# Run single-threaded, because the test runner runs tests in parallel
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
os.environ.setdefault("OMP_NUM_THREADS", "1")

import numpy as np  # noqa: E402
import scipy  # noqa: E402

sys.path.insert(0, str(Path(__file__).resolve().parent))
import pcf_model as pm  # noqa: E402

# Signals and spacings of the equation and noise checks, as (m, n, delta in chips)
SIGNALS = ((1, 1, 0.2), (2, 1, 0.05), (6, 1, 1.0 / 16.0))

# Every supported order as sine-BOC(M/2,1) at the recommended spacing 2/(5M), then the spacings above
ORDERS = (2, 4, 6, 8, 10, 12)
SCURVE_CASES = tuple((M // 2, 1, 2.0 / (5.0 * M)) for M in ORDERS) + SIGNALS[1:]
CROSSINGS = "S-curve crossings"
KAPPAS = np.round(np.arange(0.0, 0.5001, 0.05), 2)
GRID = 2400
SPAN = 1.0
LOBE = 1e-3


class Checker:
    def __init__(self):
        self.failures = []
        self.checks = 0

    def expect(self, ok, label, detail="", summary=None):
        self.checks += 1
        status = "ok" if ok else "FAIL"
        print(f"  {status:<4} {label}{': ' + detail if detail else ''}", flush=True)
        if not ok:
            note = detail if summary is None else summary
            self.failures.append(f"{label}{': ' + note if note else ''}")

    def close(self, label, got, want, tol):
        error = float(np.max(np.abs(np.asarray(got) - np.asarray(want))))
        self.expect(error <= tol, label, f"max error {error:.2e}, limit {tol:.2e}")


def name(m, n):
    return f"BOC({m},{n})"


def check_closed_form(check, rng):
    print("== correlation, equation (14) against sampled code waveforms", flush=True)
    for m, n, _ in SIGNALS:
        M = 2 * m // n
        code = rng.choice([-1.0, 1.0], 4096)
        code_corr = pm.code_correlation(code)
        samples = 4 * M
        lags = np.arange(-int(1.5 * samples), int(1.5 * samples) + 1)
        tau = lags / samples
        boc = pm.boc_shape(M)
        first, last = pm.gate_shapes(M)
        pairs = {"BOC/BOC": (boc, boc), "BOC/gate 1": (boc, first), "BOC/gate 2": (boc, last),
                 "BOC/d1(0.3)": (boc, pm.pcf_shapes(M, 0.3)[0]), "gate 1/gate 2": (first, last)}

        # Sidelobes of a finite random code bound the difference from ideal
        sidelobe = np.max(np.abs(code_corr[[1, 2, -1, -2]]))
        for label, (d, d_local) in pairs.items():
            received = pm.sampled_waveform(code, d, samples)
            local = pm.sampled_waveform(code, d_local, samples)
            sampled = pm.sampled_correlation(received, local, lags)
            bound = 2.0 * sidelobe * np.max(np.abs(pm.shape_correlation(d, d_local, np.arange(-M, M + 1))))
            check.close(f"M={M} {label} equation (12) with the code's R_a", sampled,
                        pm.correlation_general(d, d_local, tau, code_corr), 1e-12)
            check.close(f"M={M} {label} equation (14), ideal code", sampled,
                        pm.correlation(d, d_local, tau), bound + 1e-12)


def check_front_end(check, rng, front_ends):
    print("== front end", flush=True)
    for m, n, _ in SIGNALS:
        M = 2 * m // n
        boc = pm.boc_shape(M)
        first, last = pm.gate_shapes(M)
        tau = np.linspace(-1.5, 1.5, 1201)
        wide = pm.FrontEnd(m, n, bandwidth=1e12)
        check.close(f"M={M} unlimited bandwidth equals equation (14)",
                    wide.correlation(boc, first, tau), pm.correlation(boc, first, tau), 1e-12)

        # Filter a random-code signal and correlate, against the symbol result summed over R_a
        # An odd length keeps every frequency bin off the brick-wall edge
        chips = 2047
        samples = 8 * M
        front_end = front_ends[M]
        code = rng.choice([-1.0, 1.0], chips)
        code_corr = pm.code_correlation(code)
        received = pm.sampled_waveform(code, boc, samples)
        freq = np.fft.rfftfreq(len(received), d=1.0 / (front_end.chip_rate * samples))
        filtered = np.fft.irfft(np.fft.rfft(received) * front_end.response(freq), n=len(received))
        lags = np.arange(-int(1.5 * samples), int(1.5 * samples) + 1)
        periodic = pm.FrontEnd(m, n, front_end.bandwidth, front_end.order, samples, chips)
        shifts = np.arange(-chips // 2, chips // 2)
        length = chips * samples
        for label, d_local in (("gate 1", first), ("gate 2", last)):
            sampled = pm.sampled_correlation(filtered, pm.sampled_waveform(code, d_local, samples), lags)
            wrapped = (shifts[:, None] * samples + lags[None, :] + length // 2) % length - length // 2
            lag_chips = wrapped / samples
            symbol = periodic.correlation(boc, d_local, lag_chips)
            expected = (code_corr[shifts % chips][:, None] * symbol).sum(axis=0)
            check.close(f"M={M} {front_end.bandwidth / 1e6:g} MHz, filtered code against symbol level, {label}",
                        sampled, expected, 1e-9 * np.max(np.abs(expected)))


def check_pcf(check, front_ends):
    print("== PCF, equation (41) against (18) and (23)", flush=True)
    tau = np.linspace(-1.5, 1.5, 6001)
    for M in ORDERS:
        worst_closed = worst_direct = worst_filtered = 0.0
        for kappa in KAPPAS:
            gated = pm.pcf_gated(M, kappa, tau)
            worst_closed = max(worst_closed, np.max(np.abs(gated - pm.pcf_closed(M, kappa, tau))))
            worst_direct = max(worst_direct, np.max(np.abs(gated - pm.pcf_direct(M, kappa, tau))))
            front_end = front_ends[M]
            filtered = pm.pcf_gated(M, kappa, tau, front_end) - pm.pcf_direct(M, kappa, tau, front_end)
            worst_filtered = max(worst_filtered, np.max(np.abs(filtered)))
        check.expect(worst_closed < 1e-12, f"M={M} (41) equals (23) for every kappa", f"{worst_closed:.1e}")
        check.expect(worst_direct < 1e-12, f"M={M} (41) equals (18) for every kappa", f"{worst_direct:.1e}")
        check.expect(worst_filtered < 1e-9, f"M={M} (41) equals (18) through the front end", f"{worst_filtered:.1e}")


def crossing_case(check, label, tau, curve):
    """Count the crossings of one S-curve and expect a single stable one at tau = 0."""
    found = pm.zero_crossings(tau, curve, lobe=LOBE)
    step = tau[1] - tau[0]
    at_zero = (len(found.stable) == 1 and found.stable[0][0] <= 0.0 <= found.stable[0][1]
               and found.stable[0][1] - found.stable[0][0] <= 2.0 * step + 1e-12)
    detail = (f"stable {len(found.stable)}, unstable {len(found.unstable)}"
              f", largest ignored lobe {found.ignored_peak:.1e}")
    if len(found.stable) > 1:
        detail += ", stable at " + " ".join(f"{0.5 * (a + b):+.3f}" for a, b in found.stable)
    if found.unstable:
        inner = min(min(abs(a), abs(b)) for a, b in found.unstable)
        side = np.max(np.abs(curve[np.abs(tau) >= inner])) / np.max(np.abs(curve))
        detail += f", side lobes up to {side:.3f} of the peak"
    summary = f"{len(found.stable)} stable, {len(found.unstable)} unstable, want 1 stable at tau = 0"
    check.expect(at_zero, label, detail, summary)
    return len(found.stable), len(found.unstable)


def check_scurves(check, front_ends):
    print(f"== S-curves over +/-{SPAN:g} chip, grid 1/{GRID} chip, lobes below {LOBE:g} of the peak ignored",
          flush=True)
    tau = np.arange(-int(SPAN * GRID), int(SPAN * GRID) + 1) / GRID
    table = []
    for m, n, delta in SCURVE_CASES:
        M = 2 * m // n
        front_end = front_ends[M]
        for kappa in KAPPAS:
            word = pm.kappa_word(kappa)
            used = word / 256.0
            head = f"{name(m, n)} M={M} delta={delta:.4f} kappa={kappa:.2f} (Q0.8 {word})"
            w = pm.half_width(M, used)
            if not pm.spacing_allowed(M, delta, kappa):
                # A refused spacing leaves a dead zone around tau = 0
                curve = pm.s_curve(M, used, delta, tau)
                dead = np.abs(tau) < delta / 2.0 - w - 1e-9
                flat = dead.any() and np.max(np.abs(curve[dead])) <= 1e-12 * np.max(np.abs(curve))
                print(f"  skip {head}: refused by the spacing rule", flush=True)
                check.expect(flat, f"{head} refused case has a dead zone", f"half-width {delta / 2.0 - w:.4f} chip")
                table.append((m, n, delta, kappa, "refused", "refused"))
                continue

            curve = pm.s_curve(M, used, delta, tau)
            if delta <= w:
                check.close(f"{head} unfiltered, equation (28)", curve,
                            pm.s_curve_closed(M, used, delta, tau), 1e-12)
            # Keep the difference inside the linear region, which is |tau| < min(delta, 2w - delta) / 2
            step = min(1.0 / GRID, 0.25 * min(delta, 2.0 * w - delta))
            ends = pm.s_curve(M, used, delta, np.array([-step, step]))
            slope = (ends[1] - ends[0]) / (2.0 * step)
            want = pm.s_curve_slope(M, used, delta)
            check.expect(abs(slope - want) <= 1e-6 * abs(want), f"{head} slope at 0, equation (29)",
                         f"{slope:.4f} per chip")
            case = f"{name(m, n)} delta={delta:.4f}"
            plain = crossing_case(check, f"{CROSSINGS} {case} unfiltered kappa={kappa:.2f}", tau, curve)
            filtered = crossing_case(check, f"{CROSSINGS} {case} {front_end.bandwidth / 1e6:g} MHz kappa={kappa:.2f}",
                                     tau, pm.s_curve(M, used, delta, tau, front_end))
            table.append((m, n, delta, kappa, plain, filtered))
    return table


def check_noise(check, rng):
    print("== correlator noise, seven correlators and equation (36)", flush=True)
    for m, n, delta in SIGNALS:
        M = 2 * m // n
        samples = {2: 10, 4: 40, 12: 96}[M]
        code = rng.choice([-1.0, 1.0], 1 << 14)
        code_corr = pm.code_correlation(code)
        sampled = pm.noise_covariance_sampled(M, delta, code, samples)
        closed = pm.noise_covariance(M, delta)

        # Same entries from equation (12) with the code's own R_a
        replicas = pm.local_replicas(M, delta)
        exact = np.array([[pm.correlation_general(sa, sb, ob - oa, code_corr) for sb, ob in replicas]
                          for sa, oa in replicas])
        check.close(f"M={M} delta={delta:.4f} sampled waveforms, equation (12)", sampled, exact, 1e-12)
        check.close(f"M={M} delta={delta:.4f} sampled waveforms, equation (14)", sampled, closed,
                    2.0 * abs(code_corr[1]) + 1e-12)
        smallest = np.linalg.eigvalsh(closed).min()
        check.expect(smallest > 0.0, f"M={M} seven-correlator covariance is positive definite",
                     f"smallest eigenvalue {smallest:.3e}")

        # The reference's (31) delays its early replica, so its order is the block's late pair first
        order = [2, 3, 0, 1]
        worst = 0.0
        for kappa in KAPPAS:
            transform = np.kron(np.eye(2), pm.original_from_gated(M, kappa))
            original = transform @ closed[:4, :4] @ transform.T
            worst = max(worst, np.max(np.abs(original[np.ix_(order, order)] - pm.covariance_eq36(M, kappa, delta))))
        check.expect(worst < 1e-12, f"M={M} delta={delta:.4f} four-correlator block, equation (36)",
                     f"max error {worst:.1e} over kappa 0 to 0.5")

        count = 200000
        noise = pm.NoiseSource(closed).draw(count, rng)
        estimate = noise.T @ noise.conj() / count
        scale = np.sqrt(np.outer(np.diag(closed), np.diag(closed)) / count)
        error = np.max(np.abs(estimate - closed) / scale)
        check.expect(error < 6.0, f"M={M} generated noise covariance", f"{error:.1f} standard errors at most")


def check_loops(check):
    print("== loops, BOC(1,1) at 45 dB-Hz", flush=True)
    settings = pm.LoopSettings(M=2, kappa=0.2, delta=0.2, dll_bandwidth=2.0)
    history = pm.simulate(settings, 45.0, 2500, trials=16, tau0=0.1, freq0=5.0,
                          doppler=1000.0, doppler_rate=5.0, seed=7)
    tail = history["tau"][-500:]
    phase = history["phase_error"][-500:]
    check.expect(abs(tail.mean()) < 0.005 and tail.std() < 0.01,
                 "code pull-in from 0.1 chip", f"mean {tail.mean():+.4f}, std {tail.std():.4f} chip")
    check.expect(np.abs(phase).max() < 0.1, "carrier pull-in from 5 Hz",
                 f"largest phase error {np.abs(phase).max():.3f} cycle")


def parse_filters(text, order):
    bandwidths = {M: 4.0 for M in ORDERS}
    if text:
        for item in text.split(","):
            key, value = item.split("=")
            if int(key) not in bandwidths:
                raise ValueError(f"--filter-mhz: M={key} is not a supported order {ORDERS}")
            bandwidths[int(key)] = float(value)
    return {M: pm.FrontEnd(M // 2, 1, bandwidth=bandwidths[M] * 1e6, order=order) for M in ORDERS}


def print_table(table, front_ends):
    """Print stable/unstable crossing counts, one row a signal, spacing and filter."""
    print("== stable/unstable crossings over +/-1 chip by kappa", flush=True)
    print(f"  {'signal':<9} {'delta':>6} {'filter':>10}  " + " ".join(f"{k:>7.2f}" for k in KAPPAS))
    cases = dict.fromkeys((m, n, delta) for m, n, delta, *_ in table)
    for m, n, delta in cases:
        rows = [row for row in table if row[:3] == (m, n, delta)]
        bandwidth = f"{front_ends[2 * m // n].bandwidth / 1e6:g} MHz"
        for column, filter_name in ((4, "unfiltered"), (5, bandwidth)):
            cells = [row[column] if isinstance(row[column], str) else f"{row[column][0]}/{row[column][1]}"
                     for row in rows]
            print(f"  {name(m, n):<9} {delta:6.4f} {filter_name:>10}  "
                  + " ".join(f"{cell:>7}" for cell in cells), flush=True)


def main():
    parser = argparse.ArgumentParser(description="PCF S-curve and noise checks")
    parser.add_argument("--filter-mhz", default="",
                        help="double-sided bandwidth by M, e.g. 2=4,4=8,12=20 (default 4 MHz for all)")
    parser.add_argument("--order", type=int, default=None, help="Butterworth order instead of an ideal filter")
    parser.add_argument("--seed", type=int, default=1)
    options = parser.parse_args()

    start = time.monotonic()
    print(f"test_scurve: numpy {np.__version__}, scipy {scipy.__version__}, seed {options.seed}", flush=True)
    check = Checker()
    rng = np.random.default_rng(options.seed)
    front_ends = parse_filters(options.filter_mhz, options.order)

    check_closed_form(check, rng)
    check_front_end(check, rng, front_ends)
    check_pcf(check, front_ends)
    table = check_scurves(check, front_ends)
    check_noise(check, rng)
    check_loops(check)

    print_table(table, front_ends)
    print(f"{check.checks} checks, {len(check.failures)} failed, {time.monotonic() - start:.1f} s")

    # Print one line a failed check, so that a list entry can name the crossing misses alone
    for failure in check.failures:
        print(f"TEST FAILED: {failure}")
    if check.failures:
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    # Report a crash as a failure of its own, so that it is never taken for a known crossing miss
    try:
        sys.exit(main())
    except Exception:
        traceback.print_exc()
        print("TEST FAILED: test stopped by an exception")
        sys.exit(2)
