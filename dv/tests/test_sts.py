from __future__ import annotations

from dataclasses import dataclass, field, replace

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, RisingEdge
from cocotbext.apb.constants import ApbProt
from cryptography.hazmat.primitives.ciphers import Cipher, algorithms, modes

from itc_env import STATUS_BITS, Testbench, run, status_mask, time_add, time_difference
from model import channel, dem, regs, sts, tx
from model.receive import ReceiveChain, RxConfig, msequence, port_stream_from_reception
from model.timebase import TB_STEP, TIME_MASK
from test_rx import Frame, each, read_cir, read_group, signed32

ANTENNAS = 4
KEY_WINDOW = 0x0500
TX_BUF_WINDOW = 0x0800
RX_BUF_WINDOW = 0x0900
CIR1 = 0x6000
PLAYER_LEAD_CYCLES = 64
RECEIVE_LEAD_CYCLES = 16
TAIL_CYCLES = 1500
SETTLE_CYCLES = 8
IRQ_ALL = status_mask(*STATUS_BITS)
RF_RX_ON = 1
BOOT_TIME = 0x00_2345_6700
ANTENNA_DELAYS = (0.0, 23.0, 58.0, 83.0)
GHOST_UNITS = 12 * 64
SECURE = ApbProt(0)
RX_GROUP = {0x0200, 0x0204, 0x0208, 0x020C, 0x0210, *range(0x0214, 0x022C, 4), 0x022C, 0x0230, 0x0234, 0x0238,
            0x023C, 0x0240, 0x0244, 0x0248, 0x0290, 0x0294}
# the timestamp-group fields that the sequence check and the payload depend on, with the bits compared
RX_GROUP_USED = {0x0200: 0xFFFFFFFF, 0x020C: 0x7FF, 0x0210: 0xFFFFFFFF}

KEY = 0x2B7E_1516_28AE_D2A6_ABF7_1588_09CF_4F3C
OTHER_KEY = 0x0001_0203_0405_0607_0809_0A0B_0C0D_0E0F
CODE_16 = (-1, 1, 0, 1, -1, 1, -1, -1, 1, 1, -1, -1, -1, -1, 0, -1)
CODE_31 = msequence(5)
CODE_127 = msequence(7)
PATTERN = (1, -1, 1, 1, -1, -1, 1, -1)
STS_DEFAULT = dict(tolerance=2, pn_floor=0x0800)
FIRST_PATH_BUDGET_NS = 1200
SILENT_SYMBOLS = 2
PULSE_REACH_NS = 8


def rx_config(code=CODE_127, **changes) -> RxConfig:
    """The receive tests' settings with a peak fraction of one half, so that an early ghost is a first path."""
    base = RxConfig(code=tuple(code), preamble=40, pattern=PATTERN, match_min=len(PATTERN), acc_symbols=16,
                    lock_symbols=4, peak_tap=40, noise_mult=0x30, peak_frac=0x80, noise_log2=4, sb_window=16,
                    chan_window=8, agc_enable=False, gain_init=12, window_log2=6, dc_shift=0, nco_freq=0)
    return base.replace(**changes)


def key_words(key: int, tx_counter: int, rx_counter: int) -> list[int]:
    return sts.words_of(key) + sts.words_of(tx_counter) + sts.words_of(rx_counter)


async def write_key(antenna, words, first: int = 0) -> None:
    """KEY window words from index first, as secure accesses (PPROT[1] low), which the window requires."""
    for index, word in enumerate(words):
        await antenna.apb.write(KEY_WINDOW + 4 * (first + index), word & 0xFFFFFFFF, prot=SECURE)


# stimulus

@dataclass
class Air:
    """A frame on the air as (time, value) pulses in transmitter time, with its marker."""

    times: np.ndarray
    values: np.ndarray
    marker: int
    config: tx.TxConfig


def model_air(config: tx.TxConfig, chip0: int, ghost: tuple[int, float] | None = None, bits=None) -> Air:
    """Pulses of the model transmitter; a ghost (advance in units, amplitude) rides on the sequence only, and
    bits replaces the payload encoder input."""
    frame = tx.ItcTx().frame_at(config, chip0, chip0)
    if bits is not None:
        marker = chip0 + tx.CHIP_UNITS * config.chips_per_frame
        frame.payload_times, frame.payload_values = tx.payload_pulses(config.pay, config.payload, marker, bits)
    times, values = frame.pulses()
    values = values.astype(float)
    if ghost:
        indices = np.flatnonzero(frame.chips)
        sequence = indices >= config.chips_per_frame
        advance, amplitude = ghost
        times = np.concatenate([times, times[:indices.size][sequence] - advance])
        values = np.concatenate([values, amplitude * values[:indices.size][sequence]])
    order = np.argsort(times, kind="stable")
    return Air(times[order], values[order], chip0 + tx.CHIP_UNITS * config.chips_per_frame, config)


def receive_frame_of(cfg: RxConfig, air: Air, link: channel.Channel, player_time: int,
                     tail_cycles: int = TAIL_CYCLES) -> Frame:
    """The four antennas' port streams of an air frame whose first pulse comes 3.3 symbols after the receive opens."""
    start_time = time_add(player_time, TB_STEP * RECEIVE_LEAD_CYCLES)
    first = player_time + TB_STEP * RECEIVE_LEAD_CYCLES + int(64 * 3.3 * cfg.period)
    shift = first - int(air.times[0])
    times = air.times + shift
    span = (int(times[-1]) - player_time) // TB_STEP + tail_cycles
    reception = link.generate(air.values, times, player_time, int(span))
    ports = [port_stream_from_reception(reception, antenna) for antenna in range(link.antennas)]
    return Frame(cfg, player_time, start_time, first & TIME_MASK, (air.marker + shift) & TIME_MASK, reception,
                 ports, RECEIVE_LEAD_CYCLES + 1)


def link_of(delay=1000.0, **options) -> channel.Channel:
    return channel.Channel(delay=delay, antenna_delays=ANTENNA_DELAYS, **options)


# ADC level of the L = 127 cases, in LSB rms
LONG_CODE_LEVEL = 4.0


# model expectation

@dataclass
class Expected:
    """What one instance shows after a receive with sequence and payload."""

    outcome: object
    sequence: sts.StsOutcome | None
    payload: dem.PayloadOutcome | None
    events: list[str]
    end: int | None
    groups: dict = field(default_factory=dict)

    @property
    def status(self) -> int:
        return status_mask(*self.events)


def expect(frame: Frame, sts_cfgs, keys, counters, pays=None, frame_number=1) -> list[Expected]:
    """The receive chain of every antenna, then the sequence and payload models and the end rule of itc_ctl.

    frame_number is one number for every antenna or a list with one per antenna.
    """
    expectations = []
    numbers = list(frame_number) if isinstance(frame_number, (list, tuple)) else [frame_number] * len(frame.ports)
    for index, ports in enumerate(frame.ports):
        frame_number = numbers[index]
        sts_cfg = sts_cfgs[index]
        outcome = ReceiveChain().run(frame.cfg, ports, frame.start, frame=frame_number, settle_cycles=SETTLE_CYCLES,
                                     sts_blocks=sts_cfg.blocks, key=keys[index], counter=counters[index])
        pay = pays[index] if pays else tx.PayConfig()
        sequence = payload = None
        events = list(outcome.events)
        groups = dict(outcome.group or {})
        end = outcome.end
        if outcome.committed:
            ends = [outcome.end]
            if sts_cfg.blocks:
                sequence = sts.receive_sequence(frame.cfg, sts_cfg, outcome.units, keys[index], counters[index])
                assert sequence is not None and sequence.result_cycle is not None, (
                    f"antenna {index}: the sequence does not complete inside the stimulus")
                ends.append(sequence.result_cycle)
                groups.update(sequence.group(frame_number))
                events += sequence.events
            if pay.enabled:
                payload = dem.receive_payload(frame.cfg, pay, outcome.units, start=outcome.start)
                assert payload is not None and payload.result_cycle is not None, (
                    f"antenna {index}: the payload does not complete inside the stimulus")
                ends.append(payload.result_cycle)
                groups.update(payload.group(frame_number))
                events += payload.events
            end = max(ends)
        expectations.append(Expected(outcome, sequence, payload, sorted(set(events)), end, groups))
    return expectations


# testbench steps

async def configure(antenna, cfg: RxConfig, sts_cfg: sts.StsConfig, key: int, tx_counter: int, rx_counter: int,
                    pay: tx.PayConfig = tx.PayConfig(), payload: bytes = b""):
    for address, value in cfg.registers().items():
        await antenna.write_address(address, value)
    await antenna.write("STS_CFG", sts_cfg.register())
    cfg0, cfg1 = pay.registers()
    await antenna.write("PAY_CFG0", cfg0)
    await antenna.write("PAY_CFG1", cfg1)
    await write_key(antenna, key_words(key, tx_counter, rx_counter))
    for index, word in enumerate(tx.buffer_words(payload)[:(len(payload) + 3) // 4]):
        await antenna.write_address(TX_BUF_WINDOW + 4 * index, word)
    await antenna.write("IRQ_EN", IRQ_ALL)
    await antenna.clear_status()
    for recorder in antenna.recorders:
        await recorder.clear()


async def boot(dut, start_time: int = BOOT_TIME):
    tb = Testbench(dut)
    await tb.start(start_time=start_time)
    return tb


def player_start(tb) -> int:
    return time_add(tb.time, TB_STEP * PLAYER_LEAD_CYCLES)


async def launch(tb, frame: Frame, antennas=range(ANTENNAS)):
    for index in antennas:
        tb[index].arm_adc(frame.reception.i[index], frame.reception.q[index], frame.player_time,
                          frame.reception.valid)
    await RisingEdge(tb.clk)

    async def start(antenna):
        await antenna.write_start_time(frame.start_time)
        await antenna.command("RECEIVE", when="AT_TIME")

    await each([tb[index] for index in antennas], start)
    assert time_difference(frame.start_time, tb.time) > 0, "the receive start passed before the commands"


async def wait_for_cycle(tb, frame: Frame, cycle: int):
    remaining = time_difference(frame.time_of(cycle), tb.time) // TB_STEP
    if remaining > 0:
        await tb.cycles(remaining)


async def run_receive(tb, frame: Frame, expectations, antennas=range(ANTENNAS)):
    await launch(tb, frame, antennas)
    ends = [expectations[index].end for index in antennas]
    assert all(end is not None for end in ends), "the model receive does not end inside the stimulus"
    await wait_for_cycle(tb, frame, max(ends) + 4)


def compare_taps(index: int, name: str, values_i, values_q, model_i, model_q) -> list[str]:
    wrong = np.flatnonzero((values_i != (model_i & 0xFFFFFFFF)) | (values_q != (model_q & 0xFFFFFFFF)))
    if not wrong.size:
        return []
    tap = int(wrong[0])
    return [f"antenna {index}: {wrong.size} {name} taps differ, first tap {tap} reads "
            f"({signed32(int(values_i[tap]))}, {signed32(int(values_q[tap]))}), model "
            f"({int(model_i[tap])}, {int(model_q[tap])})"]


async def check_instance(tb, frame: Frame, index: int, expected: Expected, cir1: bool = True,
                         end_edge: bool = False, full: bool = False) -> list[str]:
    """STATUS, the group registers, CIR bank 1 and RX_BUF of one instance against the model.

    Without full, the timestamp group is checked only in its frame number and first-path tap and offset, which the
    sequence check and the payload use; the rest of it and CIR bank 0 are the receive tests' subject.
    """
    antenna = tb[index]
    failures = []
    status = await antenna.read("STATUS")
    if status != expected.status:
        failures.append(f"antenna {index}: STATUS 0x{status:08x}, model 0x{expected.status:08x} {expected.events}")
    masks = {address: 0xFFFFFFFF if full or address not in RX_GROUP else RX_GROUP_USED.get(address, 0)
             for address in expected.groups}
    checked = {address: value for address, value in expected.groups.items() if masks[address]}
    group = await read_group(antenna, checked.keys())
    for address, value in checked.items():
        if (group[address] ^ value) & masks[address]:
            failures.append(f"antenna {index}: 0x{address:04x} reads 0x{group[address]:08x}, model 0x{value:08x}")
    if full and expected.outcome.cir_i is not None:
        values_i, values_q = await read_cir(antenna, frame.cfg.period)
        failures += compare_taps(index, "CIR0", values_i, values_q, expected.outcome.cir_i, expected.outcome.cir_q)
    if cir1 and expected.sequence is not None:
        values_i, values_q = await read_cir(antenna, frame.cfg.period, base=CIR1)
        failures += compare_taps(index, "CIR1", values_i, values_q, expected.sequence.bank_i,
                                 expected.sequence.bank_q)
    if expected.payload is not None:
        count = expected.payload.byte_count
        words = [await antenna.read_address(RX_BUF_WINDOW + 4 * word) for word in range((count + 3) // 4)]
        data = tx.buffer_bytes(words, count)
        if data != expected.payload.data:
            failures.append(f"antenna {index}: RX_BUF {data.hex()}, model {expected.payload.data.hex()}")
    if end_edge and expected.end is not None:
        times, data = await antenna.event_recorder.read()
        previous = np.concatenate([[0], data[:-1]])
        falls = [int(t) for t in np.asarray(times)[((previous & RF_RX_ON) != 0) & ((data & RF_RX_ON) == 0)]]
        if falls[:1] != [frame.time_of(expected.end + 1)]:
            failures.append(f"antenna {index}: rf_rx_on fell at {[hex(t) for t in falls]}, model "
                            f"0x{frame.time_of(expected.end + 1):010x}")
    return failures


async def check_all(tb, frame: Frame, expectations, antennas=range(ANTENNAS), **options) -> list[str]:
    failures = []
    for index in antennas:
        failures += await check_instance(tb, frame, index, expectations[index], **options)
    return failures


def report(failures):
    assert not failures, "\n".join(failures)


def flags(expectations) -> list[bool | None]:
    return [None if item.sequence is None else item.sequence.consistent for item in expectations]


async def transmit_from(tb, antenna, config: tx.TxConfig, lead_units: int = 4321):
    """Antenna sends config at a delayed time; returns the recorded (times, chips) and the TX timestamp."""
    await configure(antenna, rx_config(code=config.code), config.sts, config.key, config.counter,
                    config.counter + config.sts.blocks, config.pay, config.payload)
    await antenna.write("CODE_CFG", config.code_cfg())
    await antenna.write("SFD_PATTERN", config.sfd_pattern())
    await antenna.write("TX_ANT_DELAY", config.ant_delay)
    target = time_add(tb.time, 60 * TB_STEP + tx.LEAD + lead_units)
    await antenna.write_start_time(target)
    await antenna.command("TRANSMIT", when="AT_TIME")
    cycles = time_difference(target, tb.time) // TB_STEP + (tx.CHIP_UNITS * (
        config.chips_per_frame + config.sequence_chips) + 64 * config.end_ns) // TB_STEP + 200
    await tb.cycles(cycles)
    status = await antenna.read("STATUS")
    assert status & status_mask("TX_DONE"), f"antenna {antenna.index}: no TX_DONE, STATUS 0x{status:08x}"
    chip_times, chips = await antenna.tx_pulses()
    return chip_times, chips, await antenna.read_time("TX_TS_LO")


def air_from_record(chip_times, chips, config: tx.TxConfig) -> Air:
    first = int(chip_times[0]) - tx.CHIP_UNITS * config.first_chip
    return Air(np.asarray(chip_times, dtype=np.int64), np.asarray(chips, dtype=float),
               first + tx.CHIP_UNITS * config.chips_per_frame, config)


# model-only checks

def test_block_codes_follow_fips197():
    """Chips of block 0 from the FIPS-197 Appendix C.1 vector, and counter mode of the cryptography package."""
    key = 0x000102030405060708090A0B0C0D0E0F
    counter = 0x00112233445566778899AABBCCDDEEFF
    assert sts.aes_block(key, counter) == 0x69C4E0D86A7B0430D8CDB78070B4C55A
    chips = sts.block_code(key, counter, 127)
    assert chips[:8].tolist() == [1, -1, -1, 1, -1, 1, 1, -1]
    neg = sts.code_neg(chips)
    assert [(neg >> k) & 1 for k in (0, 1, 2, 7)] == [0, 1, 1, 1]

    engine = Cipher(algorithms.AES(KEY.to_bytes(16, "big")),
                    modes.CTR(((1 << 128) - 2).to_bytes(16, "big"))).encryptor()
    stream = engine.update(bytes(64)) + engine.finalize()
    codes = sts.frame_codes(KEY, (1 << 128) - 2, 4, 127)
    for block, code in enumerate(codes):
        bits = np.unpackbits(np.frombuffer(stream[16 * block:16 * block + 16], dtype=np.uint8))[:127]
        assert np.array_equal(code, 1 - 2 * bits.astype(np.int64)), f"block {block} differs from counter mode"


def test_counter_mark_rules():
    """The high-water mark of the sequence counters."""
    mark = sts.CounterMark()
    assert mark.accept(100, 4) and mark.mark == 104
    assert not mark.accept(100, 4), "a replayed receive range was accepted"
    assert not mark.accept(103, 1), "a range overlapping the last one was accepted"
    assert mark.accept(104, 4) and mark.mark == 108
    assert not mark.accept(0, 4), "a range below the mark was accepted after a later one"
    assert mark.accept(0, 0) and mark.mark == 108, "a frame without sequence moved the mark"
    assert not mark.accept((1 << 128) - 2, 4), "a range that wraps the counter was accepted"
    assert mark.accept((1 << 128) - 4, 4) and mark.mark == 1 << 128
    assert not mark.accept((1 << 128) - 1, 1), "the mark at 2^128 let a counter through"
    mark.write_key()
    assert mark.accept(100, 4)
    turn = sts.CounterMark()
    assert not turn.accept_turnaround(100, 103, 4), "a turnaround receive overlapping its transmit was accepted"
    assert turn.accept_turnaround(100, 104, 4) and turn.mark == 108
    assert not turn.accept(104, 4), "the turnaround receive range was reusable"


def test_ghost_in_sequence_only_on_model():
    """K = 1, p = 4, L = 127: a ghost 12 ns early in the sequence only clears the flag, while the same
    frame without the ghost keeps it."""
    cfg = rx_config(peak_tap=4, sb_window=24)
    sts_cfg = sts.StsConfig(1, **STS_DEFAULT)
    config = tx.TxConfig(code=CODE_127, preamble_symbols=40, pattern=PATTERN, sts=sts_cfg, key=KEY, counter=9)
    outcomes = []
    for ghost in (None, (GHOST_UNITS, 0.7)):
        frame = receive_frame_of(cfg, model_air(config, 0, ghost), link_of(snr_db=25.0, seed=3), 0x10_0000)
        outcomes.append(expect(frame, [sts_cfg] * ANTENNAS, [KEY] * ANTENNAS, [9] * ANTENNAS))
    assert flags(outcomes[0]) == [True] * ANTENNAS
    assert flags(outcomes[1]) == [False] * ANTENNAS
    for item in outcomes[1]:
        assert item.sequence.fp_offset - item.outcome.units["fpd"].fp_offset <= -10
        assert item.sequence.fpd.fp_tap > cfg.period // 2, "the ghost did not wrap through tap 0"


# top-level cases

async def loop_back(dut, length: int, blocks: int, receive_blocks, counter: int, seed: int):
    """Antenna 0 sends K blocks; the recorded pulses reach all four receivers through the channel."""
    tb = await boot(dut)
    rng = np.random.default_rng(seed)
    code = CODE_127 if length == 127 else tuple(int(c) for c in rng.choice([-1, 1], size=length))
    config = tx.TxConfig(code=code, preamble_symbols=40, pattern=PATTERN, ant_delay=0x0123,
                         sts=sts.StsConfig(blocks, **STS_DEFAULT), key=KEY, counter=counter)
    chip_times, chips, _ = await transmit_from(tb, tb[0], config)
    air = air_from_record(chip_times, chips, config)
    model = model_air(config, int(air.times[0]) - tx.CHIP_UNITS * config.first_chip)
    assert np.array_equal(air.times & TIME_MASK, model.times.astype(np.int64) & TIME_MASK), (
        "the transmitted pulses differ from the model frame")
    assert np.array_equal(air.values, model.values), "the transmitted polarities differ from the model frame"

    cfg = rx_config(code=code, peak_tap=int(rng.integers(0, 8 * length)))
    sts_cfgs = [sts.StsConfig(int(k), **STS_DEFAULT) for k in receive_blocks]
    # the transmit moved antenna 0's mark past the counter, so its key is written again
    await each(tb.antennas, lambda antenna: configure(antenna, cfg, sts_cfgs[antenna.index], KEY, 0, counter))
    level = LONG_CODE_LEVEL if length == 127 else 8.0
    frame = receive_frame_of(cfg, air, link_of(snr_db=20.0, seed=seed, adc_rms=level), player_start(tb))
    expectations = expect(frame, sts_cfgs, [KEY] * ANTENNAS, [counter] * ANTENNAS, frame_number=[2, 1, 1, 1])
    assert all(flags(expectations)), f"the model clears the flag in loop-back: {flags(expectations)}"
    await run_receive(tb, frame, expectations)
    report(await check_all(tb, frame, expectations))


@cocotb.test()
async def loop_back_l127_k4(dut):
    """L = 127, K = 4 sent by itc_tx; receivers take 4, 1, 4 and 4 blocks, flag set, CIR1 bit-exact."""
    await loop_back(dut, 127, 4, (4, 1, 4, 4), 0x1234_5678, seed=51)


@cocotb.test()
async def loop_back_l127_k1(dut):
    """L = 127, K = 1 from a counter at the top of the 128-bit range."""
    await loop_back(dut, 127, 1, (1, 1, 1, 1), (1 << 128) - 1, seed=52)


@cocotb.test()
async def loop_back_l16_k64(dut):
    """L = 16, the shortest code with a sequence, and K = 64."""
    await loop_back(dut, 16, 64, (64, 64, 64, 64), 1 << 96, seed=53)


@cocotb.test()
async def payload_after_k64_at_l127(dut):
    """A 127-chip code, K = 64 and a payload at the shortest gap the receive rules allow, 67,064 ns, which
    needs PAY_CFG0[27:24]. Sent by itc_tx and decoded by all four instances, bit-exact in the sequence group,
    CIR1, the payload group and RX_BUF. The same layout one ns short of the rule is refused with CFG_ERR."""
    tb = await boot(dut)
    rng = np.random.default_rng(54)
    counter = 1 << 64
    blocks = 64
    cfg = rx_config(code=CODE_127, peak_tap=int(rng.integers(0, 8 * 127)))
    burst = 2
    # two silent symbols after the sequence need more than the first-path budget at L = 127
    gap = 8 * 127 * (blocks + SILENT_SYMBOLS) + PULSE_REACH_NS
    assert gap > 8 * 127 * blocks + FIRST_PATH_BUDGET_NS
    pay = tx.PayConfig(sym_ns=3 * 8 * 127 + 32 * (burst + 1) + 4, burst=burst, bytes=6, burst_code=0b01,
                       gap_ns=gap)
    data = bytes(rng.integers(0, 256, pay.bytes, dtype=np.uint8).tolist())
    assert pay.registers()[0] >> 24 & 0xF == 1, "the gap does not reach PAY_CFG0[27:24]"
    sts_cfg = sts.StsConfig(blocks, **STS_DEFAULT)
    config = tx.TxConfig(code=CODE_127, preamble_symbols=40, pattern=PATTERN, ant_delay=0x0123, sts=sts_cfg,
                         key=KEY, counter=counter, pay=pay, payload=data)

    chip_times, chips, _ = await transmit_from(tb, tb[0], config)
    air = air_from_record(chip_times, chips, config)
    model = model_air(config, int(air.times[0]) - tx.CHIP_UNITS * config.first_chip)
    assert np.array_equal(air.times & TIME_MASK, model.times.astype(np.int64) & TIME_MASK), (
        "the transmitted pulses differ from the model frame")
    assert np.array_equal(air.values, model.values), "the transmitted polarities differ from the model frame"

    await each(tb.antennas, lambda antenna: configure(antenna, cfg, sts_cfg, KEY, 0, counter, pay))
    frame = receive_frame_of(cfg, air, link_of(snr_db=20.0, seed=55, adc_rms=LONG_CODE_LEVEL), player_start(tb))
    expectations = expect(frame, [sts_cfg] * ANTENNAS, [KEY] * ANTENNAS, [counter] * ANTENNAS, [pay] * ANTENNAS,
                          frame_number=[2, 1, 1, 1])
    assert all(flags(expectations)), f"the model clears the flag in loop-back: {flags(expectations)}"
    for index, item in enumerate(expectations):
        assert item.payload.crc_ok and item.payload.data == data, f"antenna {index}: the model does not decode"
    await run_receive(tb, frame, expectations)
    failures = await check_all(tb, frame, expectations)

    # one ns short of the silence rule
    antenna = tb[1]
    short = replace(pay, gap_ns=gap - 1)
    values = dict(zip(("PAY_CFG0", "PAY_CFG1"), short.registers()))
    regs.put_field(values, "L", 127)
    regs.put_field(values, "K", blocks)
    regs.put_field(values, "WINDOW", cfg.chan_window)
    errors = regs.receive_payload_errors(values)
    assert len(errors) == 1 and "gap" in errors[0], f"the model gives {errors} for the short gap"
    await configure(antenna, cfg, sts_cfg, KEY, 0, counter + blocks, short)
    await antenna.command("RECEIVE")
    await ClockCycles(tb.clk, 12)
    status = await antenna.read("STATUS")
    if status != status_mask("CFG_ERR"):
        failures.append(f"gap {short.gap_ns} ns: STATUS 0x{status:08x}, the receive must be refused with CFG_ERR")
        await antenna.command("ABORT")
    report(failures)


async def model_case(dut, cfg: RxConfig, config: tx.TxConfig, sts_cfgs, keys, counters, ghost=None,
                     link=None, want=None, **check):
    tb = await boot(dut)
    await each(tb.antennas, lambda antenna: configure(antenna, cfg, sts_cfgs[antenna.index], keys[antenna.index],
                                                      0, counters[antenna.index]))
    link = link or link_of(snr_db=25.0, seed=7, adc_rms=LONG_CODE_LEVEL if cfg.code_len == 127 else 8.0)
    frame = receive_frame_of(cfg, model_air(config, 0, ghost), link, player_start(tb))
    expectations = expect(frame, sts_cfgs, keys, counters)
    if want is not None:
        assert flags(expectations) == want, f"the model gives flags {flags(expectations)}, the case needs {want}"
    await run_receive(tb, frame, expectations)
    report(await check_all(tb, frame, expectations, **check))
    return tb, frame, expectations


@cocotb.test()
async def switch_on_time_with_late_peak(dut):
    """L = 16 with the peak at the end of the symbol (p = 127, switch tap 56), so the match has the least time
    to reach the coefficient select; the first lags of block 0 must already use its code, CIR1 bit-exact."""
    cfg = rx_config(code=CODE_16, peak_tap=127)
    sts_cfg = sts.StsConfig(4, **STS_DEFAULT)
    assert sts.start_tap(127, cfg.period) == 56
    config = tx.TxConfig(code=CODE_16, preamble_symbols=40, pattern=PATTERN, sts=sts_cfg, key=KEY, counter=1 << 40)
    await model_case(dut, cfg, config, [sts_cfg] * ANTENNAS, [KEY] * ANTENNAS, [1 << 40] * ANTENNAS,
                     want=[True] * ANTENNAS)


@cocotb.test()
async def early_ghost_through_tap0_clears_flag(dut):
    """K = 1, p = 4, L = 127, a ghost 12 ns ahead of the peak in the sequence only, wrapping through tap 0."""
    cfg = rx_config(peak_tap=4)
    sts_cfg = sts.StsConfig(1, **STS_DEFAULT)
    config = tx.TxConfig(code=CODE_127, preamble_symbols=40, pattern=PATTERN, sts=sts_cfg, key=KEY, counter=77)
    await model_case(dut, cfg, config, [sts_cfg] * ANTENNAS, [KEY] * ANTENNAS, [77] * ANTENNAS,
                     ghost=(GHOST_UNITS, 0.7), want=[False] * ANTENNAS)


@cocotb.test()
async def ghost_in_start_word_clears_flag(dut):
    """L = 127, p = 0, K = 2, a ghost in word 63 where the word-aligned sequence start lies (tap 504)."""
    cfg = rx_config(peak_tap=0, sb_window=520)
    sts_cfg = sts.StsConfig(2, **STS_DEFAULT)
    assert sts.start_tap(0, cfg.period) == 504
    config = tx.TxConfig(code=CODE_127, preamble_symbols=40, pattern=PATTERN, sts=sts_cfg, key=KEY, counter=5)
    await model_case(dut, cfg, config, [sts_cfg] * ANTENNAS, [KEY] * ANTENNAS, [5] * ANTENNAS,
                     ghost=(507 * 64, 0.8), want=[False] * ANTENNAS)


@cocotb.test()
async def genuine_path_through_tap0_keeps_flag(dut):
    """A first path 12 ns ahead of a path 6 dB stronger, in both CIRs, wraps through tap 0 and keeps the flag set."""
    cfg = rx_config(peak_tap=4, peak_frac=0x40)
    sts_cfg = sts.StsConfig(4, **STS_DEFAULT)
    config = tx.TxConfig(code=CODE_127, preamble_symbols=40, pattern=PATTERN, sts=sts_cfg, key=KEY, counter=0)
    link = link_of(paths=channel.two_path(12.0, 6.0), snr_db=25.0, seed=11, adc_rms=LONG_CODE_LEVEL)
    _, _, expectations = await model_case(dut, cfg, config, [sts_cfg] * ANTENNAS, [KEY] * ANTENNAS,
                                          [0] * ANTENNAS, link=link, want=[True] * ANTENNAS)
    for item in expectations:
        assert item.sequence.fp_offset < -4, "the first path does not lie before tap 0"


@cocotb.test()
async def wrong_key_and_counter_clear_flag(dut):
    """Antennas 1 and 2 take a wrong key and a wrong counter: their flags clear, 0 and 3 keep theirs."""
    cfg = rx_config(code=CODE_31, peak_tap=100)
    sts_cfg = sts.StsConfig(4, **STS_DEFAULT)
    config = tx.TxConfig(code=CODE_31, preamble_symbols=40, pattern=PATTERN, sts=sts_cfg, key=KEY, counter=1000)
    await model_case(dut, cfg, config, [sts_cfg] * ANTENNAS, [KEY, OTHER_KEY, KEY, KEY], [1000, 1000, 1004, 1000],
                     want=[True, False, False, True])


@cocotb.test()
async def commit_order_and_end(dut):
    """The timestamp group commits first, the sequence group later with its own frame number, and the receive
    ends with the sequence group; a failed check sets STS_FAIL without losing the timestamp group."""
    cfg = rx_config(code=CODE_31, peak_tap=60)
    sts_cfg = sts.StsConfig(8, **STS_DEFAULT)
    config = tx.TxConfig(code=CODE_31, preamble_symbols=40, pattern=PATTERN, sts=sts_cfg, key=KEY, counter=0)
    tb, frame, expectations = await model_case(dut, cfg, config, [sts_cfg] * ANTENNAS,
                                               [KEY, OTHER_KEY, KEY, OTHER_KEY], [0] * ANTENNAS,
                                               want=[True, False, True, False], end_edge=True)
    for item in expectations:
        assert item.sequence.result_cycle > item.outcome.ready_cycle


@cocotb.test()
async def counter_refusals(dut):
    """At the ports, replayed, reused and wrapping counters are refused with CFG_ERR, a key
    write clears the mark, a reset clears it, and K = 0 neither reads nor moves it."""
    tb = await boot(dut)
    cfg = rx_config(code=CODE_31, peak_tap=100, pre_timeout=200)
    antenna = tb[0]
    await antenna.write("TURN_DELAY", 0)

    async def attempt(operation, sts_cfg, tx_counter, rx_counter, turn=False, key=None):
        await antenna.write("STS_CFG", sts_cfg.register())
        if key is not None:
            await write_key(antenna, sts.words_of(key))
        await write_key(antenna, sts.words_of(tx_counter) + sts.words_of(rx_counter), first=4)
        await antenna.clear_status()
        frame_before = (await antenna.read("STATE")) >> 16
        await antenna.command(operation, turn=turn)
        await ClockCycles(tb.clk, 12)
        status = await antenna.read("STATUS")
        frame_after = (await antenna.read("STATE")) >> 16
        if not status & status_mask("CFG_ERR"):
            await antenna.command("ABORT")
            await ClockCycles(tb.clk, 8)
        return not status & status_mask("CFG_ERR") and frame_after == (frame_before + 1) & 0xFFFF

    for address, value in cfg.registers().items():
        await antenna.write_address(address, value)
    model = sts.CounterMark()
    four = sts.StsConfig(4, **STS_DEFAULT)
    steps = [
        ("RECEIVE", four, 0, 100, False, KEY),
        ("RECEIVE", four, 0, 100, False, None),
        ("RECEIVE", four, 0, 103, False, None),
        ("RECEIVE", four, 0, 104, False, None),
        ("RECEIVE", sts.StsConfig(0), 0, 0, False, None),
        ("RECEIVE", four, 0, 50, False, None),
        ("RECEIVE", four, 0, (1 << 128) - 3, False, None),
        ("RECEIVE", four, 0, (1 << 128) - 4, False, None),
        ("RECEIVE", four, 0, 100, False, KEY),
        ("TRANSMIT", four, 200, 203, True, None),
        ("TRANSMIT", four, 200, 204, True, None),
        ("RECEIVE", four, 0, 207, False, None),
        ("TRANSMIT", four, 208, 0, False, None),
        ("TRANSMIT", four, 210, 0, False, None),
    ]
    failures = []
    for operation, sts_cfg, tx_counter, rx_counter, turn, key in steps:
        if key is not None:
            model.write_key()
        if operation == "TRANSMIT" and turn:
            expected = model.accept_turnaround(tx_counter, rx_counter, sts_cfg.blocks)
        elif operation == "TRANSMIT":
            expected = model.accept(tx_counter, sts_cfg.blocks)
        else:
            expected = model.accept(rx_counter, sts_cfg.blocks)
        accepted = await attempt(operation, sts_cfg, tx_counter, rx_counter, turn, key)
        if accepted != expected:
            failures.append(f"{operation.lower()}{' with TURN' if turn else ''} K = {sts_cfg.blocks}, counters "
                            f"{tx_counter:#x} / {rx_counter:#x}: accepted {accepted}, model {expected} "
                            f"(mark {model.mark:#x})")

    # a reset clears the mark
    await antenna.reset()
    model.reset()
    for address, value in cfg.registers().items():
        await antenna.write_address(address, value)
    accepted = await attempt("RECEIVE", four, 0, 100, False, None)
    if accepted != model.accept(100, 4):
        failures.append(f"receive from 100 after reset: accepted {accepted}")
    report(failures)


@cocotb.test()
async def short_code_with_sequence_refused(dut):
    """A receive with K > 0 and L = 8 is refused, because the match cannot reach the coefficient select in
    N/6 cycles; L = 16 is accepted at K = 2 and refused at K = 1, below the least block chips of the sequence
    threshold, and L = 8 without a sequence is accepted."""
    tb = await boot(dut)
    antenna = tb[0]
    code_8 = (1, -1, 1, 1, -1, 1, 1, 1)
    cases = [(code_8, 1, False), (CODE_16, 2, True), (CODE_16, 1, False), (code_8, 0, True), (code_8, 64, False)]
    failures = []
    for index, (code, blocks, accepted) in enumerate(cases):
        # no searchback window, so the sidelobes of code_8 cannot refuse the start
        cfg = rx_config(code=code, peak_tap=4, sb_window=0)
        await configure(antenna, cfg, sts.StsConfig(blocks, **STS_DEFAULT), KEY, 0, 100 * index)
        await antenna.command("RECEIVE")
        await ClockCycles(tb.clk, 12)
        refused = bool(await antenna.read("STATUS") & status_mask("CFG_ERR"))
        if refused == accepted:
            failures.append(f"L = {len(code)}, K = {blocks}: {'refused' if refused else 'accepted'}")
        if not refused:
            await antenna.command("ABORT")
            await ClockCycles(tb.clk, 8)
    report(failures)


@cocotb.test()
async def no_sequence_with_k0(dut):
    """K = 0: itc_tx sends no block, the receive ends with its timestamp group and STS_INFO stays clear."""
    tb = await boot(dut)
    config = tx.TxConfig(code=CODE_31, preamble_symbols=40, pattern=PATTERN, sts=sts.StsConfig(0), key=KEY)
    chip_times, chips, _ = await transmit_from(tb, tb[0], config)
    assert chip_times.size == np.count_nonzero(tx.frame_chips(config)), "pulses beyond the pattern with K = 0"
    air = air_from_record(chip_times, chips, config)
    cfg = rx_config(code=CODE_31, peak_tap=30)
    sts_cfgs = [sts.StsConfig(0, **STS_DEFAULT)] * ANTENNAS
    await each(tb.antennas, lambda antenna: configure(antenna, cfg, sts_cfgs[0], KEY, 0, 0))
    frame = receive_frame_of(cfg, air, link_of(snr_db=25.0, seed=13), player_start(tb))
    expectations = expect(frame, sts_cfgs, [KEY] * ANTENNAS, [0] * ANTENNAS, frame_number=[2, 1, 1, 1])
    await run_receive(tb, frame, expectations)
    failures = await check_all(tb, frame, expectations, end_edge=True)
    for antenna in tb.antennas:
        info = await antenna.read("STS_INFO")
        if info:
            failures.append(f"antenna {antenna.index}: STS_INFO 0x{info:08x} after a frame without sequence")
    report(failures)


def run_case(name):
    run("test_sts", testcase=name)


def test_loop_back_l127_k4():
    run_case("loop_back_l127_k4")


def test_loop_back_l127_k1():
    run_case("loop_back_l127_k1")


def test_loop_back_l16_k64():
    run_case("loop_back_l16_k64")


def test_payload_after_k64_at_l127():
    run_case("payload_after_k64_at_l127")


def test_switch_on_time_with_late_peak():
    run_case("switch_on_time_with_late_peak")


def test_early_ghost_through_tap0_clears_flag():
    run_case("early_ghost_through_tap0_clears_flag")


def test_ghost_in_start_word_clears_flag():
    run_case("ghost_in_start_word_clears_flag")


def test_genuine_path_through_tap0_keeps_flag():
    run_case("genuine_path_through_tap0_keeps_flag")


def test_wrong_key_and_counter_clear_flag():
    run_case("wrong_key_and_counter_clear_flag")


def test_commit_order_and_end():
    run_case("commit_order_and_end")


def test_counter_refusals():
    run_case("counter_refusals")


def test_short_code_with_sequence_refused():
    run_case("short_code_with_sequence_refused")


def test_no_sequence_with_k0():
    run_case("no_sequence_with_k0")
