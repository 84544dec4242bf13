from __future__ import annotations

import os
from multiprocessing import Pool

import numpy as np
import pytest

from model import channel
from model.acq import Detection
from model.receive import config_errors
from model.timebase import TIME_MASK
from test_rx import BOOT_TIME, INVARIANT_UNITS, arrival_error, make_frame
from test_rx_acq_target import NOISE_RMS, single_correlation_snr
from test_rx_track import LEAD_SYMBOLS
from test_sfd_screen import (
    AFTER,
    CODES,
    PATTERNS,
    SHORT_PREAMBLE,
    Seeder,
    accepted_accumulations,
    ending,
    frame_tail,
    run_seeded,
    screen_config,
    screen_frames,
    seed_position,
    with_accumulation,
)

RECEIVES = int(os.environ.get("ITC_SFD_NOISE_RECEIVES", "6"))
JOBS = int(os.environ.get("ITC_JOBS", "1"))
PROGRESS = 1000
SEED = 2790
OFFSET_PPM = 40.0
# symbols of SFD timeout past the pattern length
NOISE_TIMEOUT = 64

# per-symbol SNR is the power of the prompt correlation of one symbol over the noise power of one component,
# as the acquisition target defines it
SNRS = {"12 dB": 10.0 ** 1.2, "acquisition target": single_correlation_snr()}

_seeders: dict = {}
_gains: dict = {}


def patterns_accepted(length: int) -> list[str]:
    return [name for name, (pattern, match_min) in PATTERNS.items()
            if not config_errors(screen_config(length, pattern, match_min))]


def seeder(length: int, name: str) -> Seeder:
    key = (length, name)
    if key not in _seeders:
        pattern, match_min = PATTERNS[name]
        cfg = screen_config(length, pattern, match_min)
        index = list(PATTERNS).index(name)
        _seeders[key] = Seeder(cfg, screen_frames(cfg, index, SHORT_PREAMBLE, NOISE_TIMEOUT))
    return _seeders[key]


def unit_gain_peak(cfg, frame) -> float:
    """Largest prompt correlation of one symbol at the correlator input scale, for a path of gain 1."""
    key = (cfg.code_len, frame.reception.channel.delay)
    if key not in _gains:
        code = np.asarray(cfg.code)
        clean = noisy_link(frame, 1.0, 0.0, 0.0, 0, noise=False)
        chips = np.tile(code, 3)
        times = frame.first_chip + 512 * np.arange(chips.size, dtype=np.int64)
        cycles = (4 * cfg.period) // 3 + int(LEAD_SYMBOLS * cfg.period) // 3 + 64
        samples = 2.0 * clean.adc_gain * clean.generate(chips, times, frame.player_time, cycles).clean[0]
        lags = samples.size - 8 * (len(code) - 1)
        correlation = np.zeros(lags, dtype=complex)
        for k, chip in enumerate(code):
            correlation += chip * samples[8 * k:8 * k + lags]
        _gains[key] = float(np.max(np.abs(correlation)))
    return _gains[key]


def noisy_link(frame, gain: float, phase: float, ppm: float, seed: int, noise: bool = True) -> channel.Channel:
    base = frame.reception.channel
    return channel.Channel(paths=channel.single_path(gain * np.exp(1j * phase)), delay=base.delay,
                           antenna_delays=(0.0,), antenna_phases=(0.0,), clock_offset_ppm=ppm,
                           noise_variance=1.0 if noise else 0.0, adc_gain=NOISE_RMS * np.sqrt(2.0), seed=seed)


def noise_variance(cfg) -> float:
    """Noise power of one component of the prompt correlation, at the correlator input scale."""
    return float(np.sum(np.abs(cfg.code))) * 4.0 * (NOISE_RMS ** 2 + 1.0 / 12.0)


def tolerance(cfg) -> float:
    """A timestamp of the true marker lies inside the searchback window, so anything further names another."""
    return max(INVARIANT_UNITS, 64.0 * (cfg.sb_window + 1))


def noisy_receive(task):
    """One receive seeded inside the pattern or after the frame: (L, SNR name, seed, ending, error)."""
    snr_name, number = task
    rng = np.random.default_rng([SEED, list(SNRS).index(snr_name), number])
    length = list(CODES)[number % len(CODES)]
    names = patterns_accepted(length)
    name = names[(number // len(CODES)) % len(names)]
    seeds = seeder(length, name)
    pattern, _ = PATTERNS[name]
    size = len(pattern)
    target = int(rng.integers(0, size + AFTER + 1))
    counts = accepted_accumulations(seeds.cfg)
    cfg = with_accumulation(seeds.cfg, counts[int(rng.integers(0, len(counts)))])

    quiet, _ = seeds.detection(target)
    gain = np.sqrt(SNRS[snr_name] * noise_variance(cfg)) / unit_gain_peak(cfg, quiet)
    link = noisy_link(quiet, gain, float(rng.uniform(0.0, 2.0 * np.pi)),
                      float(rng.uniform(-OFFSET_PPM, OFFSET_PPM)), int(rng.integers(1 << 31)))
    frame = make_frame(cfg, link, BOOT_TIME, preamble=SHORT_PREAMBLE, lead_symbols=LEAD_SYMBOLS,
                       tail_cycles=frame_tail(cfg, NOISE_TIMEOUT))

    # the clock offset can move the seeded restart of the first pattern symbol onto the last preamble symbol, and
    # the detection three symbols later, taken from the same noiseless twin, then seeds inside the pattern again
    for aim in (target, target + 3):
        outcome = seeded_receive(frame, seeds, aim)
        landed = seed_position(frame, outcome)
        if landed is None or round(landed) >= 0:
            break
    kind = ending(outcome)
    error = arrival_error(frame, outcome.timestamp, 0) if outcome.committed else None
    return length, name, cfg.acc_symbols, target, None if landed is None else round(landed), kind, error


def seeded_receive(frame, seeds: Seeder, target: int):
    """The receive of the noisy frame from the detection that seeds its noiseless twin on pattern symbol target."""
    cfg = frame.cfg
    quiet, detection = seeds.detection(target)

    # the detection follows the arrival that the clock offset moved by the seeded symbol
    symbol_tx = frame.marker_tx + 512 * cfg.code_len * (target - len(cfg.pattern))
    drift = frame.reception.arrival_time(symbol_tx, 0) - quiet.reception.arrival_time(symbol_tx, 0)
    peak_time = (detection.peak_time + 64 * round(drift / 64.0)) & TIME_MASK
    detection = Detection(detection.cycle + round(drift / 192.0), peak_time, peak_time, detection.first_hits,
                          detection.first_hit_time)
    return run_seeded(frame, cfg, detection, max(target, 0), spare=NOISE_TIMEOUT)


def run_receives(tasks):
    if JOBS == 1:
        return [noisy_receive(task) for task in tasks]
    results = []
    with Pool(JOBS) as pool:
        for result in pool.imap(noisy_receive, tasks, chunksize=16):
            results.append(result)
            if len(results) % PROGRESS == 0:
                print(f"{len(results)} of {len(tasks)} receives", flush=True)
    return results


@pytest.mark.parametrize("snr_name", list(SNRS), ids=["12dB", "acquisition_target"])
def test_seeded_in_pattern_or_after(snr_name):
    results = run_receives([(snr_name, number) for number in range(RECEIVES)])
    counts = {"right": 0, "refused": 0, "timeout": 0, "wrong": 0}
    unseeded = 0
    failures = []
    for length, name, acc_symbols, target, landed, kind, error in results:
        cfg = screen_config(length, *PATTERNS[name])
        setting = f"L {length} {name} acc {acc_symbols} seed {target}"
        if landed is not None and landed < 0:
            failures.append(f"{setting}: the seeded restart lies on preamble symbol {landed}")
            continue
        if landed is None:
            unseeded += 1
        if kind == "committed":
            wrong = abs(error) > tolerance(cfg)
            counts["wrong" if wrong else "right"] += 1
            if wrong:
                failures.append(f"{setting} (landed {landed}): timestamp {error:+.1f} units "
                                f"({error / (64 * cfg.period):+.2f} symbols) from the arrival")
        elif kind in counts:
            counts[kind] += 1
        else:
            failures.append(f"{setting}: the receive ends with {kind}")
    by_length = {length: sum(1 for result in results if result[0] == length) for length in CODES}
    print(f"\n{snr_name} per symbol ({10.0 * np.log10(SNRS[snr_name]):.2f} dB), {len(results)} receives "
          f"({', '.join(f'{count} at L = {length}' for length, count in by_length.items())}): committed right "
          f"{counts['right']}, refused {counts['refused']}, timeout {counts['timeout']} ({unseeded} without a "
          f"seeded restart), wrong {counts['wrong']}")
    assert not failures, "\n".join(failures[:40])
