"""Shared set-up of the NumPy runs: the 4,092-chip sine-BOC(1,1) search."""
import numpy as np

import acq_model as model

CODE_CHIPS = 4092
CODE_RATE = 1.023e6
FS_RATE_WORD = 458129845             # 4.096 Msps
FS = model.INPUT_RATE * FS_RATE_WORD / 2 ** 32
LOG_N = 14
N = 1 << LOG_N
BLOCKS = 4
BIN_STEP_HZ = 125.0
BINS = 81


def doppler_word(hz):
    return int(round(hz / FS * 2 ** 32)) & 0xFFFFFFFF


def job(code, bins=BINS, first_hz=-5000.0, blocks=BLOCKS):
    """Job fields of the specification with the recommended scaling."""
    return {
        "code": code, "m": 2, "step": int(round(CODE_RATE / FS * 2 ** 32)),
        "log_n": LOG_N, "padded": True, "blocks": blocks, "bins": bins,
        "f0": doppler_word(first_hz), "df": doppler_word(BIN_STEP_HZ),
        "drift0": 0, "drift_step": 0,
        "scale_code": RECOMMENDED["scale_code"], "scale_data": RECOMMENDED["scale_data"],
        "scale_inv": RECOMMENDED["scale_inv"], "mul_shift": RECOMMENDED["mul_shift"],
        "pwr_shift": RECOMMENDED["pwr_shift"],
    }


# Recommended scaling for a 32,768-point zero-padded search of 4-bit snapshots
# with the noise at about 2.5 levels (SHIFT from the power measurement)
RECOMMENDED = {
    "scale_code": 0x2AAA,
    "scale_data": 0x2AAA,
    "mul_shift": 9,
    "scale_inv": 0x5555,
    "pwr_shift": 0,
    "req_shift": 3,
}


def snapshot(rng, cn0, doppler_hz, delay_s, code, data=True, signal=True):
    """Snapshot of (BLOCKS + 1) N samples and the truth (cell, bin)."""
    length = (BLOCKS + 1) * N
    count = int(length * model.INPUT_RATE / FS) + 64
    signals = []
    if signal:
        signals.append({"code": code, "code_rate": CODE_RATE, "m": 2, "cn0": cn0,
                        "doppler": doppler_hz, "delay": delay_s, "data": data,
                        "phase": rng.uniform(0, 2 * np.pi)})
    x = model.synthesize(rng, count, signals)
    vi, vq = model.quantize(x)
    qi, qq, starts = model.resample(vi, vq, FS_RATE_WORD, length, RECOMMENDED["req_shift"])
    period = CODE_CHIPS / CODE_RATE / (1 + doppler_hz / 1575.42e6)
    # The front-end filter delays the signal by half its length
    group_delay = (model.FILTER_TAPS - 1) / 2 / model.INPUT_RATE
    cell = int(round(((delay_s + group_delay) % period) * FS)) % N
    return qi, qq, cell
