"""Comparator bits for the ideal impulse and the statistical oracle of the listen mode.

The equations are those of Crepaldi, Casu, Graziano and Zamboni, "A 1-bit
Synchronization Algorithm for a Reduced Complexity Energy Detection UWB
Receiver": eqs. 2 and 3 (the two integrations of a pair), eq. 10 (ADE),
eqs. 8, 9 and 11 (bit and count probabilities) and eqs. 14 and 15 (detection
probability of the maximum).
"""

from __future__ import annotations

import math

import numpy as np
from scipy import special


def sweep_length(ts_ns: int, tstep_ns: int) -> int:
    """Number of sweep positions N, every offset i*tstep below Ts."""
    return -(-ts_ns // tstep_ns)


def pass_order(positions: int, pass_index: int, pg: int) -> range:
    # the last pass always runs downward
    if (pg - 1 - pass_index) % 2 == 0:
        return range(positions - 1, -1, -1)
    return range(positions)


def pair_indices(positions: int, pg: int) -> np.ndarray:
    """Sweep position of every integration pair, in the order the pairs run."""
    return np.concatenate([np.fromiter(pass_order(positions, j, pg), dtype=np.int64, count=positions)
                           for j in range(pg)])


def _window_holds(start_ns: float, width_ns: float, time_ns: float, period_ns: float) -> bool:
    return (time_ns - start_ns) % period_ns < width_ns


def impulse_energy_steps(ts_ns: int, tstep_ns: int, tw_ns: int, arrival_ns: float, energy: float = 1.0):
    """E(i) = E0(i) - E1(i) of eqs. 2 and 3 for one impulse per PRI.

    arrival_ns is the impulse time within the PRI, measured from the sweep
    start. E0 integrates Tw from offset i*tstep, E1 the same PRI position
    shifted by tstep. For tstep < Tw < Ts - tstep exactly two positions are
    nonzero, +E where only E0 holds the impulse and -E where only E1 does.
    """
    positions = sweep_length(ts_ns, tstep_ns)
    steps = np.zeros(positions)
    for index in range(positions):
        offset = index * tstep_ns
        first = _window_holds(offset, tw_ns, arrival_ns, ts_ns)
        second = _window_holds(offset + tstep_ns, tw_ns, arrival_ns, ts_ns)
        steps[index] = energy * (int(first) - int(second))
    return steps


def lock_index(ts_ns: int, tstep_ns: int, tw_ns: int, arrival_ns: float) -> int:
    """Position at which only the second integration holds the impulse."""
    steps = impulse_energy_steps(ts_ns, tstep_ns, tw_ns, arrival_ns)
    negative = np.flatnonzero(steps < 0)
    if negative.size != 1:
        raise ValueError("the impulse does not give exactly one lock position")
    return int(negative[0])


# the comparator gives 1 when the second integration is the larger (section II-A)
# and this is the rule that fig. 4 and eq. 15 follow; eq. 9 as printed takes
# E(i) with the opposite sign, so the bit probability below is written with E1 - E0

def bit_probability(x):
    """P(DE = 1) at a position whose E1 - E0 equals x*sqrt(2)*sigma_N (eq. 9)."""
    return 0.5 * special.erfc(-np.asarray(x, dtype=float))


def ade_pmf(pg: int, x) -> np.ndarray:
    """P(ADE_i = K) for K = 0..PG (eq. 11)."""
    # scipy.stats takes seconds to import, and most test processes never call this
    from scipy import stats

    counts = np.arange(pg + 1)
    return stats.binom.pmf(counts, pg, bit_probability(x))


def ade_pmf_by_coefficient(pg: int, x) -> np.ndarray:
    """eq. 11 written out with the binomial coefficient, as a cross-check of ade_pmf."""
    p = float(bit_probability(x))
    return np.array([special.comb(pg, k, exact=True) * p ** k * (1.0 - p) ** (pg - k)
                     for k in range(pg + 1)])


def max_detection_probability(pg: int, x: float, positions: int) -> float:
    """eq. 15: the lock position counts PG and every other position stays below PG."""
    lock = (0.5 * special.erfc(-x)) ** pg
    opposite = 1.0 - (0.5 * special.erfc(x)) ** pg
    noise = (1.0 - 0.5 ** pg) ** (positions - 2)
    return float(lock * opposite * noise)


def detection_probability(pg: int, bit_probabilities) -> float:
    """eq. 14 for independent positions with given P(DE = 1), lock position first."""
    p = np.asarray(bit_probabilities, dtype=float)
    full = p ** pg
    return float(full[0] * np.prod(1.0 - full[1:]))


class ImpulseDeGenerator:
    """Comparator bits of a sweep for one impulse per PRI in Gaussian noise.

    The noise of a pair, N0 - N1, is drawn with sigma_N = 1, so the impulse
    energy is E = x*sqrt(2). Bits come out in the order the pairs run.
    """

    def __init__(self, ts_ns: int, tstep_ns: int, tw_ns: int, pg: int, x: float,
                 arrival_ns: float, seed: int):
        self.ts_ns = ts_ns
        self.tstep_ns = tstep_ns
        self.tw_ns = tw_ns
        self.pg = pg
        self.x = x
        self.arrival_ns = arrival_ns
        self.positions = sweep_length(ts_ns, tstep_ns)
        self.steps = impulse_energy_steps(ts_ns, tstep_ns, tw_ns, arrival_ns, energy=x * math.sqrt(2.0))
        nonzero = np.flatnonzero(self.steps)
        if nonzero.size != 2:
            raise ValueError("the ideal impulse must give exactly two nonzero energy steps")
        self.lock = int(np.flatnonzero(self.steps < 0)[0])
        self.opposite = int(np.flatnonzero(self.steps > 0)[0])
        self.order = pair_indices(self.positions, pg)
        self.rng = np.random.default_rng(seed)

    def sweep(self) -> np.ndarray:
        noise = self.rng.standard_normal(self.order.size)
        residual = self.steps[self.order] + noise
        return (residual < 0).astype(np.int64)

    def sweeps(self, count: int) -> np.ndarray:
        noise = self.rng.standard_normal((count, self.order.size))
        residual = self.steps[self.order][np.newaxis, :] + noise
        return (residual < 0).astype(np.int64)


def random_bits(pairs: int, seed: int, one_probability: float = 0.5) -> np.ndarray:
    rng = np.random.default_rng(seed)
    return (rng.random(pairs) < one_probability).astype(np.int64)
