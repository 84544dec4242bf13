from __future__ import annotations

from dataclasses import dataclass, field

import cocotb
import numpy as np
import pytest
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from itc_env import REGISTERS, STATUS_BITS, Testbench, run, status_mask, time_add, time_difference
from model import channel
from model.cir import ItcCir
from model.receive import FP_VALUE, RX_INFO, ReceiveChain, RxConfig, msequence, port_stream_from_reception
from model.timebase import LANES, TB_STEP, TIME_MASK

ANTENNAS = 4
PLAYER_LEAD_CYCLES = 64
RECEIVE_LEAD_CYCLES = 16
TAIL_CYCLES = 800
SETTLE_CYCLES = 8
IRQ_ALL = status_mask(*STATUS_BITS)
CIR0 = 0x4000
CIR1 = 0x6000
HALF_NS = 32
INVARIANT_UNITS = 3.0
LATENCY_LIMIT_CYCLES = 600
PHASE_TOLERANCE = 0.05
RF_RX_ON = 1
IRQ = 8
CARRIER_HZ = channel.DEFAULT_CARRIER_HZ
BOOT_TIME = 0x00_1234_5600

CODE_31 = msequence(5)
CODE_127 = msequence(7)
CODE_8 = (1, 0, 0, 1, -1, 0, 0, 1)
PATTERN = (1, -1, 1, 1, -1, -1, 1, -1)


def rx_config(code=CODE_31, **changes) -> RxConfig:
    base = RxConfig(code=tuple(code), preamble=48, pattern=PATTERN, match_min=len(PATTERN), acc_symbols=16,
                    lock_symbols=4, peak_tap=40, noise_mult=0x30, peak_frac=0xF0, noise_log2=4, sb_window=16,
                    agc_enable=False, gain_init=12, window_log2=6, dc_shift=0, nco_freq=0)
    return base.replace(**changes)


@dataclass
class Frame:
    """One transmitted frame as the four antennas receive it, with the model of every instance."""

    cfg: RxConfig
    player_time: int
    start_time: int
    first_chip: int
    marker_tx: int
    reception: object
    ports: list
    start: int
    outcomes: list = field(default_factory=list)

    def time_of(self, cycle: int) -> int:
        """tb_time of a port row, past the stimulus at +192 per cycle."""
        tb = self.ports[0].tb if self.ports else np.zeros(0, dtype=np.int64)
        if 0 <= cycle < tb.size:
            return int(tb[cycle])
        if cycle >= tb.size > 0:
            return (int(tb[-1]) + TB_STEP * (cycle - tb.size + 1)) & TIME_MASK
        return (self.player_time + TB_STEP * cycle) & TIME_MASK

    def jump(self, row: int, new_time: int, sync: bool = True) -> None:
        """A step of the timebase to new_time in one port row, with tb_sync there if sync."""
        for ports in self.ports:
            ports.tb[row:] = (new_time + TB_STEP * np.arange(ports.tb.size - row, dtype=np.int64)) & TIME_MASK
            ports.tb_sync[row] = sync

    def arrival(self, antenna: int = 0) -> float:
        return self.reception.arrival_time(self.marker_tx, antenna)


def make_frame(cfg: RxConfig, link: channel.Channel, player_time: int, preamble: int | None = None,
               pattern=None, lead_symbols: float = 3.3, tail_cycles: int = TAIL_CYCLES,
               receive_lead: int = RECEIVE_LEAD_CYCLES) -> Frame:
    """Chips of preamble and pattern sent after the receive opens, and the per-antenna port streams."""
    preamble = cfg.preamble if preamble is None else preamble
    pattern = cfg.pattern if pattern is None else pattern
    code = np.asarray(cfg.code, dtype=np.int64)
    chips = np.concatenate([np.tile(code, preamble), *[code * sign for sign in pattern]])
    start_time = time_add(player_time, TB_STEP * receive_lead)
    first_chip = player_time + TB_STEP * receive_lead + int(64 * lead_symbols * cfg.period)
    chip_times = first_chip + 512 * np.arange(chips.size, dtype=np.int64)
    marker_tx = first_chip + 512 * chips.size
    span = (first_chip - player_time + 512 * chips.size) // TB_STEP + tail_cycles
    reception = link.generate(chips, chip_times, player_time, int(span))
    ports = [port_stream_from_reception(reception, antenna) for antenna in range(link.antennas)]
    start = receive_lead + 1
    return Frame(cfg, player_time, start_time, first_chip % (1 << 40), marker_tx % (1 << 40), reception, ports, start)


def model_receive(frame: Frame, frame_number: int = 1, **options):
    frame.outcomes = [ReceiveChain().run(frame.cfg, ports, frame.start, frame=frame_number,
                                         settle_cycles=SETTLE_CYCLES, **options) for ports in frame.ports]
    return frame.outcomes


def single_link(delays=(0.0, 23.0, 58.0, 83.0), delay: float = 1000.0, phases=(0.0, 0.0, 0.0, 0.0), **options):
    return channel.Channel(delay=delay, antenna_delays=tuple(delays), antenna_phases=tuple(phases), **options)


def fraction_of_arrival(frame: Frame, antenna: int) -> float:
    """Position of the marker arrival between two samples, in samples."""
    offset = (frame.arrival(antenna) - frame.player_time) % (1 << 40)
    return (offset / 64.0) % 1.0


# model expectations

def expected_status(outcome) -> int:
    return status_mask(*outcome.events)


def signed32(value: int) -> int:
    value &= 0xFFFFFFFF
    return value - (1 << 32) if value >> 31 else value


FIRST_PATH_I = FP_VALUE + 8
FIRST_PATH_Q = FP_VALUE + 12


def first_path_phase(group: dict) -> float:
    return float(np.angle(signed32(group[FIRST_PATH_I]) + 1j * signed32(group[FIRST_PATH_Q])))


# testbench steps

async def each(antennas, step, *args):
    tasks = [cocotb.start_soon(step(antenna, *args)) for antenna in antennas]
    return [await task for task in tasks]


async def configure(antenna, cfg: RxConfig):
    for address, value in cfg.registers().items():
        await antenna.write_address(address, value)
    await antenna.write("IRQ_EN", IRQ_ALL)


async def start_receive(antenna, start_time: int):
    await antenna.write_start_time(start_time)
    await antenna.command("RECEIVE", when="AT_TIME")


async def launch(tb, frame: Frame, antennas):
    """Arm the players and the timed receives of the frame."""
    for index in antennas:
        tb[index].arm_adc(frame.reception.i[index], frame.reception.q[index], frame.player_time,
                          frame.reception.valid)
    await RisingEdge(tb.clk)
    await each([tb[index] for index in antennas], start_receive, frame.start_time)
    lead = time_difference(frame.start_time, tb.time)
    assert lead > 0, "the receive start time passed before the command was accepted"


async def wait_for_cycle(tb, frame: Frame, cycle: int):
    target = frame.time_of(cycle)
    remaining = time_difference(target, tb.time) // TB_STEP
    if remaining > 0:
        await tb.cycles(remaining)


async def read_group(antenna, keys) -> dict:
    return {address: await antenna.read_address(address) for address in keys}


async def read_cir(antenna, period: int, base: int = CIR0):
    values_i, values_q = [], []
    for tap in range(period):
        values_i.append(await antenna.read_address(base + 8 * tap))
        values_q.append(await antenna.read_address(base + 8 * tap + 4))
    return np.array(values_i, dtype=np.int64), np.array(values_q, dtype=np.int64)


async def check_receive(tb, frame: Frame, antennas, frame_number: int = 1, read_cir_taps: bool = True,
                        end_edges: bool | None = None):
    """Compare STATUS, the group, CIR0, the gain pulses and the rf_rx_on and irq edges with the model.

    The end edges of a receive that ends on the start-of-frame result (commit or CIR_SHORT) are left to
    commit_timing unless end_edges is set, so that the data checks of the other tests stand on their own.
    """
    failures = []
    for index in antennas:
        antenna = tb[index]
        outcome = frame.outcomes[index]
        status = await antenna.read("STATUS")
        if status != expected_status(outcome):
            failures.append(f"antenna {index}: STATUS 0x{status:08x}, model 0x{expected_status(outcome):08x} "
                            f"{outcome.events}")
        info = await antenna.read_address(RX_INFO)
        if outcome.group is None:
            if info & (1 << 16) and (info & 0xFFFF) == frame_number:
                failures.append(f"antenna {index}: a group of frame {frame_number} committed, model has none")
        else:
            group = await read_group(antenna, outcome.group.keys())
            for address, value in outcome.group.items():
                if group[address] != value:
                    failures.append(f"antenna {index}: 0x{address:04x} reads 0x{group[address]:08x}, "
                                    f"model 0x{value:08x}")
            if read_cir_taps:
                cir_i, cir_q = await read_cir(antenna, frame.cfg.period)
                expected_i = outcome.cir_i & 0xFFFFFFFF
                expected_q = outcome.cir_q & 0xFFFFFFFF
                wrong = np.flatnonzero((cir_i != expected_i) | (cir_q != expected_q))
                if wrong.size:
                    tap = int(wrong[0])
                    failures.append(f"antenna {index}: {wrong.size} CIR0 taps differ, first tap {tap} reads "
                                    f"({signed32(int(cir_i[tap]))}, {signed32(int(cir_q[tap]))}), model "
                                    f"({int(outcome.cir_i[tap])}, {int(outcome.cir_q[tap])})")
        from_result = "RX_TS" in outcome.events or "CIR_SHORT" in outcome.events
        check_end = (not from_result) if end_edges is None else end_edges
        failures += await check_edges(antenna, frame, outcome, check_end)
    return failures


def level_edges(times, data, bit: int, rising: bool) -> list[int]:
    """tb_time of every rising or falling edge of one bit of the event recorder."""
    previous = np.concatenate([[0], data[:-1]])
    now_high = (data & bit) != 0
    was_high = (previous & bit) != 0
    chosen = now_high & ~was_high if rising else was_high & ~now_high
    return [int(time) for time in np.asarray(times)[chosen]]


async def check_edges(antenna, frame: Frame, outcome, check_end: bool = True) -> list[str]:
    failures = []
    times, data = await antenna.event_recorder.read()
    rx_rise = level_edges(times, data, RF_RX_ON, rising=True)
    rx_fall = level_edges(times, data, RF_RX_ON, rising=False)
    irq_rise = level_edges(times, data, IRQ, rising=True)
    if rx_rise[:1] != [frame.time_of(outcome.start)]:
        failures.append(f"antenna {antenna.index}: rf_rx_on rose at {[hex(t) for t in rx_rise]}, model "
                        f"0x{frame.time_of(outcome.start):010x}")
    if outcome.end is not None and check_end:
        expected = frame.time_of(outcome.end + 1)
        if rx_fall[:1] != [expected]:
            failures.append(f"antenna {antenna.index}: rf_rx_on fell at {[hex(t) for t in rx_fall]}, model "
                            f"0x{expected:010x}")
        if irq_rise[:1] != [expected]:
            failures.append(f"antenna {antenna.index}: irq rose at {[hex(t) for t in irq_rise]}, model "
                            f"0x{expected:010x}")
    gain_times, gain_codes = await antenna.gain_recorder.read()
    recorded = [(int(t), int(c)) for t, c in zip(gain_times, gain_codes)]
    modelled = [(frame.time_of(event.cycle), event.code) for event in outcome.gain_events]
    if recorded != modelled:
        failures.append(f"antenna {antenna.index}: gain pulses {[(hex(t), c) for t, c in recorded]}, model "
                        f"{[(hex(t), c) for t, c in modelled]}")
    return failures


def report(failures):
    assert not failures, "\n".join(failures)


async def boot(dut, start_time: int = BOOT_TIME):
    tb = Testbench(dut)
    await tb.start(start_time=start_time)
    return tb


async def receive_frame(tb, frame: Frame, antennas=range(ANTENNAS), frame_number: int = 1, configure_first=True):
    if configure_first:
        await each([tb[index] for index in antennas], configure, frame.cfg)
    await launch(tb, frame, antennas)
    ends = [outcome.end for outcome in frame.outcomes]
    assert all(end is not None for end in ends), "the model receive does not end inside the stimulus"
    await wait_for_cycle(tb, frame, max(ends) + 4)


def player_start(tb) -> int:
    return time_add(tb.time, TB_STEP * PLAYER_LEAD_CYCLES)


async def read_timestamp(antenna) -> int:
    low = await antenna.read("RX_TS_LO")
    high = await antenna.read("RX_TS_HI")
    return low | (high & 0xFF) << 32


def arrival_error(frame: Frame, timestamp: int, antenna: int) -> float:
    """Timestamp minus the antenna delay, against the true arrival at antenna 0, in 1/64 ns."""
    truth = frame.arrival(0)
    whole = int(np.floor(truth))
    return time_difference(timestamp, whole) - (truth - whole) - frame.reception.channel.antenna_delays[antenna]


async def check_physics(dut, tb, frame: Frame, link, antennas=range(ANTENNAS), phases: bool = True,
                        limit: float = HALF_NS) -> list[str]:
    """Timestamps within `limit` units of the arrival and first-path phases against the antenna delays."""
    failures = []
    angles = {}
    for index in antennas:
        timestamp = await read_timestamp(tb[index])
        error = arrival_error(frame, timestamp, index)
        dut._log.info(f"antenna {index}: timestamp 0x{timestamp:010x}, minus antenna delay "
                      f"{error:+.1f} units from the arrival")
        if abs(error) > limit:
            failures.append(f"antenna {index}: timestamp minus antenna delay is {error:+.1f} units from the arrival")
        angles[index] = first_path_phase(await read_group(tb[index], [FIRST_PATH_I, FIRST_PATH_Q]))
    if phases:
        reference = min(antennas)
        for index in antennas:
            if index == reference:
                continue
            delay_s = (link.antenna_delays[index] - link.antenna_delays[reference]) / 64e9
            expected = (-2.0 * np.pi * CARRIER_HZ * delay_s + link.antenna_phases[index]
                        - link.antenna_phases[reference])
            seen = angles[index] - angles[reference]
            difference = float(np.angle(np.exp(1j * (seen - expected))))
            dut._log.info(f"antenna {index}: first-path phase difference {seen:+.3f} rad, "
                          f"channel {float(np.angle(np.exp(1j * expected))):+.3f} rad")
            if abs(difference) > PHASE_TOLERANCE:
                failures.append(f"antenna {index}: first-path phase difference off by {difference:+.3f} rad")
    return failures


def require(frame: Frame, condition, message: str) -> None:
    """A precondition of the test case on the model, so that the case covers what it names."""
    for index, outcome in enumerate(frame.outcomes):
        assert condition(outcome), f"antenna {index}: {message} ({outcome.events})"


def near_peak(outcome, taps: int = 4) -> bool:
    """Acquisition placed the correlation peak within a few taps of p."""
    return outcome.committed and abs(outcome.units["fpd"].fp_offset) <= taps


class CommandWatch:
    """tb_time of the cycle in which a CMD write has PREADY high."""

    def __init__(self, tb, antenna):
        self.tb = tb
        self.handle = antenna.handle
        self.times: list[int] = []
        self.task = cocotb.start_soon(self._watch())

    async def _watch(self):
        address = REGISTERS["CMD"].address
        while True:
            await RisingEdge(self.tb.clk)
            handle = self.handle
            if (int(handle.apb_psel.value) and int(handle.apb_penable.value) and int(handle.apb_pready.value)
                    and int(handle.apb_pwrite.value) and int(handle.apb_paddr.value) == address):
                self.times.append(int(self.tb.dut.tb_time.value))

    def stop(self):
        self.task.cancel()


async def clear_records(antenna):
    await antenna.clear_status()
    for recorder in antenna.recorders:
        await recorder.clear()


# tests

@cocotb.test()
async def single_path(dut):
    """Noiseless single path, four antennas with their own delays, bit-exact with the model."""
    tb = await boot(dut)
    cfg = rx_config()
    link = single_link()
    await each(tb.antennas, configure, cfg)
    frame = make_frame(cfg, link, player_start(tb))
    model_receive(frame)
    require(frame, near_peak, "the peak is not placed at the programmed tap")
    for index in range(ANTENNAS):
        assert abs(fraction_of_arrival(frame, index) - 0.5) > 0.1, \
            "an arrival lies too close to the middle between two samples for the half-nanosecond check"
    await receive_frame(tb, frame, configure_first=False)
    failures = await check_receive(tb, frame, range(ANTENNAS))
    failures += await check_physics(dut, tb, frame, link, limit=INVARIANT_UNITS)
    report(failures)


@cocotb.test()
async def commit_timing(dut):
    """The group commits, rf_rx_on falls and irq rises in the cycles that the model gives."""
    tb = await boot(dut)
    cfg = rx_config()
    await each(tb.antennas, configure, cfg)
    frame = make_frame(cfg, single_link(), player_start(tb))
    model_receive(frame)
    await receive_frame(tb, frame, configure_first=False)
    report(await check_receive(tb, frame, range(ANTENNAS), read_cir_taps=False, end_edges=True))


@cocotb.test()
async def first_path_timing(dut):
    """The first-path result comes after the match, so it sets the commit cycle.

    L = 8 with an accumulation that ends just before the pattern.
    """
    tb = await boot(dut)
    cfg = rx_config(code=CODE_8, peak_tap=4, preamble=27, pattern=(1, -1, 1, -1), match_min=4, sb_window=8)
    await each(tb.antennas, configure, cfg)
    frame = make_frame(cfg, single_link(), player_start(tb))
    model_receive(frame)
    require(frame, lambda outcome: outcome.committed
                   and outcome.units["fpd"].cycle > outcome.units["sfd"].match_cycle,
                   "the first-path result is not the last input of the commit")
    await receive_frame(tb, frame, configure_first=False)
    report(await check_receive(tb, frame, range(ANTENNAS), end_edges=True))


@cocotb.test()
async def timestamp_latency(dut):
    """Target: the timestamp is ready at most 600 cycles after the end of the start-of-frame pattern.

    L = 127 with the peak at tap N - 1 is the longest case of the start-of-frame unit. The noise makes
    acquisition verify the peak lag itself, so that the prompt lag is the last lag of the pattern.
    """
    tb = await boot(dut)
    cfg = rx_config(code=CODE_127, peak_tap=1015, preamble=32)
    await each(tb.antennas, configure, cfg)
    frame = make_frame(cfg, single_link(snr_db=0.0, seed=5), player_start(tb))
    model_receive(frame)
    require(frame, lambda outcome: outcome.committed and abs(outcome.units["fpd"].fp_offset) <= 2,
                   "the peak is not placed at the programmed tap")
    await receive_frame(tb, frame, configure_first=False)
    failures = await check_receive(tb, frame, range(ANTENNAS), read_cir_taps=False)
    for index in range(ANTENNAS):
        times, data = await tb[index].event_recorder.read()
        rises = level_edges(times, data, IRQ, rising=True)
        assert rises, f"antenna {index}: irq never rose"
        # the group commits in the cycle before irq is seen
        ready = time_add(rises[0], -TB_STEP)
        latency = (time_difference(ready, int(np.floor(frame.arrival(index))))) / TB_STEP
        modelled = time_difference(frame.time_of(frame.outcomes[index].ready_cycle),
                                   int(np.floor(frame.arrival(index)))) / TB_STEP
        dut._log.info(f"antenna {index}: timestamp ready {latency:.1f} cycles after the end of the pattern "
                      f"(model {modelled:.1f})")
        if latency > LATENCY_LIMIT_CYCLES:
            failures.append(f"antenna {index}: timestamp ready {latency:.1f} cycles after the pattern")
    report(failures)


@cocotb.test()
async def timebase_wrap(dut):
    """The timebase wraps through 2^40 during the accumulation."""
    tb = await boot(dut, start_time=(1 << 40) - TB_STEP * 6000)
    cfg = rx_config()
    await each(tb.antennas, configure, cfg)
    wrap_cycle = 1800
    player_time = ((1 << 40) - TB_STEP * wrap_cycle) & TIME_MASK
    await tb.cycles(time_difference(player_time, tb.time) // TB_STEP - PLAYER_LEAD_CYCLES)
    frame = make_frame(cfg, single_link(), player_time)
    model_receive(frame)
    for outcome in frame.outcomes:
        accumulation = outcome.units["accumulation"]
        records = outcome.units["framing"].records
        first = records[accumulation.first_sym].start_time
        last = records[accumulation.first_sym + cfg.acc_symbols - 1].start_time
        assert last < first, "the timebase does not wrap inside the accumulation"
    await receive_frame(tb, frame, configure_first=False)
    failures = await check_receive(tb, frame, range(ANTENNAS))
    failures += await check_physics(dut, tb, frame, frame.reception.channel)
    report(failures)


@cocotb.test()
async def searchback_wrap(dut):
    """The first path lies before tap 0 of the peak's symbol period, so the searchback wraps."""
    tb = await boot(dut)
    # whole-nanosecond antenna delays keep every instance at the same sample phase
    link = single_link(delays=(0.0, 64.0, 128.0, 192.0), paths=channel.two_path(4.0, 10.0), snr_db=0.0, seed=31)
    cfg = rx_config(peak_tap=0, peak_frac=0x30, sb_window=12)
    await each(tb.antennas, configure, cfg)
    frame = make_frame(cfg, link, player_start(tb))
    model_receive(frame)

    def wraps(outcome):
        fpd = outcome.units.get("fpd")
        return outcome.committed and fpd.fp_tap > cfg.period // 2 > fpd.peak_tap and fpd.fp_offset < 0

    require(frame, wraps, "the first path does not wrap through tap 0")
    await receive_frame(tb, frame, configure_first=False)
    failures = await check_receive(tb, frame, range(ANTENNAS))
    for index in range(ANTENNAS):
        error = arrival_error(frame, await read_timestamp(tb[index]), index)
        dut._log.info(f"antenna {index}: timestamp minus antenna delay {error:+.1f} units from the first path")
        # one symbol late would be 64 N units
        if abs(error) > 2 * 64:
            failures.append(f"antenna {index}: timestamp {error:+.1f} units from the first path")
    report(failures)


def boost(frame: Frame, from_cycle: int, factor: float) -> None:
    """Raise the ADC amplitude of every antenna from one port row on, as a front end would before a step."""
    reception = frame.reception
    for samples in (reception.i, reception.q):
        samples[:, from_cycle:] = np.clip(np.round(samples[:, from_cycle:] * factor), -32, 31)
    frame.ports = [port_stream_from_reception(reception, antenna) for antenna in range(reception.i.shape[0])]


@cocotb.test()
async def gain_step_restart(dut):
    """A gain step in the middle of the accumulation restarts it, and the CIR holds exactly the count."""
    tb = await boot(dut)
    cfg = rx_config(preamble=80, acc_symbols=24, lock_symbols=20, agc_enable=True, gain_init=1, window_log2=6,
                    power_high=600, power_low=0)
    await each(tb.antennas, configure, cfg)
    frame = make_frame(cfg, single_link(), player_start(tb))
    model_receive(frame)
    plain = frame.outcomes[0]
    records = plain.units["framing"].records
    step_row = records[plain.units["accumulation"].first_sym + 8].r + frame.start
    boost(frame, step_row, 1.6)
    model_receive(frame)
    require(frame, lambda outcome: outcome.committed and len(outcome.units["accumulation"].restarts) == 1
                   and len(outcome.gain_events) == 2, "no single restart by a gain step")
    await receive_frame(tb, frame, configure_first=False)
    failures = await check_receive(tb, frame, range(ANTENNAS))
    for index in range(ANTENNAS):
        count = await tb[index].read("RX_ACC_COUNT")
        if count != cfg.acc_symbols:
            failures.append(f"antenna {index}: RX_ACC_COUNT {count}, programmed {cfg.acc_symbols}")
    report(failures)


@cocotb.test()
async def gain_steps_up(dut):
    """A power below the lower limit steps the gain up window by window until it stops at code 31."""
    tb = await boot(dut)
    cfg = rx_config(agc_enable=True, gain_init=28, window_log2=5, power_high=0xFFFF, power_low=0xFFF0)
    await each(tb.antennas, configure, cfg)
    frame = make_frame(cfg, single_link(), player_start(tb))
    model_receive(frame)
    require(frame, lambda outcome: outcome.committed and [event.code for event in outcome.gain_events]
            == [28, 29, 30, 31], "the gain does not step up to 31")
    await receive_frame(tb, frame, configure_first=False)
    report(await check_receive(tb, frame, range(ANTENNAS)))


@cocotb.test()
async def pattern_zero_minus(dut):
    """Start-of-frame pattern (+1, 0, -1, -1): the zero and sign changes are decided and matched."""
    tb = await boot(dut)
    cfg = rx_config(pattern=(1, 0, -1, -1), match_min=4)
    await each(tb.antennas, configure, cfg)
    link = single_link()
    frame = make_frame(cfg, link, player_start(tb))
    model_receive(frame)
    require(frame, lambda outcome: outcome.committed
                   and [d.value for d in outcome.units["sfd"].decisions[-4:]] == [1, 0, -1, -1],
                   "the pattern is not decided as sent")
    await receive_frame(tb, frame, configure_first=False)
    failures = await check_receive(tb, frame, range(ANTENNAS))
    failures += await check_physics(dut, tb, frame, link)
    report(failures)


@cocotb.test()
async def cir_short(dut):
    """An accumulation that runs into the pattern ends the receive with CIR_SHORT and no group. The seed lies
    17 symbols ahead of the pattern, so the pattern is found and the accumulation rule makes the frame short."""
    tb = await boot(dut)
    cfg = rx_config(preamble=26, acc_symbols=24)
    await each(tb.antennas, configure, cfg)
    frame = make_frame(cfg, single_link(), player_start(tb))
    model_receive(frame)
    require(frame, lambda outcome: "CIR_SHORT" in outcome.events and outcome.units["sfd"].match_cycle is not None,
            "no CIR_SHORT after a match")
    await receive_frame(tb, frame, configure_first=False)
    failures = await check_receive(tb, frame, range(ANTENNAS))
    for index in range(ANTENNAS):
        info = await tb[index].read_address(RX_INFO)
        if info & (1 << 16):
            failures.append(f"antenna {index}: RX_INFO 0x{info:08x} shows a group after CIR_SHORT")
    report(failures)


@cocotb.test()
async def code_length_8(dut):
    """L = 8 with zero chips and a negative NCO word."""
    tb = await boot(dut)
    cfg = rx_config(code=CODE_8, peak_tap=20, preamble=64, sb_window=8, nco_freq=(-186_413) & 0xFFFFFFFF)
    await each(tb.antennas, configure, cfg)
    frame = make_frame(cfg, single_link(), player_start(tb))
    model_receive(frame)
    await receive_frame(tb, frame, configure_first=False)
    report(await check_receive(tb, frame, range(ANTENNAS)))


@cocotb.test()
async def code_length_127(dut):
    """L = 127 with DC tracking, with light noise so that acquisition verifies the peak lag."""
    tb = await boot(dut)
    cfg = rx_config(code=CODE_127, peak_tap=300, preamble=32, dc_shift=12)
    link = single_link(snr_db=10.0, seed=127)
    await each(tb.antennas, configure, cfg)
    frame = make_frame(cfg, link, player_start(tb))
    model_receive(frame)
    require(frame, near_peak, "the peak is not placed at the programmed tap")
    await receive_frame(tb, frame, configure_first=False)
    failures = await check_receive(tb, frame, range(ANTENNAS))
    failures += await check_physics(dut, tb, frame, link, phases=False)
    report(failures)


@cocotb.test()
async def noiseless_l127_peak(dut):
    """Noiseless L = 127 at a delay whose sidelobes pass the Trigg-Leach test ahead of the peak lag."""
    tb = await boot(dut)
    cfg = rx_config(code=CODE_127, peak_tap=500, preamble=32)
    link = single_link(delay=3100.0, delays=(0.0, 40.0, 70.0, 105.0))
    await each(tb.antennas, configure, cfg)
    frame = make_frame(cfg, link, player_start(tb))
    model_receive(frame)
    require(frame, near_peak, "the peak is not placed at the programmed tap")

    def moved(outcome):
        detection = outcome.units["detection"]
        return detection.candidate_time != time_add(detection.first_hit_time, 64 * cfg.period)

    require(frame, moved, "the scan keeps the lag of the first hit")
    for index in range(ANTENNAS):
        assert abs(fraction_of_arrival(frame, index) - 0.5) > 0.1, \
            "an arrival lies too close to the middle between two samples for the half-nanosecond check"
    await receive_frame(tb, frame, configure_first=False)
    failures = await check_receive(tb, frame, range(ANTENNAS))
    failures += await check_physics(dut, tb, frame, link)
    report(failures)


@cocotb.test()
async def front_end_first_cycles(dut):
    """The first cycles of a receive leave the front end with their ingest tag and samples, as in the model."""
    tb = await boot(dut)
    cfg = rx_config()
    link = single_link(snr_db=6.0, seed=77)
    await each(tb.antennas, configure, cfg)
    frame = make_frame(cfg, link, player_start(tb))
    model_receive(frame)
    rxin = frame.outcomes[0].units["rxin"]
    stream = tb[0].handle.u_dut.rxin_trk_stream
    beats: list[int] = []
    count = 24

    async def watch():
        # rxin_stream_t from its most significant bit: valid, hold, tag, nco_phase, nco_turns, nco_freq, lanes 2
        # to 0 of (i, q)
        while len(beats) < count:
            await RisingEdge(tb.clk)
            await ReadOnly()
            text = str(stream.value)
            if text[0] == "1":
                beats.append(int(text.replace("x", "0").replace("X", "0").replace("z", "0"), 2)
                             if not stream.value.is_resolvable else int(stream.value))

    watcher = cocotb.start_soon(watch())
    await receive_frame(tb, frame, configure_first=False)
    await watcher
    failures = []
    for row, word in enumerate(beats):
        tag = (word >> 128) & TIME_MASK
        if tag != int(rxin.tag[row]):
            failures.append(f"cycle {row}: tag {tag:#x}, model {int(rxin.tag[row]):#x}")
        phase = (word >> 96) & 0xFFFFFFFF
        frequency = (word >> 48) & 0xFFFFFFFF
        if (phase, frequency) != (int(rxin.nco_phase[row]), int(rxin.nco_words[row])):
            failures.append(f"cycle {row}: NCO phase and word ({phase:#x}, {frequency:#x}), model "
                            f"({int(rxin.nco_phase[row]):#x}, {int(rxin.nco_words[row]):#x})")
        for lane in range(LANES):
            i = (word >> (16 * lane + 8)) & 0xFF
            q = (word >> (16 * lane)) & 0xFF
            i, q = i - ((i & 0x80) << 1), q - ((q & 0x80) << 1)
            if (i, q) != (int(rxin.i[row, lane]), int(rxin.q[row, lane])):
                failures.append(f"cycle {row} lane {lane}: ({i}, {q}), model "
                                f"({int(rxin.i[row, lane])}, {int(rxin.q[row, lane])})")
    report(failures)


@cocotb.test()
async def long_packet(dut):
    """A 127-chip code with 1,024 accumulated symbols in noise, bit-exact."""
    tb = await boot(dut)
    cfg = rx_config(code=CODE_127, peak_tap=500, preamble=1040, acc_symbols=1024, lock_symbols=16,
                    noise_mult=0x40, peak_frac=0x80, noise_log2=8, sb_window=64)
    link = single_link(snr_db=-6.0, seed=1024)
    await each(tb.antennas, configure, cfg)
    frame = make_frame(cfg, link, player_start(tb))
    model_receive(frame)
    require(frame, lambda outcome: outcome.committed, "the model frame does not commit")
    await receive_frame(tb, frame, configure_first=False)
    report(await check_receive(tb, frame, range(ANTENNAS)))


@cocotb.test()
async def adc_gap(dut):
    """adc_valid low for three cycles during the accumulation ends the receive with ADC_GAP."""
    tb = await boot(dut)
    cfg = rx_config()
    await each(tb.antennas, configure, cfg)
    frame = make_frame(cfg, single_link(), player_start(tb))
    model_receive(frame)
    records = frame.outcomes[0].units["framing"].records
    gap_row = records[frame.outcomes[0].units["accumulation"].first_sym + 5].r + frame.start
    frame.reception.valid[gap_row:gap_row + 3] = False
    frame.ports = [port_stream_from_reception(frame.reception, antenna) for antenna in range(ANTENNAS)]
    model_receive(frame)
    require(frame, lambda outcome: outcome.events == ["ADC_GAP", "OP_END"], "no ADC gap")
    await receive_frame(tb, frame, configure_first=False)
    report(await check_receive(tb, frame, range(ANTENNAS)))


@cocotb.test()
async def preamble_timeout(dut):
    """Noise without a preamble ends the receive with PRE_TIMEOUT after exactly RX_PRE_TIMEOUT cycles."""
    tb = await boot(dut)
    cfg = rx_config(pre_timeout=3000)
    await each(tb.antennas, configure, cfg)
    link = single_link(noise_variance=1.0, adc_gain=8.0, seed=17)
    frame = make_frame(cfg, link, player_start(tb), preamble=0, pattern=(), tail_cycles=3500)
    model_receive(frame)
    require(frame, lambda outcome: outcome.events == ["PRE_TIMEOUT", "OP_END"], "no preamble timeout")
    await receive_frame(tb, frame, configure_first=False)
    report(await check_receive(tb, frame, range(ANTENNAS)))


@cocotb.test()
async def sfd_timeout(dut):
    """A preamble that never turns into the pattern ends the receive with SFD_TIMEOUT."""
    tb = await boot(dut)
    cfg = rx_config(sfd_timeout=6000)
    await each(tb.antennas, configure, cfg)
    frame = make_frame(cfg, single_link(), player_start(tb), pattern=(1,) * len(cfg.pattern), tail_cycles=4000)
    model_receive(frame)
    require(frame, lambda outcome: outcome.events == ["SFD_TIMEOUT", "OP_END"], "no start-of-frame timeout")
    await receive_frame(tb, frame, configure_first=False)
    report(await check_receive(tb, frame, range(ANTENNAS)))


@cocotb.test()
async def frame_timeout(dut):
    """RX_FRAME_TIMEOUT shorter than the frame ends the receive with FRAME_TIMEOUT."""
    tb = await boot(dut)
    cfg = rx_config(frame_timeout=3000)
    await each(tb.antennas, configure, cfg)
    frame = make_frame(cfg, single_link(), player_start(tb))
    model_receive(frame)
    require(frame, lambda outcome: outcome.events == ["FRAME_TIMEOUT", "OP_END"], "no frame timeout")
    await receive_frame(tb, frame, configure_first=False)
    report(await check_receive(tb, frame, range(ANTENNAS)))


@cocotb.test()
async def sync_mid_frame(dut):
    """A tb_sync step during the accumulation marks the group with TS_INVALID and the receive goes on."""
    tb = await boot(dut)
    cfg = rx_config()
    await each(tb.antennas, configure, cfg)
    frame = make_frame(cfg, single_link(), player_start(tb))
    model_receive(frame)
    row = frame.outcomes[0].units["accumulation"].count_events[0][0] + 200
    new_time = time_add(frame.time_of(row), 1_000_003)
    at = frame.time_of(row)
    frame.jump(row, new_time)
    model_receive(frame)
    require(frame, lambda outcome: outcome.committed and "TS_INVALID" in outcome.events
            and outcome.group[RX_INFO] >> 17 & 1, "the group is not marked")
    tb.timebase.jump(new_time, at=at, sync=True)
    await receive_frame(tb, frame, configure_first=False)
    report(await check_receive(tb, frame, range(ANTENNAS)))


@cocotb.test()
async def timebase_jump(dut):
    """A timebase step without tb_sync during the accumulation ends the receive with TB_JUMP."""
    tb = await boot(dut)
    cfg = rx_config()
    await each(tb.antennas, configure, cfg)
    frame = make_frame(cfg, single_link(), player_start(tb))
    model_receive(frame)
    row = frame.outcomes[0].units["accumulation"].count_events[0][0] + 100
    at = frame.time_of(row)
    new_time = time_add(at, -5 * TB_STEP)
    frame.jump(row, new_time, sync=False)
    model_receive(frame)
    require(frame, lambda outcome: outcome.events == ["TB_JUMP", "OP_END"], "no timebase jump")
    tb.timebase.jump(new_time, at=at, sync=False)
    await receive_frame(tb, frame, configure_first=False)
    report(await check_receive(tb, frame, range(ANTENNAS)))


@cocotb.test()
async def abort_mid_frame(dut):
    """An abort during the accumulation ends the receive with ABORTED, and the next receive is exact."""
    tb = await boot(dut)
    cfg = rx_config()
    await each(tb.antennas, configure, cfg)
    frame = make_frame(cfg, single_link(), player_start(tb))
    model_receive(frame)
    accumulation = frame.outcomes[0].units["accumulation"]
    abort_at = accumulation.count_events[0][0] + 4 * cfg.period // LANES

    watch = CommandWatch(tb, tb[0])
    await launch(tb, frame, range(ANTENNAS))
    await wait_for_cycle(tb, frame, abort_at)
    await tb[0].command("ABORT")
    await ClockCycles(tb.clk, 2)
    watch.stop()
    access = (time_difference(watch.times[-1], frame.player_time)) // TB_STEP
    frame.outcomes[0] = ReceiveChain().run(cfg, frame.ports[0], frame.start, settle_cycles=SETTLE_CYCLES,
                                          abort_cycle=access + 1)
    assert frame.outcomes[0].events == ["ABORTED", "OP_END"], frame.outcomes[0].events
    await wait_for_cycle(tb, frame, max(outcome.end for outcome in frame.outcomes) + 4)
    failures = await check_receive(tb, frame, range(ANTENNAS))

    # the next receive of the aborted instance
    await clear_records(tb[0])
    second = make_frame(cfg, single_link(), player_start(tb))
    model_receive(second, frame_number=2)
    await receive_frame(tb, second, antennas=[0], frame_number=2, configure_first=False)
    failures += await check_receive(tb, second, [0], frame_number=2)
    report(failures)


@cocotb.test()
async def reset_mid_frame(dut):
    """A reset of one instance during the accumulation leaves the others exact, and it receives again."""
    tb = await boot(dut)
    cfg = rx_config()
    await each(tb.antennas, configure, cfg)
    frame = make_frame(cfg, single_link(), player_start(tb))
    model_receive(frame)
    accumulation = frame.outcomes[1].units["accumulation"]
    await launch(tb, frame, range(ANTENNAS))
    await wait_for_cycle(tb, frame, accumulation.count_events[0][0] + 3 * cfg.period // LANES)

    held = tb[1]
    held.handle.rst_n.value = 0
    await ClockCycles(tb.clk, 3)
    held.handle.rst_n.value = 1
    identity = await held.read("ID")
    failures = []
    if identity != REGISTERS["ID"].reset:
        failures.append(f"ID 0x{identity:08x} in the first access after the reset")
    await wait_for_cycle(tb, frame, max(outcome.end for outcome in frame.outcomes) + 4)
    others = [0, 2, 3]
    failures += await check_receive(tb, frame, others)
    for name, expected in (("STATUS", 0), ("RX_INFO", 0), ("STATE", 0)):
        value = await held.read(name)
        if value != expected:
            failures.append(f"antenna 1 after its reset: {name} 0x{value:08x}, expected 0x{expected:08x}")
    if int(held.handle.rf_rx_on.value):
        failures.append("antenna 1: rf_rx_on high after its reset")

    # a new receive on the reset instance
    for recorder in held.recorders:
        await recorder.clear()
    second = make_frame(cfg, single_link(), player_start(tb))
    model_receive(second)
    await receive_frame(tb, second, antennas=[1])
    failures += await check_receive(tb, second, [1])
    report(failures)


@cocotb.test()
async def cir_read_while_owned(dut):
    """A CIR window read while the receive owns the banks ends with PSLVERR and zero data."""
    tb = await boot(dut)
    cfg = rx_config()
    await each(tb.antennas, configure, cfg)
    frame = make_frame(cfg, single_link(), player_start(tb))
    model_receive(frame)
    await launch(tb, frame, range(ANTENNAS))
    failures = []
    accumulation = frame.outcomes[2].units["accumulation"]
    expected, error = ItcCir.apb_read(True, accumulation.bank_i, accumulation.bank_q, 5, False)
    assert error
    for cycle in (frame.start + 2, accumulation.count_events[0][0] + 50, accumulation.done_cycle + 20):
        await wait_for_cycle(tb, frame, cycle)
        for address in (CIR0 + 8 * 5, CIR0 + 8 * 7 + 4, CIR1 + 8 * 3):
            data = await tb[2].read_address(address, error_expected=True)
            if data != expected:
                failures.append(f"cycle {cycle}: read of 0x{address:04x} while owned returned 0x{data:08x}")
    await wait_for_cycle(tb, frame, max(outcome.end for outcome in frame.outcomes) + 4)
    failures += await check_receive(tb, frame, [2])
    report(failures)


RX_TESTS = [
    "single_path",
    "commit_timing",
    "first_path_timing",
    "timestamp_latency",
    "timebase_wrap",
    "searchback_wrap",
    "gain_step_restart",
    "gain_steps_up",
    "pattern_zero_minus",
    "cir_short",
    "code_length_8",
    "code_length_127",
    "noiseless_l127_peak",
    "front_end_first_cycles",
    "long_packet",
    "adc_gap",
    "preamble_timeout",
    "sfd_timeout",
    "frame_timeout",
    "sync_mid_frame",
    "timebase_jump",
    "abort_mid_frame",
    "reset_mid_frame",
    "cir_read_while_owned",
]
# cases that the model or the RTL fails, each with its reason
EXPECTED_FAILURES: dict[str, str] = {}


@pytest.mark.parametrize(
    "case",
    [pytest.param(case, marks=pytest.mark.xfail(reason=EXPECTED_FAILURES[case], strict=True))
     if case in EXPECTED_FAILURES else case for case in RX_TESTS],
)
def test_rx(case):
    run("test_rx", testcase=case)


SWEEP_SEED = 3100
HANDOFF_TAPS = 2


def sweep_delays(length: int, count: int, seed: int) -> list[float]:
    """First-path delays spread over one symbol."""
    symbol = 64 * 8 * length
    rng = np.random.default_rng(seed)
    return [round(delay, 1) for delay in ((np.arange(count) + rng.uniform(0.0, 1.0, count)) * symbol / count).tolist()]


def noiseless_receive(code, peak_tap: int, delay: float):
    """One antenna, noiseless, with the arrival at least 0.1 sample away from a midpoint between samples.

    Such a delay is moved by half a sample, which keeps the sweep's delays those it had before the
    interpolation and the check at half a nanosecond.
    """
    cfg = rx_config(code=code, peak_tap=peak_tap, preamble=32)
    frame = make_frame(cfg, single_link(delay=delay, delays=(0.0,), phases=(0.0,)), BOOT_TIME)
    if abs(fraction_of_arrival(frame, 0) - 0.5) < 0.1:
        frame = make_frame(cfg, single_link(delay=delay + 32.0, delays=(0.0,), phases=(0.0,)), BOOT_TIME)
    return frame, ReceiveChain().run(cfg, frame.ports[0], frame.start, settle_cycles=SETTLE_CYCLES)


def handoff_error(frame: Frame, outcome) -> float | None:
    """Verified peak time against the nearest symbol-start arrival, in samples."""
    detection = outcome.units.get("detection")
    if detection is None:
        return None
    symbol = 64 * frame.cfg.period
    relative = time_difference(detection.peak_time, int(np.floor(frame.reception.arrival_time(frame.first_chip))))
    relative -= frame.reception.arrival_time(frame.first_chip) % 1.0
    return (relative - symbol * np.round(relative / symbol)) / 64.0


@pytest.mark.parametrize("length, peak_tap, count", [(127, 500, 24), (31, 40, 6)])
def test_noiseless_acquisition_on_peak(length, peak_tap, count):
    """Model only: noiseless single paths over one symbol are handed off at the peak with the right timestamp."""
    code = CODE_127 if length == 127 else CODE_31
    failures = []
    for delay in sweep_delays(length, count, SWEEP_SEED + length):
        frame, outcome = noiseless_receive(code, peak_tap, delay)
        handoff = handoff_error(frame, outcome)
        if handoff is None or abs(handoff) > HANDOFF_TAPS:
            failures.append(f"delay {delay}: hand-off {handoff} samples from the peak")
        if not outcome.committed:
            failures.append(f"delay {delay}: no timestamp {outcome.events}")
            continue
        error = arrival_error(frame, outcome.timestamp, 0)
        if abs(error) > HALF_NS:
            failures.append(f"delay {delay}: timestamp {error:+.1f} units from the arrival, first path "
                            f"{outcome.units['fpd'].fp_offset} taps from p")
    report(failures)


@pytest.mark.xfail(strict=True, reason="with the tracking latency the framing starts later, so this stimulus no longer "
                                        "places tap p ahead of the first symbol start")
def test_prompt_ahead_of_first_symbol():
    """Model only: L = 31 with the first symbol start on lane 2 and tap p on lane 1 of the same cycle."""
    frame, outcome = noiseless_receive(CODE_31, 40, 414.1)
    acq = outcome.units["acq"]
    first = int(np.flatnonzero(acq.sym_start.reshape(-1))[0])
    row, lane = divmod(first, LANES)
    if not (acq.framed[row] and 40 in acq.tap[row, :lane].tolist()):
        pytest.fail("the case no longer places tap p ahead of the first symbol start")
    assert outcome.committed, outcome.events
    error = arrival_error(frame, outcome.timestamp, 0)
    assert abs(error) <= HALF_NS, f"timestamp {error:+.1f} units from the arrival"
