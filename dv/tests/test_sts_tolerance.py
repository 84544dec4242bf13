from __future__ import annotations

import os
from dataclasses import dataclass

import numpy as np
import pytest

from model import channel, sts, tx
from model.receive import ReceiveChain, RxConfig, msequence, search_receptions
from model.rxin import PortStream
from test_sts import model_air, receive_frame_of

CODE = msequence(7)
PATTERN = (1, -1, 1, 1, -1, -1, 1, -1)
KEY = 0x2B7E_1516_28AE_D2A6_ABF7_1588_09CF_4F3C
COUNTER = 0x40
PLAYER_TIME = 0x10_0000
SETTLE_CYCLES = 8
BATCH = 50
BASE_DELAY = 1000.0
ADC_RMS = 4.0

# ranging target: accumulated peak-to-noise, later path and clock offsets
PEAK_TO_NOISE_DB = 30.0
LATER_DELAY_NS = 4.0
LATER_POWER_DB = 10.0
OFFSETS_PPM = (0.0, 40.0, -40.0)
BLOCKS = (1, 64)

CONFIG = RxConfig(code=CODE, preamble=64, pattern=PATTERN, match_min=len(PATTERN), acc_symbols=32, lock_symbols=4,
                  peak_tap=40, noise_mult=0x30, peak_frac=0x40, noise_log2=6, sb_window=32, chan_window=8,
                  gain_init=12, dll_prop_shift=2, dll_rate_shift=0, carrier_shift=4)
SNR_DB = PEAK_TO_NOISE_DB - 10.0 * np.log10(CONFIG.acc_symbols * len(CODE))
PN_FLOOR = 0x0100

# early ghost on the sequence only, as strong as the genuine sequence
GHOST_AMPLITUDE = 1.0
GHOST_ADVANCES_NS = (2, 3, 4, 6, 8, 12)

SEED = 4040

# acquisition ends within about 12 symbols of the receive start
SEARCH_CYCLES = 8192
SEARCH_MARGIN = 2048


@dataclass
class Sample:
    """One frame: d0, d1 and the peak and noise of the sequence CIR, or None where the frame has no result."""

    preamble: int | None
    sequence: int | None
    peak_mag: int = 0
    noise: int = 0

    @property
    def diff(self) -> int | None:
        if self.preamble is None or self.sequence is None:
            return None
        return self.sequence - self.preamble

    def flagged(self, tolerance: int) -> bool:
        check = sts.StsConfig(1, tolerance, PN_FLOOR)
        return not sts.consistent(check, self.preamble, self.sequence, self.peak_mag, self.noise)


def link_of(rng, ppm: float, noisy: bool) -> channel.Channel:
    paths = channel.two_path(float(rng.uniform(0.0, LATER_DELAY_NS)), float(rng.uniform(0.0, LATER_POWER_DB)),
                             float(rng.uniform(0.0, 2.0 * np.pi)))
    return channel.Channel(paths=paths, delay=BASE_DELAY + float(rng.uniform(0.0, 64.0 * CONFIG.period)),
                           antenna_delays=(0.0,), antenna_phases=(0.0,), clock_offset_ppm=ppm,
                           carrier_phase=float(rng.uniform(0.0, 2.0 * np.pi)), snr_db=SNR_DB if noisy else None,
                           snr_mode="peak", adc_rms=ADC_RMS, seed=int(rng.integers(1 << 31)))


def point_seed(blocks: int, ppm: float, noisy: bool, ghost_ns: float = 0.0) -> int:
    ghost = GHOST_ADVANCES_NS.index(ghost_ns) + 1 if ghost_ns else 0
    return SEED + 1000 * BLOCKS.index(blocks) + 100 * OFFSETS_PPM.index(ppm) + 10 * int(noisy) + ghost


def search_prefix(streams, start: int) -> list:
    """Batched acquisition on the first SEARCH_CYCLES of every stream.

    A detection at least SEARCH_MARGIN cycles before the end of the prefix is the one that the whole stream
    gives, because nothing before it depends on later samples. A later one or none is left to the chain's own
    search (None).
    """
    prefix = [PortStream(ports.tb[:SEARCH_CYCLES], ports.adc_i[:SEARCH_CYCLES], ports.adc_q[:SEARCH_CYCLES],
                         ports.adc_valid[:SEARCH_CYCLES], ports.tb_sync[:SEARCH_CYCLES]) for ports in streams]
    detections = search_receptions(CONFIG, prefix, start, SETTLE_CYCLES)
    return [detection if detection is not None and detection.cycle < SEARCH_CYCLES - SEARCH_MARGIN else None
            for detection in detections]


def measure(seed: int, blocks: int, ppm: float, noisy: bool, frames: int, ghost_ns: float = 0.0,
            first_batch: int = 0) -> list[Sample]:
    """d0 and d1 of `frames` model frames with K = blocks from batch first_batch on, each frame on its own random
    two-path channel."""
    sts_cfg = sts.StsConfig(blocks, 0, PN_FLOOR)
    config = tx.TxConfig(code=CODE, preamble_symbols=CONFIG.preamble, pattern=PATTERN, sts=sts_cfg, key=KEY,
                         counter=COUNTER)
    ghost = (int(round(64 * ghost_ns)), GHOST_AMPLITUDE) if ghost_ns else None
    air = model_air(config, 0, ghost)
    samples = []
    for first in range(0, frames, BATCH):
        # every batch draws from its own stream, so that a longer run repeats the frames of a shorter one
        rng = np.random.default_rng((seed, first_batch + first // BATCH))
        batch = [receive_frame_of(CONFIG, air, link_of(rng, ppm, noisy), PLAYER_TIME)
                 for _ in range(min(BATCH, frames - first))]
        detections = search_prefix([frame.ports[0] for frame in batch], batch[0].start)
        for frame, detection in zip(batch, detections):
            outcome = ReceiveChain().run(CONFIG, frame.ports[0], frame.start, settle_cycles=SETTLE_CYCLES,
                                         detection=detection, sts_cfg=sts_cfg, key=KEY, counter=COUNTER)
            sequence = outcome.units.get("sts")
            if not outcome.committed or sequence is None or sequence.result_cycle is None:
                samples.append(Sample(None, None))
                continue
            samples.append(Sample(outcome.units["fpd"].fp_offset, sequence.fp_offset, sequence.peak_mag,
                                  sequence.noise))
    return samples


def histogram(samples: list[Sample]) -> dict[int, int]:
    counts: dict[int, int] = {}
    for sample in samples:
        if sample.diff is not None:
            counts[sample.diff] = counts.get(sample.diff, 0) + 1
    return dict(sorted(counts.items()))


def quantile(samples: list[Sample], fraction: float) -> int:
    """Smallest tolerance that holds |diff| of at least `fraction` of the frames with a result."""
    values = np.sort([abs(sample.diff) for sample in samples if sample.diff is not None])
    return int(values[int(np.ceil(fraction * values.size)) - 1])


def describe(samples: list[Sample]) -> str:
    missing = sum(1 for sample in samples if sample.diff is None)
    return (f"{len(samples) - missing} of {len(samples)} with a result, 99.9 % point of |diff| "
            f"{quantile(samples, 0.999)}, diff histogram {histogram(samples)}")


def flagged(samples: list[Sample], tolerance: int) -> int:
    return sum(1 for sample in samples if sample.diff is not None and sample.flagged(tolerance))


# frames of the full count, the 99.9 % point of |diff| and the frames that end without a timestamp or a sequence
# result, by K, clock offset and noise
DIFF_POINTS = {
    (64, 40.0, True): (1000, 4, 1), (64, -40.0, True): (1000, 3, 4), (64, 0.0, True): (1000, 3, 0),
    (1, 40.0, True): (1000, 21, 1), (1, -40.0, True): (1000, 24, 2), (1, 0.0, True): (1000, 21, 0),
    (64, 40.0, False): (1000, 3, 0), (64, -40.0, False): (1000, 2, 0), (64, 0.0, False): (1000, 2, 0),
    (1, 40.0, False): (1000, 3, 0), (1, -40.0, False): (1000, 3, 0), (1, 0.0, False): (1000, 3, 0),
}

# the tolerance for firmware at the ranging target's SNR, and the frames of 100 with an early ghost on the
# sequence that it still flags, by K and ghost advance in ns, at +40 ppm
TOLERANCE = {64: 4, 1: 32}
GHOST_FRAMES = 100
GHOST_FLAGGED = {
    (64, 2): 0, (64, 3): 0, (64, 4): 15, (64, 6): 100, (64, 8): 100, (64, 12): 100,
    (1, 2): 0, (1, 3): 0, (1, 4): 0, (1, 6): 0, (1, 8): 0, (1, 12): 0,
}

# make test runs the first frames of three points of the full count
FULL = os.environ.get("ITC_TOLERANCE_FULL") == "1"
QUICK_FRAMES = 32
DIFF_CASES = list(DIFF_POINTS) if FULL else [(64, 40.0, True), (1, 40.0, False)]
GHOST_CASES = list(GHOST_FLAGGED) if FULL else [(64, 8)]


@pytest.mark.parametrize("blocks, ppm, noisy", DIFF_CASES)
def test_consistent_frame_diff(blocks, ppm, noisy):
    """Model only: |diff| on frames without a ghost stays within the figure stated for its point."""
    frames, stated, lost = DIFF_POINTS[(blocks, ppm, noisy)]
    frames = frames if FULL else QUICK_FRAMES
    samples = measure(point_seed(blocks, ppm, noisy), blocks, ppm, noisy, frames)
    print(f"\nK = {blocks}, {ppm:+.0f} ppm, {'ranging SNR' if noisy else 'noiseless'}: {describe(samples)}")
    missing = sum(1 for sample in samples if sample.diff is None)
    point = quantile(samples, 0.999)
    if FULL:
        assert (point, missing) == (stated, lost), (
            f"|diff| point {point} and {missing} frames without a result, stated {stated} and {lost}")
    else:
        assert point <= stated, f"|diff| reaches {point} in {frames} frames, above the stated {stated}"
        assert missing <= lost, f"{missing} of {frames} frames without a sequence result"


@pytest.mark.parametrize("blocks, advance", GHOST_CASES)
def test_early_ghost_flagged(blocks, advance):
    """Model only: frames with an early ghost on the sequence alone that the tolerance for firmware flags."""
    frames = GHOST_FRAMES if FULL else QUICK_FRAMES
    samples = measure(point_seed(blocks, 40.0, True, advance), blocks, 40.0, True, frames, advance)
    count = flagged(samples, TOLERANCE[blocks])
    print(f"\nK = {blocks}, ghost {advance} ns ahead, tolerance {TOLERANCE[blocks]}: {count} of {frames} flagged, "
          f"{describe(samples)}")
    if FULL:
        assert count == GHOST_FLAGGED[(blocks, advance)], (
            f"{count} of {frames} flagged, stated {GHOST_FLAGGED[(blocks, advance)]}")
    else:
        assert count == frames, f"only {count} of {frames} ghost frames flagged"
