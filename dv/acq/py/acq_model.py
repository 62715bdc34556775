"""Acquisition engine search in NumPy: the input, the snapshot, and the search
in double precision and in the fixed-point arithmetic of the specification.

The fixed-point search follows the "Search" and "FFT arithmetic" sections of
the acquisition engine specification step by step, so that it can be compared
with the double-precision search on the same snapshot.
"""
import numpy as np
from scipy import signal as sps

INPUT_RATE = 38.4e6
FILTER_TAPS = 63
REPLICA_LEVEL = 1024


def round_away(x):
    """Round half away from zero."""
    return np.sign(x) * np.floor(np.abs(x) + 0.5)


# Input at 38.4 Msps

def synthesize(rng, count, signals, noise_sigma=1.0, filter_mhz=4.0, sign_period=None):
    """Complex input at 38.4 Msps before quantization.

    signals: dicts with code, code_rate, m, cn0, doppler, delay (seconds: the
    code's chip 0 starts at that time), data (True for a random sign on every
    code period), and optionally a multipath ray (mp_delay, mp_gain).
    """
    t = np.arange(count) / INPUT_RATE
    total = noise_sigma * (rng.standard_normal(count) + 1j * rng.standard_normal(count)) / np.sqrt(2)
    noise_psd = noise_sigma ** 2 / INPUT_RATE
    for sig in signals:
        amp = np.sqrt(10 ** (sig["cn0"] / 10) * noise_psd)
        period = len(sig["code"]) / sig["code_rate"]
        rays = [(0.0, 1.0)]
        if sig.get("mp_gain"):
            rays.append((sig["mp_delay"], sig["mp_gain"]))
        signs = None
        if sig.get("data"):
            signs = rng.choice([-1.0, 1.0], size=int(count / INPUT_RATE / period) + 4)
        for delay, gain in rays:
            # Code Doppler follows the carrier Doppler on L1
            scale = 1.0 + sig["doppler"] / 1575.42e6
            local = (t - sig["delay"] - delay) * scale
            chips = local * sig["code_rate"]
            index = np.floor(chips).astype(np.int64) % len(sig["code"])
            level = 1.0 - 2.0 * sig["code"][index]
            if sig["m"]:
                frac = chips - np.floor(chips)
                level *= np.where(np.floor(frac * sig["m"]).astype(np.int64) % 2 == 0, 1.0, -1.0)
            if signs is not None:
                epoch = np.floor(local / period).astype(np.int64) + 1
                level *= signs[epoch % len(signs)]
            phase = 2 * np.pi * sig["doppler"] * t + sig.get("phase", 0.0)
            total = total + gain * amp * level * np.exp(1j * phase)
    if filter_mhz:
        taps = sps.firwin(FILTER_TAPS, filter_mhz / 2 * 1e6, fs=INPUT_RATE)
        total = sps.lfilter(taps, 1.0, total)
    return total


def quantize(x, sigma_levels=3.0):
    """4-bit codes v (level 2v+1) with the noise at sigma_levels levels."""
    scale = sigma_levels / np.sqrt(np.mean(np.abs(x) ** 2) / 2)
    vi = np.clip(np.floor(x.real * scale / 2), -8, 7).astype(np.int64)
    vq = np.clip(np.floor(x.imag * scale / 2), -8, 7).astype(np.int64)
    return vi, vq


# Resampler and requantizer of the specification

def resample(vi, vq, rate, length, shift):
    """Snapshot of `length` outputs from input samples vi, vq (first = restart)."""
    count = len(vi)
    phase = (np.arange(1, count + 1, dtype=np.uint64) * np.uint64(rate))
    wraps = np.nonzero(np.diff(np.concatenate(([0], phase >> np.uint64(32)))))[0]
    if len(wraps) < length:
        raise ValueError("input too short for the snapshot")
    ends = wraps[:length] + 1
    ci = np.concatenate(([0], np.cumsum(2 * vi + 1)))
    cq = np.concatenate(([0], np.cumsum(2 * vq + 1)))
    starts = np.concatenate(([0], ends[:-1]))
    si = ci[ends] - ci[starts]
    sq = cq[ends] - cq[starts]
    half = (1 << (shift - 1)) if shift else 0
    qi = np.clip((si + half) >> shift, -8, 7)
    qq = np.clip((sq + half) >> shift, -8, 7)
    return qi.astype(np.int64), qq.astype(np.int64), starts


# Fixed-point arithmetic of the specification

def _twiddle_table():
    r = np.arange(256)
    cre = round_away(2 ** 15 * np.cos(2 * np.pi * r / 256)).astype(np.int64)
    cim = round_away(-(2 ** 15) * np.sin(2 * np.pi * r / 256)).astype(np.int64)
    fre = round_away(2 ** 15 * np.cos(2 * np.pi * r / 65536)).astype(np.int64)
    fim = round_away(-(2 ** 15) * np.sin(2 * np.pi * r / 65536)).astype(np.int64)
    e = np.arange(65536)
    hi, lo = e >> 8, e & 255
    pre = cre[hi] * fre[lo] - cim[hi] * fim[lo]
    pim = cre[hi] * fim[lo] + cim[hi] * fre[lo]
    return (pre + (1 << 16)) >> 17, (pim + (1 << 16)) >> 17


TW_RE, TW_IM = _twiddle_table()


def _sat(x):
    clipped = np.clip(x, -32768, 32767)
    return clipped, clipped != x


def _exponents(n, x):
    i = np.arange(1 << n)
    k1 = (i >> (x + 1)) & 1
    k2 = (i >> x) & 1
    n3 = i & ((1 << x) - 1)
    return n3 * (k1 + 2 * k2) * (1 << (14 - x))


def _rot_mask(n, x):
    i = np.arange(1 << n)
    return (((i >> x) & 1) == 1) & (((i >> (x - 1)) & 1) == 1)


def _butterfly(re, im, n, x, shift):
    h = 1 << x
    r = re.reshape(-1, 2, h)
    m = im.reshape(-1, 2, h)
    out_re = np.empty_like(r)
    out_im = np.empty_like(m)
    for part_in, part_out in ((r, out_re), (m, out_im)):
        s = part_in[:, 0, :] + part_in[:, 1, :]
        d = part_in[:, 0, :] - part_in[:, 1, :]
        if shift:
            s, d = (s + 1) >> 1, (d + 1) >> 1
        part_out[:, 0, :], part_out[:, 1, :] = s, d
    out_re, sat_re = _sat(out_re.reshape(-1))
    out_im, sat_im = _sat(out_im.reshape(-1))
    return out_re, out_im, int(np.count_nonzero(sat_re | sat_im))


def _twiddle(re, im, e, conj):
    tre, tim = TW_RE[e], TW_IM[e]
    if conj:
        tim = -tim
    yre, s1 = _sat((re * tre - im * tim + (1 << 12)) >> 13)
    yim, s2 = _sat((re * tim + im * tre + (1 << 12)) >> 13)
    return yre, yim, int(np.count_nonzero(s1 | s2))


def _rotate(re, im, mask, plus_j):
    yre, yim = re.copy(), im.copy()
    if plus_j:
        yre[mask], yim[mask] = -im[mask], re[mask]
    else:
        yre[mask], yim[mask] = im[mask], -re[mask]
    yre, s1 = _sat(yre)
    yim, s2 = _sat(yim)
    return yre, yim, int(np.count_nonzero(s1 | s2))


def fft_fixed(re, im, n, mask, inverse=False):
    """The specification's forward (DIF) or inverse (DIT) FFT; returns re, im, saturations."""
    re = np.asarray(re, dtype=np.int64)
    im = np.asarray(im, dtype=np.int64)
    sat = 0
    order = range(n) if inverse else range(n - 1, -1, -1)
    for x in order:
        q = x if inverse else n - 1 - x
        shift = (mask >> q) & 1
        if inverse:
            re, im, s = (_rotate(re, im, _rot_mask(n, x), True) if x % 2
                         else _twiddle(re, im, _exponents(n, x), True))
            sat += s
            re, im, s = _butterfly(re, im, n, x, shift)
            sat += s
        else:
            re, im, s = _butterfly(re, im, n, x, shift)
            sat += s
            re, im, s = (_rotate(re, im, _rot_mask(n, x), False) if x % 2
                         else _twiddle(re, im, _exponents(n, x), False))
            sat += s
    return re, im, sat


def bitrev(n):
    i = np.arange(1 << n)
    out = np.zeros_like(i)
    for b in range(n):
        out |= ((i >> b) & 1) << (n - 1 - b)
    return out


WIPE_INDEX = np.arange(64)
WIPE_C = round_away(127 * np.cos(2 * np.pi * (WIPE_INDEX + 0.5) / 64)).astype(np.int64)
WIPE_S = round_away(127 * np.sin(2 * np.pi * (WIPE_INDEX + 0.5) / 64)).astype(np.int64)


def replica(code, m, step, length):
    """Replica signs of the specification's code NCO (+1 or -1), `length` samples."""
    frac_total = np.arange(length, dtype=np.uint64) * np.uint64(step)
    chip = (frac_total >> np.uint64(32)).astype(np.int64) % len(code)
    frac = (frac_total & np.uint64(0xFFFFFFFF)).astype(np.uint64)
    level = 1 - 2 * code[chip]
    if m:
        sub = ((frac * np.uint64(m)) >> np.uint64(32)).astype(np.int64) & 1
        level = level * (1 - 2 * sub)
    return level


def search(qi, qq, job, fixed=True):
    """Cells of every bin of a job: array (B, N). job holds the register fields."""
    n = job["log_n"]
    big_n = 1 << n
    length = 2 * big_n if job["padded"] else big_n
    log_l = n + 1 if job["padded"] else n
    rep = np.zeros(length, dtype=np.int64)
    rep[:big_n] = REPLICA_LEVEL * replica(job["code"], job["m"], job["step"], big_n)
    if fixed:
        cre, cim, _ = fft_fixed(rep, np.zeros(length, dtype=np.int64), log_l, job["scale_code"])
    else:
        spec = np.fft.fft(rep.astype(float))
    cells = np.zeros((job["bins"], big_n), dtype=np.int64 if fixed else float)
    sample = np.arange(length, dtype=np.uint64)
    for b in range(job["bins"]):
        w = np.uint64((job["f0"] + b * job["df"]) & 0xFFFFFFFF)
        drift = ((job["drift0"] + b * job["drift_step"] + 2 ** 31) % 2 ** 32) - 2 ** 31
        if not fixed:
            # Wipe the whole snapshot once and transform the blocks together
            span = (job["blocks"] - 1) * big_n + length
            g_all = np.arange(span, dtype=np.uint64)
            phi = 2 * np.pi * ((w * g_all) & np.uint64(0xFFFFFFFF)).astype(float) / 2 ** 32
            y_all = (qi[:span] + 1j * qq[:span]) * np.exp(-1j * phi)
            blocks = np.stack([y_all[k * big_n:k * big_n + length] for k in range(job["blocks"])])
            corr = np.fft.ifft(np.fft.fft(blocks, axis=1) * np.conj(spec), axis=1) * length
            block_power = np.abs(corr[:, :big_n]) ** 2
        for k in range(job["blocks"]):
            g = np.uint64(k * big_n) + sample
            data_i = qi[k * big_n:k * big_n + length]
            data_q = qq[k * big_n:k * big_n + length]
            offset = ((k * drift + (1 << 15)) >> 16) % big_n
            if fixed:
                phase = ((w * g) & np.uint64(0xFFFFFFFF)) >> np.uint64(26)
                c = WIPE_C[phase.astype(np.int64)]
                s = WIPE_S[phase.astype(np.int64)]
                yi = data_i * c + data_q * s
                yq = data_q * c - data_i * s
                dre, dim, _ = fft_fixed(yi, yq, log_l, job["scale_data"])
                shift = job["mul_shift"]
                half = (1 << (shift - 1)) if shift else 0
                pr, _ = _sat((dre * cre + dim * cim + half) >> shift)
                pi_, _ = _sat((dim * cre - dre * cim + half) >> shift)
                ore, oim, _ = fft_fixed(pr, pi_, log_l, job["scale_inv"], inverse=True)
                power = (ore[:big_n] ** 2 + oim[:big_n] ** 2) >> job["pwr_shift"]
            else:
                power = block_power[k]
            if fixed:
                cells[b] = np.minimum(cells[b] + np.roll(power, -offset), 2 ** 32 - 1)
            else:
                cells[b] += np.roll(power, -offset)
    return cells
