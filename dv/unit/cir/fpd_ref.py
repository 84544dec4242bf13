"""Reference of first-path detection, written from the first-path specification."""

from __future__ import annotations

from dataclasses import dataclass

MAG_MAX = (1 << 25) - 1


@dataclass
class FpdConfig:
    peak_tap: int
    noise_mult: int      # a, u4.4
    peak_frac: int       # b, u0.8
    sb_window: int
    noise_log2: int


@dataclass
class FpdResult:
    peak_tap: int
    peak_mag: int
    noise: int
    threshold: int
    fp_tap: int
    fp_offset: int
    fp_val: list
    words_noise: int
    words_search: int


def magnitude(value: tuple[int, int]) -> int:
    high = max(abs(value[0]), abs(value[1]))
    low = min(abs(value[0]), abs(value[1]))
    return high + (low >> 2)


def run(length: int, taps: list, cfg: FpdConfig) -> FpdResult:
    n_taps = 8 * length
    mags = [magnitude(v) for v in taps]
    peak_mag = max(mags)
    peak = mags.index(peak_mag)

    k = min(cfg.noise_log2, length.bit_length() - 1 + 2)
    block = 1 << k
    start = (peak + n_taps // 2 - block // 2) % n_taps
    noise = sum(mags[(start + q) % n_taps] for q in range(block)) >> k
    words_noise = (start % 8 + block + 7) >> 3

    thr_a = min((noise * cfg.noise_mult) >> 4, MAG_MAX)
    thr_b = (peak_mag * cfg.peak_frac) >> 8
    threshold = max(thr_a, thr_b)

    window = min(cfg.sb_window, n_taps - 1)
    first = (peak - window) % n_taps
    words_search = ((first % 8) + window >> 3) + 1
    fp = peak
    for q in range(window + 1):
        tap = (first + q) % n_taps
        if mags[tap] > threshold:
            fp = tap
            break
    offset = ((fp - cfg.peak_tap + n_taps // 2) % n_taps) - n_taps // 2
    values = [taps[(fp - 1) % n_taps], taps[fp], taps[(fp + 1) % n_taps]]
    return FpdResult(peak, peak_mag, noise, threshold, fp, offset, values, words_noise,
                     words_search)
