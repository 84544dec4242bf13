"""First-path detection of one CIR bank, written from the itc_fpd specification: the four passes,
the 8x upsampling FIR, the lobe peak, the parabola and the refined first path."""

from __future__ import annotations

from dataclasses import dataclass

import numpy as np

MAG_MAX = (1 << 25) - 1
RESULT_CYCLES = 106
WINDOW_LEAD = 4
WINDOW_TAPS = 11
POSITIONS = range(-5, 21)

# h[phase][k] weights tap s + n - 3 + k, 12 fraction bits
FIR = np.array([
    [-21, 0, 1006, 2126, 1006, 0, -21, 0],
    [-14, -30, 810, 2102, 1210, 48, -29, 0],
    [-9, -47, 627, 2034, 1412, 116, -37, -1],
    [-5, -53, 464, 1924, 1605, 208, -45, -1],
    [-3, -51, 324, 1778, 1778, 324, -51, -3],
    [-1, -45, 208, 1605, 1924, 464, -53, -5],
    [-1, -37, 116, 1412, 2034, 627, -47, -9],
    [0, -29, 48, 1210, 2102, 810, -30, -14],
], dtype=np.int64)
FIR_SHIFT = 12
CIR_BITS = 24


def magnitude(i, q):
    a = np.abs(np.asarray(i, dtype=np.int64))
    b = np.abs(np.asarray(q, dtype=np.int64))
    return np.maximum(a, b) + (np.minimum(a, b) >> 2)


def words(start: int, positions: int) -> int:
    """Words read for window positions 0 to positions - 1 from start."""
    return (start % 8 + positions - 1 >> 3) + 1


@dataclass
class Result:
    peak_tap: int
    peak_mag: int
    noise: int
    threshold: int
    searchback: int
    fp_tap: int
    fp_offset: int
    fp_frac: int
    fp_val: list
    cycles: int


def scale(taps_i, taps_q) -> int:
    """Left shift that makes the largest component of the eleven taps fill 24 bits."""
    widest = max(int(value) if value >= 0 else -int(value) - 1 for value in list(taps_i) + list(taps_q))
    return CIR_BITS - 1 - widest.bit_length()


def upsample(taps_i, taps_q):
    """Values v(j), j = -5 .. 20, and their magnitudes."""
    shift = scale(taps_i, taps_q)
    taps_i = np.asarray(taps_i, dtype=np.int64) << shift
    taps_q = np.asarray(taps_q, dtype=np.int64) << shift
    rounding = 1 << (FIR_SHIFT - 1)
    values = []
    for j in POSITIONS:
        n, phase = j >> 3, j & 7
        window = slice(n + 1, n + 9)
        acc_i = int(np.dot(FIR[phase], taps_i[window]))
        acc_q = int(np.dot(FIR[phase], taps_q[window]))
        values.append(((acc_i + rounding) >> FIR_SHIFT, (acc_q + rounding) >> FIR_SHIFT))
    values = np.array(values, dtype=np.int64)
    return values, magnitude(values[:, 0], values[:, 1])


def lobe(mags) -> tuple[int, int]:
    """(j*, delta) of the parabola through the lobe peak."""
    index = {j: position for position, j in enumerate(POSITIONS)}
    peak = next((j for j in range(-4, 20) if mags[index[j]] >= mags[index[j + 1]]), 19)
    minus, centre, plus = (int(mags[index[peak + k]]) for k in (-1, 0, 1))
    slope = plus - minus
    curve = 2 * centre - minus - plus
    delta = 0
    if minus <= centre and curve > 0:
        quotient = min(8 * abs(slope) // curve, 15)
        rounded = (quotient + 1) >> 1
        delta = rounded if slope >= 0 else -rounded
    return peak, delta


def run(cfg: dict, bank_i, bank_q) -> Result:
    length = cfg["code_len"]
    period = 8 * length
    taps_i = np.asarray(bank_i[:period], dtype=np.int64)
    taps_q = np.asarray(bank_q[:period], dtype=np.int64)
    mags = magnitude(taps_i, taps_q)

    # passes
    peak_tap = int(np.argmax(mags))
    peak_mag = int(mags[peak_tap])
    k = min(cfg["noise_log2"], length.bit_length() - 1 + 2)
    block = 1 << k
    noise_start = (peak_tap + period // 2 - block // 2) % period
    noise = int(mags[(noise_start + np.arange(block)) % period].sum()) >> k
    threshold = max(min((noise * cfg["noise_mult"]) >> 4, MAG_MAX), (peak_mag * cfg["peak_frac"]) >> 8)
    window = min(cfg["sb_window"], period // 2 - 1)
    sb_start = (peak_tap - window) % period
    sb_taps = (sb_start + np.arange(window + 1)) % period
    above = np.flatnonzero(mags[sb_taps] > threshold)
    searchback = int(sb_taps[above[0]]) if above.size else peak_tap

    # interpolation
    around = (searchback - WINDOW_LEAD + np.arange(WINDOW_TAPS)) % period
    _, up_mags = upsample(taps_i[around], taps_q[around])
    peak, delta = lobe(up_mags)
    position = 8 * peak + delta
    carry = (position + 32) >> 6
    fp_tap = (searchback + carry) % period
    offset = (fp_tap - cfg["peak_tap"] + period // 2) % period - period // 2
    fp_val = [(int(taps_i[(fp_tap + m) % period]), int(taps_q[(fp_tap + m) % period])) for m in (-1, 0, 1)]
    cycles = (length + words(noise_start, block) + words(sb_start, window + 1)
              + words((searchback - WINDOW_LEAD) % period, WINDOW_TAPS) + RESULT_CYCLES)
    return Result(peak_tap, peak_mag, noise, threshold, searchback, fp_tap, offset, position - 64 * carry,
                  fp_val, cycles)
