import numpy as np
import pytest

from model import channel
from model.acq import ItcAcq
from model.receive import RxConfig, msequence, search_batch
from model.rxin import ItcRxin, PortStream
from model.timebase import LANES, TIME_MASK
from model.trk import ItcTrk
from test_rx_acq_target import NOISE_RMS, acq_settings, single_correlation_snr

PREAMBLES = 500
SUCCESS_MIN = 0.99
SYMBOLS_MAX = 8
NOISE_LAGS = 10_000_000
NOISE_RUNS = 100
FALSE_ALARMS_MAX = 10
LEAD_SYMBOLS = 24
PREAMBLE_SYMBOLS = 12
PEAK_TOLERANCE = 2
BATCH = 100
SEED = 5140

# the longest and the shortest code, and two short codes with two dwell symbols
CODES = {127: msequence(7), 8: (1, 0, 0, 1, -1, 0, 0, 1), 16: msequence(4) + (0,), 9: msequence(3) + (0, 0)}
OPENINGS = ("before", "first")

# figures that miss the target, as measured on the model
EXPECTED_FAILURES: dict[tuple[int, str], str] = {}


def model_stream(config, i_samples, q_samples, first_time):
    ports = PortStream.uniform(first_time, i_samples, q_samples)
    front = ItcRxin().run(config, ports, 1, ports.cycles + 1)
    return ItcAcq().stream(config, ItcTrk().stream(front), 0)


def correlator_noise_variance(code) -> float:
    """Noise variance per component at the correlator input scale (2 units per ADC step)."""
    return float(np.sum(np.abs(code))) * 4.0 * (NOISE_RMS ** 2 + 1.0 / 12.0)


def preamble_reception(rng, zeta, config, opening):
    """One preamble scaled so the best lag of a symbol has output SNR zeta.

    With opening "before" the receive runs LEAD_SYMBOLS of noise first. With "first" the first
    path of chip 0 arrives within the first sample period of the receive.
    """
    code = np.asarray(config.code)
    period = config.period
    lead = LEAD_SYMBOLS if opening == "before" else 0
    chips = np.tile(code, PREAMBLE_SYMBOLS)
    cycles = ((lead + PREAMBLE_SYMBOLS + 2) * period) // LANES
    start = int(rng.integers(0, 1 << 40)) & ~63
    if opening == "before":
        first = start + 64 * (lead * period + int(rng.integers(0, period))) + int(rng.integers(0, 64))
    else:
        first = start + int(rng.integers(0, 64))
    times = first + 512 * np.arange(chips.size)
    phase = np.exp(1j * rng.uniform(0.0, 2.0 * np.pi))
    adc_gain = NOISE_RMS * np.sqrt(2.0)

    clean = channel.Channel(paths=channel.single_path(phase), antenna_delays=(0.0,), antenna_phases=(0.0,),
                            noise_variance=0.0, adc_gain=adc_gain).generate(chips, times, start, cycles)
    samples = 2.0 * adc_gain * clean.clean[0]
    lags = samples.size - 8 * (len(code) - 1)
    correlation = np.zeros(lags, dtype=complex)
    for k, chip in enumerate(code):
        correlation += chip * samples[8 * k:8 * k + lags]
    gain = np.sqrt(zeta * correlator_noise_variance(code)) / np.max(np.abs(correlation))

    noisy = channel.Channel(paths=channel.single_path(gain * phase), antenna_delays=(0.0,), antenna_phases=(0.0,),
                            noise_variance=1.0, adc_gain=adc_gain,
                            seed=int(rng.integers(1 << 31))).generate(chips, times, start, cycles)
    return noisy, start, clean.arrival_time(first)


def score(detection, arrival, period) -> tuple[bool, int | None]:
    """Success when the verified lag is within PEAK_TOLERANCE samples of the peak lag of one of the
    first SYMBOLS_MAX preamble symbols. Returns (success, symbols used)."""
    if detection is None:
        return False, None
    relative = ((detection.peak_time - arrival + (1 << 39)) % (1 << 40)) - (1 << 39)
    symbol = int(np.round(relative / (64 * period)))
    offset = relative - symbol * 64 * period
    used = symbol + 1
    return (abs(offset) <= 64 * PEAK_TOLERANCE and 1 <= used <= SYMBOLS_MAX), used


def false_alarms(config, rng) -> tuple[int, int]:
    """(false alarms, armed lags) on noise alone."""
    period = config.period
    lags_per_run = NOISE_LAGS // NOISE_RUNS
    warmup_lags = config.warmup * period + 64 * LANES
    cycles = (lags_per_run + warmup_lags + 3 * period) // LANES
    alarms = 0
    tested = 0
    for first in range(0, NOISE_RUNS, BATCH):
        streams = []
        for _ in range(min(BATCH, NOISE_RUNS - first)):
            shape = (cycles, LANES)
            i_samples = np.clip(np.round(rng.normal(0.0, NOISE_RMS, shape)), -32, 31).astype(np.int64)
            q_samples = np.clip(np.round(rng.normal(0.0, NOISE_RMS, shape)), -32, 31).astype(np.int64)
            streams.append(model_stream(config, i_samples, q_samples, int(rng.integers(0, 1 << 40)) & TIME_MASK))
        for stream, detection in zip(streams, search_batch(config, streams)):
            armed = int(np.count_nonzero(stream.valid)) * LANES - warmup_lags
            if detection is not None:
                alarms += 1
                armed = min(armed, int(((detection.peak_time - stream.tag[0]) & TIME_MASK) // 64))
            tested += armed
    return alarms, tested


def cases():
    for length in CODES:
        for opening in OPENINGS:
            marks = []
            if (length, opening) in EXPECTED_FAILURES:
                marks.append(pytest.mark.xfail(reason=EXPECTED_FAILURES[(length, opening)], strict=True))
            yield pytest.param(length, opening, marks=marks, id=f"L{length}-{opening}")


@pytest.mark.parametrize("length, opening", list(cases()))
def test_acquisition_opening(length, opening):
    config = RxConfig(code=CODES[length], peak_tap=0, **acq_settings(length))
    zeta = single_correlation_snr()
    rng = np.random.default_rng(SEED + length + (1 if opening == "first" else 0))

    outcomes = []
    for first in range(0, PREAMBLES, BATCH):
        streams, arrivals = [], []
        for _ in range(min(BATCH, PREAMBLES - first)):
            reception, start, arrival = preamble_reception(rng, zeta, config, opening)
            streams.append(model_stream(config, reception.i[0], reception.q[0], start))
            arrivals.append(arrival)
        for detection, arrival in zip(search_batch(config, streams), arrivals):
            outcomes.append(score(detection, arrival, config.period))
    successes = sum(1 for success, _ in outcomes if success)
    used = [symbols for _, symbols in outcomes if symbols is not None]
    histogram = {int(k): int(n) for k, n in zip(*np.unique(used, return_counts=True))}
    missed = sum(1 for _, symbols in outcomes if symbols is None)

    print(f"\nL {length}, receiver opened {'before the preamble' if opening == 'before' else 'at the first symbol'}: "
          f"{successes}/{PREAMBLES} acquired within {SYMBOLS_MAX} symbols "
          f"({100.0 * successes / PREAMBLES:.1f} %), symbols used {histogram}, no detection {missed}")
    assert successes >= SUCCESS_MIN * PREAMBLES, (
        f"L {length} opened {opening}: {successes}/{PREAMBLES} acquired within {SYMBOLS_MAX} symbols")


@pytest.mark.parametrize("length", list(CODES))
def test_false_alarms(length):
    config = RxConfig(code=CODES[length], peak_tap=0, **acq_settings(length))
    alarms, tested = false_alarms(config, np.random.default_rng(SEED + 7 * length))
    print(f"\nL {length}: {alarms} false alarms in {tested} noise-only lags")
    assert tested >= NOISE_LAGS, f"only {tested} noise lags tested"
    assert alarms <= FALSE_ALARMS_MAX, f"L {length}: {alarms} false alarms in {tested} lags"
