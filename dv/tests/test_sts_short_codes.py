from __future__ import annotations

import os

import numpy as np
import pytest
from scipy.stats import binom

from model import sts, tx
from model.receive import ReceiveChain, RxConfig, msequence
from test_sts import link_of, model_air, receive_frame_of

PATTERN = (1, -1, 1, 1, -1, -1, 1, -1)
# periodic autocorrelation 14 at lag 0 and at most 1 elsewhere, which no binary code of 16 chips reaches
CODE_16 = (-1, -1, 1, 0, 1, -1, 1, -1, -1, 1, 1, -1, -1, -1, -1, 0)
PLAYER_TIME = 0x10_0000
FRAME_LIMIT = 1e-6
LAGS = 126
STEP = 0x10
FRACTION_CEILING = 0xF0
SEED = 5353


def quiet_code(length: int) -> tuple[int, ...]:
    """The m-sequence at L = 127, a ternary code at L = 16, else the binary code of a fixed draw with the lowest periodic sidelobes, so that
    the preamble first path stays on the path."""
    if length == 127:
        return tuple(msequence(7))
    if length == 16:
        return CODE_16
    rng = np.random.default_rng(length)
    best, best_level = None, length
    for _ in range(4000):
        code = rng.choice([-1, 1], size=length)
        level = max(abs(int(np.dot(code, np.roll(code, lag)))) for lag in range(1, length))
        if level < best_level:
            best, best_level = code, level
    return tuple(int(chip) for chip in best)


def rx_config(length: int) -> RxConfig:
    code = quiet_code(length)
    return RxConfig(code=code, preamble=40, pattern=PATTERN, match_min=len(PATTERN), acc_symbols=16, lock_symbols=4,
                    peak_tap=40, noise_mult=0x30, peak_frac=0x40, noise_log2=6, sb_window=32, chan_window=8,
                    agc_enable=False, gain_init=12, window_log2=6, dc_shift=0, nco_freq=0)


def sidelobe_probability(chips: int, fraction: int) -> float:
    """Chance per frame, over every lag and both signs, that a sum of `chips` terms of +-1 exceeds fraction/256
    of chips."""
    above = np.floor((chips + chips * fraction / 256) / 2)
    return LAGS * 2 * binom.sf(above, chips, 0.5)


def least_fraction(chips: int) -> int | None:
    for fraction in range(STEP, FRACTION_CEILING + 1, STEP):
        if sidelobe_probability(chips, fraction) <= FRAME_LIMIT:
            return fraction
    return None


def test_floor_table():
    """Every K·L meets the frame bound at its floor, every step of 1/16 starts at the least K·L at which it does, and
    no K·L below the least accepted one has a fraction up to 0xF0 that does."""
    for chips in range(sts.BLOCK_CHIPS_MIN, sts.BLOCKS_MAX * 127 + 1):
        floor = sts.fraction_floor(1, chips)
        assert sidelobe_probability(chips, floor) <= FRAME_LIMIT, f"K·L {chips} at {floor:#x}"
    fractions = [fraction for _, fraction in sts.FRACTION_FLOORS]
    assert sorted(fractions) == list(range(fractions[0], FRACTION_CEILING + 1, STEP))
    for least, fraction in sts.FRACTION_FLOORS:
        assert sidelobe_probability(least - 1, fraction) > FRAME_LIMIT, f"{fraction:#x} from K·L {least}"
    assert least_fraction(sts.BLOCK_CHIPS_MIN - 1) is None


@pytest.mark.parametrize("blocks, length, refused", [(1, 27, True), (1, 28, False), (1, 16, True), (2, 16, False),
                                                     (1, 24, True), (2, 14, True), (65, 16, True), (64, 127, False)])
def test_sequence_refusal(blocks, length, refused):
    """Model only: a sequence of fewer block chips than the least accepted K·L is a configuration error."""
    assert bool(sts.receive_errors(sts.StsConfig(blocks, 3, 0x100), length)) == refused


def sweep_keys(blocks: int, length: int, keys: int) -> list[str]:
    cfg = rx_config(length)
    sts_cfg = sts.StsConfig(blocks, 3, 0x100)
    rng = np.random.default_rng((SEED, blocks, length))
    failures = []
    for _ in range(keys):
        key = int(rng.integers(1 << 62)) << 66 | int(rng.integers(1 << 62))
        counter = int(rng.integers(1 << 32))
        config = tx.TxConfig(code=cfg.code, preamble_symbols=cfg.preamble, pattern=PATTERN, sts=sts_cfg, key=key,
                             counter=counter)
        frame = receive_frame_of(cfg, model_air(config, 0), link_of(delay=1000.0 + rng.uniform(0, 64)),
                                 PLAYER_TIME)
        outcome = ReceiveChain().run(cfg, frame.ports[0], frame.start, sts_cfg=sts_cfg, key=key, counter=counter)
        sequence = outcome.units.get("sts")
        if not outcome.committed or sequence is None or sequence.result_cycle is None:
            failures.append(f"key {key:#x}: no sequence result")
        elif not sequence.consistent:
            failures.append(f"key {key:#x}: d0 {outcome.units['fpd'].fp_offset}, d1 {sequence.fp_offset}")
    return failures


# the least accepted K·L at the shortest codes, the steps of the floor, and L = 16, 32 and 127 at K = 1, 4 and 64
POINTS = [(2, 16), (1, 28), (2, 19), (1, 38), (1, 46), (1, 53), (1, 66), (1, 82), (1, 102), (1, 127), (4, 16),
          (4, 32), (4, 127), (64, 16), (64, 32), (64, 127)]
KEYS = int(os.environ.get("ITC_SHORT_CODE_KEYS", "6"))


@pytest.mark.parametrize("blocks, length", POINTS)
def test_noiseless_random_keys_flagged(blocks, length):
    """Model only: noiseless single-path frames with random keys keep the flag at tolerance 3."""
    assert not sts.receive_errors(sts.StsConfig(blocks, 3, 0x100), length)
    failures = sweep_keys(blocks, length, KEYS)
    assert not failures, "; ".join(failures)
