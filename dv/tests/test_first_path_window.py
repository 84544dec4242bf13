from __future__ import annotations

import cocotb
import numpy as np
import pytest

from itc_env import run, status_mask, time_add, time_difference
from model import channel, fpd, sts, tx
from model.receive import FP_INDEX, ReceiveChain, RxConfig
from model.timebase import UNITS_PER_NS
from test_listen import HANDOFF_OFFSET, Preamble, all_of, cfg as listen_config, compare_receive, hand_phases
from test_listen import handoff_model, receive_after_listen, setup
import test_sts
from test_sts_short_codes import quiet_code

ANTENNAS = 4
CONSISTENT = 1 << 17
ARRIVAL_UNITS = 3.0

# sequence CIR of one block on a two-path channel
TWO_PATH_CONFIG = test_sts.rx_config(code=test_sts.CODE_127, preamble=64, acc_symbols=32, lock_symbols=0,
                                     peak_tap=40, noise_mult=0x30, peak_frac=0x40, noise_log2=6, sb_window=32)
TWO_PATH_STS = sts.StsConfig(1, 3, 0x100)
TWO_PATH_KEY = int.from_bytes(np.random.default_rng(40).bytes(16), "big")
TWO_PATH_COUNTER = 5
SIDELOBE_KEY = int.from_bytes(np.random.default_rng(18).bytes(16), "big")
SIDELOBE_STEPS = 30.0
FIRST_PATH_STEPS = 12.0
LATER_DELAY_NS = 4.0
LATER_POWER_DB = 8.0

# first path more than half a symbol ahead of the handed-off path
CODE_8 = (1, 0, 0, 1, -1, 0, 0, 1)
WINDOW_HALF_NS = 4
LISTEN_PERIOD_NS = 64
LISTEN_STEP_NS = 2
LISTEN_FOUND = 3
PATH_DELAYS_NS = (0.0, 16.0, 40.0)
PATH_STEPS = (15.0, 30.0, 16.5)
HELD_PATH = 2
ANTENNA_DELAYS = (0.0, 17.0, 34.0, 51.0)

# model-only frames
PLAYER_TIME = 0x10_0000
MODEL_PHASE = 0x12_3456
SCREEN_KEYS = 3
SCREEN_DELAYS_NS = (1.0, 2.0, 3.0, 4.0)
SCREEN_POWERS_DB = (0.0, 4.0, 8.0, 10.0)
SCREEN_RMS = 4.0
SCREEN_SEED = 4142


def sequence_air(key: int) -> test_sts.Air:
    config = tx.TxConfig(code=TWO_PATH_CONFIG.code, preamble_symbols=TWO_PATH_CONFIG.preamble,
                         pattern=test_sts.PATTERN, sts=TWO_PATH_STS, key=key, counter=TWO_PATH_COUNTER)
    return test_sts.model_air(config, 0)


def sequence_expectations(frame, key: int):
    return test_sts.expect(frame, [TWO_PATH_STS] * ANTENNAS, [key] * ANTENNAS, [TWO_PATH_COUNTER] * ANTENNAS)


def two_path_link() -> channel.Channel:
    return test_sts.link_of(paths=channel.two_path(LATER_DELAY_NS, LATER_POWER_DB), adc_gain=FIRST_PATH_STEPS)


def far_sidelobes(sequence) -> list[int]:
    """Window taps beyond the near taps of the sequence peak that lie above b times the peak."""
    cfg = TWO_PATH_CONFIG
    period = cfg.period
    window = min(cfg.sb_window, period // 2 - 1)
    result = sequence.fpd
    mags = fpd.magnitude(sequence.bank_i, sequence.bank_q)
    near = (result.peak_mag * cfg.peak_frac) >> 8
    return [ahead for ahead in range(fpd.NEAR_TAPS + 1, window + 1)
            if mags[(result.peak_tap - ahead) % period] > near]


def signed_field(value: int) -> int:
    value &= 0x7FF
    return value - ((value >> 10) << 11)


async def consistent_sequence(dut, link: channel.Channel, key: int, condition=None, reason: str = "") -> None:
    """A noiseless consistent frame of one block: every instance bit-exact with the model in the groups and both
    CIRs, with STS_INFO[17] set and no STS_FAIL."""
    tb = await test_sts.boot(dut)
    cfg = TWO_PATH_CONFIG
    await all_of(*[test_sts.configure(antenna, cfg, TWO_PATH_STS, key, 0, TWO_PATH_COUNTER)
                   for antenna in tb.antennas])
    frame = test_sts.receive_frame_of(cfg, sequence_air(key), link, test_sts.player_start(tb))
    expectations = sequence_expectations(frame, key)
    frame.outcomes = [item.outcome for item in expectations]
    failures = []
    for index, item in enumerate(expectations):
        sequence = item.sequence
        dut._log.info(f"antenna {index}: model d0 {item.outcome.units['fpd'].fp_offset}, d1 {sequence.fp_offset}, "
                      f"consistent {sequence.consistent}, taps ahead above b {far_sidelobes(sequence)}")
        if not sequence.consistent:
            failures.append(f"antenna {index}: the model clears the flag on a noiseless consistent frame")
        if condition is not None:
            assert condition(sequence), f"antenna {index}: {reason}"

    await test_sts.run_receive(tb, frame, expectations)
    failures += await test_sts.check_all(tb, frame, expectations, full=True)
    for antenna in tb.antennas:
        status = await antenna.read("STATUS")
        info = await antenna.read("STS_INFO")
        d0 = signed_field(await antenna.read_address(FP_INDEX))
        d1 = signed_field(await antenna.read("STS_FP"))
        dut._log.info(f"antenna {antenna.index}: FP_INDEX d0 {d0}, STS_FP d1 {d1}, STS_INFO 0x{info:08x}, "
                      f"STATUS 0x{status:08x}")
        if not info & CONSISTENT or status & status_mask("STS_FAIL"):
            failures.append(f"antenna {antenna.index}: d0 {d0}, d1 {d1}, STS_INFO[17] {info >> 17 & 1}, STS_FAIL "
                            f"{int(bool(status & status_mask('STS_FAIL')))} on a noiseless consistent frame")
    test_sts.report(failures)


@cocotb.test()
async def weak_first_path_in_sequence(dut):
    """L = 127, K = 1, a first path of 12 steps and a later path 8 dB stronger 4 ns behind it. Both CIRs must take
    the first path."""
    await consistent_sequence(dut, two_path_link(), TWO_PATH_KEY)


@cocotb.test()
async def block_sidelobe_held(dut):
    """L = 127, K = 1, a single path of 30 steps whose block sidelobes 8 and 24 taps ahead of the sequence peak lie
    above b but below the floor of the far taps, which must hold them."""
    await consistent_sequence(dut, test_sts.link_of(adc_gain=SIDELOBE_STEPS), SIDELOBE_KEY,
                              lambda sequence: far_sidelobes(sequence), "no block sidelobe above b at a far tap")


def window_receive_config() -> RxConfig:
    return RxConfig(code=CODE_8, preamble=48, pattern=test_sts.PATTERN, match_min=len(test_sts.PATTERN),
                    acc_symbols=4, lock_symbols=0, peak_tap=40, noise_mult=0x10, peak_frac=0x40, noise_log2=2,
                    sb_window=31, agc_enable=False, gain_init=12, window_ns=WINDOW_HALF_NS, window_enable=True)


def three_path_link() -> channel.Channel:
    gains = np.asarray(PATH_STEPS) / PATH_STEPS[0]
    return channel.Channel(paths=channel.PathSet(np.asarray(PATH_DELAYS_NS), gains), delay=1000.0,
                           antenna_delays=ANTENNA_DELAYS, adc_gain=PATH_STEPS[0])


def held_preamble(tb, phase: int, link: channel.Channel, player_time: int | None = None) -> Preamble:
    """The preamble with path B of antenna 0 on the handed-off phase."""
    lead = UNITS_PER_NS * int(PATH_DELAYS_NS[HELD_PATH]) + HANDOFF_OFFSET
    return Preamble(tb, time_add(phase, -lead), link, player_time=player_time, code=CODE_8)


def marker_arrival(preamble: Preamble, link: channel.Channel, index: int) -> float:
    """First-path arrival of the marker, the symbol after the pattern, at one antenna."""
    chips = len(CODE_8) * (48 + len(test_sts.PATTERN))
    marker = time_add(preamble.arrival, -int(link.delay) + 512 * chips)
    return preamble.reception.arrival_time(marker, index)


def arrival_error(timestamp: int, truth: float) -> float:
    whole = int(np.floor(truth))
    return time_difference(timestamp, whole) - (truth - whole)


@cocotb.test()
async def first_path_beyond_half_symbol(dut):
    """L = 8 with acquisition held on path B by the listen window, so the CIR peak A lies 24 taps before p and the
    first path C 40 taps before p. RX_TS must lie within 3 units of C's arrival, bit-exact with the model."""
    tb, listeners = await setup(dut)
    configs = [listen_config(LISTEN_PERIOD_NS, LISTEN_STEP_NS, 30, 2, window=0, handoff=True)] * ANTENNAS
    phases = await hand_phases(tb, listeners, [LISTEN_FOUND] * ANTENNAS, [True] * ANTENNAS, configs)

    link = three_path_link()
    preamble = held_preamble(tb, phases[0], link)
    cfg = window_receive_config()
    models = [handoff_model(cfg, preamble, index, phase, True, period_ns=LISTEN_PERIOD_NS)
              for index, phase in enumerate(phases)]
    await receive_after_listen(tb, listeners, [cfg] * ANTENNAS, preamble)

    failures = []
    for listener, model in zip(listeners, models):
        index = listener.antenna.index
        failures += await compare_receive(listener, model, full=True, taps=cfg.period)
        status = await listener.read("STATUS")
        if not status & status_mask("RX_TS"):
            failures.append(f"{listener.name}: no timestamp, STATUS 0x{status:08x}")
            continue
        truth = marker_arrival(preamble, link, index)
        error = arrival_error(await listener.antenna.read_time("RX_TS_LO"), truth)
        offset = signed_field(await listener.antenna.read_address(FP_INDEX))
        modelled = None if model.timestamp is None else arrival_error(model.timestamp, truth)
        dut._log.info(f"{listener.name}: FP_INDEX d {offset}, RX_TS {error:+.2f} units from the first path "
                      f"(model {modelled})")
        if abs(error) > ARRIVAL_UNITS:
            failures.append(f"{listener.name}: RX_TS {error:+.2f} units from the first-path arrival, d {offset}")
    test_sts.report(failures)


# model only

def test_weak_first_path_in_sequence_model():
    """The two-path frame of weak_first_path_in_sequence: d0 and d1 within 3 taps and the flag set."""
    frame = test_sts.receive_frame_of(TWO_PATH_CONFIG, sequence_air(TWO_PATH_KEY), two_path_link(), PLAYER_TIME)
    failures = []
    for index, item in enumerate(sequence_expectations(frame, TWO_PATH_KEY)):
        d0 = item.outcome.units["fpd"].fp_offset
        d1 = item.sequence.fp_offset
        if abs(d1 - d0) > TWO_PATH_STS.tolerance or not item.sequence.consistent:
            failures.append(f"antenna {index}: d0 {d0}, d1 {d1}, consistent {item.sequence.consistent}")
    assert not failures, "; ".join(failures)


def test_block_sidelobe_held_model():
    """The single-path frame of block_sidelobe_held keeps its flag, and a search with b at every tap would take a
    block sidelobe."""
    frame = test_sts.receive_frame_of(TWO_PATH_CONFIG, sequence_air(SIDELOBE_KEY),
                                      test_sts.link_of(adc_gain=SIDELOBE_STEPS), PLAYER_TIME)
    for index, item in enumerate(sequence_expectations(frame, SIDELOBE_KEY)):
        sequence = item.sequence
        assert sequence.consistent and far_sidelobes(sequence), f"antenna {index}: d1 {sequence.fp_offset}"
        plain = fpd.ItcFpd().run(TWO_PATH_CONFIG, sequence.bank_i, sequence.bank_q, None)
        assert plain.fp_offset <= item.outcome.units["fpd"].fp_offset - 7, (
            f"antenna {index}: b alone gives d1 {plain.fp_offset}, not a block sidelobe")


def test_first_path_beyond_half_symbol_model():
    """The three-path frame of first_path_beyond_half_symbol: peak A 24 taps and C 40 taps before p, and the
    timestamp within 3 units of C."""
    link = three_path_link()
    preamble = held_preamble(None, MODEL_PHASE, link, player_time=PLAYER_TIME)
    cfg = window_receive_config()
    failures = []
    for index in range(ANTENNAS):
        model = handoff_model(cfg, preamble, index, MODEL_PHASE, True, period_ns=LISTEN_PERIOD_NS)
        assert model.committed, f"antenna {index}: the model receive ends with {model.events}"
        fpd = model.units["fpd"]
        assert fpd.peak_tap == cfg.peak_tap - 24, f"antenna {index}: CIR peak at tap {fpd.peak_tap}, not on path A"
        error = arrival_error(model.timestamp, marker_arrival(preamble, link, index))
        if abs(error) > ARRIVAL_UNITS:
            failures.append(f"antenna {index}: d {fpd.fp_offset}, timestamp {error:+.2f} units from the first path")
    assert not failures, "; ".join(failures)


def screen_config(length: int) -> RxConfig:
    return TWO_PATH_CONFIG.replace(code=quiet_code(length))


SCREEN_FAILURES = {
    32: "at K·L = 32 the one-chip sidelobe of a later path of similar strength falls on the near taps of the "
        "sequence search and moves d1 up to six taps ahead of d0",
}


@pytest.mark.parametrize(
    "length",
    [pytest.param(length, marks=pytest.mark.xfail(reason=SCREEN_FAILURES[length], strict=True))
     if length in SCREEN_FAILURES else length for length in (127, 32)],
)
def test_two_path_screen(length):
    """Model only: K = 1, noiseless two-path frames over the delays and powers of the tolerance table and a few
    keys keep |d1 - d0| within 3."""
    cfg = screen_config(length)
    failures = []
    frames = 0
    for draw in range(SCREEN_KEYS):
        rng = np.random.default_rng((SCREEN_SEED, length, draw))
        key = int.from_bytes(rng.bytes(16), "big")
        counter = int(rng.integers(1 << 32))
        config = tx.TxConfig(code=cfg.code, preamble_symbols=cfg.preamble, pattern=test_sts.PATTERN,
                             sts=TWO_PATH_STS, key=key, counter=counter)
        air = test_sts.model_air(config, 0)
        for delay in SCREEN_DELAYS_NS:
            for power in SCREEN_POWERS_DB:
                paths = channel.two_path(delay, power, float(rng.uniform(0.0, 2.0 * np.pi)))
                link = channel.Channel(paths=paths, delay=1000.0 + float(rng.uniform(0.0, 64.0 * cfg.period)),
                                       antenna_delays=(0.0,), antenna_phases=(0.0,),
                                       carrier_phase=float(rng.uniform(0.0, 2.0 * np.pi)), adc_rms=SCREEN_RMS)
                frame = test_sts.receive_frame_of(cfg, air, link, PLAYER_TIME)
                outcome = ReceiveChain().run(cfg, frame.ports[0], frame.start, sts_cfg=TWO_PATH_STS, key=key,
                                             counter=counter)
                sequence = outcome.units.get("sts")
                label = f"key {key:#x}, {delay:.0f} ns, {power:+.0f} dB"
                frames += 1
                if not outcome.committed or sequence is None or sequence.result_cycle is None:
                    failures.append(f"{label}: no sequence result")
                    continue
                d0 = outcome.units["fpd"].fp_offset
                if abs(sequence.fp_offset - d0) > 3:
                    failures.append(f"{label}: d0 {d0}, d1 {sequence.fp_offset}")
    assert not failures, f"{len(failures)} of {frames} frames: " + "; ".join(failures)


CASES = ["weak_first_path_in_sequence", "block_sidelobe_held", "first_path_beyond_half_symbol"]
EXPECTED_FAILURES: dict[str, str] = {}


@pytest.mark.parametrize(
    "case",
    [pytest.param(case, marks=pytest.mark.xfail(reason=EXPECTED_FAILURES[case], strict=True))
     if case in EXPECTED_FAILURES else case for case in CASES],
)
def test_first_path_window(case):
    run("test_first_path_window", testcase=case)
