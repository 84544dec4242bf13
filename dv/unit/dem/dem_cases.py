"""Cocotb cases of the itc_dem unit testbench: a synthetic payload stream, checked against the model."""

from __future__ import annotations

import math
import os
from dataclasses import dataclass

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from model import coding
from model.dem import combine, decode_bytes, positions, soft_values
from model.tx import PayConfig

CLOCK_NS = 3
LANES = 3
SAMPLE_MAX = 63
TAP_SCALE = 1 << 12
CHAN_LEAD = 1
SOFT_LATENCY = 19
BLOCK_STEPS = 16
TRACE_LEAD = 111
SEED = int(os.environ.get("DEM_SEED", "1"))


@dataclass
class Scenario:
    data: bytes
    pay: PayConfig
    code_len: int = 8
    peak_tap: int = 40
    fp_offset: int = -3
    chan_window: int = 12
    marker_sym: int = 30
    first_start: int = 7
    fpd_row: int = 60
    sfd_row: int = 700
    amplitude: float = 18.0
    noise: float = 0.0
    phase: float = 0.4
    phase_step: float = 0.0
    channel: tuple = (0.15, 1.0, 0.5 - 0.3j, 0.0, 0.2j)
    slips: dict = None

    @property
    def period(self) -> int:
        return 8 * self.code_len


@dataclass
class Stimulus:
    rows: int
    x_i: np.ndarray
    x_q: np.ndarray
    sym_start: np.ndarray
    taps_i: np.ndarray
    taps_q: np.ndarray
    peak_mag: int


def build(sc: Scenario, rng) -> Stimulus:
    pay = sc.pay
    half = pay.half_ns()
    coded = coding.conv_encode(coding.payload_bits(sc.data))
    chips = pay.burst_chips()
    channel = np.asarray(sc.channel, dtype=complex)
    end = sc.marker_sym * sc.period + pay.gap_ns + pay.symbols * pay.sym_ns + 400
    samples = sc.first_start + end
    rows = (samples + LANES - 1) // LANES
    signal = np.zeros(rows * LANES, dtype=complex)
    arrival = sc.peak_tap + sc.fp_offset - CHAN_LEAD

    # symbol k lasts N + slips[k] samples, as the framing gives it after a slip
    slips = sc.slips or {}
    starts = [sc.first_start]
    while starts[-1] < rows * LANES:
        starts.append(starts[-1] + sc.period + slips.get(len(starts) - 1, 0))

    def index(position: int) -> int:
        return starts[position // sc.period] + position % sc.period
    for n, (c133, c171) in enumerate(coded.tolist()):
        start = sc.marker_sym * sc.period + pay.gap_ns + n * pay.sym_ns + c133 * half
        polarity = 1 - 2 * c171
        rotation = np.exp(1j * (sc.phase + sc.phase_step * n))
        for b, chip in enumerate(chips.tolist()):
            for k, gain in enumerate(channel.tolist()):
                signal[index(start + 8 * b + arrival + k)] += sc.amplitude * chip * polarity * gain * rotation
    signal += sc.noise * (rng.standard_normal(signal.size) + 1j * rng.standard_normal(signal.size))
    x_i = np.clip(np.round(signal.real), -SAMPLE_MAX - 1, SAMPLE_MAX).astype(np.int64)
    x_q = np.clip(np.round(signal.imag), -SAMPLE_MAX - 1, SAMPLE_MAX).astype(np.int64)
    sym_start = np.zeros(rows * LANES, dtype=np.int64)
    sym_start[[start for start in starts if start < sym_start.size]] = 1
    window = np.zeros(sc.chan_window, dtype=complex)
    window[:min(channel.size, sc.chan_window)] = channel[:sc.chan_window]
    window *= TAP_SCALE * np.exp(1j * 0.4)
    taps_i = np.round(window.real).astype(np.int64)
    taps_q = np.round(window.imag).astype(np.int64)
    peak_mag = max(max(abs(i), abs(q)) + (min(abs(i), abs(q)) >> 2) for i, q in zip(taps_i, taps_q))
    return Stimulus(rows, x_i, x_q, sym_start, taps_i, taps_q, int(peak_mag))


def write_files(sc: Scenario, st: Stimulus) -> None:
    events = np.zeros(st.rows, dtype=np.int64)
    events[sc.sfd_row] |= 1
    events[sc.fpd_row] |= 2
    for w in range(sc.chan_window):
        events[sc.fpd_row + 3 + w] |= 4 | (8 if w == sc.chan_window - 1 else 0)
    with open("stream.hex", "w") as out:
        for r in range(st.rows):
            word = int(events[r]) << (LANES * 15)
            for k in range(LANES):
                i = LANES * r + k
                lane = int(st.sym_start[i]) << 14 | (int(st.x_i[i]) & 0x7F) << 7 | (int(st.x_q[i]) & 0x7F)
                word |= lane << (15 * k)
            out.write(f"{word:013x}\n")
    with open("taps.hex", "w") as out:
        for w in range(63):
            i = int(st.taps_i[w]) if w < sc.chan_window else 0
            q = int(st.taps_q[w]) if w < sc.chan_window else 0
            out.write(f"{(i & 0xFFFFFF) << 24 | (q & 0xFFFFFF):012x}\n")


def expected(sc: Scenario, st: Stimulus):
    position, first = positions(st.sym_start, sc.period)
    shift = max(0, int(st.peak_mag).bit_length() - 7)
    window_i = st.taps_i >> shift
    window_q = st.taps_q >> shift
    edge0 = (sc.marker_sym * sc.period + sc.pay.gap_ns + sc.peak_tap + sc.fp_offset - CHAN_LEAD
             + 8 * (sc.pay.burst - 1)) & 0xFFFFFF
    halves = combine(sc.pay, st.x_i, st.x_q, position, first, LANES * (sc.sfd_row + 1), edge0, window_i, window_q)
    assert np.all(halves.complete >= 0), "the stream ends before the payload"
    soft, _ = soft_values(halves.z_i, halves.z_q)
    data, received, crc_ok = decode_bytes(soft, sc.pay.bytes)
    return halves, soft, data, received, crc_ok


def result_cycle(sc: Scenario, last_soft: int) -> int:
    """dem_ctl_result of the final traceback when it need not wait for a regular one."""
    steps = sc.pay.symbols
    low = 0
    while low + TRACE_LEAD < steps - 1:
        low += BLOCK_STEPS
    traced = steps - low
    issued = sc.pay.bytes + coding.CRC_BYTES - low // 8
    taken = last_soft + 5
    return taken + traced + issued + 4


def signed(value: int, bits: int) -> int:
    return value - (1 << bits) if value >> (bits - 1) else value


async def run(dut, sc: Scenario, rng, fresh: bool = True, stop_at: float | None = None) -> dict:
    """Play one receive; stop_at leaves it after that fraction of its stimulus rows."""
    st = build(sc, rng)
    if not fresh:
        await RisingEdge(dut.clk)
    write_files(sc, st)
    if fresh:
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        dut.rst_n.value = 0
        for name in ("load_request", "go_request", "start_request"):
            getattr(dut, name).value = 0
    dut.length.value = st.rows
    dut.code_len.value = sc.code_len
    dut.peak_tap.value = sc.peak_tap
    dut.chan_window.value = sc.chan_window
    dut.sym_ns.value = sc.pay.sym_ns
    dut.burst.value = sc.pay.burst
    dut.bytes.value = sc.pay.bytes
    dut.burst_code.value = sc.pay.burst_code
    dut.gap_ns.value = sc.pay.gap_ns
    dut.marker_sym.value = sc.marker_sym
    dut.cir_short.value = 0
    dut.fp_offset.value = sc.fp_offset & 0x7FF
    dut.peak_mag.value = st.peak_mag
    await ClockCycles(dut.clk, 3)
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)
    dut.load_request.value = 1
    await RisingEdge(dut.clk)
    dut.load_request.value = 0
    dut.start_request.value = 1
    await RisingEdge(dut.clk)
    dut.start_request.value = 0
    dut.go_request.value = 1
    await RisingEdge(dut.clk)
    dut.go_request.value = 0

    seen = {"halves": [], "soft": [], "bytes": [], "result": None, "result_row": None}
    row_base = None
    for cycle in range(st.rows + 2000):
        if stop_at is not None and cycle >= stop_at * st.rows:
            break
        await RisingEdge(dut.clk)
        await ReadOnly()
        if row_base is None and int(dut.playing.value):
            row_base = cycle - int(dut.row.value)
        now = cycle - (row_base or 0)
        pair = dut.half_pair.value
        if int(dut.half_pair.value) >> (4 * 26):
            word = int(pair)
            values = [signed((word >> (26 * k)) & ((1 << 26) - 1), 26) for k in range(4)]
            seen["halves"].append((now, values))
        soft = int(dut.soft_pair.value)
        if soft >> 12:
            seen["soft"].append((now, signed((soft >> 6) & 0x3F, 6), signed(soft & 0x3F, 6)))
        byte = int(dut.dem_ctl_byte.value)
        if byte >> 15:
            seen["bytes"].append((now, (byte >> 8) & 0x7F, byte & 0xFF))
        result = int(dut.dem_ctl_result.value)
        if result >> 8:
            seen["result"] = ((result >> 7) & 1, result & 0x7F)
            seen["result_row"] = now
            break
    seen["stimulus"] = st
    return seen


def check(sc: Scenario, seen: dict, expect_clean: bool) -> None:
    st = seen["stimulus"]
    halves, soft, data, received, crc_ok = expected(sc, st)
    symbols = sc.pay.symbols
    assert len(seen["halves"]) == symbols, f"{len(seen['halves'])} half pairs for {symbols} symbols"
    for n, (_, values) in enumerate(seen["halves"]):
        # struct order: half[1].i, half[1].q, half[0].i, half[0].q from the top
        want = [halves.z_q[2 * n], halves.z_i[2 * n], halves.z_q[2 * n + 1], halves.z_i[2 * n + 1]]
        assert values == [int(v) for v in want], f"half values of symbol {n}: seen {values}, expected {want}"
    assert len(seen["soft"]) == symbols
    for n, (cycle, _, _) in enumerate(seen["soft"]):
        arrival = int(halves.complete[2 * n + 1]) // LANES
        assert cycle == arrival + SOFT_LATENCY, f"soft pair {n} in cycle {cycle}, half complete in {arrival}"
    for n, (_, s133, s171) in enumerate(seen["soft"]):
        assert (s133, s171) == (int(soft[n, 0]), int(soft[n, 1])), \
            f"soft pair {n}: seen {(s133, s171)}, expected {tuple(soft[n])}"
    got = bytes(item[2] for item in seen["bytes"])
    assert [item[1] for item in seen["bytes"]] == list(range(sc.pay.bytes)), "byte indices"
    assert got == data, "decoded bytes differ from the model"
    assert seen["result"] == (int(crc_ok), sc.pay.bytes), f"result {seen['result']}, model crc_ok {crc_ok}"
    assert seen["result_row"] == result_cycle(sc, seen["soft"][-1][0]), "dem_ctl_result cycle"
    if expect_clean:
        assert data == sc.data and crc_ok, "a clean payload must decode"


@cocotb.test()
async def clean_short(dut):
    rng = np.random.default_rng(SEED)
    data = bytes(rng.integers(0, 256, 5, dtype=np.uint8))
    sc = Scenario(data, PayConfig(sym_ns=120, burst=2, bytes=len(data), burst_code=0b10, gap_ns=900))
    seen = await run(dut, sc, rng)
    check(sc, seen, expect_clean=True)


@cocotb.test()
async def empty_payload(dut):
    rng = np.random.default_rng(SEED + 1)
    sc = Scenario(b"", PayConfig(sym_ns=80, burst=1, bytes=0, burst_code=0, gap_ns=900), noise=1.0)
    seen = await run(dut, sc, rng)
    check(sc, seen, expect_clean=True)


@cocotb.test()
async def noisy_phase_drift(dut):
    """Noise that the decoder corrects and a carrier phase that turns by 0.02 rad per symbol."""
    rng = np.random.default_rng(SEED + 2)
    data = bytes(rng.integers(0, 256, 30, dtype=np.uint8))
    sc = Scenario(data, PayConfig(sym_ns=132, burst=4, bytes=len(data), burst_code=0b0110, gap_ns=1000),
                  amplitude=6.0, noise=6.0, phase_step=0.02, chan_window=20)
    seen = await run(dut, sc, rng)
    check(sc, seen, expect_clean=False)


@cocotb.test()
async def longest_burst_fast_symbols(dut):
    """B = 16 at the shortest half-symbol for the window."""
    rng = np.random.default_rng(SEED + 3)
    data = bytes(rng.integers(0, 256, 12, dtype=np.uint8))
    width = 8
    half = 8 * 15 + width + 24
    sc = Scenario(data, PayConfig(sym_ns=2 * half, burst=16, bytes=len(data), burst_code=0x5A3C, gap_ns=1200),
                  amplitude=3.0, noise=1.5, chan_window=width)
    seen = await run(dut, sc, rng)
    check(sc, seen, expect_clean=True)


@cocotb.test()
async def longest_payload(dut):
    """127 bytes with a phase ramp and the narrowest legal layout for W = 4, B = 1."""
    rng = np.random.default_rng(SEED + 4)
    data = bytes(rng.integers(0, 256, 127, dtype=np.uint8))
    sc = Scenario(data, PayConfig(sym_ns=2 * (4 + 24), burst=1, bytes=127, burst_code=1, gap_ns=900),
                  amplitude=10.0, noise=3.0, phase_step=0.01, chan_window=4)
    seen = await run(dut, sc, rng)
    check(sc, seen, expect_clean=True)


@cocotb.test()
async def slips_in_payload(dut):
    """Symbols of N + 1 and N - 1 samples inside the payload, so that positions repeat and skip."""
    rng = np.random.default_rng(SEED + 5)
    data = bytes(rng.integers(0, 256, 10, dtype=np.uint8))
    slips = {k: (1 if k % 2 else -1) for k in range(45, 200, 7)}
    sc = Scenario(data, PayConfig(sym_ns=100, burst=3, bytes=len(data), burst_code=0b010, gap_ns=900),
                  amplitude=12.0, noise=1.0, slips=slips)
    seen = await run(dut, sc, rng)
    check(sc, seen, expect_clean=False)


@cocotb.test()
async def crc_failure(dut):
    """Noise beyond what the decoder corrects: the CRC fails in the model and in the RTL alike."""
    rng = np.random.default_rng(SEED + 6)
    data = bytes(rng.integers(0, 256, 20, dtype=np.uint8))
    sc = Scenario(data, PayConfig(sym_ns=100, burst=2, bytes=len(data), burst_code=0, gap_ns=900),
                  amplitude=2.0, noise=8.0)
    seen = await run(dut, sc, rng)
    check(sc, seen, expect_clean=False)
    assert seen["result"][0] == 0, "this payload must fail its CRC"


@cocotb.test()
async def two_frames(dut):
    """A second receive right after the first, so that every loop, metric and queue starts afresh."""
    rng = np.random.default_rng(SEED + 7)
    first = bytes(rng.integers(0, 256, 9, dtype=np.uint8))
    sc = Scenario(first, PayConfig(sym_ns=90, burst=2, bytes=len(first), burst_code=1, gap_ns=900),
                  amplitude=8.0, noise=2.0, phase_step=0.03)
    seen = await run(dut, sc, rng)
    check(sc, seen, expect_clean=True)
    second = bytes(rng.integers(0, 256, 14, dtype=np.uint8))
    sc = Scenario(second, PayConfig(sym_ns=110, burst=1, bytes=len(second), burst_code=0, gap_ns=1000),
                  amplitude=9.0, noise=2.0, phase=0.1, marker_sym=25, fp_offset=5, chan_window=7)
    seen = await run(dut, sc, rng, fresh=False)
    check(sc, seen, expect_clean=True)


@cocotb.test()
async def restart_in_payload(dut):
    """A start without an abort while the combining, the phase loop, the decoder or the last traceback
    of a payload runs, then a whole payload that must match the model. The layout stays the same,
    because the bound checker reads it for both."""
    rng = np.random.default_rng(SEED + 9)
    layout = PayConfig(sym_ns=90, burst=2, bytes=8, burst_code=2, gap_ns=900)
    for run_index, stop_at in enumerate((0.3, 0.6, 0.85, 0.97, 1.02)):
        first = bytes(rng.integers(0, 256, layout.bytes, dtype=np.uint8))
        sc = Scenario(first, layout, amplitude=8.0, noise=2.0, phase_step=0.02)
        await run(dut, sc, rng, fresh=run_index == 0, stop_at=stop_at)
        second = bytes(rng.integers(0, 256, layout.bytes, dtype=np.uint8))
        sc = Scenario(second, layout, amplitude=9.0, noise=2.0, phase=0.4, marker_sym=31, fp_offset=-3)
        seen = await run(dut, sc, rng, fresh=False)
        check(sc, seen, expect_clean=True)


@cocotb.test()
async def gap_above_16_bits(dut):
    """A gap of 70,011 ns, whose bits 19:16 come from PAY_CFG0[27:24]."""
    rng = np.random.default_rng(SEED + 8)
    data = bytes(rng.integers(0, 256, 6, dtype=np.uint8))
    sc = Scenario(data, PayConfig(sym_ns=100, burst=2, bytes=len(data), burst_code=0b01, gap_ns=70_011),
                  amplitude=10.0, noise=1.0)
    assert sc.pay.gap_ns >> 16, "the gap must need more than 16 bits"
    seen = await run(dut, sc, rng)
    check(sc, seen, expect_clean=True)
