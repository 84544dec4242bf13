from __future__ import annotations

import zlib
from dataclasses import replace

import cocotb
import numpy as np
import pytest
from cocotb.triggers import ClockCycles

from itc_env import run, status_mask, time_difference
from model import coding, dem, regs, sts, tx
from model.timebase import TB_STEP, TIME_MASK
from test_rx import each
from test_sts import (
    ANTENNAS,
    BOOT_TIME,
    CODE_16,
    CODE_31,
    KEY,
    KEY_WINDOW,
    PATTERN,
    air_from_record,
    boot,
    check_all,
    configure,
    expect,
    key_words,
    link_of,
    model_air,
    PLAYER_LEAD_CYCLES,
    player_start,
    receive_frame_of,
    report,
    run_receive,
    rx_config,
    transmit_from,
    wait_for_cycle,
)
from test_regs import Instance

STS_DEFAULT = dict(tolerance=2, pn_floor=0x0800)
NO_SEQUENCE = sts.StsConfig(0)
LAYOUT_GAP_NS = 1200
SILENT_SYMBOLS = 2
PULSE_REACH_NS = 8
TRACKING = {"dll_prop_shift": 2, "dll_rate_shift": 0, "carrier_shift": 4}
# a fixed ADC scale where a long payload would otherwise lower the mean power over the frame, from which the
# generator sets its scale, until the preamble clips
ADC_GAIN = 44.0


def payload_of(rng, count: int) -> bytes:
    return bytes(rng.integers(0, 256, count, dtype=np.uint8).tolist())


def receive_layout(cfg, burst: int, blocks: int = 0, margin_ns: int = 0) -> tuple[int, int]:
    """The shortest symbol and gap that itc_ctl accepts for a receive, plus a margin."""
    period = 8 * cfg.code_len
    symbol = 3 * period + 32 * (burst + 1) + margin_ns
    gap = max(period * blocks + LAYOUT_GAP_NS, period * (blocks + SILENT_SYMBOLS) + PULSE_REACH_NS) + margin_ns
    return symbol, gap


def raw_errors(expected, data: bytes) -> int:
    """Hard decisions of the model's soft values against the coded bits that were sent."""
    coded = coding.conv_encode(coding.payload_bits(data))
    return int(np.count_nonzero((expected.payload.soft < 0) != (coded == 1)))


# model-only checks

def test_crc_and_air_bit_order():
    """CRC-32 as zlib computes it, bytes least significant bit first, the encoder's parity equations."""
    rng = np.random.default_rng(61)
    for count in (0, 1, 4, 127):
        data = payload_of(rng, count)
        assert coding.crc32(data) == zlib.crc32(data)
        bits = coding.payload_bits(data)
        assert bits.size == coding.coded_length(count)
        expected = np.unpackbits(np.frombuffer(data + zlib.crc32(data).to_bytes(4, "little"), dtype=np.uint8),
                                 bitorder="little")
        assert np.array_equal(bits[:-coding.TAIL_BITS], expected) and not bits[-coding.TAIL_BITS:].any()
        u = np.concatenate([np.zeros(6, dtype=np.int64), bits])
        a = u[6:] ^ u[4:-2] ^ u[3:-3] ^ u[1:-5] ^ u[:-6]
        b = u[6:] ^ u[5:-1] ^ u[4:-2] ^ u[3:-3] ^ u[:-6]
        coded = coding.conv_encode(bits)
        assert np.array_equal(coded[:, 0], a) and np.array_equal(coded[:, 1], b)
    assert coding.crc32(b"123456789") == 0xCBF43926


def test_burst_positions_on_model():
    """Pulse i of symbol j at marker + 64 (G + j T + a(j) floor(T/2) + 8 i), polarity flipped by b(j)."""
    pay = tx.PayConfig(sym_ns=65, burst=3, bytes=2, burst_code=0b101, gap_ns=40)
    data = b"\x01\x80"
    times, values = tx.payload_pulses(pay, data, 1000)
    coded = coding.conv_encode(coding.payload_bits(data))
    assert times.size == 3 * coded.shape[0]
    for j in (0, 5, coded.shape[0] - 1):
        for i in range(3):
            time = 1000 + 64 * (40 + j * 65 + coded[j, 0] * 32 + 8 * i)
            value = (-1) ** (((0b101 >> i) & 1) ^ coded[j, 1])
            assert times[3 * j + i] == time and values[3 * j + i] == value


def test_viterbi_limits_on_model():
    """The decoder corrects noise, full-scale soft values keep the metric spread under 1,256 (so the 12-bit
    modular compare is exact), and all-zero and all-one data decode."""
    rng = np.random.default_rng(62)
    for data in (bytes(127), b"\xff" * 127, payload_of(rng, 127)):
        coded = coding.conv_encode(coding.payload_bits(data))
        clean = 31 * (1 - 2 * coded)
        trace = dem.viterbi_trace(clean)
        assert coding.bits_to_bytes(trace.bits[:8 * 127]) == data
        spread = trace.metrics.max(axis=1) - trace.metrics.min(axis=1)
        assert spread.max() < 1256, f"metric spread {spread.max()}"
        noisy = np.clip(clean // 2 + rng.normal(0, 8, clean.shape).round().astype(np.int64), -31, 31)
        errors = int(np.count_nonzero((noisy < 0) != (coded == 1)))
        decoded, received, crc_ok = dem.decode_bytes(noisy, 127)
        assert errors > 20 and crc_ok and decoded == data, f"{errors} raw errors, CRC {crc_ok}"
    # adversarial extremes: every soft value at a limit, random signs
    extremes = 31 * rng.choice([-1, 1], size=(1070, 2))
    trace = dem.viterbi_trace(extremes)
    spread = trace.metrics.max(axis=1) - trace.metrics.min(axis=1)
    assert spread.max() < 1256


# top-level cases

async def payload_loop_back(dut, length: int, pays, datas, blocks: int = 0, seed: int = 0, snr_db: float = 20.0):
    """Antenna 0 sends each payload in turn; all four instances decode the recorded pulses."""
    tb = await boot(dut)
    code = CODE_16 if length == 16 else CODE_31
    failures = []
    for number, (pay, data) in enumerate(zip(pays, datas)):
        config = tx.TxConfig(code=code, preamble_symbols=40, pattern=PATTERN, ant_delay=0x0100,
                             sts=sts.StsConfig(blocks, **STS_DEFAULT), key=KEY, counter=64 * number,
                             pay=pay, payload=data)
        chip_times, chips, _ = await transmit_from(tb, tb[0], config)
        air = air_from_record(chip_times, chips, config)
        model = model_air(config, int(air.times[0]) - tx.CHIP_UNITS * config.first_chip)
        assert np.array_equal(air.times & TIME_MASK, model.times.astype(np.int64) & TIME_MASK), (
            "the sent pulses differ from the model")
        assert np.array_equal(air.values, model.values), "the sent polarities differ from the model"
        cfg = rx_config(code=code, peak_tap=37)
        sts_cfgs = [sts.StsConfig(blocks, **STS_DEFAULT)] * ANTENNAS
        await each(tb.antennas, lambda antenna: configure(antenna, cfg, sts_cfgs[0], KEY, 0, 64 * number, pay))
        frame = receive_frame_of(cfg, air, link_of(snr_db=snr_db, seed=seed + number), player_start(tb))
        numbers = [2 * number + 2] + [number + 1] * (ANTENNAS - 1)
        expectations = expect(frame, sts_cfgs, [KEY] * ANTENNAS, [64 * number] * ANTENNAS, [pay] * ANTENNAS,
                              frame_number=numbers)
        for item in expectations:
            assert item.payload.crc_ok and item.payload.data == data, "the model does not decode the loop-back"
        await run_receive(tb, frame, expectations)
        failures += [f"payload {number}: {text}" for text in await check_all(tb, frame, expectations)]
    report(failures)


@cocotb.test()
async def loop_back_short_payloads(dut):
    """0 and 1 bytes with bursts of 1 and 16 pulses, sent by itc_tx and decoded by all four instances."""
    cfg = rx_config(code=CODE_31)
    rng = np.random.default_rng(63)
    one_symbol, gap = receive_layout(cfg, 16, margin_ns=4)
    pays = [tx.PayConfig(sym_ns=receive_layout(cfg, 1, margin_ns=2)[0], burst=1, bytes=0, burst_code=0, gap_ns=gap),
            tx.PayConfig(sym_ns=one_symbol, burst=16, bytes=1, burst_code=0x5A3C, gap_ns=gap)]
    await payload_loop_back(dut, 31, pays, [b"", payload_of(rng, 1)], seed=64)


@cocotb.test()
async def loop_back_longest_payload(dut):
    """127 bytes with a burst of 16 pulses after K = 4 sequence blocks."""
    cfg = rx_config(code=CODE_31)
    rng = np.random.default_rng(65)
    symbol, gap = receive_layout(cfg, 16, blocks=4, margin_ns=10)
    pay = tx.PayConfig(sym_ns=symbol, burst=16, bytes=127, burst_code=0xF00F, gap_ns=gap)
    await payload_loop_back(dut, 31, [pay], [payload_of(rng, 127)], blocks=4, seed=66)


async def model_frame_case(dut, cfg, config, pays, link, bits=None, want_crc=None, blocks=0, counter=0,
                           target_crc=None):
    tb = await boot(dut)
    sts_cfgs = [sts.StsConfig(blocks, **STS_DEFAULT)] * ANTENNAS
    await each(tb.antennas, lambda antenna: configure(antenna, cfg, sts_cfgs[0], KEY, 0, counter,
                                                      pays[antenna.index]))
    frame = receive_frame_of(cfg, model_air(config, 0, bits=bits), link, player_start(tb))
    expectations = expect(frame, sts_cfgs, [KEY] * ANTENNAS, [counter] * ANTENNAS, pays)
    if want_crc is not None:
        seen = [item.payload.crc_ok for item in expectations]
        assert seen == want_crc, f"the model gives CRC {seen}, the case needs {want_crc}"
    await run_receive(tb, frame, expectations)
    report(await check_all(tb, frame, expectations))
    if target_crc is not None:
        seen = [item.payload.crc_ok for item in expectations]
        assert seen == target_crc, f"the RTL agrees with the model, which decodes with CRC {seen}"
    return expectations


@cocotb.test()
async def noisy_payload_is_corrected(dut):
    """An SNR at which the soft values carry sign errors that the decoder corrects, bit-exact with the model."""
    cfg = rx_config(code=CODE_31, peak_tap=50)
    rng = np.random.default_rng(67)
    data = payload_of(rng, 48)
    symbol, gap = receive_layout(cfg, 2, margin_ns=6)
    pay = tx.PayConfig(sym_ns=symbol, burst=2, bytes=48, burst_code=0b01, gap_ns=gap)
    config = tx.TxConfig(code=CODE_31, preamble_symbols=40, pattern=PATTERN, pay=pay, payload=data)
    # the SNR is a mean over the frame, most of which is the sparse payload, so its figure is low
    expectations = await model_frame_case(dut, cfg, config, [pay] * ANTENNAS, link_of(snr_db=-19.0, seed=68),
                                          want_crc=[True] * ANTENNAS)
    corrected = [raw_errors(item, data) for item in expectations]
    dut._log.info(f"soft-value sign errors corrected per antenna: {corrected}")
    assert all(corrected), "an antenna saw no sign error, so the case does not exercise its decoder"


@cocotb.test()
async def crc_failure_keeps_groups(dut):
    """A payload whose CRC does not match sets CRC_FAIL with its group, after the timestamp and sequence
    groups, without ending the frame early."""
    cfg = rx_config(code=CODE_31, peak_tap=20)
    rng = np.random.default_rng(69)
    data = payload_of(rng, 9)
    symbol, gap = receive_layout(cfg, 4, blocks=2, margin_ns=8)
    pay = tx.PayConfig(sym_ns=symbol, burst=4, bytes=9, burst_code=0b1001, gap_ns=gap)
    config = tx.TxConfig(code=CODE_31, preamble_symbols=40, pattern=PATTERN, sts=sts.StsConfig(2, **STS_DEFAULT),
                         key=KEY, counter=3, pay=pay, payload=data)
    bits = coding.payload_bits(data)
    bits[8 * 9 + 5] ^= 1
    expectations = await model_frame_case(dut, cfg, config, [pay] * ANTENNAS, link_of(snr_db=20.0, seed=70),
                                          bits=bits, want_crc=[False] * ANTENNAS, blocks=2, counter=3)
    for item in expectations:
        assert "RX_TS" in item.events and "RX_STS" in item.events and "CRC_FAIL" in item.events


@cocotb.test()
async def payload_after_k64_at_40ppm(dut):
    """A 127-byte payload after 64 sequence blocks at +40 ppm and at -40 ppm, with the loops on, so that
    the framing slips during the sequence; CIR1 and the payload bit-exact, and every payload decoded."""
    cfg = rx_config(code=CODE_16, peak_tap=90, **TRACKING)
    rng = np.random.default_rng(71)
    data = payload_of(rng, 127)
    symbol, gap = receive_layout(cfg, 2, blocks=64, margin_ns=6)
    pay = tx.PayConfig(sym_ns=symbol, burst=2, bytes=127, burst_code=0, gap_ns=gap)
    config = tx.TxConfig(code=CODE_16, preamble_symbols=40, pattern=PATTERN, sts=sts.StsConfig(64, **STS_DEFAULT),
                         key=KEY, counter=0, pay=pay, payload=data)
    for ppm in (40.0, -40.0):
        await model_frame_case(dut, cfg, config, [pay] * ANTENNAS,
                               link_of(snr_db=15.0, seed=72, clock_offset_ppm=ppm, adc_gain=ADC_GAIN),
                               target_crc=[True] * ANTENNAS, blocks=64)


@cocotb.test()
async def sequence_and_payload_across_wrap(dut):
    """+40 ppm with the loops on, K = 4 sequence blocks and a payload in one frame, with the timebase wrapping
    inside the sequence: CIR1, the groups and the payload bit-exact on all four instances."""
    cfg = rx_config(code=CODE_16, peak_tap=90, **TRACKING)
    rng = np.random.default_rng(73)
    data = payload_of(rng, 24)
    blocks = 4
    symbol, gap = receive_layout(cfg, 2, blocks=blocks, margin_ns=6)
    pay = tx.PayConfig(sym_ns=symbol, burst=2, bytes=24, burst_code=0b10, gap_ns=gap)
    config = tx.TxConfig(code=CODE_16, preamble_symbols=40, pattern=PATTERN,
                         sts=sts.StsConfig(blocks, **STS_DEFAULT), key=KEY, counter=5, pay=pay, payload=data)
    link = link_of(snr_db=15.0, seed=74, clock_offset_ppm=40.0)
    air = model_air(config, 0)

    # wrap two blocks after the marker, on the grid of the timebase
    pilot = receive_frame_of(cfg, air, link, BOOT_TIME)
    wrap_cycle = (time_difference(pilot.marker_tx, BOOT_TIME) + 2 * 64 * cfg.period) // TB_STEP
    player_time = ((1 << 40) - TB_STEP * wrap_cycle) & TIME_MASK
    tb = await boot(dut, start_time=(player_time - TB_STEP * 30000) & TIME_MASK)
    sts_cfgs = [sts.StsConfig(blocks, **STS_DEFAULT)] * ANTENNAS
    await each(tb.antennas, lambda antenna: configure(antenna, cfg, sts_cfgs[0], KEY, 0, 5, pay))
    await tb.cycles(time_difference(player_time, tb.time) // TB_STEP - PLAYER_LEAD_CYCLES)

    frame = receive_frame_of(cfg, air, link, player_time)
    expectations = expect(frame, sts_cfgs, [KEY] * ANTENNAS, [5] * ANTENNAS, [pay] * ANTENNAS)
    times = frame.ports[0].tb
    wrap_row = int(np.flatnonzero(times[1:] < times[:-1])[0]) + 1
    for item in expectations:
        assert item.payload.crc_ok and item.payload.data == data, "the model does not decode the payload"
        assert item.outcome.match_cycle < wrap_row < item.sequence.done_cycle, "the wrap is not inside the sequence"
    await run_receive(tb, frame, expectations)
    report(await check_all(tb, frame, expectations))


@cocotb.test()
async def short_half_symbol_refused(dut):
    """A receive whose symbol is shorter than 3 N + 32 (B + 1) ns, or whose channel window is empty, or whose
    gap does not clear the sequence and the first-path budget, is refused."""
    tb = await boot(dut)
    antenna = tb[0]
    cfg = rx_config(code=CODE_31, chan_window=12)
    shortest, gap = receive_layout(cfg, 5, blocks=2)
    assert gap == 8 * 31 * 2 + LAYOUT_GAP_NS, "the first-path budget does not set the gap"
    cases = [
        (cfg, tx.PayConfig(sym_ns=shortest, burst=5, bytes=4, gap_ns=gap), 2, True),
        (cfg, tx.PayConfig(sym_ns=shortest - 1, burst=5, bytes=4, gap_ns=gap), 2, False),
        (cfg, tx.PayConfig(sym_ns=shortest, burst=5, bytes=4, gap_ns=gap - 1), 2, False),
        (cfg.replace(chan_window=0), tx.PayConfig(sym_ns=shortest, burst=5, bytes=4, gap_ns=gap), 2, False),
        (cfg, tx.PayConfig(sym_ns=shortest, burst=0, bytes=4, gap_ns=gap), 2, False),
        (cfg, tx.PayConfig(sym_ns=shortest + 400, burst=17, bytes=4, gap_ns=gap), 2, False),
    ]
    failures = []
    for index, (case_cfg, pay, blocks, accepted) in enumerate(cases):
        await configure(antenna, case_cfg, sts.StsConfig(blocks, **STS_DEFAULT), KEY, 0, 1000 * index, pay)
        await antenna.command("RECEIVE")
        await ClockCycles(tb.clk, 12)
        status = await antenna.read("STATUS")
        refused = bool(status & status_mask("CFG_ERR"))
        if refused == accepted:
            failures.append(f"case {index} ({pay}, W = {case_cfg.chan_window}): "
                            f"{'refused' if refused else 'accepted'}, expected the opposite")
        if not refused:
            await antenna.command("ABORT")
            await ClockCycles(tb.clk, 8)
    report(failures)


async def configure_tracked(instance, cfg, pay: tx.PayConfig) -> None:
    """The receive configuration through the cycle-exact requester, so that its register model follows."""
    for address, value in cfg.registers().items():
        await instance.write(address, value)
    await instance.write("STS_CFG", NO_SEQUENCE.register())
    cfg0, cfg1 = pay.registers()
    await instance.write("PAY_CFG0", cfg0)
    await instance.write("PAY_CFG1", cfg1)
    for index, word in enumerate(key_words(KEY, 0, 0)):
        await instance.write(KEY_WINDOW + 4 * index, word)
    await instance.clear_status()


async def start_tracked(tb, instance, frame) -> None:
    antenna = instance.antenna
    antenna.arm_adc(frame.reception.i[antenna.index], frame.reception.q[antenna.index], frame.player_time,
                    frame.reception.valid)
    await instance.write_start_time(frame.start_time)
    response = await instance.command(regs.OP_RECEIVE, regs.WHEN_TIME)
    assert time_difference(frame.start_time, response.tb_time) > 0, "the receive start passed before the command"
    outcome = instance.model.judge(regs.Command(regs.OP_RECEIVE, regs.WHEN_TIME, False))
    assert outcome.kind == "accepted", outcome
    instance.model.receive_fired()


async def check_rx_buf(instance) -> None:
    window = regs.WINDOW_BY_NAME["RX_BUF"]
    for index in range(window.words):
        await instance.check(window.first + 4 * index)


async def abort_in_payload(dut, on_pair: bool):
    cfg = rx_config(code=CODE_31, peak_tap=20)
    rng = np.random.default_rng(75)
    symbol, gap = receive_layout(cfg, 2, margin_ns=6)
    pays = [tx.PayConfig(sym_ns=symbol, burst=2, bytes=count, burst_code=0b01, gap_ns=gap) for count in (8, 48)]
    datas = [payload_of(rng, pay.bytes) for pay in pays]
    tb = await boot(dut)
    instance = Instance(tb, tb[0])
    model = instance.model
    link = link_of(snr_db=20.0, seed=76)

    # two receives, the first one to its payload group
    runs = []
    for number, (pay, data) in enumerate(zip(pays, datas), start=1):
        await configure_tracked(instance, cfg, pay)
        config = tx.TxConfig(code=CODE_31, preamble_symbols=40, pattern=PATTERN, pay=pay, payload=data)
        frame = receive_frame_of(cfg, model_air(config, 0), link, player_start(tb))
        frame = replace(frame, ports=frame.ports[:1])
        expected = expect(frame, [NO_SEQUENCE], [KEY], [0], [pay], frame_number=number)[0]
        assert expected.payload.crc_ok and expected.payload.data == data, "the model does not decode the payload"
        runs.append((frame, expected))
        await start_tracked(tb, instance, frame)
        if number == 1:
            await wait_for_cycle(tb, frame, expected.end + 4)
            model.payload_bytes(expected.payload.data)
            model.commit_payload(expected.payload.crc_ok, expected.payload.byte_count)
            model.end_operation()
            model.set_status(expected.status)
            await instance.check("STATUS")
            await instance.check("PAY_INFO", expected.payload.group(number)[dem.PAY_INFO])
            await check_rx_buf(instance)

    # abort three quarters into the halves. Just after the second half of a symbol, the abort pulse meets the soft
    # pair of that symbol, and just after the first half it lies about half a symbol from any pair
    frame, expected = runs[1]
    halves = expected.payload.halves.complete
    last_half = (3 * halves.size // 4 & ~1) + int(on_pair)
    abort_cycle = expected.payload.last_half_cycle - (int(halves[-1]) - int(halves[last_half])) // 3
    await wait_for_cycle(tb, frame, abort_cycle)
    written = tx.buffer_words(expected.payload.data)
    first = (await instance.read(regs.WINDOW_BY_NAME["RX_BUF"].first)).data
    last_word = (pays[1].bytes - 1) // 4
    last = (await instance.read(regs.WINDOW_BY_NAME["RX_BUF"].first + 4 * last_word)).data
    assert first == written[0] and first != 0, f"RX_BUF word 0 reads 0x{first:08x}, model 0x{written[0]:08x}"
    assert last == 0, f"the payload is decoded up to word {last_word} before the abort, so the case tests nothing"
    model.payload_bytes(expected.payload.data[:4])

    # the receive ends in a + 1 and RX_BUF clears at the end of a + 2, the cycle of the abort pulse
    abort = await instance.abort()
    pulse_read = await instance.read(regs.WINDOW_BY_NAME["RX_BUF"].first)
    assert pulse_read.cycle == abort.cycle + 2, f"read in cycle {pulse_read.cycle}, planned {abort.cycle + 2}"
    assert pulse_read.data == written[0], (
        f"RX_BUF word 0 reads 0x{pulse_read.data:08x} in the cycle of the abort pulse, model 0x{written[0]:08x}")
    model.set_status(status_mask(*(name for name in expected.outcome.events if name != "OP_END")))
    model.judge(regs.Command(regs.OP_ABORT, regs.WHEN_NOW, False))
    await instance.check("STATUS")
    await instance.check("PAY_INFO")
    await check_rx_buf(instance)


@cocotb.test()
async def abort_in_payload_clears_rx_buf(dut):
    """An abort after part of the payload is decoded leaves RX_BUF zero and PAY_INFO as the receive before
    committed it. A read in the cycle of the abort pulse still returns the decoded bytes."""
    await abort_in_payload(dut, on_pair=False)


@cocotb.test()
async def abort_on_soft_pair_clears_rx_buf(dut):
    """The same abort in the cycle in which the combiner hands a soft pair to the decoder."""
    await abort_in_payload(dut, on_pair=True)

def run_case(name):
    run("test_payload", testcase=name)


def test_loop_back_short_payloads():
    run_case("loop_back_short_payloads")


def test_loop_back_longest_payload():
    run_case("loop_back_longest_payload")


def test_noisy_payload_is_corrected():
    run_case("noisy_payload_is_corrected")


def test_crc_failure_keeps_groups():
    run_case("crc_failure_keeps_groups")


def test_payload_after_k64_at_40ppm():
    run_case("payload_after_k64_at_40ppm")


def test_sequence_and_payload_across_wrap():
    run_case("sequence_and_payload_across_wrap")


def test_short_half_symbol_refused():
    run_case("short_half_symbol_refused")


def test_abort_in_payload_clears_rx_buf():
    run_case("abort_in_payload_clears_rx_buf")


def test_abort_on_soft_pair_clears_rx_buf():
    run_case("abort_on_soft_pair_clears_rx_buf")
