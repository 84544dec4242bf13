"""First-path detection of one CIR bank, written from the itc_fpd specification: the four passes,
the 8x upsampling FIR, the lobe peak, the parabola and the refined first path."""

from __future__ import annotations

from dataclasses import dataclass

import numpy as np

MAG_MAX = (1 << 25) - 1
RESULT_CYCLES = 106
WINDOW_LEAD = 4
NEAR_TAPS = 5

# sequence peak fraction floor by least block chips K*L, from the table of the sequence specification
FLOORS = [(2136, 0x20), (949, 0x30), (532, 0x40), (339, 0x50), (235, 0x60), (172, 0x70), (130, 0x80),
          (102, 0x90), (82, 0xA0), (66, 0xB0), (53, 0xC0), (46, 0xD0), (38, 0xE0), (28, 0xF0)]
WINDOW_TAPS = 11
POSITIONS = range(-5, 21)

# h[phase][k] weights tap s + n - 3 + k
FIR = np.array([
    [0, 0, 0, 2048, 0, 0, 0, 0],
    [-5, 38, -164, 1988, 238, -56, 9, 0],
    [-7, 57, -254, 1817, 538, -124, 22, -1],
    [-6, 59, -278, 1554, 879, -195, 37, -3],
    [-4, 51, -252, 1229, 1229, -252, 51, -4],
    [-3, 37, -195, 879, 1554, -278, 59, -6],
    [-1, 22, -124, 538, 1817, -254, 57, -7],
    [0, 9, -56, 238, 1988, -164, 38, -5],
], dtype=np.int64)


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


def floor_of(chips: int) -> int:
    return next((floor for least, floor in FLOORS if chips >= least), 0)


def half_wrap(distance: int, period: int) -> int:
    return (distance + period // 2) % period - period // 2


def upsample(taps_i, taps_q):
    """Values v(j), j = -5 .. 20, and their magnitudes."""
    values = []
    for j in POSITIONS:
        n, phase = j >> 3, j & 7
        window = slice(n + 1, n + 9)
        acc_i = int(np.dot(FIR[phase], taps_i[window]))
        acc_q = int(np.dot(FIR[phase], taps_q[window]))
        values.append(((acc_i + 1024) >> 11, (acc_q + 1024) >> 11))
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


def run(cfg: dict, bank_i, bank_q, sequence: bool = False) -> Result:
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
    noise_part = min((noise * cfg["noise_mult"]) >> 4, MAG_MAX)
    near = max(noise_part, (peak_mag * cfg["peak_frac"]) >> 8)
    fraction = cfg["peak_frac"]
    if sequence:
        fraction = max(fraction, floor_of(cfg.get("sts_blocks", 0) * length))
    threshold = max(noise_part, (peak_mag * fraction) >> 8)
    window = min(cfg["sb_window"], period // 2 - 1)
    sb_start = (peak_tap - window) % period
    sb_taps = (sb_start + np.arange(window + 1)) % period
    limits = np.where(np.arange(window + 1) >= window - NEAR_TAPS, near, threshold)
    above = np.flatnonzero(mags[sb_taps] > limits)
    searchback = int(sb_taps[above[0]]) if above.size else peak_tap

    # interpolation
    around = (searchback - WINDOW_LEAD + np.arange(WINDOW_TAPS)) % period
    _, up_mags = upsample(taps_i[around], taps_q[around])
    peak, delta = lobe(up_mags)
    position = 8 * peak + delta
    carry = (position + 32) >> 6
    fp_tap = (searchback + carry) % period
    offset = half_wrap(peak_tap - cfg["peak_tap"], period) + half_wrap(fp_tap - peak_tap, period)
    fp_val = [(int(taps_i[(fp_tap + m) % period]), int(taps_q[(fp_tap + m) % period])) for m in (-1, 0, 1)]
    cycles = (length + words(noise_start, block) + words(sb_start, window + 1)
              + words((searchback - WINDOW_LEAD) % period, WINDOW_TAPS) + RESULT_CYCLES)
    return Result(peak_tap, peak_mag, noise, threshold, searchback, fp_tap, offset, position - 64 * carry,
                  fp_val, cycles)
