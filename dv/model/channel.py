"""Channel generator for the ADC players.

The transmitted signal is a train of ternary chips, each a raised-cosine pulse
with symbol period 2 ns and roll-off 0.5 (500 MHz between the -6 dB points,
750 MHz occupied, inside the 1 GS/s complex sample rate). The pulse shape is
not stretched by the clock offset (40 ppm of 2 ns is below 0.1 fs).

Times are in timebase units of 1/64 ns. A chip sent at transmitter time t
arrives over path l at antenna a at receiver time

    t0 + (t - t0) / (1 + ppm 1e-6) + delay + excess_l + antenna_delay_a

where t0 is the first chip time, so the transmitter clock runs fast for a
positive offset. The transmitter carrier runs fast by the same ratio, which
rotates the baseband by 2 pi ppm 1e-6 f_c t, and every path carries the phase
-2 pi f_c (1 + ppm 1e-6) of its total delay.
"""

from __future__ import annotations

from dataclasses import dataclass, field

import numpy as np

UNITS_PER_NS = 64
SAMPLE_UNITS = 64
LANES = 3
CYCLE_UNITS = SAMPLE_UNITS * LANES
TIME_BITS = 40
TIME_MODULUS = 1 << TIME_BITS
CHIP_UNITS = 8 * UNITS_PER_NS
DEFAULT_CARRIER_HZ = 7.9872e9
SPEED_OF_LIGHT = 299_792_458.0
SAMPLE_BITS = 6
SAMPLE_MIN = -(1 << (SAMPLE_BITS - 1))
SAMPLE_MAX = (1 << (SAMPLE_BITS - 1)) - 1

PULSE_PERIOD_NS = 2.0
PULSE_ROLLOFF = 0.5
PULSE_SPAN_NS = 16.0
GRID_PER_NS = 256


def raised_cosine(t_ns, period_ns: float = PULSE_PERIOD_NS, rolloff: float = PULSE_ROLLOFF):
    """Raised-cosine pulse with unit peak, truncated at PULSE_SPAN_NS."""
    x = np.asarray(t_ns, dtype=float) / period_ns
    denominator = 1.0 - (2.0 * rolloff * x) ** 2
    singular = np.abs(denominator) < 1e-9
    safe = np.where(singular, 1.0, denominator)
    value = np.sinc(x) * np.cos(np.pi * rolloff * x) / safe
    limit = np.pi / 4.0 * np.sinc(1.0 / (2.0 * rolloff))
    value = np.where(singular, limit, value)
    return np.where(np.abs(t_ns) <= PULSE_SPAN_NS, value, 0.0)


@dataclass(frozen=True)
class PathSet:
    """Excess delays in ns (first path at 0) and complex gains."""

    delays_ns: np.ndarray
    gains: np.ndarray

    def __post_init__(self):
        delays = np.atleast_1d(np.asarray(self.delays_ns, dtype=float))
        gains = np.atleast_1d(np.asarray(self.gains, dtype=complex))
        if delays.shape != gains.shape or delays.size == 0:
            raise ValueError("paths need one gain per delay")
        if delays.min() < 0:
            raise ValueError("excess delays are not negative")
        object.__setattr__(self, "delays_ns", delays)
        object.__setattr__(self, "gains", gains)


def single_path(gain: complex = 1.0) -> PathSet:
    return PathSet(np.array([0.0]), np.array([gain]))


def two_path(later_delay_ns: float, later_power_db: float, later_phase: float = 0.0) -> PathSet:
    """A unit first path and a later path relative to it."""
    later = 10.0 ** (later_power_db / 20.0) * np.exp(1j * later_phase)
    return PathSet(np.array([0.0, later_delay_ns]), np.array([1.0, later]))


def saleh_valenzuela(rng: np.random.Generator, cluster_rate: float = 0.05, ray_rate: float = 0.5,
                     cluster_decay_ns: float = 20.0, ray_decay_ns: float = 5.0,
                     max_excess_ns: float = 100.0, fixed_first_path: bool = True,
                     first_path_db: float = 0.0) -> PathSet:
    """Clustered multipath with exponential cluster and ray decay.

    Cluster and ray arrivals are Poisson (rates in 1/ns). Ray gains are complex
    Gaussian with mean power exp(-T/cluster_decay) exp(-tau/ray_decay). With
    fixed_first_path the ray at 0 ns has power first_path_db and phase 0, so the
    first path is never faded away. Gains are normalized to unit total power.
    """
    delays = []
    powers = []
    cluster_time = 0.0
    while cluster_time <= max_excess_ns:
        ray_time = 0.0
        while cluster_time + ray_time <= max_excess_ns:
            delays.append(cluster_time + ray_time)
            powers.append(np.exp(-cluster_time / cluster_decay_ns) * np.exp(-ray_time / ray_decay_ns))
            ray_time += rng.exponential(1.0 / ray_rate)
        cluster_time += rng.exponential(1.0 / cluster_rate)
    delays = np.array(delays)
    powers = np.array(powers)
    order = np.argsort(delays, kind="stable")
    delays, powers = delays[order], powers[order]
    gains = np.sqrt(powers / 2.0) * (rng.standard_normal(delays.size) + 1j * rng.standard_normal(delays.size))
    if fixed_first_path:
        gains[0] = 10.0 ** (first_path_db / 20.0)
    gains /= np.sqrt(np.sum(np.abs(gains) ** 2))
    return PathSet(delays, gains)


def linear_array_delays(angle_deg: float, spacing_m: float, count: int = 4) -> np.ndarray:
    """Extra delays in 1/64 ns of a uniform linear array, element 0 as reference."""
    delay_s = np.arange(count) * spacing_m * np.sin(np.radians(angle_deg)) / SPEED_OF_LIGHT
    return delay_s * 1e9 * UNITS_PER_NS


def preamble(code, symbols: int, first_chip_time: int):
    """Chip times and values of `symbols` repetitions of a ternary code, zero chips left out."""
    code = np.asarray(code, dtype=np.int64)
    indices = np.arange(symbols * code.size)
    values = np.tile(code, symbols)
    keep = values != 0
    return first_chip_time + indices[keep] * CHIP_UNITS, values[keep]


def signed_time(delta: int) -> int:
    delta %= TIME_MODULUS
    return delta - TIME_MODULUS if delta >= TIME_MODULUS // 2 else delta


@dataclass
class Reception:
    """Quantized samples of every antenna, (cycles, 3) per antenna, lane k at start + 64 k."""

    start_time: int
    i: np.ndarray
    q: np.ndarray
    valid: np.ndarray
    clean: np.ndarray
    noise_variance: float
    adc_gain: float
    saturated: np.ndarray
    reference_time: int
    channel: Channel = field(repr=False)

    def arrival_time(self, tx_time: int, antenna: int = 0) -> float:
        """First-path arrival of a pulse sent at transmitter time tx_time, in timebase units (mod 2^40)."""
        return self.channel.arrival_time(tx_time, self.reference_time, antenna) % TIME_MODULUS

    @property
    def cycles(self) -> int:
        return self.valid.size


@dataclass
class Channel:
    """Propagation from one transmitter to four antennas of the receiving instances.

    delay is the first-path delay to antenna 0 in 1/64 ns, antenna_delays and
    antenna_phases are added per antenna. Noise is set by snr_db, either per
    sample (mean signal power over the frame against the complex noise power) or
    peak (single-pulse peak power of antenna 0 against it), or directly by
    noise_variance. The ADC scale is adc_gain LSB per unit amplitude or, when
    that is None, the scale that gives adc_rms LSB per component on antenna 0.
    """

    paths: PathSet = field(default_factory=single_path)
    delay: float = 0.0
    antenna_delays: tuple = (0.0, 0.0, 0.0, 0.0)
    antenna_phases: tuple = (0.0, 0.0, 0.0, 0.0)
    clock_offset_ppm: float = 0.0
    carrier_hz: float = DEFAULT_CARRIER_HZ
    carrier_phase: float = 0.0
    snr_db: float | None = None
    snr_mode: str = "sample"
    noise_variance: float | None = None
    adc_gain: float | None = None
    adc_rms: float = 8.0
    seed: int = 0

    def __post_init__(self):
        if len(self.antenna_delays) != len(self.antenna_phases):
            raise ValueError("one phase per antenna delay")
        if self.snr_mode not in ("sample", "peak"):
            raise ValueError("snr_mode is 'sample' or 'peak'")
        if self.snr_db is not None and self.noise_variance is not None:
            raise ValueError("give snr_db or noise_variance, not both")

    @property
    def antennas(self) -> int:
        return len(self.antenna_delays)

    @property
    def ratio(self) -> float:
        return 1.0 + self.clock_offset_ppm * 1e-6

    def arrival_time(self, tx_time: int, reference_time: int, antenna: int = 0) -> float:
        """Unwrapped receiver time of the first path; reference_time is the first chip time."""
        elapsed = signed_time(int(tx_time) - int(reference_time))
        return reference_time + elapsed / self.ratio + self.delay + self.antenna_delays[antenna]

    def impulse_response(self, offsets_ns, antenna: int) -> np.ndarray:
        """Response to one chip at offsets from its first-path arrival at antenna 0, before the carrier offset."""
        offsets_ns = np.asarray(offsets_ns, dtype=float)
        extra_ns = self.antenna_delays[antenna] / UNITS_PER_NS
        tx_carrier = self.carrier_hz * self.ratio
        response = np.zeros(offsets_ns.shape, dtype=complex)
        for excess, gain in zip(self.paths.delays_ns, self.paths.gains):
            total_ns = self.delay / UNITS_PER_NS + excess + extra_ns
            phase = -2.0 * np.pi * np.fmod(tx_carrier * total_ns * 1e-9, 1.0)
            response += gain * np.exp(1j * phase) * raised_cosine(offsets_ns - excess - extra_ns)
        return response * np.exp(1j * self.antenna_phases[antenna])

    def generate(self, chips, chip_times, start_time: int, cycles: int, gaps=()) -> Reception:
        """Quantized I/Q of every antenna for `cycles` cycles from timebase value start_time.

        chip_times are transmitter times in 1/64 ns (int, unwrapped or modulo
        2^40), chips the ternary values. gaps is a list of (cycle, length) in
        which adc_valid is low.
        """
        rng = np.random.default_rng(self.seed)
        chips = np.asarray(chips, dtype=float)
        chip_times = np.asarray(chip_times, dtype=np.int64)
        if chips.shape != chip_times.shape:
            raise ValueError("one time per chip")
        keep = chips != 0
        chips, chip_times = chips[keep], chip_times[keep]
        samples = cycles * LANES
        start_time %= TIME_MODULUS

        reference_time = int(chip_times[0]) % TIME_MODULUS if chips.size else start_time
        if chips.size:
            elapsed = (chip_times - chip_times[0]).astype(float)
            first = signed_time(reference_time - start_time)
            # arrival of each chip's first path at antenna 0, in ns from the first sample
            arrivals_ns = (first + elapsed / self.ratio + self.delay) / UNITS_PER_NS
        else:
            arrivals_ns = np.zeros(0)

        span_low = min(self.antenna_delays) / UNITS_PER_NS - PULSE_SPAN_NS
        span_high = max(self.antenna_delays) / UNITS_PER_NS + self.paths.delays_ns.max() + PULSE_SPAN_NS
        grid = span_low + np.arange(int(np.ceil((span_high - span_low) * GRID_PER_NS)) + 2) / GRID_PER_NS
        times_ns = np.arange(samples, dtype=float)
        rotation = np.exp(1j * (self.carrier_phase + 2.0 * np.pi * self.clock_offset_ppm * 1e-6
                                * self.carrier_hz * (times_ns - (arrivals_ns[0] if chips.size else 0.0)) * 1e-9))

        clean = np.zeros((self.antennas, samples), dtype=complex)
        for antenna in range(self.antennas):
            response = self.impulse_response(grid, antenna)
            clean[antenna] = self._superpose(chips, arrivals_ns, response, grid[0], samples) * rotation

        if chips.size:
            first_sample = max(int(np.floor(arrivals_ns.min() + span_low)), 0)
            last_sample = min(int(np.ceil(arrivals_ns.max() + span_high)), samples - 1)
        else:
            first_sample, last_sample = 0, samples - 1
        frame = slice(first_sample, last_sample + 1)

        if self.noise_variance is not None:
            noise_variance = float(self.noise_variance)
        elif self.snr_db is None:
            noise_variance = 0.0
        elif self.snr_mode == "peak":
            peak = np.max(np.abs(self.impulse_response(grid, 0))) ** 2
            noise_variance = peak / 10.0 ** (self.snr_db / 10.0)
        else:
            if not chips.size or last_sample < first_sample:
                raise ValueError("per-sample SNR needs signal inside the window")
            power = np.mean(np.abs(clean[0, frame]) ** 2)
            noise_variance = power / 10.0 ** (self.snr_db / 10.0)

        noise = np.sqrt(noise_variance / 2.0) * (rng.standard_normal((self.antennas, samples))
                                                 + 1j * rng.standard_normal((self.antennas, samples)))
        received = clean + noise

        if self.adc_gain is not None:
            adc_gain = float(self.adc_gain)
        else:
            reference = received[0, frame] if last_sample >= first_sample else received[0]
            rms = np.sqrt(np.mean(np.abs(reference) ** 2) / 2.0)
            adc_gain = self.adc_rms / rms if rms > 0 else 1.0

        scaled = received * adc_gain
        i_raw = np.round(scaled.real)
        q_raw = np.round(scaled.imag)
        saturated = np.sum((i_raw < SAMPLE_MIN) | (i_raw > SAMPLE_MAX) | (q_raw < SAMPLE_MIN) | (q_raw > SAMPLE_MAX),
                           axis=1)
        i_samples = np.clip(i_raw, SAMPLE_MIN, SAMPLE_MAX).astype(np.int64).reshape(self.antennas, cycles, LANES)
        q_samples = np.clip(q_raw, SAMPLE_MIN, SAMPLE_MAX).astype(np.int64).reshape(self.antennas, cycles, LANES)

        valid = np.ones(cycles, dtype=bool)
        for cycle, length in gaps:
            valid[cycle:cycle + length] = False

        return Reception(
            start_time=start_time,
            i=i_samples,
            q=q_samples,
            valid=valid,
            clean=clean,
            noise_variance=noise_variance,
            adc_gain=adc_gain,
            saturated=saturated,
            reference_time=reference_time,
            channel=self,
        )

    @staticmethod
    def _superpose(chips, arrivals_ns, response, grid_start, samples, chunk=4096) -> np.ndarray:
        """Sum chip x response(t - arrival) on the 1 ns sample grid by linear interpolation."""
        total = np.zeros(samples, dtype=complex)
        if not chips.size:
            return total
        width = int(np.ceil((response.size - 1) / GRID_PER_NS)) + 1
        offsets = np.arange(width)
        for begin in range(0, chips.size, chunk):
            arrival = arrivals_ns[begin:begin + chunk, None]
            value = chips[begin:begin + chunk, None]
            first = np.ceil(arrival[:, 0] + grid_start).astype(np.int64)
            index = first[:, None] + offsets[None, :]
            position = (index - arrival - grid_start) * GRID_PER_NS
            base = np.floor(position).astype(np.int64)
            fraction = position - base
            inside = (base >= 0) & (base + 1 < response.size) & (index >= 0) & (index < samples)
            base = np.clip(base, 0, response.size - 2)
            sample = response[base] * (1.0 - fraction) + response[base + 1] * fraction
            sample = np.where(inside, sample * value, 0.0)
            flat = np.clip(index, 0, samples - 1).ravel()
            total += np.bincount(flat, weights=sample.real.ravel(), minlength=samples)
            total += 1j * np.bincount(flat, weights=sample.imag.ravel(), minlength=samples)
        return total
