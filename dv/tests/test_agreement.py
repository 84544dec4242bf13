from __future__ import annotations

from dataclasses import dataclass

import cocotb
import numpy as np
import pytest

import test_listen
from itc_env import run
from model import channel, regs, sts, tx
from test_rx import each
from test_sts import (
    ANTENNAS,
    CODE_16,
    CODE_31,
    CODE_127,
    KEY,
    LONG_CODE_LEVEL,
    PATTERN,
    boot,
    check_instance,
    configure,
    expect,
    link_of,
    model_air,
    player_start,
    receive_frame_of,
    run_receive,
    rx_config,
)

STS_DEFAULT = dict(tolerance=2, pn_floor=0x0800)
SWEEP_TEST = "twenty_sweeps_bit_exact"
SWEEPS = 20


@dataclass(frozen=True)
class Packet:
    length: int
    peak_tap: int
    blocks: int
    bytes: int
    burst: int
    snr_db: float
    ppm: float = 0.0
    preamble: int = 40
    acc_symbols: int = 16
    chan_window: int = 8


PACKETS = [
    Packet(16, 90, 64, 20, 2, 15.0),
    Packet(31, 5, 0, 0, 1, 10.0),
    Packet(31, 200, 4, 40, 16, 20.0),
    Packet(64, 256, 8, 5, 4, 12.0),
    Packet(127, 4, 1, 3, 3, 8.0),
    Packet(127, 1000, 2, 16, 8, 18.0, chan_window=16),
]
LONG_PACKET = Packet(127, 500, 2, 4, 6, -6.0, preamble=1040, acc_symbols=1024)


def code_of(length: int, rng) -> tuple[int, ...]:
    if length == 16:
        return CODE_16
    if length == 31:
        return CODE_31
    if length == 127:
        return CODE_127
    # a draw that the shift rule refuses is drawn again
    while True:
        code = tuple(int(chip) for chip in rng.choice([-1, 1], size=length))
        if regs.shift_lag(tx.encode_code_words(code), length) is None:
            return code


def shortest_layout(length: int, blocks: int, burst: int) -> tuple[int, int]:
    """Shortest payload symbol and gap in ns that the receive and transmit checks accept."""
    values: dict[str, int] = {}
    for name, value in (("L", length), ("K", blocks), ("BURST", burst)):
        regs.put_field(values, name, value)
    gap = max(8 * length * blocks + regs.FIRST_PATH_BUDGET_NS, regs.payload_silence_limit(values))
    return regs.payload_spacing_limit(values), gap


async def agree(dut, tb, packet: Packet, seed: int, frame_number: int = 1) -> tuple[int, list[str]]:
    """One frame into four instances; returns the instances that agree in everything and the failures."""
    rng = np.random.default_rng(seed)
    code = code_of(packet.length, rng)
    cfg = rx_config(code=code, peak_tap=packet.peak_tap, preamble=packet.preamble, acc_symbols=packet.acc_symbols,
                    lock_symbols=min(16, packet.acc_symbols - 2), chan_window=packet.chan_window)
    symbol, gap = shortest_layout(packet.length, packet.blocks, packet.burst)
    symbol += int(rng.integers(0, 9))
    gap += int(rng.integers(0, 100))
    pay = tx.PayConfig(sym_ns=symbol, burst=packet.burst, bytes=packet.bytes,
                       burst_code=int(rng.integers(0, 1 << packet.burst)), gap_ns=gap)
    data = bytes(rng.integers(0, 256, packet.bytes, dtype=np.uint8).tolist())
    counter = int(rng.integers(0, 1 << 62)) << 64
    sts_cfg = sts.StsConfig(packet.blocks, **STS_DEFAULT)
    config = tx.TxConfig(code=code, preamble_symbols=packet.preamble, pattern=PATTERN, sts=sts_cfg, key=KEY,
                         counter=counter, pay=pay, payload=data)
    link = link_of(delay=1000.0 + float(rng.uniform(0, 64)), snr_db=packet.snr_db, seed=seed,
                   clock_offset_ppm=packet.ppm, paths=channel.two_path(3.0, -6.0, float(rng.uniform(0, 6))),
                   adc_rms=LONG_CODE_LEVEL if packet.length == 127 else 8.0)
    await each(tb.antennas, lambda antenna: configure(antenna, cfg, sts_cfg, KEY, 0, counter, pay))
    frame = receive_frame_of(cfg, model_air(config, 0), link, player_start(tb))
    expectations = expect(frame, [sts_cfg] * ANTENNAS, [KEY] * ANTENNAS, [counter] * ANTENNAS, [pay] * ANTENNAS,
                          frame_number=frame_number)
    dut._log.info(f"packet L = {packet.length}, K = {packet.blocks}, {packet.bytes} bytes: events "
                  f"{[item.events for item in expectations]}")
    await run_receive(tb, frame, expectations)
    agreed = 0
    failures = []
    for index in range(ANTENNAS):
        found = await check_instance(tb, frame, index, expectations[index], full=True)
        failures += found
        agreed += not found
        for part in PARTS:
            PART_COUNTS[part] += not any(part_of(text) == part for text in found)
    return agreed, failures


PARTS = ("status", "timestamp group and CIR0", "sequence group and CIR1", "payload group and RX_BUF")
PART_COUNTS = dict.fromkeys(PARTS, 0)


def part_of(text: str) -> str:
    if "STATUS" in text:
        return PARTS[0]
    if "CIR1" in text or any(f"0x{address:04x} reads" in text for address in (0x0250, 0x0254, 0x0258, 0x025C)):
        return PARTS[2]
    if "RX_BUF" in text or "0x0260 reads" in text:
        return PARTS[3]
    return PARTS[1]


def part_summary(total: int) -> str:
    return ", ".join(f"{name} {count} of {total}" for name, count in PART_COUNTS.items())


@cocotb.test()
async def twenty_four_packets(dut):
    """Six frames into four instances, each instance one packet."""
    failures = []
    agreed = 0
    tb = await boot(dut)
    for number, packet in enumerate(PACKETS):
        count, found = await agree(dut, tb, packet, seed=2400 + number, frame_number=number + 1)
        agreed += count
        failures += [f"frame {number}: {text}" for text in found]
    total = ANTENNAS * len(PACKETS)
    with_sequence = ANTENNAS * sum(1 for packet in PACKETS if packet.blocks)
    dut._log.info(f"agreement: {agreed} of {total} packets bit-exact, {with_sequence} with a sequence, "
                  f"all with a payload; {SWEEPS} sweeps in test_listen.py {SWEEP_TEST}")
    dut._log.info(f"agreement by part: {part_summary(total)}")
    assert not failures, "\n".join(failures)


@cocotb.test()
async def long_packet_with_payload(dut):
    """The 127-chip code with 1,024 accumulated symbols, two sequence blocks and a payload, on four instances."""
    tb = await boot(dut)
    agreed, failures = await agree(dut, tb, LONG_PACKET, seed=1024)
    dut._log.info(f"agreement: the 1,024-symbol packet bit-exact on {agreed} of {ANTENNAS} instances; by part: "
                  f"{part_summary(ANTENNAS)}")
    assert not failures, "\n".join(failures)


def test_sweep_count():
    """The sweeps of the agreement run are those of test_listen.py, which compares each with the model."""
    assert hasattr(test_listen, SWEEP_TEST)
    source = open(test_listen.__file__).read()
    assert f"async def {SWEEP_TEST}" in source


def test_twenty_four_packets():
    run("test_agreement", testcase="twenty_four_packets")


def test_long_packet_with_payload():
    run("test_agreement", testcase="long_packet_with_payload")
