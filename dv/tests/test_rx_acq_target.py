import numpy as np
from scipy.stats import norm

from model import channel
from model.acq import ItcAcq
from model.receive import RxConfig, msequence, search_batch
from model.rxin import ItcRxin, PortStream
from model.timebase import LANES, TIME_MASK
from model.trk import ItcTrk

PFA = 1e-6
PD = 0.8
PREAMBLES = 500
SUCCESS_MIN = 0.99
SYMBOLS_MAX = 8
NOISE_LAGS = 10_000_000
NOISE_RUNS = 100
FALSE_ALARMS_MAX = 10
LEAD_SYMBOLS = 24
PREAMBLE_SYMBOLS = 10
PEAK_TOLERANCE = 2
NOISE_RMS = 8.0
BATCH = 100
SEED = 5130


def acq_settings(length: int) -> dict:
    """Register settings of a code length, one for every opening of the receiver."""
    return {"kappa": 0xC0, "rho_shift": 2, "lambda_": 0x0C, "warmup": 2, "dwell": 1 if length <= 8 else 2}


CODE = msequence(7)
CONFIG = RxConfig(code=CODE, peak_tap=0, **acq_settings(len(CODE)))
PERIOD = CONFIG.period


# eq. 5.13 of "Synchronization for Impulse Radio UWB System"
def single_correlation_snr() -> float:
    """Output SNR zeta of eq. 5.13 for Pd at Pfa: Pd = Q(Q^-1(Pfa) - sqrt(zeta))."""
    return float((norm.isf(PFA) - norm.isf(PD)) ** 2)


def model_stream(i_samples, q_samples, first_time):
    """acq_unit_stream of one receive over the given ADC rows, started in the second row."""
    ports = PortStream.uniform(first_time, i_samples, q_samples)
    cycles = ports.cycles
    front = ItcRxin().run(CONFIG, ports, 1, cycles + 1)
    trk = ItcTrk().stream(front)
    return ItcAcq().stream(CONFIG, trk, 0)


def correlator_noise_variance() -> float:
    """Noise variance per component at the correlator input scale (2 units per ADC step)."""
    quantized = NOISE_RMS ** 2 + 1.0 / 12.0
    return float(np.sum(np.abs(CODE))) * 4.0 * quantized


def preamble_reception(rng, zeta):
    """One preamble after a noise lead, scaled so the best lag of a symbol has output SNR zeta."""
    chips = np.tile(np.asarray(CODE), PREAMBLE_SYMBOLS)
    cycles = ((LEAD_SYMBOLS + PREAMBLE_SYMBOLS + 2) * PERIOD) // LANES
    start = int(rng.integers(0, 1 << 40)) & ~63
    first = start + 64 * (LEAD_SYMBOLS * PERIOD + int(rng.integers(0, PERIOD))) + int(rng.integers(0, 64))
    times = first + 512 * np.arange(chips.size)
    phase = np.exp(1j * rng.uniform(0.0, 2.0 * np.pi))
    adc_gain = NOISE_RMS * np.sqrt(2.0)

    clean = channel.Channel(paths=channel.single_path(phase), antenna_delays=(0.0,), antenna_phases=(0.0,),
                            noise_variance=0.0, adc_gain=adc_gain).generate(chips, times, start, cycles)
    samples = 2.0 * adc_gain * clean.clean[0]
    lags = samples.size - 8 * (len(CODE) - 1)
    correlation = np.zeros(lags, dtype=complex)
    for k, chip in enumerate(CODE):
        correlation += chip * samples[8 * k:8 * k + lags]
    gain = np.sqrt(zeta * correlator_noise_variance()) / np.max(np.abs(correlation))

    noisy = channel.Channel(paths=channel.single_path(gain * phase), antenna_delays=(0.0,), antenna_phases=(0.0,),
                            noise_variance=1.0, adc_gain=adc_gain,
                            seed=int(rng.integers(1 << 31))).generate(chips, times, start, cycles)
    return noisy, start, clean.arrival_time(first)


def score(detection, arrival) -> tuple[bool, int | None]:
    """Success when the verified lag is within PEAK_TOLERANCE samples of the true peak lag of one of
    the first SYMBOLS_MAX preamble symbols. Returns (success, symbols used)."""
    if detection is None:
        return False, None
    relative = ((detection.peak_time - arrival + (1 << 39)) % (1 << 40)) - (1 << 39)
    symbol = int(np.round(relative / (64 * PERIOD)))
    offset = relative - symbol * 64 * PERIOD
    used = symbol + 1
    return (abs(offset) <= 64 * PEAK_TOLERANCE and 1 <= used <= SYMBOLS_MAX), used


def test_zeta_from_eq_5_13():
    zeta = single_correlation_snr()
    assert 31.2 < zeta < 31.4, zeta
    # Pd back from the ROC
    assert abs(norm.sf(norm.isf(PFA) - np.sqrt(zeta)) - PD) < 1e-9


def test_batch_search_matches_chain():
    """The batched search used below gives the chain's own detection."""
    from model.receive import ReceiveChain, port_stream_from_reception

    rng = np.random.default_rng(SEED + 1)
    reception, start, _ = preamble_reception(rng, single_correlation_snr())
    streams = [model_stream(reception.i[0], reception.q[0], start)]
    batch = search_batch(CONFIG, streams)[0]
    chain = ReceiveChain()
    outcome = chain.run(CONFIG, port_stream_from_reception(reception, 0), start=1)
    single = outcome.units["detection"]
    assert batch is not None and single is not None
    offset = ReceiveChain.acq_offset(CONFIG, 1)
    assert batch.peak_time == single.peak_time
    assert batch.cycle + offset == single.cycle


def test_acquisition_target():
    zeta = single_correlation_snr()
    rng = np.random.default_rng(SEED)

    # preambles
    outcomes = []
    for first in range(0, PREAMBLES, BATCH):
        streams, arrivals = [], []
        for _ in range(min(BATCH, PREAMBLES - first)):
            reception, start, arrival = preamble_reception(rng, zeta)
            streams.append(model_stream(reception.i[0], reception.q[0], start))
            arrivals.append(arrival)
        for detection, arrival in zip(search_batch(CONFIG, streams), arrivals):
            outcomes.append(score(detection, arrival))
    successes = sum(1 for success, _ in outcomes if success)
    used = [symbols for success, symbols in outcomes if success]

    # noise only
    lags_per_run = NOISE_LAGS // NOISE_RUNS
    warmup_lags = CONFIG.warmup * PERIOD + 64 * LANES
    cycles = (lags_per_run + warmup_lags + 3 * PERIOD) // LANES
    false_alarms = 0
    tested = 0
    for first in range(0, NOISE_RUNS, BATCH):
        streams = []
        for _ in range(min(BATCH, NOISE_RUNS - first)):
            shape = (cycles, LANES)
            i_samples = np.clip(np.round(rng.normal(0.0, NOISE_RMS, shape)), -32, 31).astype(np.int64)
            q_samples = np.clip(np.round(rng.normal(0.0, NOISE_RMS, shape)), -32, 31).astype(np.int64)
            streams.append(model_stream(i_samples, q_samples, int(rng.integers(0, 1 << 40)) & TIME_MASK))
        for stream, detection in zip(streams, search_batch(CONFIG, streams)):
            armed_lags = int(np.count_nonzero(stream.valid)) * LANES - warmup_lags
            if detection is not None:
                false_alarms += 1
                armed_lags = min(armed_lags, int(((detection.peak_time - stream.tag[0]) & TIME_MASK) // 64))
            tested += armed_lags

    print(f"\nacquisition target: zeta {zeta:.2f} ({10 * np.log10(zeta):.2f} dB), code length {len(CODE)}, "
          f"kappa 0x{CONFIG.kappa:02X}, r {CONFIG.rho_shift}, lambda 0x{CONFIG.lambda_:02X}, "
          f"warm-up {CONFIG.warmup}, dwell {CONFIG.dwell}")
    print(f"acquired within {SYMBOLS_MAX} symbols: {successes}/{PREAMBLES}, symbols used "
          f"{ {int(k): int(n) for k, n in zip(*np.unique(used, return_counts=True))} }")
    print(f"false alarms: {false_alarms} in {tested} noise-only lags")

    assert tested >= NOISE_LAGS, f"only {tested} noise lags tested"
    assert successes >= SUCCESS_MIN * PREAMBLES, f"{successes}/{PREAMBLES} acquired within {SYMBOLS_MAX} symbols"
    assert false_alarms <= FALSE_ALARMS_MAX, f"{false_alarms} false alarms in {tested} lags"
