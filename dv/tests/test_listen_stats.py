"""Listen statistics on the bit-exact model against eqs. 11 and 15 of Crepaldi et al.,
"A 1-bit Synchronization Algorithm for a Reduced Complexity Energy Detection UWB Receiver"."""

import math

import numpy as np
import pytest
from scipy import stats

from model import de_gen, listen
from model.itc_model import ItcTop

TS_NS = 200
TSTEP_NS = 5
TW_NS = 80
SWEEPS = 2000
PROCESSING_GAINS = (8, 12)
X_VALUES = (0.5, 1.0, 1.5, 2.0, 2.5)
SIGNIFICANCE = 0.01
RATE_TOLERANCE = 0.03
SEED = 4021
MIN_EXPECTED = 5.0


def pooled_bins(observed, expected):
    """Merge tail bins until every expected count is at least MIN_EXPECTED."""
    observed = list(map(float, observed))
    expected = list(map(float, expected))
    merged_observed, merged_expected = [], []
    carry_observed = carry_expected = 0.0
    for count, mean in zip(observed, expected):
        carry_observed += count
        carry_expected += mean
        if carry_expected >= MIN_EXPECTED:
            merged_observed.append(carry_observed)
            merged_expected.append(carry_expected)
            carry_observed = carry_expected = 0.0
    if carry_expected or carry_observed:
        if merged_expected:
            merged_observed[-1] += carry_observed
            merged_expected[-1] += carry_expected
        else:
            merged_observed.append(carry_observed)
            merged_expected.append(carry_expected)
    return np.array(merged_observed), np.array(merged_expected)


def chi_square(counts, probabilities, samples):
    observed, expected = pooled_bins(counts, np.asarray(probabilities) * samples)
    statistic = float(np.sum((observed - expected) ** 2 / expected))
    return statistic, observed.size - 1


def run_sweeps(pg, x, seed):
    cfg = listen.LedConfig(TS_NS, TSTEP_NS, TW_NS, pg, de_delay_ns=5, dump_ns=2, reset_ns=2, sb_window=6)
    top = ItcTop()
    top.write_listen_config(cfg)
    rng = np.random.default_rng(seed)
    arrivals = rng.uniform(0.0, TS_NS, SWEEPS)
    lock_counts = np.zeros(pg + 1, dtype=np.int64)
    opposite_counts = np.zeros(pg + 1, dtype=np.int64)
    noise_counts = np.zeros(pg + 1, dtype=np.int64)
    detections = 0
    for sweep, arrival in enumerate(arrivals):
        generator = de_gen.ImpulseDeGenerator(TS_NS, TSTEP_NS, TW_NS, pg, x, float(arrival),
                                              seed=seed * 100_003 + sweep)
        outcome = top.listen(generator.sweep())
        assert outcome.accepted, "the target configuration was refused"
        result = outcome.result
        ade = result.ade
        assert result.max_value == ade.max() and ade[result.max_index] == ade.max()
        lock_counts[ade[generator.lock]] += 1
        opposite_counts[ade[generator.opposite]] += 1
        others = np.delete(ade, [generator.lock, generator.opposite])
        noise_counts += np.bincount(others, minlength=pg + 1)
        # eq. 15 counts the sweeps where the lock position alone reaches PG
        if result.max_value == pg and result.max_index == generator.lock and np.count_nonzero(ade == pg) == 1:
            detections += 1
    return cfg, lock_counts, opposite_counts, noise_counts, detections


@pytest.mark.parametrize("pg", PROCESSING_GAINS)
@pytest.mark.parametrize("x", X_VALUES)
def test_ade_histograms_and_detection_rate(pg, x):
    seed = SEED + 97 * pg + int(round(10 * x))
    cfg, lock_counts, opposite_counts, noise_counts, detections = run_sweeps(pg, x, seed)
    positions = cfg.positions

    statistic = 0.0
    freedom = 0
    for counts, bit_x, samples in ((lock_counts, x, SWEEPS), (opposite_counts, -x, SWEEPS),
                                   (noise_counts, 0.0, SWEEPS * (positions - 2))):
        part, part_freedom = chi_square(counts, de_gen.ade_pmf(pg, bit_x), samples)
        statistic += part
        freedom += part_freedom
    p_value = float(stats.chi2.sf(statistic, freedom)) if freedom else 1.0

    rate = detections / SWEEPS
    predicted = de_gen.max_detection_probability(pg, x, positions)
    print(f"PG {pg} x {x}: chi-square {statistic:.1f} on {freedom} dof, p = {p_value:.3f}; "
          f"max detection {rate:.4f} against eq. 15 {predicted:.4f} (difference {rate - predicted:+.4f})")

    assert p_value >= SIGNIFICANCE, f"ADE histograms fail the 1% chi-square test (p = {p_value:.4f})"
    assert abs(rate - predicted) <= RATE_TOLERANCE, f"max-detection rate {rate:.4f}, eq. 15 gives {predicted:.4f}"


def test_oracle_forms_agree():
    for pg in (1, 8, 12, 63):
        for x in (-2.5, 0.0, 0.5, 2.5):
            assert np.allclose(de_gen.ade_pmf(pg, x), de_gen.ade_pmf_by_coefficient(pg, x), atol=1e-12)
            assert math.isclose(de_gen.ade_pmf(pg, x).sum(), 1.0, rel_tol=1e-12)

    # eq. 15 is eq. 14 with the two impulse positions and N - 2 positions at one half
    for pg in PROCESSING_GAINS:
        for x in X_VALUES:
            positions = listen.LedConfig(TS_NS, TSTEP_NS, TW_NS, pg).positions
            bits = [float(de_gen.bit_probability(x)), float(de_gen.bit_probability(-x))] + [0.5] * (positions - 2)
            assert math.isclose(de_gen.detection_probability(pg, bits),
                                de_gen.max_detection_probability(pg, x, positions), rel_tol=1e-12)


def test_impulse_gives_two_energy_steps():
    for arrival in np.linspace(0.0, TS_NS, 401, endpoint=False):
        steps = de_gen.impulse_energy_steps(TS_NS, TSTEP_NS, TW_NS, float(arrival))
        assert np.count_nonzero(steps) == 2
        assert steps.sum() == 0
        lock = de_gen.lock_index(TS_NS, TSTEP_NS, TW_NS, float(arrival))
        # the lock position integrates the impulse in int_minus only
        assert (arrival - (lock * TSTEP_NS + TW_NS)) % TS_NS < TSTEP_NS


def test_generator_bit_rates():
    generator = de_gen.ImpulseDeGenerator(TS_NS, TSTEP_NS, TW_NS, 8, 1.0, 42.0, seed=SEED)
    bits = generator.sweeps(4000)
    by_position = np.zeros(generator.positions)
    for position in range(generator.positions):
        by_position[position] = bits[:, generator.order == position].mean()
    samples = 4000 * 8
    for position, expected in ((generator.lock, de_gen.bit_probability(1.0)),
                               (generator.opposite, de_gen.bit_probability(-1.0))):
        spread = 5.0 * math.sqrt(expected * (1 - expected) / samples)
        assert abs(by_position[position] - expected) < spread
    noise = np.delete(by_position, [generator.lock, generator.opposite])
    assert abs(noise.mean() - 0.5) < 5.0 * math.sqrt(0.25 / (samples * noise.size))


def test_searchback_forms_agree():
    rng = np.random.default_rng(SEED)
    for _ in range(3000):
        ade = rng.integers(0, 9, size=int(rng.integers(1, 80)))
        value, index = listen.maximum(ade)
        assert value == ade.max() and index == int(np.flatnonzero(ade == value)[0])
        window = int(rng.integers(0, 12))
        assert listen.searchback(ade, index, window) == listen.searchback_streaming(ade, index, window)


def test_searchback_cases():
    ade = np.array([7, 0, 0, 0, 6, 7, 8, 2, 8])
    assert listen.maximum(ade) == (8, 6)
    assert listen.searchback(ade, 6, 0) == 6
    assert listen.searchback(ade, 6, 1) == 5
    assert listen.searchback(ade, 6, 4) == 5
    assert listen.searchback(ade, 6, 5) == 0
    # clamped at position 0
    assert listen.searchback(np.array([0, 5, 5]), 1, 10) == 1
    assert listen.searchback(np.array([4, 0, 5]), 2, 10) == 0
    # every position is above when the maximum is 0
    assert listen.searchback(np.zeros(5, dtype=int), 0, 2) == 0
