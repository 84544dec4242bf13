from __future__ import annotations

import multiprocessing
import os
from dataclasses import dataclass, field

import numpy as np
import pytest
from scipy.stats import norm

from model import channel
from model import sfd as sfd_unit
from model.receive import ReceiveChain, RxConfig, config_errors
from model.timebase import LANES
from test_acq_opening import CODES, correlator_noise_variance
from test_rx import arrival_error, make_frame
from test_rx_acq_target import NOISE_RMS, acq_settings, single_correlation_snr

PACKETS = int(os.environ.get("ITC_LONG_PREAMBLE_PACKETS", "200"))
JOBS = int(os.environ.get("ITC_JOBS", "2"))
SEED = 2424
LENGTHS = (8, 127)
PREAMBLE = 1024
ACCUMULATION = 64
PEAK_TAP = 40
OFFSET_PPM = 40.0
BASE_DELAY = 1000.0
LEAD_SYMBOLS = 1.3
HISTORY = 40
HALF = 0.5
# preamble symbols from the seed on that the noise estimate leaves out, so that the loops have settled
SETTLE_SYMBOLS = 70

# the receive patterns of the test plan with the SFD_MATCH they run with, one pattern per packet in turn
# refused by the pattern check, because W_3 agrees in 3 symbols and is one step off
ZERO_TAIL = ((1, 1, 0, 0), 4)

PATTERNS = {
    "alternating": ((1, -1, 1, 1, -1, -1, 1, -1), 8),
    "short": ((1, -1, 1, -1), 4),
    "zero_minus": ((1, 0, -1, -1), 4),
    "negated": ((-1, 1, -1, -1, 1, 1, -1, 1), 8),
    "zero_inside": ((-1, 1, -1, 0, 1, 1, -1, 1), 7),
    "minus_only": ((-1,) * 8, 8),
    "plus_first": ((1, 1, -1, -1, 1, 1, -1, 1), 8),
    "halves": ((-1, -1, -1, -1, 1, 1, 1, 1), 7),
    "wrap": ((-1, 1, -1, 1, 1, -1, 1, -1), 8),
    "sixteen": ((1, 0, -1, -1, 1, 1, 0, -1, 1, -1, -1, 0, 1, 1, -1, 1), 16),
    "zero_third": ((1, -1, 0, 1), 4),
    "five": ((-1, 1, 0, 1, -1), 5),
}

def long_config(length: int, pattern, match_min: int) -> RxConfig:
    return RxConfig(code=CODES[length], preamble=PREAMBLE, pattern=pattern, match_min=match_min,
                    acc_symbols=ACCUMULATION, lock_symbols=4, peak_tap=PEAK_TAP, noise_mult=0x30, peak_frac=0x40,
                    noise_log2=4, sb_window=16, gain_init=12, dll_prop_shift=2, dll_rate_shift=0, carrier_shift=4,
                    **acq_settings(length))


def path_gain(cfg, delay: float) -> float:
    """Path amplitude at which the best lag of one symbol has the output SNR of the acquisition target."""
    code = np.asarray(cfg.code)
    adc_gain = NOISE_RMS * np.sqrt(2.0)
    chips = np.tile(code, 4)
    cycles = (6 * cfg.period + 64) // LANES
    clean = channel.Channel(delay=delay % (64 * cfg.period), antenna_delays=(0.0,), antenna_phases=(0.0,),
                            noise_variance=0.0, adc_gain=adc_gain).generate(chips, 512 * np.arange(chips.size), 0,
                                                                            cycles)
    samples = 2.0 * adc_gain * clean.clean[0]
    lags = samples.size - 8 * (len(code) - 1)
    correlation = np.zeros(lags, dtype=complex)
    for k, chip in enumerate(code):
        correlation += chip * samples[8 * k:8 * k + lags]
    return float(np.sqrt(single_correlation_snr() * correlator_noise_variance(code)) / np.max(np.abs(correlation)))


def packet_frame(length: int, number: int):
    rng = np.random.default_rng([SEED, length, number])
    name = list(PATTERNS)[number % len(PATTERNS)]
    cfg = long_config(length, *PATTERNS[name])
    delay = BASE_DELAY + float(rng.uniform(0.0, 64.0 * cfg.period))
    link = channel.Channel(paths=channel.single_path(path_gain(cfg, delay)), delay=delay, antenna_delays=(0.0,),
                           antenna_phases=(0.0,), clock_offset_ppm=float(rng.uniform(-OFFSET_PPM, OFFSET_PPM)),
                           carrier_phase=float(rng.uniform(0.0, 2.0 * np.pi)), noise_variance=1.0,
                           adc_gain=NOISE_RMS * np.sqrt(2.0), seed=int(rng.integers(1 << 31)))
    return name, cfg, link, make_frame(cfg, link, int(rng.integers(1 << 40)) & ~63, lead_symbols=LEAD_SYMBOLS)


class RecordingDecider(sfd_unit.Decider):
    """The start-of-frame decider, keeping the reference (S_I, S_Q, n) that each prompt was decided against."""

    def __init__(self, cfg):
        super().__init__(cfg)
        self.taken: dict[int, tuple] = {}
        self.seed_sym: int | None = None
        self.numbers: dict[int, int] = {}
        self.last_run: tuple | None = None

    def prompt(self, y_i, y_q, held, sym, cycle, seeded=False):
        restart = seeded and not self.seed_seen
        if restart:
            self.seed_sym = sym
        state = (0, 0, 0) if restart else (self.s_i, self.s_q, self.n)
        decision = super().prompt(y_i, y_q, held, sym, cycle, seeded)
        if not held:
            self.taken[sym] = (decision.value, y_i, y_q) + state
        return decision

    def search(self, value, sym, cycle):
        self.numbers[sym] = self.number
        super().search(value, sym, cycle)
        self.last_run = (self.run_length, self.run_others, self.head_others)


def recorded_decisions(cfg, acq) -> RecordingDecider:
    decider = RecordingDecider(cfg)
    framed = acq.valid & acq.framed
    held = framed & acq.hold
    prompt = sfd_unit.prompt_lanes(cfg, acq)
    for row in np.flatnonzero(held | prompt.any(axis=1)).tolist():
        lanes = np.flatnonzero(prompt[row])
        if lanes.size:
            lane = int(lanes[0])
            decider.prompt(int(acq.y_i[row, lane]), int(acq.y_q[row, lane]), bool(held[row]),
                           int(acq.sym[row, lane]), acq.offset + row + sfd_unit.DECISION_DELAY, bool(acq.seeded[row]))
        if held[row]:
            decider.held()
    return decider


def signed(value: int, bits: int) -> int:
    value = int(value) % (1 << bits)
    return value - (1 << bits) if value >> (bits - 1) else value


def true_marker(frame, framing, cfg) -> int | None:
    """Framing symbol whose tap p lies nearest the marker arrival."""
    arrival = int(round(frame.arrival(0)))
    distances = [(abs(signed(record.start_time + 64 * cfg.peak_tap - arrival, 40)), record.sym)
                 for record in framing.records]
    if not distances or min(distances)[0] > 32 * cfg.period:
        return None
    return min(distances)[1]


@dataclass
class Packet:
    length: int
    number: int
    pattern: str
    ppm: float
    outcome: str
    seed_sym: int | None = None
    marker: int | None = None
    seed_error: float | None = None
    error: float | None = None
    sigma: float | None = None
    early: list = field(default_factory=list)
    run: tuple | None = None
    head: list = field(default_factory=list)
    preamble: list = field(default_factory=list)
    symbols: list = field(default_factory=list)

    @property
    def lost(self) -> bool:
        return self.outcome != "committed"

    @property
    def reference_right(self) -> bool:
        return bool(self.preamble) and float(np.mean([value for _, value in self.preamble])) > HALF

    @property
    def cause(self) -> str:
        if self.outcome == "wrong marker":
            return "wrong marker"
        if not self.preamble:
            return "no seed or no framing"
        if not self.reference_right:
            return "reference turned away from the preamble"
        if any(decision != sent for sent, decision, _ in self.symbols):
            return "pattern symbol decided wrong by noise"
        if self.outcome == "refused (run)":
            return "run not qualified"
        return "other"


def run_packet(task) -> Packet:
    length, number = task
    name, cfg, link, frame = packet_frame(length, number)
    outcome = ReceiveChain().run(cfg, frame.ports[0], frame.start, settle_cycles=8)
    units = outcome.units
    sfd = units.get("sfd")
    packet = Packet(length, number, name, link.clock_offset_ppm, "no detection")
    if sfd is None:
        return packet
    framing = units["framing"]
    marker = true_marker(frame, framing, cfg)
    packet.marker = marker
    if outcome.committed:
        packet.error = float(arrival_error(frame, outcome.timestamp, 0))
        right = sfd.marker_sym == marker and abs(packet.error) <= 32 * cfg.period
        packet.outcome = "committed" if right else "wrong marker"
    elif sfd.match_cycle is not None:
        packet.outcome = "CIR short at the match"
    elif getattr(sfd, "refused_cycle", None) is not None:
        packet.outcome = f"refused ({sfd.refusal})"
    else:
        packet.outcome = "no match"

    decider = recorded_decisions(cfg, units["acq"])
    packet.seed_sym = decider.seed_sym
    if packet.seed_sym is None or marker is None:
        return packet

    # the carrier word that the seed set, as a phase step per symbol against the true offset
    records = {record.sym: record for record in framing.records}
    words = [signed(records[sym].nco_freq, 32) for sym in sorted(records)
             if sym >= packet.seed_sym - 2 and records[sym].nco_freq != cfg.nco_freq]
    if words:
        truth = link.clock_offset_ppm * 1e-6 * link.carrier_hz / 1e9 * (1 << 32)
        packet.seed_error = (words[0] - truth) / (1 << 32) * 360.0 * cfg.period

    # projections 2nz/P in units of the mean prompt amplitude, against thresholds of +-1/2
    def projection(sym):
        value, y_i, y_q, s_i, s_q, n = decider.taken[sym]
        return value, (y_i * s_i + y_q * s_q) * n / (s_i * s_i + s_q * s_q)

    first = marker - len(cfg.pattern)
    usable = [sym for sym in decider.taken if decider.taken[sym][5]]
    settled = [projection(sym)[1] for sym in usable if packet.seed_sym + SETTLE_SYMBOLS <= sym < first]
    if settled:
        packet.sigma = float(np.std(settled))
    packet.early = [projection(packet.seed_sym + i)[1] if packet.seed_sym + i in usable else None for i in (1, 4)]

    # run of the last window searched and its head decisions other than +1
    packet.run = decider.last_run
    restart = max((sym for sym, number in decider.numbers.items() if number == 0), default=None)
    if restart is not None:
        packet.head = [(decider.numbers[sym],) + projection(sym) for sym in sorted(decider.numbers)
                       if sym > restart and sfd_unit.HEAD_SKIP < decider.numbers[sym] <= sfd_unit.HEAD_LENGTH
                       and sym in usable and decider.taken[sym][0] != 1]
    packet.preamble = [projection(sym) for sym in range(first - HISTORY, first) if sym in usable]
    packet.symbols = [(sent,) + projection(first + m) for m, sent in enumerate(cfg.pattern) if first + m in usable]
    return packet


def symbol_probability(sent: int, sigma: float) -> float:
    """Probability that noise alone takes a symbol past a threshold at half the prompt amplitude."""
    return (2.0 if sent == 0 else 1.0) * float(norm.sf(HALF / sigma))


def noise_loss_probability(packet: Packet) -> float:
    """Probability that independent noise along the reference leaves the true window below match_min."""
    pattern, match_min = PATTERNS[packet.pattern]
    agreements = [1.0]
    for sent in pattern:
        wrong = symbol_probability(sent, packet.sigma)
        agreements = [(agreements[k] if k < len(agreements) else 0.0) * wrong
                      + (agreements[k - 1] * (1.0 - wrong) if k else 0.0) for k in range(len(agreements) + 1)]
    return float(sum(agreements[:match_min]))


def describe(packet: Packet) -> str:
    lines = [f"L {packet.length} packet {packet.number} ({packet.pattern}, {packet.ppm:+.1f} ppm): {packet.outcome}, "
             f"{packet.cause}, seed at symbol {packet.seed_sym}, true marker {packet.marker}"]
    if packet.seed_error is not None:
        lines.append(f"  carrier seed off by {packet.seed_error:+.1f} degrees per symbol")
    if packet.run is not None:
        head = ", ".join(f"{number} {value:+d} at {v:+.2f}" for number, value, v in packet.head) or "none"
        lines.append(f"  run at the last window searched: R {packet.run[0]}, X {packet.run[1]}, H {packet.run[2]}, "
                     f"head decisions other than +1: {head}")
    if packet.preamble:
        values = [value for value, _ in packet.preamble]
        projections = [v for _, v in packet.preamble]
        lines.append(f"  last {len(values)} preamble decisions: {values.count(1)} of +1, {values.count(0)} of 0, "
                     f"{values.count(-1)} of -1, projection {min(projections):+.2f} to {max(projections):+.2f}")
    sigma = packet.sigma
    for m, (sent, value, v) in enumerate(packet.symbols):
        note = ""
        if value != sent and sigma and packet.reference_right:
            note = (f"  noise {abs(v - sent) / sigma:.1f} sigma of {sigma:.3f}, "
                    f"{symbol_probability(sent, sigma):.1e} per symbol")
        lines.append(f"  pattern symbol {m}: sent {sent:+d}, decided {value:+d}, projection {v:+.3f}{note}")
    return "\n".join(lines)


@pytest.fixture(scope="module")
def packets() -> list[Packet]:
    for name, (pattern, match_min) in PATTERNS.items():
        assert not config_errors(long_config(8, pattern, match_min)), f"{name} is refused by the configuration"
    tasks = [(length, number) for length in LENGTHS for number in range(PACKETS)]
    with multiprocessing.get_context("fork").Pool(JOBS) as pool:
        results = pool.map(run_packet, tasks, chunksize=4)
    for length in LENGTHS:
        own = [packet for packet in results if packet.length == length]
        lost = [packet for packet in own if packet.lost]
        sigmas = [packet.sigma for packet in own if packet.sigma and packet.reference_right]
        sigma = float(np.median(sigmas)) if sigmas else float("nan")
        causes = {}
        for packet in lost:
            causes[packet.cause] = causes.get(packet.cause, 0) + 1
        print(f"\nL {length}: {len(own) - len(lost)} of {len(own)} packets with a right timestamp, lost {causes}, "
              f"noise along the reference {sigma:.3f} of the prompt amplitude, so a +1 or -1 symbol is decided "
              f"wrong with {symbol_probability(1, sigma):.1e} and a 0 symbol with {symbol_probability(0, sigma):.1e}")
        for index, number in enumerate((1, 4)):
            values = [packet.early[index] for packet in own if packet.early and packet.early[index] is not None
                      and packet.reference_right]
            if values:
                print(f"decision {number} after the seeded restart: projection RMS {np.std(values):.3f} about "
                      f"{np.mean(values):.3f}")
        measured = [packet for packet in own if packet.sigma and packet.reference_right]
        expected = sum(noise_loss_probability(packet) for packet in measured)
        print(f"losses to pattern noise expected from the noise of each packet {expected:.2f}, "
              f"seen {causes.get('pattern symbol decided wrong by noise', 0)}")
        for packet in lost:
            print(describe(packet))
    return results


def test_no_wrong_marker(packets):
    wrong = [packet for packet in packets if packet.outcome == "wrong marker"]
    assert not wrong, "\n".join(describe(packet) for packet in wrong)


def test_lost_only_to_pattern_noise(packets):
    other = [packet for packet in packets if packet.lost and packet.cause != "pattern symbol decided wrong by noise"]
    assert not other, "\n".join(describe(packet) for packet in other)


@pytest.mark.parametrize("length", LENGTHS)
def test_weak_pattern_symbol(length):
    """+1 +1 0 0 with SFD_MATCH 4 commits a marker one symbol early when its second symbol is decided 0, so the
    pattern check must refuse it."""
    cfg = long_config(length, *ZERO_TAIL).replace(preamble=128)
    assert config_errors(cfg), "+1 +1 0 0 with SFD_MATCH 4 is accepted by the configuration check"
