#!/usr/bin/env python3
"""Acquisition FFT arithmetic against numpy.fft.

The FFT arithmetic of the acquisition engine specification ("FFT arithmetic",
"Twiddles", "Multiply") is implemented here again in NumPy integer arithmetic.
Random frames of every length from 2^10 to 2^16 go through both forms, and
every output must lie within the rounding bound below of numpy.fft, scaled by
the frame's mask. Given --dump, the frames that the SystemVerilog model wrote
are also checked bit for bit against this implementation.

Rounding bound
--------------
Write the transform as a chain of steps y[s+1] = A[s] y[s] + d[s], where A[s]
is the exact step (butterfly, divided by 2 when the mask bit is set, rotation
by -j or +j, or multiply by exp(-j 2 pi e / 65536)) and d[s] is the error that
the fixed-point step adds. Without saturation the output error is

    E = sum over s of A[last] ... A[s+1] d[s]

The largest magnitude of a vector grows by at most 2 through an unhalved
butterfly and by at most 1 through a halved butterfly, a rotation or a
twiddle, so with g[r] these gains

    max |E| <= sum over s of max |d[s]| * product over r > s of g[r]

and the error added by each step is bounded by:

* unhalved butterfly, rotation, twiddle of exponent 0: 0 (exact);
* halved butterfly: (x + 1) >>> 1 - x / 2 is 0 or 1/2 per part, so
  |d| <= sqrt(2) / 2;
* twiddle: the final rounding is at most 1/2 per part, and the twiddle
  itself is off by eps_T = max |T(e) / 2^13 - exp(-j 2 pi e / 65536)|,
  so |d| <= sqrt(2) / 2 + eps_T max |x|, where x is the value entering it.

The coarse and fine tables are rounded to 1/2 per part at 2^15, so their
product is off by at most sqrt(2) 2^15 + 1/2 at the scale 2^30 (relative
sqrt(2) 2^-15), and rounding it to 2^13 adds at most sqrt(2) / 2 at that
scale (relative sqrt(2) 2^-14). Hence eps_T <= 3 sqrt(2) 2^-15 (about
1.29e-4), and the script checks that the table meets this.

The check uses max |x| as seen at each twiddle step of the frame. With the
data-independent max |x| <= 2^15 sqrt(2), a frame whose mask halves every
stage stays within n sqrt(2) / 2 + t (sqrt(2) / 2 + 6.0) LSB, t being the
number of twiddle steps with nonzero exponents (n - 1 >> 1 for n stages).
"""

import argparse
import math
import sys

import numpy as np

SAMPLE_MAX = 32767
SAMPLE_MIN = -32768
EXPONENTS = 65536
HALF_DIAGONAL = math.sqrt(2.0) / 2.0
TWIDDLE_ERROR_LIMIT = 3.0 * math.sqrt(2.0) / 2.0 ** 15


def round_away(values):
    return np.where(values >= 0, np.floor(values + 0.5), -np.floor(-values + 0.5)).astype(np.int64)


def build_twiddles():
    steps = np.arange(256, dtype=np.float64)
    coarse_re = round_away(32768.0 * np.cos(2.0 * np.pi * steps / 256.0))
    coarse_im = round_away(-32768.0 * np.sin(2.0 * np.pi * steps / 256.0))
    fine_re = round_away(32768.0 * np.cos(2.0 * np.pi * steps / 65536.0))
    fine_im = round_away(-32768.0 * np.sin(2.0 * np.pi * steps / 65536.0))
    exponent = np.arange(EXPONENTS)
    r = exponent >> 8
    m = exponent & 255
    product_re = coarse_re[r] * fine_re[m] - coarse_im[r] * fine_im[m]
    product_im = coarse_re[r] * fine_im[m] + coarse_im[r] * fine_re[m]
    return (product_re + (1 << 16)) >> 17, (product_im + (1 << 16)) >> 17


TWIDDLE_RE, TWIDDLE_IM = build_twiddles()


def bitrev(n):
    index = np.arange(1 << n)
    result = np.zeros_like(index)
    for bit in range(n):
        result = (result << 1) | ((index >> bit) & 1)
    return result


def sat16(values):
    clipped = (values > SAMPLE_MAX) | (values < SAMPLE_MIN)
    return np.clip(values, SAMPLE_MIN, SAMPLE_MAX), clipped


class Transform:
    """One frame through the specification's steps, with its error bound."""

    def __init__(self, n, mask, inverse, conjugate_twiddles=False):
        self.n = n
        self.mask = mask
        self.inverse = inverse
        self.wrong_twiddles = conjugate_twiddles
        self.saturations = 0
        self.bound = 0.0

    def add_error(self, added, gain):
        self.bound = self.bound * gain + added

    def butterfly(self, re, im, x, halve):
        span = 1 << x
        shape = (-1, 2, span)
        re = re.reshape(shape)
        im = im.reshape(shape)
        sum_re = re[:, 0, :] + re[:, 1, :]
        sum_im = im[:, 0, :] + im[:, 1, :]
        diff_re = re[:, 0, :] - re[:, 1, :]
        diff_im = im[:, 0, :] - im[:, 1, :]
        if halve:
            sum_re, sum_im = (sum_re + 1) >> 1, (sum_im + 1) >> 1
            diff_re, diff_im = (diff_re + 1) >> 1, (diff_im + 1) >> 1
        out_re = np.empty_like(re)
        out_im = np.empty_like(im)
        out_re[:, 0, :], clip_sum_re = sat16(sum_re)
        out_im[:, 0, :], clip_sum_im = sat16(sum_im)
        out_re[:, 1, :], clip_diff_re = sat16(diff_re)
        out_im[:, 1, :], clip_diff_im = sat16(diff_im)
        self.saturations += int(np.count_nonzero(clip_sum_re | clip_sum_im))
        self.saturations += int(np.count_nonzero(clip_diff_re | clip_diff_im))
        self.add_error(HALF_DIAGONAL if halve else 0.0, 1.0 if halve else 2.0)
        return out_re.ravel(), out_im.ravel()

    def quarter(self, re, im, x):
        index = np.arange(1 << self.n)
        pair = 3 << (x - 1)
        chosen = (index & pair) == pair
        re = re.copy()
        im = im.copy()
        old_re = re[chosen]
        old_im = im[chosen]
        if self.inverse:
            new_re, clipped = sat16(-old_im)
            new_im = old_re
        else:
            new_re = old_im
            new_im, clipped = sat16(-old_re)
        re[chosen] = new_re
        im[chosen] = new_im
        self.saturations += int(np.count_nonzero(clipped))
        self.add_error(0.0, 1.0)
        return re, im

    def twiddle(self, re, im, x):
        index = np.arange(1 << self.n)
        k1 = (index >> (x + 1)) & 1
        k2 = (index >> x) & 1
        n3 = index & ((1 << x) - 1)
        exponent = (n3 * (k1 + 2 * k2)) << (14 - x)
        tre = TWIDDLE_RE[exponent]
        tim = TWIDDLE_IM[exponent]
        if self.inverse != self.wrong_twiddles:
            tim = -tim
        out_re, clip_re = sat16((re * tre - im * tim + (1 << 12)) >> 13)
        out_im, clip_im = sat16((re * tim + im * tre + (1 << 12)) >> 13)
        self.saturations += int(np.count_nonzero(clip_re | clip_im))
        turned = exponent != 0
        if np.any(turned):
            largest = float(np.max(np.hypot(re[turned], im[turned])))
            self.add_error(HALF_DIAGONAL + TWIDDLE_ERROR_LIMIT * largest, 1.0)
        return out_re, out_im

    def run(self, re, im):
        re = np.asarray(re, dtype=np.int64)
        im = np.asarray(im, dtype=np.int64)
        n = self.n
        if not self.inverse:
            for x in range(n - 1, -1, -1):
                re, im = self.butterfly(re, im, x, (self.mask >> (n - 1 - x)) & 1)
                if x % 2:
                    re, im = self.quarter(re, im, x)
                else:
                    re, im = self.twiddle(re, im, x)
        else:
            for x in range(n):
                if x % 2:
                    re, im = self.quarter(re, im, x)
                else:
                    re, im = self.twiddle(re, im, x)
                re, im = self.butterfly(re, im, x, (self.mask >> x) & 1)
        return re, im


def conj_multiply(d_re, d_im, c_re, c_im, shift):
    product_re = d_re * c_re + d_im * c_im
    product_im = d_im * c_re - d_re * c_im
    round_add = (1 << (shift - 1)) if shift > 0 else 0
    out_re, clip_re = sat16((product_re + round_add) >> shift)
    out_im, clip_im = sat16((product_im + round_add) >> shift)
    return out_re, out_im, int(np.count_nonzero(clip_re | clip_im))


def reference(n, mask, inverse, re, im):
    """numpy.fft in the hardware's order and scale."""
    halvings = bin(mask & ((1 << n) - 1)).count("1")
    values = np.asarray(re, dtype=np.float64) + 1j * np.asarray(im, dtype=np.float64)
    order = bitrev(n)
    if inverse:
        spectrum = values[order]
        result = np.fft.ifft(spectrum) * (1 << n)
    else:
        result = np.fft.fft(values)[order]
    return result / 2.0 ** halvings


class Checker:
    def __init__(self):
        self.failures = 0
        self.checks = 0

    def fail(self, message):
        self.failures += 1
        print(f"FAIL {message}")

    def against_numpy(self, label, n, mask, inverse, in_re, in_im, out_re, out_im, bound):
        self.checks += 1
        expected = reference(n, mask, inverse, in_re, in_im)
        error = np.abs((out_re + 1j * out_im) - expected)
        worst = float(np.max(error))
        scale = float(np.sqrt(np.mean(np.abs(expected) ** 2)))
        print(f"  {label}: largest error {worst:.3f} LSB, bound {bound:.3f}, output rms {scale:.1f}")
        if not worst <= bound:
            where = int(np.argmax(error))
            self.fail(f"{label}: error {worst:.3f} at index {where} above the bound {bound:.3f}")
        return worst <= bound


def pick_frame(rng, n, amplitude):
    size = 1 << n
    re = rng.integers(-amplitude, amplitude + 1, size, dtype=np.int64)
    im = rng.integers(-amplitude, amplitude + 1, size, dtype=np.int64)
    return re, im


def check_twiddles(checker):
    print("twiddles: table error against exp(-j 2 pi e / 65536)")
    exponent = np.arange(EXPONENTS)
    exact = np.exp(-2j * np.pi * exponent / EXPONENTS)
    error = float(np.max(np.abs((TWIDDLE_RE + 1j * TWIDDLE_IM) / 8192.0 - exact)))
    print(f"  eps_T = {error:.3e}, limit {TWIDDLE_ERROR_LIMIT:.3e}")
    checker.checks += 1
    if not error <= TWIDDLE_ERROR_LIMIT:
        checker.fail(f"twiddle error {error:.3e} above {TWIDDLE_ERROR_LIMIT:.3e}")
    for e, want in ((0, (8192, 0)), (8192, (5793, -5792)), (16384, (0, -8192)), (32768, (-8192, 0))):
        checker.checks += 1
        got = (int(TWIDDLE_RE[e]), int(TWIDDLE_IM[e]))
        if got != want:
            checker.fail(f"T({e}) = {got}, want {want}")


def check_random_frames(checker, rng, lengths):
    for inverse in (False, True):
        form = "inverse" if inverse else "forward"
        for n in lengths:
            full = (1 << n) - 1
            random_mask = int(rng.integers(0, 1 << 16))
            plans = [("all stages halved", full, 16000), ("every other stage halved", 0x5555, 6000),
                     ("random mask", random_mask, None)]
            for name, mask, amplitude in plans:
                if amplitude is None:
                    unhalved = n - bin(mask & full).count("1")
                    amplitude = max(4, int(8000 / 2.0 ** (unhalved / 2.0)))
                while True:
                    re, im = pick_frame(rng, n, amplitude)
                    transform = Transform(n, mask, inverse)
                    out_re, out_im = transform.run(re, im)
                    if transform.saturations == 0 or amplitude < 2:
                        break
                    print(f"  {form} n={n} {name}: saturated at amplitude {amplitude}, halving it")
                    amplitude //= 2
                label = f"{form} n={n} {name} mask {mask:04x} amplitude {amplitude}"
                if transform.saturations:
                    checker.fail(f"{label}: {transform.saturations} saturations, bound does not apply")
                    continue
                checker.against_numpy(label, n, mask, inverse, re, im, out_re, out_im, transform.bound)


def check_negative_control(checker, rng):
    print("negative control: conjugated twiddles must break the bound")
    n = 10
    re, im = pick_frame(rng, n, 16000)
    transform = Transform(n, 0xFFFF, False, conjugate_twiddles=True)
    out_re, out_im = transform.run(re, im)
    expected = reference(n, 0xFFFF, False, re, im)
    worst = float(np.max(np.abs((out_re + 1j * out_im) - expected)))
    print(f"  wrong twiddles: largest error {worst:.1f} LSB, bound {transform.bound:.3f}")
    checker.checks += 1
    if worst <= transform.bound:
        checker.fail("the bound does not catch conjugated twiddles")


def read_dump(path):
    with open(path) as handle:
        lines = handle.read().split("\n")
    position = 0
    while position < len(lines):
        words = lines[position].split()
        position += 1
        if not words:
            continue
        if words[0] == "frame":
            form, n, mask, saturations = words[1], int(words[2]), int(words[3], 16), int(words[4])
            count = 1 << n
        elif words[0] == "multiply":
            count, shift, saturations = int(words[1]), int(words[2]), int(words[3])
        else:
            raise ValueError(f"{path}:{position}: unknown record '{lines[position - 1]}'")
        rows = np.array([[int(v) for v in line.split()] for line in lines[position:position + count]],
                        dtype=np.int64)
        if rows.shape[0] != count:
            raise ValueError(f"{path}:{position}: record cut short")
        position += count
        if words[0] == "frame":
            yield ("frame", form, n, mask, saturations, rows)
        else:
            yield ("multiply", shift, saturations, rows)


def check_dump(checker, path):
    print(f"dump: SystemVerilog model frames in {path}")
    records = 0
    for record in read_dump(path):
        records += 1
        checker.checks += 1
        if record[0] == "frame":
            _, form, n, mask, saturations, rows = record
            inverse = form == "inverse"
            transform = Transform(n, mask, inverse)
            out_re, out_im = transform.run(rows[:, 0], rows[:, 1])
            label = f"model {form} n={n} mask {mask:04x}"
            same = np.array_equal(out_re, rows[:, 2]) and np.array_equal(out_im, rows[:, 3])
            if not same:
                where = int(np.argmax((out_re != rows[:, 2]) | (out_im != rows[:, 3])))
                checker.fail(f"{label}: index {where} is ({rows[where, 2]}, {rows[where, 3]}), "
                             f"NumPy gives ({out_re[where]}, {out_im[where]})")
            if saturations != transform.saturations:
                checker.fail(f"{label}: {saturations} saturations, NumPy counts {transform.saturations}")
            print(f"  {label}: bit exact {same}, saturations {saturations}")
            if same and saturations == 0:
                checker.against_numpy(label, n, mask, inverse, rows[:, 0], rows[:, 1], rows[:, 2],
                                      rows[:, 3], transform.bound)
        else:
            _, shift, saturations, rows = record
            out_re, out_im, counted = conj_multiply(rows[:, 0], rows[:, 1], rows[:, 2], rows[:, 3], shift)
            same = np.array_equal(out_re, rows[:, 4]) and np.array_equal(out_im, rows[:, 5])
            print(f"  model multiply shift {shift}: bit exact {same}, saturations {saturations}")
            if not same:
                checker.fail(f"multiply shift {shift}: products differ from NumPy")
            if counted != saturations:
                checker.fail(f"multiply shift {shift}: {saturations} saturations, NumPy counts {counted}")
    if records == 0:
        checker.fail(f"{path} holds no records")


def main():
    parser = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--dump", action="append", default=[],
                        help="frames written by the model self-test (+DUMP=FILE)")
    parser.add_argument("--max-log", type=int, default=16)
    arguments = parser.parse_args()

    checker = Checker()
    rng = np.random.default_rng(arguments.seed)
    print(f"fft_numpy_check: seed {arguments.seed}")
    try:
        check_twiddles(checker)
        check_random_frames(checker, rng, range(10, arguments.max_log + 1))
        check_negative_control(checker, rng)
        for path in arguments.dump:
            check_dump(checker, path)
    except (OSError, ValueError) as problem:
        checker.fail(str(problem))

    print(f"fft_numpy_check: {checker.checks} checks, {checker.failures} failures")
    print("TEST PASSED" if checker.failures == 0 and checker.checks > 0 else "TEST FAILED")
    return 0 if checker.failures == 0 and checker.checks > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
