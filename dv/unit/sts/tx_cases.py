from __future__ import annotations

import os
import random
from dataclasses import replace

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, Timer

from model import sts, tx
from model.timebase import LANES, TB_STEP, TIME_MASK, UNITS_PER_NS

CLOCK_NS = 3
INPUTS = ["tb_load", "tb_load_enable", "tx_start", "tx_abort", "tx_when", "tx_time_at", "code_len",
          "code_pos", "code_neg", "npre", "sfd_len", "sfd_pos", "sfd_neg", "ant_delay", "blocks",
          "sym_ns", "burst", "bytes", "burst_code", "gap_ns", "key", "counter", "buffer"]


def seeded(name: str) -> random.Random:
    return random.Random(int(os.environ.get("STS_SEED", "1")) * 1000 + sum(map(ord, name)))


def random_code(rng: random.Random, length: int) -> tuple[int, ...]:
    chips = [rng.choice([-1, 0, 1]) for _ in range(length)]
    chips[rng.randrange(length)] = rng.choice([-1, 1])
    return tuple(chips)


def ternary_bits(values) -> tuple[int, int]:
    pos = sum(1 << k for k, value in enumerate(values) if value > 0)
    neg = sum(1 << k for k, value in enumerate(values) if value < 0)
    return pos, neg


async def reset(dut, tb_start: int) -> None:
    for name in INPUTS:
        getattr(dut, name).value = 0
    dut.rst_n.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
    await ClockCycles(dut.clk, 3)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    dut.tb_load.value = tb_start
    dut.tb_load_enable.value = 1
    await FallingEdge(dut.clk)
    dut.tb_load_enable.value = 0
    await FallingEdge(dut.clk)


def apply(dut, cfg: tx.TxConfig) -> None:
    pos, neg = ternary_bits(cfg.code)
    dut.code_len.value = cfg.length
    dut.code_pos.value = pos
    dut.code_neg.value = neg
    dut.npre.value = cfg.preamble_symbols
    pos, neg = ternary_bits(cfg.pattern)
    dut.sfd_len.value = len(cfg.pattern)
    dut.sfd_pos.value = pos
    dut.sfd_neg.value = neg
    dut.ant_delay.value = cfg.ant_delay
    dut.blocks.value = cfg.sts.blocks
    dut.sym_ns.value = cfg.pay.sym_ns
    dut.burst.value = cfg.pay.burst
    dut.bytes.value = cfg.pay.bytes
    dut.burst_code.value = cfg.pay.burst_code
    dut.gap_ns.value = cfg.pay.gap_ns
    dut.key.value = cfg.key
    dut.counter.value = cfg.counter
    dut.buffer.value = int.from_bytes(bytes(cfg.payload).ljust(127, b"\0"), "little")


async def send(dut, cfg: tx.TxConfig, delay: int | None = None, abort_after: int | None = None) -> dict:
    """Send one frame (immediate, or delay units after now) and record it until done or abort."""
    apply(dut, cfg)
    await FallingEdge(dut.clk)
    now = int(dut.tb_time.value)
    if delay is None:
        chip0 = tx.immediate_chip0(now)
    else:
        dut.tx_when.value = 1
        dut.tx_time_at.value = (now + TB_STEP + delay) & TIME_MASK
        chip0 = tx.chip0_time((now + TB_STEP + delay) & TIME_MASK, cfg)
    dut.tx_start.value = 1
    await FallingEdge(dut.clk)
    dut.tx_start.value = 0
    dut.tx_when.value = 0
    record = {"pulses": [], "takes": 0, "reads": 0, "done": None, "rf": [], "chip0": chip0}
    cycle = 0
    limit = 40 + (tx.ItcTx().frame_at(cfg, chip0, now).end_time - now) // TB_STEP + (delay or 0) // TB_STEP
    while record["done"] is None and cycle < limit:
        if abort_after is not None and cycle == abort_after:
            dut.tx_abort.value = 1
        elif abort_after is not None and cycle == abort_after + 1:
            dut.tx_abort.value = 0
            record["aborted"] = True
        if abort_after is not None and cycle > abort_after + 20:
            break
        tb_time = int(dut.tb_time.value)
        fine = int(dut.fine_delay.value)
        pos, neg = int(dut.pulse_pos.value), int(dut.pulse_neg.value)
        for lane in range(LANES):
            if (pos >> lane) & 1:
                record["pulses"].append((tb_time + UNITS_PER_NS * lane + fine, 1))
            if (neg >> lane) & 1:
                record["pulses"].append((tb_time + UNITS_PER_NS * lane + fine, -1))
        record["takes"] += int(dut.take.value)
        record["reads"] += int(dut.buffer_req.value)
        record["rf"].append(int(dut.rf_on.value))
        if int(dut.done.value):
            record["done"] = {"tb": tb_time, "fine": fine, "timestamp": int(dut.timestamp.value),
                              "marker": int(dut.marker_time.value)}
        await FallingEdge(dut.clk)
        cycle += 1
    record["now"] = now
    return record


def check_frame(cfg: tx.TxConfig, record: dict) -> None:
    frame = tx.ItcTx().frame_at(cfg, record["chip0"], record["now"])
    times, values = frame.pulses()
    expected = sorted((int(t) & TIME_MASK, int(v)) for t, v in zip(times, values))
    seen = sorted((t & TIME_MASK, v) for t, v in record["pulses"])
    assert len(seen) == len(expected), f"{len(seen)} pulses, expected {len(expected)}"
    for index, (got, want) in enumerate(zip(seen, expected)):
        assert got == want, f"pulse {index}: got {got}, expected {want}"
    done = record["done"]
    assert done is not None, "no done"
    assert done["marker"] == frame.marker_time & TIME_MASK
    assert done["timestamp"] == frame.timestamp & TIME_MASK
    # the end of the frame lies in the slots of the cycle before done
    end = frame.end_time & TIME_MASK
    offset = (end - (done["tb"] - TB_STEP + done["fine"])) & TIME_MASK
    assert 0 <= offset < TB_STEP, f"end {end} not in the cycle before done (tb {done['tb']})"
    assert record["rf"][-1] == 0 and record["rf"][-2] == 1, "rf_tx_on does not end with the frame"
    assert record["takes"] == cfg.sts.blocks, f"{record['takes']} takes for K = {cfg.sts.blocks}"
    assert record["reads"] == (cfg.pay.bytes if cfg.pay.enabled else 0), f"{record['reads']} TX_BUF reads"


def config(rng: random.Random, length: int, blocks: int, sym_ns: int = 0, burst: int = 1,
           size: int = 0, extra_gap: int = 0, **fields) -> tx.TxConfig:
    pay = tx.PayConfig(sym_ns=sym_ns, burst=burst, bytes=size, burst_code=rng.getrandbits(16),
                       gap_ns=8 * blocks * length + extra_gap) if sym_ns else tx.PayConfig()
    return tx.TxConfig(code=random_code(rng, length), preamble_symbols=16,
                       pattern=tuple(rng.choice([-1, 0, 1]) for _ in range(4)) + (1,),
                       ant_delay=rng.getrandbits(16), sts=sts.StsConfig(blocks=blocks),
                       key=rng.getrandbits(128), counter=rng.getrandbits(127), pay=pay,
                       payload=bytes(rng.getrandbits(8) for _ in range(size)), **fields)


@cocotb.test()
async def sequence_blocks_only(dut):
    """K = 1 and K = 5 after the pattern, L = 8 and 31, no payload."""
    rng = seeded("sequence_blocks_only")
    await reset(dut, rng.getrandbits(40))
    for length, blocks in ((8, 1), (31, 5), (8, 0)):
        cfg = config(rng, length, blocks)
        check_frame(cfg, await send(dut, cfg))


@cocotb.test()
async def payload_one_byte(dut):
    """One byte, single-pulse bursts, after four blocks, with a delayed start and a fine delay."""
    rng = seeded("payload_one_byte")
    await reset(dut, rng.getrandbits(40))
    cfg = config(rng, 31, 4, sym_ns=32, burst=1, size=1, extra_gap=40)
    check_frame(cfg, await send(dut, cfg, delay=20_000 + 37))


@cocotb.test()
async def payload_empty_long_burst(dut):
    """No data bytes (CRC and tail only), 16-pulse bursts, no sequence and no gap."""
    rng = seeded("payload_empty_long_burst")
    await reset(dut, rng.getrandbits(40))
    cfg = config(rng, 8, 0, sym_ns=256, burst=16, size=0)
    check_frame(cfg, await send(dut, cfg))


@cocotb.test()
async def payload_shortest_symbols(dut):
    """The shortest layouts: one pulse in 16 ns and two pulses in an odd 33 ns symbol."""
    rng = seeded("payload_shortest_symbols")
    await reset(dut, rng.getrandbits(40))
    for sym_ns, burst in ((16, 1), (33, 2)):
        cfg = config(rng, 16, 2, sym_ns=sym_ns, burst=burst, size=5)
        check_frame(cfg, await send(dut, cfg))


@cocotb.test()
async def payload_longest(dut):
    """127 bytes with two-pulse bursts after 64 blocks of 16 chips, across a timebase wrap."""
    rng = seeded("payload_longest")
    await reset(dut, TIME_MASK + 1 - 200_000 * TB_STEP)
    cfg = config(rng, 16, 64, sym_ns=32, burst=2, size=127, extra_gap=3)
    check_frame(cfg, await send(dut, cfg))


@cocotb.test()
async def abort_in_payload(dut):
    """An abort in the payload ends the frame at once, and the next frame is whole."""
    rng = seeded("abort_in_payload")
    await reset(dut, rng.getrandbits(40))
    cfg = config(rng, 8, 2, sym_ns=48, burst=3, size=8)
    record = await send(dut, cfg, abort_after=600)
    assert record.get("aborted") and record["done"] is None, "done after abort"
    assert not int(dut.busy.value) and not int(dut.rf_on.value)
    cfg = config(rng, 16, 3, sym_ns=64, burst=4, size=3, extra_gap=100)
    check_frame(cfg, await send(dut, cfg))


@cocotb.test()
async def payload_then_plain_frame(dut):
    """Frames without payload after a payload frame and after a late one, with 40 bytes left in PAY_CFG0."""
    rng = seeded("payload_then_plain_frame")
    await reset(dut, rng.getrandbits(40))
    cfg = config(rng, 8, 1, sym_ns=32, burst=1, size=2, extra_gap=40)
    check_frame(cfg, await send(dut, cfg))
    plain = replace(config(rng, 8, 1), pay=tx.PayConfig(sym_ns=0, burst=1, bytes=40))
    check_frame(plain, await send(dut, plain))

    # a late payload frame with no abort after it, then again a frame without payload
    cfg = config(rng, 8, 1, sym_ns=32, burst=1, size=4, extra_gap=40)
    late = {"seen": 0}

    async def watch_late() -> None:
        while True:
            await FallingEdge(dut.clk)
            late["seen"] += int(dut.late.value)

    watcher = cocotb.start_soon(watch_late())
    record = await send(dut, cfg, delay=0)
    watcher.cancel()
    assert late["seen"] == 1 and not record["pulses"] and record["done"] is None, "the frame must be late"
    check_frame(plain, await send(dut, plain))
    cfg = config(rng, 16, 2, sym_ns=48, burst=2, size=5, extra_gap=8)
    check_frame(cfg, await send(dut, cfg))
