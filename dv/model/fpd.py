"""itc_fpd: peak, noise block, threshold, searchback through tap 0, 8x upsampling FIR and parabolic
interpolation of the first-path lobe, refined first-path tap and fraction."""

from __future__ import annotations

from dataclasses import dataclass

import numpy as np

MAG_MAX = (1 << 25) - 1
RESULT_CYCLES = 106
NEIGHBOURHOOD = 11
NEIGHBOURHOOD_LEAD = 4
FIR_SHIFT = 12
TAP_BITS = 24
FIR_FIRST = -5
FIR_LAST = 20
LOBE_FIRST = -4
LOBE_LAST = 19
QUOTIENT_MAX = 15
NEAR_TAPS = 5

# h[phase][k] weights tap s + n - 3 + k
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


def magnitude(values_i, values_q) -> np.ndarray:
    a = np.abs(np.asarray(values_i, dtype=np.int64))
    b = np.abs(np.asarray(values_q, dtype=np.int64))
    return np.maximum(a, b) + (np.minimum(a, b) >> 2)


def signed_offset(tap: int, peak_tap: int, period: int) -> int:
    return (tap - peak_tap + period // 2) % period - period // 2


def upsample(x_i: np.ndarray, x_q: np.ndarray):
    """v(j) for j = -5 .. 20 from the eleven taps X[0..10] = taps s - 4 .. s + 6."""
    positions = np.arange(FIR_FIRST, FIR_LAST + 1)
    n = positions >> 3
    phase = positions & 7
    index = n[:, None] + np.arange(8)[None, :] + 1
    weights = FIR[phase]
    acc_i = (weights * np.asarray(x_i, dtype=np.int64)[index]).sum(axis=1)
    acc_q = (weights * np.asarray(x_q, dtype=np.int64)[index]).sum(axis=1)
    rounding = 1 << (FIR_SHIFT - 1)
    return (acc_i + rounding) >> FIR_SHIFT, (acc_q + rounding) >> FIR_SHIFT


def tap_shift(x_i, x_q) -> int:
    """Left shift that brings the widest component of the neighbourhood to the full tap width."""
    components = np.concatenate([np.asarray(x_i, dtype=np.int64), np.asarray(x_q, dtype=np.int64)])
    widest = int(np.max(np.where(components >= 0, components, -components - 1)))
    return TAP_BITS - 1 - widest.bit_length()


def interpolate(x_i, x_q) -> int:
    """e, the first path in 1/64 tap from the searchback tap s."""
    shift = tap_shift(x_i, x_q)
    v_i, v_q = upsample(np.asarray(x_i, dtype=np.int64) << shift, np.asarray(x_q, dtype=np.int64) << shift)
    mags = magnitude(v_i, v_q)

    def m(j):
        return int(mags[j - FIR_FIRST])

    peak = LOBE_LAST
    for j in range(LOBE_FIRST, LOBE_LAST + 1):
        if m(j) >= m(j + 1):
            peak = j
            break
    before, centre, after = m(peak - 1), m(peak), m(peak + 1)
    a = after - before
    b = 2 * centre - before - after
    delta = 0
    if before <= centre and b > 0:
        # four quotient bits; the lobe rule keeps q <= 8 except at the fallback j* = 19
        q = min((8 * abs(a)) // b, QUOTIENT_MAX)
        r = (q + 1) >> 1
        delta = r if a >= 0 else -r
    return 8 * peak + delta


def words_read(start_tap: int, taps: int) -> int:
    """Words a pass reads for `taps` consecutive window positions from start_tap."""
    return (start_tap % 8 + taps + 7) >> 3


@dataclass
class FpdResult:
    cycle: int | None
    peak_tap: int
    peak_mag: int
    noise: int
    threshold: int
    fp_tap: int
    fp_offset: int
    fp_frac: int
    fp_i: tuple[int, int, int]
    fp_q: tuple[int, int, int]
    noise_words: int
    searchback_words: int
    searchback_tap: int = 0
    neighbourhood_words: int = 0


class ItcFpd:
    def __init__(self):
        self.reset()

    def reset(self) -> None:
        self.result: FpdResult | None = None

    def run(self, cfg, bank_i: np.ndarray, bank_q: np.ndarray, done_cycle: int | None,
            peak_frac: int | None = None, near_frac: int | None = None) -> FpdResult:
        """With near_frac, the window taps up to NEAR_TAPS ahead of the peak take that fraction instead of
        peak_frac, as in the bank-1 passes."""
        length = int(cfg.code_len)
        period = 8 * length
        taps_i = np.asarray(bank_i[:period], dtype=np.int64)
        taps_q = np.asarray(bank_q[:period], dtype=np.int64)
        mags = magnitude(taps_i, taps_q)

        # peak
        peak_tap = int(np.argmax(mags))
        peak_mag = int(mags[peak_tap])

        # noise block
        k = min(int(cfg.noise_log2), length.bit_length() - 1 + 2)
        block = 1 << k
        noise_start = (peak_tap + period // 2 - block // 2) % period
        noise_taps = (noise_start + np.arange(block)) % period
        noise = int(mags[noise_taps].sum()) >> k

        # threshold
        threshold_a = min((noise * int(cfg.noise_mult)) >> 4, MAG_MAX)
        fraction = int(cfg.peak_frac) if peak_frac is None else peak_frac
        threshold_b = (peak_mag * fraction) >> 8
        threshold = max(threshold_a, threshold_b)

        # searchback, oldest tap first
        window = min(int(cfg.sb_window), period // 2 - 1)
        sb_start = (peak_tap - window) % period
        positions = np.arange(window + 1)
        sb_taps = (sb_start + positions) % period
        thresholds = np.full(window + 1, threshold, dtype=np.int64)
        if near_frac is not None:
            thresholds[positions + NEAR_TAPS >= window] = max(threshold_a, (peak_mag * int(near_frac)) >> 8)
        above = np.flatnonzero(mags[sb_taps] > thresholds)
        sb_tap = int(sb_taps[above[0]]) if above.size else peak_tap

        # neighbourhood and interpolation
        hood = (sb_tap - NEIGHBOURHOOD_LEAD + np.arange(NEIGHBOURHOOD)) % period
        e = interpolate(taps_i[hood], taps_q[hood])
        c = (e + 32) >> 6
        fp_tap = (sb_tap + c) % period
        around = hood[c + 3:c + 6]

        noise_words = words_read(noise_start, block)
        searchback_words = ((sb_start % 8) + window >> 3) + 1
        hood_words = (((sb_tap - NEIGHBOURHOOD_LEAD) % period % 8) + NEIGHBOURHOOD - 1 >> 3) + 1
        cycle = None
        if done_cycle is not None:
            cycle = done_cycle + length + noise_words + searchback_words + hood_words + RESULT_CYCLES
        self.result = FpdResult(
            cycle=cycle,
            peak_tap=peak_tap,
            peak_mag=peak_mag,
            noise=noise,
            threshold=threshold,
            fp_tap=fp_tap,
            fp_offset=(signed_offset(peak_tap, int(cfg.peak_tap), period)
                       + signed_offset(fp_tap, peak_tap, period)),
            fp_frac=e - 64 * c,
            fp_i=tuple(int(taps_i[tap]) for tap in around),
            fp_q=tuple(int(taps_q[tap]) for tap in around),
            noise_words=noise_words,
            searchback_words=searchback_words,
            searchback_tap=sb_tap,
            neighbourhood_words=hood_words,
        )
        return self.result
