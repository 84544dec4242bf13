"""itc_fpd, integer part: peak, noise block, threshold, searchback through tap 0, first-path offset,
neighbourhood values. The fraction is 0 until interpolation exists."""

from __future__ import annotations

from dataclasses import dataclass

import numpy as np

MAG_MAX = (1 << 25) - 1
RESULT_CYCLES = 35


def magnitude(values_i, values_q) -> np.ndarray:
    a = np.abs(np.asarray(values_i, dtype=np.int64))
    b = np.abs(np.asarray(values_q, dtype=np.int64))
    return np.maximum(a, b) + (np.minimum(a, b) >> 2)


def signed_offset(tap: int, peak_tap: int, period: int) -> int:
    return (tap - peak_tap + period // 2) % period - period // 2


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


class ItcFpd:
    def __init__(self):
        self.reset()

    def reset(self) -> None:
        self.result: FpdResult | None = None

    def run(self, cfg, bank_i: np.ndarray, bank_q: np.ndarray, done_cycle: int | None) -> FpdResult:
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
        threshold_b = (peak_mag * int(cfg.peak_frac)) >> 8
        threshold = max(threshold_a, threshold_b)

        # searchback, oldest tap first
        window = min(int(cfg.sb_window), period - 1)
        sb_start = (peak_tap - window) % period
        sb_taps = (sb_start + np.arange(window + 1)) % period
        above = np.flatnonzero(mags[sb_taps] > threshold)
        fp_tap = int(sb_taps[above[0]]) if above.size else peak_tap

        # neighbourhood
        around = [(fp_tap - 1) % period, fp_tap, (fp_tap + 1) % period]
        noise_words = words_read(noise_start, block)
        searchback_words = ((sb_start % 8) + window >> 3) + 1
        cycle = None if done_cycle is None else done_cycle + length + noise_words + searchback_words + RESULT_CYCLES
        self.result = FpdResult(
            cycle=cycle,
            peak_tap=peak_tap,
            peak_mag=peak_mag,
            noise=noise,
            threshold=threshold,
            fp_tap=fp_tap,
            fp_offset=signed_offset(fp_tap, int(cfg.peak_tap), period),
            fp_frac=0,
            fp_i=tuple(int(taps_i[tap]) for tap in around),
            fp_q=tuple(int(taps_q[tap]) for tap in around),
            noise_words=noise_words,
            searchback_words=searchback_words,
        )
        return self.result
