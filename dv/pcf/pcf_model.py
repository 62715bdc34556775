"""Sine-BOC PCF tracking model."""

import dataclasses

import numpy as np
import scipy.fft
import scipy.linalg

CHIP_RATE_UNIT = 1.023e6


# Symbol shapes (vectors d of M sub-chip levels)

def boc_shape(M):
    """Sine-phased square-wave symbol of sine-BOC with M = 2m/n (even)."""
    if M < 2 or M % 2:
        raise ValueError(f"M must be even and at least 2, got {M}")
    return (-1.0) ** np.arange(M)


def gate_shapes(M):
    """Integrators 1 and 2 of the block: the bare chip level over the first and last Ts."""
    first = np.zeros(M)
    last = np.zeros(M)
    first[0] = 1.0
    last[-1] = 1.0
    return first, last


def pcf_shapes(M, kappa):
    """The two energy-normalized local symbols of the original form, equation (22)."""
    scale = np.sqrt(M / (1.0 + kappa * kappa))
    first = np.zeros(M)
    last = np.zeros(M)
    first[0], first[-1] = scale, kappa * scale
    last[0], last[-1] = kappa * scale, scale
    return first, last


# Correlation of step-shape symbols

def shape_correlation(d, d_local, b):
    """r_b of equations (11) and (37), with levels outside 0..M-1 taken as zero."""
    d = np.asarray(d, float)
    d_local = np.asarray(d_local, float)
    M = len(d)
    table = np.concatenate(([0.0], np.correlate(d_local, d, mode="full") / M, [0.0]))
    b = np.asarray(b)
    return table[np.clip(b + M, 0, 2 * M)]


def correlation(d, d_local, tau):
    """Equation (14): received symbol d against local symbol d_local at tau chips."""
    M = len(d)
    r = lambda b: shape_correlation(d, d_local, b)
    tau = np.asarray(tau, float)
    position = tau * M
    segment = np.floor(position).astype(int)
    eps = position - segment

    # Pick the branch of tau >= 0 (b) or tau < 0 (b - M)
    positive = (segment >= 0) & (segment < M)
    negative = (segment >= -M) & (segment < 0)
    b = np.where(negative, segment + M, segment)
    r_lo = np.where(positive, r(b), r(b - M))
    r_hi = np.where(positive, r(b + 1), r(b - M + 1))
    value = eps * (r_hi - r_lo) + r_lo
    return np.where(positive | negative, value, 0.0)


def code_correlation(code):
    """R_a of equation (10) for a periodic code of levels +1/-1, a = 0..N-1."""
    levels = np.asarray(code, float)
    spectrum = scipy.fft.rfft(levels)
    return scipy.fft.irfft(np.abs(spectrum) ** 2, n=len(levels)) / len(levels)


def correlation_general(d, d_local, tau, code_corr):
    """Equation (12) for a code whose R_a is given (periodic, as from code_correlation)."""
    M = len(d)
    N = len(code_corr)
    tau = np.asarray(tau, float)
    a = np.floor(tau).astype(int)
    rest = (tau - a) * M
    b = np.floor(rest).astype(int)
    eps = rest - b
    r_a = code_corr[a % N]
    r_a1 = code_corr[(a + 1) % N]
    r = lambda k: shape_correlation(d, d_local, k)
    return ((1.0 - eps) * (r_a * r(b) + r_a1 * r(b - M))
            + eps * (r_a * r(b + 1) + r_a1 * r(b - M + 1)))


def sampled_waveform(code, d, samples_per_chip):
    """Chip levels of code times symbol d, sampled samples_per_chip times a chip."""
    M = len(d)
    if samples_per_chip % M:
        raise ValueError("samples_per_chip must be a multiple of M")
    symbol = np.repeat(np.asarray(d, float), samples_per_chip // M)
    return (np.asarray(code, float)[:, None] * symbol[None, :]).ravel()


def sampled_correlation(x, y, lags):
    """Circular (1/L) sum x[n] y[n + lag] for integer sample lags."""
    spectrum = np.conj(scipy.fft.rfft(x)) * scipy.fft.rfft(y)
    full = scipy.fft.irfft(spectrum, n=len(x)) / len(x)
    return full[np.asarray(lags) % len(x)]


# Front-end filter

class FrontEnd:
    """Zero-phase low-pass applied to the received signal before correlation.

    The correlation is computed for one received symbol against one local
    symbol, which is exact for a code with ideal autocorrelation. bandwidth is
    double-sided in Hz. order None is an ideal brick-wall, an integer gives a
    Butterworth magnitude of that order.
    """

    def __init__(self, m, n, bandwidth=4e6, order=None, samples_per_chip=2400, span=64):
        self.m, self.n = m, n
        self.M = 2 * m // n
        if 2 * m % n or self.M % 2:
            raise ValueError(f"BOC({m},{n}) has no even integer M")
        if samples_per_chip % self.M:
            raise ValueError("samples_per_chip must be a multiple of M")
        self.chip_rate = n * CHIP_RATE_UNIT
        self.bandwidth = bandwidth
        self.order = order
        self.samples_per_chip = samples_per_chip
        self.span = span
        self._cache = {}

    def response(self, freq):
        cutoff = self.bandwidth / 2.0
        if self.order is None:
            return (np.abs(freq) <= cutoff).astype(float)
        return 1.0 / np.sqrt(1.0 + (np.abs(freq) / cutoff) ** (2 * self.order))

    def lag_grid(self):
        count = self.span * self.samples_per_chip
        lags = np.arange(count)
        lags = np.where(lags >= count // 2, lags - count, lags)
        return np.fft.fftshift(lags) / self.samples_per_chip

    def _grid(self, d, d_local, power):
        key = (tuple(d), tuple(d_local), power)
        if key not in self._cache:
            count = self.span * self.samples_per_chip
            step = self.samples_per_chip // len(d)
            x = np.zeros(count)
            y = np.zeros(count)
            x[:self.samples_per_chip] = np.repeat(d, step)
            y[:self.samples_per_chip] = np.repeat(d_local, step)
            freq = scipy.fft.rfftfreq(count, d=1.0 / (self.chip_rate * self.samples_per_chip))
            spectrum = np.conj(scipy.fft.rfft(x) * self.response(freq) ** power) * scipy.fft.rfft(y)
            values = scipy.fft.irfft(spectrum, n=count) / self.samples_per_chip
            self._cache[key] = np.fft.fftshift(values)
        return self._cache[key]

    def correlation(self, d, d_local, tau, power=1):
        """Filtered counterpart of correlation(); power 2 filters twice (noise of white input)."""
        values = self._grid(np.asarray(d, float), np.asarray(d_local, float), power)
        return np.interp(np.asarray(tau, float), self.lag_grid(), values, left=0.0, right=0.0)


def received_correlation(d_local, tau, M, front_end=None):
    """Received sine-BOC against a local symbol, closed form or through front_end."""
    if front_end is None:
        return correlation(boc_shape(M), d_local, tau)
    if front_end.M != M:
        raise ValueError("front end built for another M")
    return front_end.correlation(boc_shape(M), d_local, tau)


# Pseudo-correlation function

def half_width(M, kappa):
    """w of equation (24) in chips."""
    return (1.0 - kappa) / (M * (2.0 - kappa))


def peak_height(M, kappa):
    """h of equation (25)."""
    return np.sqrt(4.0 * (1.0 - kappa) ** 2 / (M * (1.0 + kappa * kappa)))


def pcf(z1, z2, kappa):
    """Equation (41) from the two gated correlators in the units of equation (40).

    A block accumulator of integrator 1 or 2 is sqrt(M) times smaller than
    those units. Complex inputs are allowed.
    """
    norm = np.sqrt(1.0 + kappa * kappa)
    return (np.abs(kappa * z1 + z2) + np.abs(z1 + kappa * z2)
            - (1.0 + kappa) * np.abs(z1 + z2)) / norm


def pcf_gated(M, kappa, tau, front_end=None):
    """Equation (41) from the block's gated correlations, noise free."""
    first, last = gate_shapes(M)
    scale = np.sqrt(M)
    z1 = scale * received_correlation(first, tau, M, front_end)
    z2 = scale * received_correlation(last, tau, M, front_end)
    return pcf(z1, z2, kappa)


def pcf_direct(M, kappa, tau, front_end=None):
    """Equation (18) with the symbols of equation (22)."""
    first, last = pcf_shapes(M, kappa)
    r1 = received_correlation(first, tau, M, front_end)
    r2 = received_correlation(last, tau, M, front_end)
    return np.abs(r1) + np.abs(r2) - np.abs(r1 + r2)


def pcf_closed(M, kappa, tau):
    """Equation (23), tau in chips."""
    tau = np.abs(np.asarray(tau, float))
    value = (M * (2.0 * kappa - 4.0) * tau + 2.0 * (1.0 - kappa)) / np.sqrt(M * (1.0 + kappa * kappa))
    return np.where(tau < half_width(M, kappa), value, 0.0)


# Spacing rule of the block

def kappa_word(kappa):
    """Q0.8 kappa as the host programs it."""
    return int(np.clip(np.round(kappa * 256.0), 0, 255))


def spacing_word(delta):
    """SPACING register: half the early-late spacing, chips times 2^32."""
    return int(np.round(delta / 2.0 * 2.0 ** 32))


def spacing_allowed(M, delta, kappa):
    """The commit check M * SPACING * (512 - k) < 2^32 * (256 - k), in integers."""
    k = kappa_word(kappa)
    return M * spacing_word(delta) * (512 - k) < 2 ** 32 * (256 - k)


# Code discriminator

def discriminator(early, late, normalized=False):
    """R_E^2 - R_L^2, or (R_E - R_L) / (R_E + R_L) when normalized (0 where both are 0)."""
    early = np.asarray(early, float)
    late = np.asarray(late, float)
    if not normalized:
        return early ** 2 - late ** 2
    total = early + late
    safe = np.where(total > 0.0, total, 1.0)
    return np.where(total > 0.0, (early - late) / safe, 0.0)


def s_curve(M, kappa, delta, tau, front_end=None, normalized=False):
    """Discriminator against tau = replica code phase minus received code phase (chips).

    The early replica sits at tau + delta/2 and the late one at tau - delta/2,
    so a replica ahead of the signal (tau > 0) gives a negative output.
    """
    tau = np.asarray(tau, float)
    early = pcf_gated(M, kappa, tau + delta / 2.0, front_end)
    late = pcf_gated(M, kappa, tau - delta / 2.0, front_end)
    return discriminator(early, late, normalized)


def s_curve_closed(M, kappa, delta, tau):
    """Equation (28) in the sign convention of s_curve(), valid for delta <= w.

    The two outer pieces are taken with the sign that keeps the curve
    continuous (negative below, positive above in the reference's own sign),
    because the printed equation gives them the opposite sign.
    """
    h = peak_height(M, kappa)
    w = half_width(M, kappa)
    if delta > w:
        raise ValueError("equation (28) holds for delta <= w only")
    t = np.asarray(tau, float)
    edge = (delta + 2.0 * w) / 2.0
    inner = (delta - 2.0 * w) / 2.0
    conditions = [
        (t > -edge) & (t <= inner),
        (t > inner) & (t <= -delta / 2.0),
        (t > -delta / 2.0) & (t < delta / 2.0),
        (t >= delta / 2.0) & (t < -inner),
        (t >= -inner) & (t < edge),
    ]
    pieces = [
        -h * h * (2.0 * t + delta + 2.0 * w) ** 2 / (4.0 * w * w),
        -2.0 * h * h * delta * (w + t) / (w * w),
        2.0 * h * h * (2.0 * w - delta) * t / (w * w),
        2.0 * h * h * delta * (w - t) / (w * w),
        h * h * (2.0 * t - delta - 2.0 * w) ** 2 / (4.0 * w * w),
    ]
    return -np.select(conditions, pieces, 0.0)


def s_curve_slope(M, kappa, delta):
    """Slope at tau = 0 of the unnormalized S-curve, equation (29) in this sign convention."""
    return -8.0 * (2.0 - kappa) * (2.0 * (1.0 - kappa) - M * (2.0 - kappa) * delta) / (1.0 + kappa * kappa)


@dataclasses.dataclass
class Crossings:
    stable: list
    unstable: list
    ignored_peak: float


def zero_crossings(tau, s, zero=1e-12, lobe=1e-3):
    """Sign changes of a finely sampled S-curve, tau ascending.

    Samples with |s| at or below zero * max|s| count as zero (the plateaus
    outside the PCF support). The nonzero samples split into lobes of one
    sign. A lobe whose peak is below lobe * max|s| is dropped as ripple,
    neighbouring lobes of one sign merge, and each remaining change of sign
    is a crossing, given as the bracket (last tau before, first tau after).
    A change from positive to negative is stable in this sign convention.
    """
    tau = np.asarray(tau, float)
    s = np.asarray(s, float)
    peak = np.max(np.abs(s))
    if peak == 0.0:
        return Crossings([], [], 0.0)
    sign = np.where(np.abs(s) > zero * peak, np.sign(s), 0.0)
    nonzero = np.nonzero(sign)[0]
    breaks = np.nonzero(sign[nonzero[1:]] != sign[nonzero[:-1]])[0]
    starts = np.concatenate(([0], breaks + 1))
    ends = np.concatenate((breaks, [len(nonzero) - 1]))

    # Drop small lobes, merge neighbours of one sign
    kept = []
    ignored = 0.0
    for start, end in zip(starts, ends):
        first, last = nonzero[start], nonzero[end]
        height = np.max(np.abs(s[first:last + 1])) / peak
        if height < lobe:
            ignored = max(ignored, height)
        elif kept and kept[-1][0] == sign[first]:
            kept[-1][2] = last
        else:
            kept.append([sign[first], first, last])

    stable, unstable = [], []
    for before, after in zip(kept[:-1], kept[1:]):
        bracket = (tau[before[2]], tau[after[1]])
        (stable if before[0] > 0 else unstable).append(bracket)
    return Crossings(stable, unstable, ignored)


# MBOC received with a sine-BOC(1,1) replica

MBOC_M = 12
MBOC_REPLICA_M = 2
TMBOC_PERIOD = 33
TMBOC_BOC61_CHIPS = (0, 4, 6, 29)


def lift_shape(d, M):
    """A symbol of len(d) levels written on a grid of M sub-chips (len(d) divides M)."""
    d = np.asarray(d, float)
    if M % len(d):
        raise ValueError(f"{len(d)} levels do not divide {M} sub-chips")
    return np.repeat(d, M // len(d))


def cboc_shape(pilot):
    """CBOC chip symbol on 12 sub-chips: sqrt(10/11) BOC(1,1) plus (data) or minus (pilot)
    sqrt(1/11) BOC(6,1). The two parts are orthogonal, so the symbol has unit power."""
    boc11 = lift_shape(boc_shape(2), MBOC_M)
    boc61 = boc_shape(MBOC_M)
    return np.sqrt(10.0 / 11.0) * boc11 + (-1.0 if pilot else 1.0) * np.sqrt(1.0 / 11.0) * boc61


def mboc_components(kind):
    """(weight, 12-level chip symbol) pairs whose weighted sum is the received correlation.

    TMBOC sends BOC(6,1) on 4 chips of every 33 and BOC(1,1) on the rest. With a code
    of ideal autocorrelation only a chip's own symbol meets the replica's, so the
    correlation is the chip-count weighted sum of the two.
    """
    if kind == "cboc_data":
        return [(1.0, cboc_shape(pilot=False))]
    if kind == "cboc_pilot":
        return [(1.0, cboc_shape(pilot=True))]
    if kind == "tmboc":
        boc61_share = len(TMBOC_BOC61_CHIPS) / TMBOC_PERIOD
        return [(1.0 - boc61_share, lift_shape(boc_shape(2), MBOC_M)),
                (boc61_share, boc_shape(MBOC_M))]
    raise ValueError(f"unknown MBOC kind {kind}")


def mboc_front_end(bandwidth=4e6, order=None):
    """Front end at the 1.023 Mcps chip rate on the 12 sub-chip grid."""
    return FrontEnd(6, 1, bandwidth, order)


def mboc_correlation(kind, d_local, tau, front_end=None):
    """Received MBOC against a local symbol of the replica (any M dividing 12)."""
    local = lift_shape(d_local, MBOC_M)
    total = np.zeros(np.shape(np.asarray(tau, float)))
    for weight, shape in mboc_components(kind):
        if front_end is None:
            total = total + weight * correlation(shape, local, tau)
        else:
            total = total + weight * front_end.correlation(shape, local, tau)
    return total


def mboc_pcf(kind, kappa, tau, front_end=None):
    """Equation (41) from the gated pair of the sine-BOC(1,1) replica, noise free."""
    first, last = gate_shapes(MBOC_REPLICA_M)
    scale = np.sqrt(MBOC_REPLICA_M)
    z1 = scale * mboc_correlation(kind, first, tau, front_end)
    z2 = scale * mboc_correlation(kind, last, tau, front_end)
    return pcf(z1, z2, kappa)


def mboc_s_curve(kind, kappa, delta, tau, front_end=None, normalized=False):
    """Code discriminator of a BOC(1,1) replica on a received MBOC signal, as s_curve()."""
    tau = np.asarray(tau, float)
    early = mboc_pcf(kind, kappa, tau + delta / 2.0, front_end)
    late = mboc_pcf(kind, kappa, tau - delta / 2.0, front_end)
    return discriminator(early, late, normalized)


def tmboc_chip_shapes(chips):
    """Per-chip 12-level symbols of a TMBOC signal of the given length."""
    boc11 = lift_shape(boc_shape(2), MBOC_M)
    boc61 = boc_shape(MBOC_M)
    return np.array([boc61 if j % TMBOC_PERIOD in TMBOC_BOC61_CHIPS else boc11
                     for j in range(chips)])


# Correlator noise

def local_replicas(M, delta):
    """(shape, offset in chips) of E1, E2, L1, L2, P, VE, VL; the offset advances the replica."""
    first, last = gate_shapes(M)
    boc = boc_shape(M)
    half = delta / 2.0
    return [(first, half), (last, half), (first, -half), (last, -half),
            (boc, 0.0), (boc, 1.0 / M), (boc, -1.0 / M)]


def noise_covariance(M, delta, front_end=None):
    """Covariance of the seven correlator noises, E[n_a conj(n_b)].

    Entry (a, b) is the cross-correlation of the two local waveforms,
    R_ab(o_b - o_a) by equation (14), in units where the prompt has variance
    1. Through a front end the white input is filtered first, so the local
    waveforms meet through |H|^2.
    """
    replicas = local_replicas(M, delta)
    cov = np.zeros((7, 7))
    for a, (shape_a, offset_a) in enumerate(replicas):
        for b, (shape_b, offset_b) in enumerate(replicas):
            lag = offset_b - offset_a
            if front_end is None:
                cov[a, b] = correlation(shape_a, shape_b, lag)
            else:
                cov[a, b] = front_end.correlation(shape_a, shape_b, lag, power=2)
    return 0.5 * (cov + cov.T)


def noise_covariance_sampled(M, delta, code, samples_per_chip):
    """The same covariance as inner products of sampled code waveforms."""
    replicas = local_replicas(M, delta)
    waves = {}
    shifts = []
    for shape, offset in replicas:
        shift = offset * samples_per_chip
        if abs(shift - round(shift)) > 1e-9:
            raise ValueError("offset is not on the sample grid")
        shifts.append(int(round(shift)))
        waves.setdefault(tuple(shape), sampled_waveform(code, shape, samples_per_chip))
    cov = np.zeros((7, 7))
    for a, (shape_a, _) in enumerate(replicas):
        wave_a = np.roll(waves[tuple(shape_a)], -shifts[a])
        for b, (shape_b, _) in enumerate(replicas):
            wave_b = np.roll(waves[tuple(shape_b)], -shifts[b])
            cov[a, b] = np.dot(wave_a, wave_b) / len(wave_a)
    return cov


def original_from_gated(M, kappa):
    """Matrix taking the block's (integrator 1, integrator 2) to the symbols of equation (22)."""
    return np.sqrt(M / (1.0 + kappa * kappa)) * np.array([[1.0, kappa], [kappa, 1.0]])


def covariance_eq36(M, kappa, delta):
    """Equation (36) in units of N0/T, order (X_E1, X_E2, X_L1, X_L2) of the reference."""
    first, last = pcf_shapes(M, kappa)
    r11 = lambda b: shape_correlation(first, first, b)
    r12 = lambda b: shape_correlation(first, last, b)
    s1 = r12(0)
    s2 = r11(0) + M * delta * (r11(1) - r11(0))
    s3 = r12(0) + M * delta * (r12(1) - r12(0))
    s4 = r12(0) - M * delta * (r12(0) - r12(-1))
    return np.array([[1.0, s1, s2, s3],
                     [s1, 1.0, s4, s2],
                     [s2, s4, 1.0, s1],
                     [s3, s2, s1, 1.0]])


class NoiseSource:
    """Complex Gaussian vectors with E[n n^H] = cov, real and imaginary parts cov/2 each."""

    def __init__(self, cov):
        values, vectors = scipy.linalg.eigh(cov)
        self.root = vectors * np.sqrt(np.clip(values, 0.0, None))

    def draw(self, count, rng):
        white = rng.standard_normal((2, count, len(self.root)))
        return (white[0] + 1j * white[1]) @ self.root.T / np.sqrt(2.0)


def signal_correlations(M, delta, tau, front_end=None):
    """Noise-free correlations of the seven correlators, shape (7,) + tau.shape."""
    tau = np.asarray(tau, float)
    return np.stack([received_correlation(shape, tau + offset, M, front_end)
                     for shape, offset in local_replicas(M, delta)])


# Code and carrier loops at the dump level

@dataclasses.dataclass
class LoopSettings:
    """One channel's loop configuration. Bandwidths are single-sided noise bandwidths in Hz."""
    M: int = 2
    kappa: float = 0.2
    delta: float = 0.2
    integration: float = 1e-3
    dll_bandwidth: float = 1.0
    pll_bandwidth: float = 15.0
    fll_bandwidth: float = 10.0
    pilot: bool = True
    normalized: bool = True
    code_per_carrier: float = 1.0 / 1540.0
    front_end: object = None


class TrackingLoops:
    """Second-order carrier-aided DLL and third-order PLL with second-order FLL assist.

    The filters follow the order of the block: w2, then w1, then the carrier
    rate, the carrier aid and the code rate. The states are in physical units
    (Hz/s, Hz and chips/s) and every array holds one value a trial.
    """

    PLL_A3, PLL_B3, PLL_NOISE = 1.1, 2.4, 0.7845
    FLL_A2, SECOND_ORDER_A2, SECOND_ORDER_NOISE = 1.414, 1.414, 0.53

    def __init__(self, settings, carrier_rate, trials):
        self.settings = settings
        self.w1 = np.full(trials, float(carrier_rate))
        self.w2 = np.zeros(trials)
        self.dll = np.zeros(trials)
        self.theta_prev = np.zeros(trials)
        self.first = True
        self.gain = self.discriminator_gain()

        # Loop coefficients
        T = settings.integration
        pll = settings.pll_bandwidth / self.PLL_NOISE
        fll = settings.fll_bandwidth / self.SECOND_ORDER_NOISE
        dll = settings.dll_bandwidth / self.SECOND_ORDER_NOISE
        self.pll_k1 = self.PLL_B3 * pll
        self.pll_k2 = T * self.PLL_A3 * pll ** 2
        self.pll_k3 = T * pll ** 3
        self.fll_k1 = T * self.FLL_A2 * fll
        self.fll_k2 = T * fll ** 2
        self.dll_k1 = self.SECOND_ORDER_A2 * dll
        self.dll_k2 = T * dll ** 2

    def discriminator_gain(self):
        """Slope magnitude of the code discriminator at tau = 0, per chip."""
        s = self.settings
        step = 1e-4 * half_width(s.M, s.kappa)
        ends = s_curve(s.M, s.kappa, s.delta, np.array([-step, step]), s.front_end, s.normalized)
        gain = (ends[0] - ends[1]) / (2.0 * step)
        if not gain > 0.0:
            raise ValueError("code discriminator has no restoring slope at tau = 0")
        return gain

    @staticmethod
    def costas(a):
        return np.where(a >= 0.25, a - 0.5, np.where(a < -0.25, a + 0.5, a))

    def update(self, correlators):
        """One dump of correlators, shape (7, trials).

        Returns the carrier rate (Hz), the code rate offset (chips/s), the code
        error estimate (chips) and the phase error (cycles).
        """
        s = self.settings
        T = s.integration
        e1, e2, l1, l2, prompt = correlators[:5]
        scale = np.sqrt(s.M)
        early = pcf(scale * e1, scale * e2, s.kappa)
        late = pcf(scale * l1, scale * l2, s.kappa)
        code_error = discriminator(early, late, s.normalized) / self.gain

        # Carrier discriminators in cycles
        theta = np.angle(prompt) / (2.0 * np.pi)
        if s.pilot:
            phase_error = theta
            freq_error = (theta - self.theta_prev + 0.5) % 1.0 - 0.5
        else:
            phase_error = self.costas(theta)
            freq_error = self.costas((theta - self.theta_prev + 0.5) % 1.0 - 0.5)
        if self.first:
            freq_error = np.zeros_like(theta)
            self.first = False
        self.theta_prev = theta

        # Filters, in radians for the carrier
        pe = 2.0 * np.pi * phase_error
        fe = 2.0 * np.pi * freq_error / T
        self.w2 = self.w2 + (self.pll_k3 * pe + self.fll_k2 * fe) / (2.0 * np.pi)
        self.w1 = self.w1 + T * self.w2 + (self.pll_k2 * pe + self.fll_k1 * fe) / (2.0 * np.pi)
        carrier_rate = self.w1 + self.pll_k1 * pe / (2.0 * np.pi)
        aid = carrier_rate * s.code_per_carrier
        self.dll = self.dll + self.dll_k2 * code_error
        code_rate = aid + self.dll + self.dll_k1 * code_error
        return carrier_rate, code_rate, code_error, phase_error


def simulate(settings, cn0_dbhz, dumps, trials=64, tau0=0.0, freq0=0.0,
             doppler=0.0, doppler_rate=0.0, seed=1):
    """Run the loops against a signal whose Doppler is doppler + doppler_rate * t (Hz).

    tau0 is the initial replica-minus-signal code phase in chips and freq0
    the initial carrier NCO error in Hz. The NCO update from a dump is taken
    to act from the next dump on. The block applies it 513 to 1,024 samples
    later, which is neglected here. Correlators use the code and phase error
    at mid-dump and the sinc loss of the mean frequency error. Returns a dict
    of (dumps, trials) arrays.
    """
    s = settings
    rng = np.random.default_rng(seed)
    T = s.integration
    amplitude = np.sqrt(10.0 ** (cn0_dbhz / 10.0) * T)
    noise = NoiseSource(noise_covariance(s.M, s.delta, s.front_end))

    carrier_nco = np.full(trials, doppler + freq0)
    code_nco = carrier_nco * s.code_per_carrier
    loops = TrackingLoops(s, doppler + freq0, trials)
    tau = np.full(trials, float(tau0))
    phase = rng.uniform(-0.5, 0.5, trials)
    keys = ("tau", "phase_error", "freq_error", "code_error", "carrier_rate", "code_rate")
    history = {key: np.zeros((dumps, trials)) for key in keys}

    for k in range(dumps):
        start = k * T

        # Mid-dump truth
        freq_mid = doppler + doppler_rate * (start + T / 2.0) - carrier_nco
        phase_mid = phase + (doppler + doppler_rate * start - carrier_nco) * T / 2.0 + doppler_rate * T * T / 8.0
        code_true = (doppler + doppler_rate * (start + T / 2.0)) * s.code_per_carrier
        tau_mid = tau + (code_nco - code_true) * T / 2.0

        # Correlators
        gain = amplitude * np.sinc(freq_mid * T) * np.exp(2j * np.pi * phase_mid)
        if not s.pilot:
            gain = gain * rng.choice([-1.0, 1.0], trials)
        clean = signal_correlations(s.M, s.delta, tau_mid, s.front_end) * gain[None, :]
        correlators = clean + noise.draw(trials, rng).T

        history["tau"][k] = tau_mid
        period = 1.0 if s.pilot else 0.5
        history["phase_error"][k] = (phase_mid + period / 2.0) % period - period / 2.0
        history["freq_error"][k] = freq_mid

        # Loops, then the truth to the next dump
        carrier_rate, code_rate, code_error, _ = loops.update(correlators)
        history["code_error"][k] = code_error
        history["carrier_rate"][k] = carrier_rate
        history["code_rate"][k] = code_rate
        tau = tau + (code_nco - code_true) * T
        phase = phase + (doppler + doppler_rate * start - carrier_nco) * T + doppler_rate * T * T / 2.0
        carrier_nco = carrier_rate
        code_nco = code_rate
    return history
