from __future__ import annotations

import cocotb
import numpy as np
from scipy.stats import norm

import test_clock_offset as offset
from itc_env import run, time_add
from model import trk as trk_unit
from model.receive import ReceiveChain
from model.rxin import ItcRxin, PortStream
from model.sfd import Decider, pattern_symbols
from model.timebase import LANES, TB_STEP
from test_rx import (
    BOOT_TIME,
    SETTLE_CYCLES,
    boot,
    check_receive,
    configure,
    make_frame,
    model_receive,
    receive_frame,
    report,
)
from test_rx_track import LEAD_SYMBOLS

PPM = 40.0
NUMBER = 170
# the pattern symbol that the noise takes to 0, and its symbol number in the receive
MISSED_PATTERN_SYMBOL = 5
MISSED_SYMBOL = 63
HALF = 0.5
CLEAN_TOLERANCE = 0.05
NOISE_RATIO_RANGE = (0.8, 1.25)
PREAMBLE_FROM = 16
SFD_TIMEOUT = 23000
BOOT_LEAD_CYCLES = 3000
CONFIG = offset.CONFIG.replace(sfd_timeout=SFD_TIMEOUT)


def replay():
    """The link of the packet, drawn exactly as the +40 ppm run of test_clock_offset.py draws it."""
    rng = np.random.default_rng(offset.SEED + int(PPM))
    for _ in range(NUMBER + 1):
        link = offset.offset_link(rng, PPM)
    return link


def packet(cfg=offset.CONFIG, player_time: int = BOOT_TIME):
    return make_frame(cfg, replay(), player_time, lead_symbols=LEAD_SYMBOLS)


class RecordingDecider(Decider):
    """The decider of the loops, keeping the reference (S_I, S_Q, n) that each decision was taken against."""

    made: list["RecordingDecider"] = []

    def __init__(self, cfg):
        super().__init__(cfg)
        self.before: dict[int, tuple[int, int, int]] = {}
        RecordingDecider.made.append(self)

    def prompt(self, y_i, y_q, held, sym, cycle, seeded=False):
        restart = seeded and not self.seed_seen
        self.before[sym] = (0, 0, 0) if restart else (self.s_i, self.s_q, self.n)
        return super().prompt(y_i, y_q, held, sym, cycle, seeded)


def resampled(rxin, theta) -> np.ndarray:
    """Correlator input of a front-end output at the delays theta, as the Farrow filter forms it."""
    samples = theta.size
    raw = np.zeros((2, samples + 2 * trk_unit.FARROW_PAD), dtype=np.int64)
    valid = rxin.valid[:, None]
    raw[0, trk_unit.FARROW_PAD:trk_unit.FARROW_PAD + samples] = np.where(valid, rxin.i, 0).reshape(-1)
    raw[1, trk_unit.FARROW_PAD:trk_unit.FARROW_PAD + samples] = np.where(valid, rxin.q, 0).reshape(-1)
    return trk_unit.farrow(raw, np.arange(samples)[None, :], theta[None, :])[:, 0, :]


def prompt_sample(framing, symbol: int, peak_tap: int) -> int:
    starts = framing.starts_list
    sample = starts[symbol] + peak_tap
    if sample in framing.dropped:
        sample += 1
    for skipped in framing.skips:
        if starts[symbol] <= skipped < starts[symbol + 1]:
            sample = skipped
    return sample


def split_prompts(frame, monkeypatch):
    """The receive of instance 0, and per decided symbol its decision and the projection on the reference of the
    prompt, of its noiseless part and of its noise, in units of the mean prompt amplitude |S|/n.

    The noiseless part runs the channel's signal without noise, at the same ADC scale, through the NCO words and
    delays that the loops took on the noisy stream, so the two parts add up to the prompt but for rounding."""
    RecordingDecider.made.clear()
    monkeypatch.setattr(trk_unit, "Decider", RecordingDecider)
    cfg = frame.cfg
    ports = frame.ports[0]
    outcome = ReceiveChain().run(cfg, ports, frame.start, settle_cycles=SETTLE_CYCLES)
    monkeypatch.undo()
    reference = RecordingDecider.made[-1].before
    units = outcome.units
    rxin, framing = units["rxin"], units["framing"]
    theta = units["trk"].theta.reshape(-1)

    # the noiseless signal on the same path
    reception = frame.reception
    scaled = reception.clean[0] * reception.adc_gain
    clean_i = np.clip(np.round(scaled.real), -32, 31).astype(np.int64).reshape(-1, LANES)
    clean_q = np.clip(np.round(scaled.imag), -32, 31).astype(np.int64).reshape(-1, LANES)
    quiet = ItcRxin().run(cfg, PortStream.uniform(int(ports.tb[0]), clean_i, clean_q, ports.adc_valid.copy()),
                          frame.start, rxin.start + rxin.cycles)
    quiet.steer(rxin.nco_words)

    noisy = resampled(rxin, theta)
    clean = resampled(quiet, theta)
    chips = trk_unit._chips(cfg)
    rows = {}
    for decision in framing.decisions:
        symbol = decision.sym
        s_i, s_q, n = reference[symbol]
        if n == 0 or symbol + 1 >= len(framing.starts_list):
            continue
        span = prompt_sample(framing, symbol, cfg.peak_tap) + 8 * np.arange(cfg.code_len)
        y = np.array([int(chips @ noisy[0][span]), int(chips @ noisy[1][span])])
        assert (y[0], y[1]) == (decision.y_i, decision.y_q), f"symbol {symbol}: prompt lane not found"
        y_clean = np.array([int(chips @ clean[0][span]), int(chips @ clean[1][span])])
        direction = np.array([s_i, s_q]) * n / (s_i * s_i + s_q * s_q)
        rows[symbol] = (decision.value, float(y @ direction), float(y_clean @ direction),
                        float((y - y_clean) @ direction))
    return outcome, rows


def test_lost_to_noise(monkeypatch):
    """Model only: the packet finds no pattern because one pattern symbol is decided 0. Its noiseless prompt lies
    on the sent value, no slip falls in the pattern, and the noise alone carries the prompt past half the
    reference."""
    frame = packet()
    outcome, rows = split_prompts(frame, monkeypatch)
    assert not outcome.committed and outcome.match_cycle is None, outcome.events

    pattern = pattern_symbols(offset.CONFIG.sfd_pos, offset.CONFIG.sfd_neg, offset.CONFIG.sfd_len)
    first = MISSED_SYMBOL - MISSED_PATTERN_SYMBOL
    print(f"\npacket {NUMBER} at {PPM:+.0f} ppm, pattern symbols (symbol, sent, decision, projection, noiseless "
          f"part, noise) in units of the mean prompt amplitude:")
    for m, sent in enumerate(pattern):
        value, total, clean, noise = rows[first + m]
        print(f"  {first + m} {sent:+d} {value:+d} {total:+.3f} {clean:+.3f} {noise:+.3f}")
        assert abs(clean - sent) <= CLEAN_TOLERANCE, f"symbol {first + m}: noiseless projection {clean:+.3f}"
        if first + m != MISSED_SYMBOL:
            assert value == sent, f"symbol {first + m} decided {value:+d}, sent {sent:+d}"
    value, total, clean, noise = rows[MISSED_SYMBOL]
    assert value == 0 and abs(total) <= HALF and abs(noise) >= HALF, rows[MISSED_SYMBOL]
    assert noise * pattern[MISSED_PATTERN_SYMBOL] < 0, "the noise does not point against the sent value"

    framing = outcome.units["framing"]
    starts = framing.starts_list
    slipped = {int(np.searchsorted(starts, sample, side="right")) - 1 for sample, _ in framing.slips}
    assert not slipped & set(range(first - 1, first + len(pattern))), sorted(slipped)

    # the noise of the preamble prompts against the per-prompt SNR of the run
    spread = float(np.std([rows[symbol][3] for symbol in range(PREAMBLE_FROM, first)]))
    prompt_snr_db = offset.peak_snr(offset.CONFIG) + 10.0 * np.log10(sum(abs(chip) for chip in offset.CONFIG.code))
    expected = float(np.sqrt(0.5 / 10.0 ** (prompt_snr_db / 10.0)))
    print(f"  noise along the reference over symbols {PREAMBLE_FROM} to {first - 1}: standard deviation {spread:.3f}, "
          f"{expected:.3f} at {prompt_snr_db:.1f} dB per prompt; the noise of symbol {MISSED_SYMBOL} is "
          f"{abs(noise) / spread:.1f} and {abs(noise) / expected:.1f} of them, and a pattern symbol is lost with "
          f"probability {norm.sf(HALF / spread):.1e} and {norm.sf(HALF / expected):.1e}")
    low, high = NOISE_RATIO_RANGE
    assert low <= spread / expected <= high, f"noise {spread:.3f} against {expected:.3f} of the run's SNR"


async def through_rtl(dut):
    """The packet at its own timebase values on instance 0. It finds no pattern, so the start-of-frame timeout,
    which lies inside the stimulus, ends it."""
    tb = await boot(dut, start_time=time_add(BOOT_TIME, -TB_STEP * BOOT_LEAD_CYCLES))
    frame = packet(cfg=CONFIG)
    model_receive(frame)
    assert frame.outcomes[0].events == ["SFD_TIMEOUT", "OP_END"], frame.outcomes[0].events
    await configure(tb[0], CONFIG)
    await receive_frame(tb, frame, antennas=[0], configure_first=False)
    report(await check_receive(tb, frame, [0]))


@cocotb.test()
async def packet_170_plus_40(dut):
    await through_rtl(dut)


def test_lost_packet_rtl():
    run("test_offset_lost_packet", testcase="packet_170_plus_40")
