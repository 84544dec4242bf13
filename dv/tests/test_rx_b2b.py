from __future__ import annotations

import dataclasses

import cocotb
import numpy as np
import pytest
from cocotb.triggers import RisingEdge

from itc_env import REGISTERS, drive_write_setup, release_write, run, status_mask, time_add, time_difference
from model import channel
from model.receive import ReceiveChain, port_stream_from_reception
from model.timebase import LANES, TB_STEP, TIME_MASK
from model.trk import ItcTrk
from model.tx import CHIP_UNITS, immediate_chip0
from test_rx import (
    ANTENNAS,
    CODE_31,
    RECEIVE_LEAD_CYCLES,
    RF_RX_ON,
    SETTLE_CYCLES,
    Frame,
    boot,
    check_receive,
    configure,
    each,
    expected_status,
    launch,
    level_edges,
    make_frame,
    model_receive,
    player_start,
    read_cir,
    read_group,
    receive_frame,
    report,
    require,
    rx_config,
    single_link,
    wait_for_cycle,
)
from test_rx_track import LEAD_SYMBOLS, peak_snr, track_config

ANTENNA_DELAYS = (0.0, 23.0, 58.0, 83.0)
PEAK_TO_NOISE_DB = 30.0
ADC_GAIN = 9.0
TAIL_CYCLES = 800
TURN_DELAY_CYCLES = 64
OP_RECEIVE = 1
OP_TRANSMIT = 2

CONFIG = track_config(code=CODE_31, peak_tap=40)


# stimulus

def air_link(seed: int) -> channel.Channel:
    return channel.Channel(delay=1000.0, antenna_delays=ANTENNA_DELAYS, antenna_phases=(0.0, 0.4, -1.1, 2.0),
                           clock_offset_ppm=12.0, snr_db=peak_snr(CONFIG), snr_mode="peak", adc_gain=ADC_GAIN,
                           seed=seed)


def frame_chips(cfg) -> np.ndarray:
    code = np.asarray(cfg.code, dtype=np.int64)
    return np.concatenate([np.tile(code, cfg.preamble), *[code * sign for sign in cfg.pattern]])


def two_frames(cfg, link, player_time: int, second_after_units: int, cycles: int) -> Frame:
    """Frame 1 from LEAD_SYMBOLS after the receive opens, and frame 2 second_after_units after the marker of
    frame 1 at the transmitter. Frame.marker_tx is the marker of frame 1."""
    chips = frame_chips(cfg)
    first_chip = player_time + TB_STEP * RECEIVE_LEAD_CYCLES + int(64 * LEAD_SYMBOLS * cfg.period)
    times = first_chip + CHIP_UNITS * np.arange(chips.size, dtype=np.int64)
    marker = first_chip + CHIP_UNITS * chips.size
    all_chips = chips
    all_times = times
    if second_after_units is not None:
        all_chips = np.concatenate([chips, chips])
        all_times = np.concatenate([times, times + (marker - first_chip) + second_after_units])
    reception = link.generate(all_chips, all_times, player_time, cycles)
    ports = [port_stream_from_reception(reception, antenna) for antenna in range(link.antennas)]
    return Frame(cfg, player_time, time_add(player_time, TB_STEP * RECEIVE_LEAD_CYCLES), first_chip & TIME_MASK,
                 marker & TIME_MASK, reception, ports, RECEIVE_LEAD_CYCLES + 1)


def row_of(frame: Frame, time: int) -> int:
    return time_difference(time, frame.player_time) // TB_STEP


# port-level steps

async def write_in_cycle(tb, antenna, address: int, value: int, access_time: int) -> None:
    """A write whose access phase is the cycle with tb_time == access_time, driven on the pins."""
    handle = antenna.handle
    assert antenna.apb.idle, f"antenna {antenna.index}: the APB master is busy"
    await tb.timebase.wait_until(time_add(access_time, -TB_STEP))
    drive_write_setup(handle, address, value)
    await RisingEdge(tb.clk)
    handle.apb_penable.value = 1
    await RisingEdge(tb.clk)
    ready = int(handle.apb_pready.value)
    seen = int(tb.dut.tb_time.value)
    release_write(handle)
    assert ready and seen == access_time, f"antenna {antenna.index}: CMD access not completed at 0x{access_time:010x}"


def command_word(operation: int, turn: bool = False) -> int:
    return operation | int(turn) << 8


async def compare_group(antenna, outcome, label: str) -> list[str]:
    failures = []
    if outcome.group is None:
        return [f"antenna {antenna.index} {label}: the model has no group"]
    group = await read_group(antenna, outcome.group.keys())
    for address, value in outcome.group.items():
        if group[address] != value:
            failures.append(f"antenna {antenna.index} {label}: 0x{address:04x} reads 0x{group[address]:08x}, "
                            f"model 0x{value:08x}")
    return failures


async def compare_cir(antenna, outcome, period: int, label: str) -> list[str]:
    cir_i, cir_q = await read_cir(antenna, period)
    wrong = np.flatnonzero((cir_i != (outcome.cir_i & 0xFFFFFFFF)) | (cir_q != (outcome.cir_q & 0xFFFFFFFF)))
    return [f"antenna {antenna.index} {label}: {wrong.size} CIR0 taps differ from tap {int(wrong[0])}"] \
        if wrong.size else []


async def receive_edges(antenna, frame: Frame, outcomes) -> list[str]:
    """rf_rx_on rises at every modelled start and falls after every modelled end, in order."""
    times, data = await antenna.event_recorder.read()
    rises = level_edges(times, data, RF_RX_ON, rising=True)
    falls = level_edges(times, data, RF_RX_ON, rising=False)
    expected_rises = [frame.time_of(outcome.start) for outcome in outcomes]
    expected_falls = [frame.time_of(outcome.end + 1) for outcome in outcomes]
    failures = []
    if rises != expected_rises:
        failures.append(f"antenna {antenna.index}: rf_rx_on rose at {[hex(t) for t in rises]}, model "
                        f"{[hex(t) for t in expected_rises]}")
    if falls != expected_falls:
        failures.append(f"antenna {antenna.index}: rf_rx_on fell at {[hex(t) for t in falls]}, model "
                        f"{[hex(t) for t in expected_falls]}")
    return failures


class FlagWatch:
    """tb_time of every rise of framed and of seeded on trk_acq_stream (trk_stream_t from its most significant
    bit: valid, hold, framed, seeded)."""

    FRAMED_FROM_TOP = 3
    SEEDED_FROM_TOP = 4

    def __init__(self, tb, antenna):
        self.tb = tb
        self.stream = antenna.handle.u_dut.trk_acq_stream
        self.rises = {"framed": [], "seeded": []}
        self.task = cocotb.start_soon(self._watch())

    async def _watch(self):
        last = {"framed": 0, "seeded": 0}
        while True:
            await RisingEdge(self.tb.clk)
            value = self.stream.value
            word = int(value) if value.is_resolvable else 0
            width = len(value)
            for name, place in (("framed", self.FRAMED_FROM_TOP), ("seeded", self.SEEDED_FROM_TOP)):
                now = (word >> (width - place)) & 1
                if now and not last[name]:
                    self.rises[name].append(int(self.tb.dut.tb_time.value))
                last[name] = now

    def stop(self):
        self.task.cancel()


def modelled_rises(frame: Frame, outcome) -> dict[str, int]:
    """tb_time of the framed and seeded rises of one model receive on trk_acq_stream."""
    tracked = outcome.units["trk"]
    first_row = int(np.flatnonzero(tracked.framed)[0])
    return {"framed": frame.time_of(ItcTrk().output_cycle(outcome.start, first_row)),
            "seeded": frame.time_of(outcome.units["seeded_cycle"])}


async def flag_failures(watch: FlagWatch, frame: Frame, outcome, after: int, label: str) -> list[str]:
    failures = []
    for name, expected in modelled_rises(frame, outcome).items():
        seen = [time for time in watch.rises[name] if time_difference(time, after) > 0]
        if seen[:1] != [expected]:
            failures.append(f"antenna {label}: {name} rose at {[hex(time) for time in seen[:2]]}, model "
                            f"0x{expected:010x}")
    return failures


def second_receive(frame: Frame, index: int, start: int, number: int):
    return ReceiveChain().run(frame.cfg, frame.ports[index], start, frame=number, settle_cycles=SETTLE_CYCLES)


# tests

@cocotb.test()
async def receive_in_first_accepted_cycle(dut):
    """Frame 2 follows the marker of frame 1 on the air without a gap. When receive 1 ends in cycle e, a
    RECEIVE command in cycle e - 1 is refused with BUSY (instance 0), and one in cycle e is accepted and
    starts in e + 3 while the stream of frame 2 is in the pipeline under the framing of receive 1
    (instances 1 to 3). Receive 2 must equal a receive of the model started there from reset."""
    tb = await boot(dut)
    cfg = CONFIG
    await each(tb.antennas, configure, cfg)
    symbol_cycles = 8 * cfg.code_len * 64 / TB_STEP
    cycles = int((LEAD_SYMBOLS + 2 * (cfg.preamble + len(cfg.pattern))) * symbol_cycles) + RECEIVE_LEAD_CYCLES \
        + TAIL_CYCLES
    frame = two_frames(cfg, air_link(seed=5100), player_start(tb), 0, cycles)
    model_receive(frame)
    require(frame, lambda outcome: outcome.committed, "receive 1 does not commit on the model")
    ends = [outcome.end for outcome in frame.outcomes]
    firsts = list(frame.outcomes)
    seconds = [None] + [second_receive(frame, index, ends[index] + 3, 2) for index in range(1, ANTENNAS)]
    for index in range(1, ANTENNAS):
        assert seconds[index].committed, f"antenna {index}: receive 2 does not commit on the model " \
                                         f"{seconds[index].events}"

    watches = [FlagWatch(tb, antenna) for antenna in tb.antennas]
    await launch(tb, frame, range(ANTENNAS))
    cmd = REGISTERS["CMD"].address
    tasks = [cocotb.start_soon(write_in_cycle(tb, tb[index], cmd, command_word(OP_RECEIVE),
                                              frame.time_of(ends[index] - (1 if index == 0 else 0))))
             for index in range(ANTENNAS)]
    for task in tasks:
        await task

    # the group of receive 1 before receive 2 overwrites it
    failures = []
    for index in range(ANTENNAS):
        failures += await compare_group(tb[index], firsts[index], "receive 1")
    await wait_for_cycle(tb, frame, max(outcome.end for outcome in seconds[1:]) + 4)
    for watch in watches:
        watch.stop()

    busy = status_mask("BUSY")
    for index in range(ANTENNAS):
        antenna = tb[index]
        status = await antenna.read("STATUS")
        outcomes = [firsts[index]] if index == 0 else [firsts[index], seconds[index]]
        failures += await flag_failures(watches[index], frame, firsts[index], frame.player_time, f"{index} receive 1")
        expected = expected_status(firsts[index]) | (busy if index == 0 else expected_status(seconds[index]))
        if status != expected:
            failures.append(f"antenna {index}: STATUS 0x{status:08x}, expected 0x{expected:08x}")
        if index:
            failures += await flag_failures(watches[index], frame, seconds[index], frame.time_of(ends[index]),
                                            f"{index} receive 2")
            failures += await compare_group(antenna, seconds[index], "receive 2")
            failures += await compare_cir(antenna, seconds[index], cfg.period, "receive 2")
        failures += await receive_edges(antenna, frame, outcomes)
    report(failures)


@cocotb.test()
async def turnaround_after_receive(dut):
    """Receive 1 ends in cycle e, a TRANSMIT with TURN in cycle e starts at once, and the turnaround receive
    opens TURN_DELAY after the transmit marker with no abort since receive 1. Frame 2 comes on the air after
    it opens, and the turnaround receive must equal a receive of the model started there from reset."""
    tb = await boot(dut)
    cfg = CONFIG
    await each(tb.antennas, configure, cfg)
    await each(tb.antennas, lambda antenna: antenna.write("TURN_DELAY", TURN_DELAY_CYCLES * TB_STEP))
    symbol_units = 64 * cfg.period
    frame_units = CHIP_UNITS * frame_chips(cfg).size
    link = air_link(seed=5200)
    player_time = player_start(tb)
    # frame 1, the transmit and frame 2
    cycles = int((LEAD_SYMBOLS * symbol_units + 3 * frame_units) / TB_STEP) + RECEIVE_LEAD_CYCLES \
        + 2 * TURN_DELAY_CYCLES + 3 * TAIL_CYCLES

    # receive 1 alone sets the command cycles, and frame 2 is placed after the latest turnaround opening
    single = two_frames(cfg, link, player_time, None, cycles)
    model_receive(single)
    require(single, lambda outcome: outcome.committed, "receive 1 does not commit on the model")
    ends = [outcome.end for outcome in single.outcomes]
    opens = []
    for index in range(ANTENNAS):
        chip0 = immediate_chip0(time_add(single.time_of(ends[index]), 3 * TB_STEP))
        turn_time = time_add(chip0, frame_units + TURN_DELAY_CYCLES * TB_STEP)
        opens.append(row_of(single, turn_time) + 1)
    latest = single.time_of(max(opens))
    second_after = time_difference(latest, single.marker_tx) + int(LEAD_SYMBOLS * symbol_units)
    frame = two_frames(cfg, link, player_time, second_after, cycles)
    model_receive(frame)
    firsts = list(frame.outcomes)
    for index in range(ANTENNAS):
        assert firsts[index].end == ends[index] and firsts[index].group == single.outcomes[index].group, \
            f"antenna {index}: frame 2 changes receive 1 on the model"
    turns = [second_receive(frame, index, opens[index], 3) for index in range(ANTENNAS)]
    for index, outcome in enumerate(turns):
        assert outcome.committed, f"antenna {index}: the turnaround receive does not commit on the model " \
                                  f"{outcome.events}"

    watches = [FlagWatch(tb, antenna) for antenna in tb.antennas]
    await launch(tb, frame, range(ANTENNAS))
    cmd = REGISTERS["CMD"].address
    tasks = [cocotb.start_soon(write_in_cycle(tb, tb[index], cmd, command_word(OP_TRANSMIT, turn=True),
                                              frame.time_of(ends[index])))
             for index in range(ANTENNAS)]
    for task in tasks:
        await task
    failures = []
    for index in range(ANTENNAS):
        failures += await compare_group(tb[index], firsts[index], "receive 1")
    await wait_for_cycle(tb, frame, max(outcome.end for outcome in turns) + 4)
    for watch in watches:
        watch.stop()

    for index in range(ANTENNAS):
        antenna = tb[index]
        status = await antenna.read("STATUS")
        expected = expected_status(firsts[index]) | expected_status(turns[index]) | status_mask("TX_DONE")
        if status != expected:
            failures.append(f"antenna {index}: STATUS 0x{status:08x}, expected 0x{expected:08x}")
        failures += await flag_failures(watches[index], frame, turns[index], frame.time_of(ends[index]),
                                        f"{index} turnaround receive")
        failures += await compare_group(antenna, turns[index], "turnaround receive")
        failures += await compare_cir(antenna, turns[index], cfg.period, "turnaround receive")
        failures += await receive_edges(antenna, frame, [firsts[index], turns[index]])
    report(failures)


# instance: (peak tap, extra delay in units); each puts tap p of the unframed labels on a lane ahead of the
# first symbol start in the first framed cycle
TAP_AHEAD = [(41, 0.0), (39, -256.0), (42, 128.0), (41, 0.0)]
TAP_AHEAD_DELAY = 542.1


def tap_p_ahead(cfg):
    def check(outcome) -> bool:
        acq = outcome.units["acq"]
        starts = np.flatnonzero(acq.sym_start.reshape(-1))
        if not starts.size:
            return False
        row, lane = divmod(int(starts[0]), LANES)
        return bool(acq.framed[row]) and cfg.peak_tap in acq.tap[row, :lane].tolist()
    return check


@cocotb.test()
async def tap_p_ahead_of_first_symbol(dut):
    """Noiseless L = 31 with the tracking latency of now: in the first framed cycle a lane ahead of the first
    symbol start carries tap p. The lane belongs to no symbol, and every instance must match the model."""
    tb = await boot(dut)
    configs = [rx_config(code=CODE_31, peak_tap=peak, preamble=32) for peak, _ in TAP_AHEAD]
    for antenna, cfg in zip(tb.antennas, configs):
        await configure(antenna, cfg)
    link = single_link(delay=TAP_AHEAD_DELAY, delays=[extra for _, extra in TAP_AHEAD], phases=(0.0,) * ANTENNAS)
    frame = make_frame(configs[0], link, player_start(tb))
    frame.outcomes = [ReceiveChain().run(cfg, ports, frame.start, settle_cycles=SETTLE_CYCLES)
                      for cfg, ports in zip(configs, frame.ports)]
    for index, (cfg, outcome) in enumerate(zip(configs, frame.outcomes)):
        assert tap_p_ahead(cfg)(outcome), f"antenna {index}: no tap-p lane ahead of the first symbol start"
        assert outcome.committed, f"antenna {index}: {outcome.events}"
    await receive_frame(tb, frame, configure_first=False)
    failures = []
    for index, cfg in enumerate(configs):
        single = dataclasses.replace(frame, cfg=cfg)
        failures += await check_receive(tb, single, [index])
    report(failures)


B2B_TESTS = ["receive_in_first_accepted_cycle", "turnaround_after_receive", "tap_p_ahead_of_first_symbol"]
# cases that the RTL fails, each with its reason
EXPECTED_FAILURES: dict[str, str] = {}


@pytest.mark.parametrize(
    "case",
    [pytest.param(case, marks=pytest.mark.xfail(reason=EXPECTED_FAILURES[case], strict=True))
     if case in EXPECTED_FAILURES else case for case in B2B_TESTS],
)
def test_rx_b2b(case):
    run("test_rx_b2b", testcase=case)
