#!/usr/bin/env python3
"""PCF and S-curve plots."""

import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import pcf_model as pm  # noqa: E402

ROOT = Path(__file__).resolve().parents[2]
SIGNALS = ((1, 1, 0.2), (2, 1, 0.05), (6, 1, 1.0 / 16.0))
KAPPAS = (0.0, 0.2, 0.4)


def curves(m, n, delta, front_end):
    """Columns of one signal: tau, then |R1|, |R2|, PCF and S-curve per kappa, plain and filtered."""
    M = 2 * m // n
    tau = np.arange(-1800, 1801) / 1200.0
    columns = {"tau": tau}
    for kappa in KAPPAS:
        first, last = pm.pcf_shapes(M, kappa)
        for label, filt in (("plain", None), ("filtered", front_end)):
            columns[f"abs_r1_k{kappa:.1f}_{label}"] = np.abs(pm.received_correlation(first, tau, M, filt))
            columns[f"abs_r2_k{kappa:.1f}_{label}"] = np.abs(pm.received_correlation(last, tau, M, filt))
            columns[f"pcf_k{kappa:.1f}_{label}"] = pm.pcf_gated(M, kappa, tau, filt)
            if pm.spacing_allowed(M, delta, kappa):
                used = pm.kappa_word(kappa) / 256.0
                columns[f"scurve_k{kappa:.1f}_{label}"] = pm.s_curve(M, used, delta, tau, filt, normalized=True)
    return columns


def plot(pyplot, columns, title, stem):
    tau = columns["tau"]
    kinds = (("abs_r", "correlation", "|R|"), ("pcf", "pcf", "PCF"),
             ("scurve", "scurve", "(R_E - R_L) / (R_E + R_L)"))
    for kind, suffix, ylabel in kinds:
        figure, axes = pyplot.subplots(figsize=(8, 4.5))
        for key, values in columns.items():
            if key.startswith(kind):
                style = "-" if key.endswith("plain") else "--"
                axes.plot(tau, values, style, linewidth=1, label=key)
        axes.set_xlabel("tau, replica minus signal (chips)")
        axes.set_ylabel(ylabel)
        axes.set_title(title)
        axes.grid(True, linewidth=0.3)
        axes.legend(fontsize=6, ncol=2)
        figure.tight_layout()
        path = f"{stem}_{suffix}.png"
        figure.savefig(path, dpi=120)
        pyplot.close(figure)
        print(f"plot_scurves: wrote {path}", flush=True)


def main():
    parser = argparse.ArgumentParser(description="PCF and S-curve plots")
    parser.add_argument("--out", type=Path, default=ROOT / "build" / "pcf")
    parser.add_argument("--filter-mhz", type=float, default=4.0, help="double-sided bandwidth")
    options = parser.parse_args()
    options.out.mkdir(parents=True, exist_ok=True)

    try:
        import matplotlib
        matplotlib.use("Agg")
        import matplotlib.pyplot as pyplot
    except ImportError:
        pyplot = None
        print("plot_scurves: matplotlib is not installed, so only the CSV files are written", flush=True)

    for m, n, delta in SIGNALS:
        front_end = pm.FrontEnd(m, n, bandwidth=options.filter_mhz * 1e6)
        columns = curves(m, n, delta, front_end)
        stem = options.out / f"boc_{m}_{n}"
        names = list(columns)
        np.savetxt(f"{stem}.csv", np.column_stack([columns[key] for key in names]),
                   delimiter=",", header=",".join(names), comments="", fmt="%.9g")
        print(f"plot_scurves: wrote {stem}.csv", flush=True)
        if pyplot is not None:
            title = f"BOC({m},{n}), delta {delta:g} chip, filter {options.filter_mhz:g} MHz (dashed)"
            plot(pyplot, columns, title, stem)
    return 0


if __name__ == "__main__":
    sys.exit(main())
