"""Cocotb cases of the itc_dem_vit unit testbench, checked against the model's decoder."""

from __future__ import annotations

import os

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge, ReadOnly

from model import coding
from model.dem import viterbi_decode, viterbi_trace

CLOCK_NS = 3
SOFT_MAX = 31
PM_MOD = 4096
SYMBOL_CYCLES_MIN = 16
SEED = int(os.environ.get("DEM_SEED", "1"))


def soft_from_bits(data: bytes, rng, sigma: float, scale: float = 10.0) -> np.ndarray:
    coded = coding.conv_encode(coding.payload_bits(data))
    levels = (1 - 2 * coded) * scale + rng.normal(0.0, sigma * scale, coded.shape)
    return np.clip(np.round(levels), -SOFT_MAX, SOFT_MAX).astype(np.int64)


def expected_bytes(soft: np.ndarray, byte_count: int) -> bytes:
    bits = viterbi_decode(soft)
    return coding.bits_to_bytes(bits[:8 * (byte_count + coding.CRC_BYTES)])


async def start(dut, byte_count: int) -> None:
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
    dut.rst_n.value = 0
    dut.clear.value = 0
    dut.soft_valid.value = 0
    dut.soft_133.value = 0
    dut.soft_171.value = 0
    dut.symbols.value = coding.coded_length(byte_count)
    dut.bytes.value = byte_count
    await ClockCycles(dut.clk, 3)
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)
    dut.clear.value = 1
    await RisingEdge(dut.clk)
    dut.clear.value = 0


async def collect(dut, received: list) -> None:
    while True:
        await RisingEdge(dut.clk)
        await ReadOnly()
        if int(dut.byte_valid.value):
            received.append((int(dut.byte_index.value), int(dut.byte_data.value), int(dut.byte_last.value)))


async def run_payload(dut, soft: np.ndarray, byte_count: int, gaps=None, metrics: list | None = None) -> list:
    """Feed the soft pairs with the given idle cycles after each one, return the bytes seen."""
    await start(dut, byte_count)
    received: list = []
    cocotb.start_soon(collect(dut, received))
    for index, (s133, s171) in enumerate(soft.tolist()):
        dut.soft_valid.value = 1
        dut.soft_133.value = int(s133)
        dut.soft_171.value = int(s171)
        await RisingEdge(dut.clk)
        dut.soft_valid.value = 0
        gap = SYMBOL_CYCLES_MIN - 1 if gaps is None else int(gaps[index])
        for cycle in range(gap):
            await RisingEdge(dut.clk)
            # the last round of a step writes its metrics four cycles after its soft pair
            if metrics is not None and cycle == 4:
                await ReadOnly()
                metrics.append(read_metrics(dut))
    await ClockCycles(dut.clk, 400)
    return received


def read_metrics(dut) -> list[int]:
    word = int(dut.u_vit.metric.value)
    return [(word >> (12 * state)) & (PM_MOD - 1) for state in range(coding.STATES)]


def check_bytes(received: list, soft: np.ndarray, byte_count: int) -> None:
    expected = expected_bytes(soft, byte_count)
    assert len(expected) == byte_count + coding.CRC_BYTES
    indices = [item[0] for item in received]
    assert indices == list(range(byte_count + coding.CRC_BYTES)), f"byte order {indices}"
    seen = bytes(item[1] for item in received)
    for index, (want, got) in enumerate(zip(expected, seen)):
        assert want == got, f"byte {index}: expected {want:#04x}, seen {got:#04x}"
    lasts = [item[2] for item in received]
    assert lasts == [0] * (len(lasts) - 1) + [1], "last flag only on the final CRC byte"


@cocotb.test()
async def noisy_random(dut):
    """Random payloads with noise that the decoder corrects, at the shortest symbol spacing."""
    rng = np.random.default_rng(SEED)
    byte_count = 40
    data = rng.integers(0, 256, byte_count, dtype=np.uint8).tobytes()
    soft = soft_from_bits(data, rng, sigma=0.9)
    hard_errors = int(np.sum((soft < 0) != (coding.conv_encode(coding.payload_bits(data)) == 1)))
    assert hard_errors > 10, "the noise must cause channel errors"
    received = await run_payload(dut, soft, byte_count)
    check_bytes(received, soft, byte_count)


@cocotb.test()
async def noisy_uneven_spacing(dut):
    """Noisy payload with soft pairs at random spacing of 16 to 40 cycles."""
    rng = np.random.default_rng(SEED + 1)
    byte_count = 23
    data = rng.integers(0, 256, byte_count, dtype=np.uint8).tobytes()
    soft = soft_from_bits(data, rng, sigma=1.0)
    gaps = rng.integers(SYMBOL_CYCLES_MIN - 1, 40, len(soft))
    received = await run_payload(dut, soft, byte_count, gaps)
    check_bytes(received, soft, byte_count)


@cocotb.test()
async def longest_payload(dut):
    """127 bytes with noise, so that the traceback runs over every RAM word many times."""
    rng = np.random.default_rng(SEED + 2)
    byte_count = 127
    data = rng.integers(0, 256, byte_count, dtype=np.uint8).tobytes()
    soft = soft_from_bits(data, rng, sigma=0.8)
    received = await run_payload(dut, soft, byte_count)
    check_bytes(received, soft, byte_count)
    assert bytes(item[1] for item in received[:byte_count]) == data, "the decoder must correct this noise"


@cocotb.test()
async def all_zero_data(dut):
    byte_count = 64
    soft = soft_from_bits(bytes(byte_count), np.random.default_rng(SEED + 3), sigma=0.0)
    received = await run_payload(dut, soft, byte_count)
    check_bytes(received, soft, byte_count)


@cocotb.test()
async def all_one_data(dut):
    byte_count = 64
    soft = soft_from_bits(bytes([0xFF] * byte_count), np.random.default_rng(SEED + 4), sigma=0.0)
    received = await run_payload(dut, soft, byte_count)
    check_bytes(received, soft, byte_count)


@cocotb.test()
async def empty_payload(dut):
    """No data bytes: only the CRC and the tail, decoded by the final traceback alone."""
    rng = np.random.default_rng(SEED + 5)
    soft = soft_from_bits(b"", rng, sigma=0.5)
    received = await run_payload(dut, soft, 0)
    check_bytes(received, soft, 0)


@cocotb.test()
async def random_soft_values(dut):
    """Soft values that form no codeword, so that every survivor and tie matters."""
    rng = np.random.default_rng(SEED + 6)
    byte_count = 17
    soft = rng.integers(-SOFT_MAX, SOFT_MAX + 1, (coding.coded_length(byte_count), 2))
    soft[rng.random(soft.shape) < 0.2] = 0
    received = await run_payload(dut, soft, byte_count)
    check_bytes(received, soft, byte_count)


@cocotb.test()
async def metrics_at_limits(dut):
    """A full-scale codeword, which drives the metric spread near its bound and wraps the 12-bit metrics."""
    rng = np.random.default_rng(SEED + 7)
    byte_count = 30
    data = rng.integers(0, 256, byte_count, dtype=np.uint8).tobytes()
    soft = SOFT_MAX * (1 - 2 * coding.conv_encode(coding.payload_bits(data)))
    metrics: list = []
    received = await run_payload(dut, soft, byte_count, metrics=metrics)
    check_bytes(received, soft, byte_count)
    trace = viterbi_trace(soft)
    expected = trace.register_metrics()
    seen = np.asarray(metrics)
    assert seen.shape == expected.shape
    for step in range(len(soft)):
        assert np.array_equal(seen[step], expected[step]), f"metrics differ at step {step}"
    # past the first six steps the spread is bounded by 6 * 124 = 744
    spread = max(int(np.ptp(np.asarray(trace.metrics)[step])) for step in range(6, len(soft)))
    assert spread > 500, f"metric spread {spread} did not approach its bound"
    wraps = int(np.sum(np.diff(seen[:, 0]) < -PM_MOD // 2))
    assert wraps > 0, "state 0's metric never wrapped"
