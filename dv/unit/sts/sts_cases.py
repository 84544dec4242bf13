from __future__ import annotations

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, Timer
from cryptography.hazmat.primitives.ciphers import Cipher, algorithms, modes

from model.sts import block_code, code_neg

CLOCK_NS = 3
WORD = (1 << 128) - 1
CHIPS = 127
JOB_CYCLES = 12
CODE_DELAY = 13
CHECK_DELAY = 3

# FIPS-197 Appendix B and Appendix C.1
FIPS_VECTORS = [
    (0x2B7E151628AED2A6ABF7158809CF4F3C, 0x3243F6A8885A308D313198A2E0370734,
     0x3925841D02DC09FBDC118597196A0B32),
    (0x000102030405060708090A0B0C0D0E0F, 0x00112233445566778899AABBCCDDEEFF,
     0x69C4E0D86A7B0430D8CDB78070B4C55A),
]

UNIT_INPUTS = ["aes_start", "aes_abort", "aes_key", "aes_block_in", "rx_start", "rx_abort",
               "tx_start", "tx_abort", "rx_blocks", "tx_blocks", "tolerance", "pn_floor", "key",
               "tx_counter", "rx_counter", "match", "unit_valid", "unit_offset", "sequence_valid",
               "sequence_offset", "sequence_peak", "sequence_noise", "acq_take", "tx_take"]


def seeded() -> random.Random:
    return random.Random(int(os.environ.get("STS_SEED", "1")))


def aes_reference(key: int, block: int) -> int:
    encryptor = Cipher(algorithms.AES(key.to_bytes(16, "big")), modes.ECB()).encryptor()
    return int.from_bytes(encryptor.update(block.to_bytes(16, "big")), "big")


def sequence_codes(key: int, counter: int, blocks: int) -> list[int]:
    """neg vectors of blocks 0 to blocks - 1: bit k is keystream bit 7 - k mod 8 of byte k / 8."""
    encryptor = Cipher(algorithms.AES(key.to_bytes(16, "big")),
                       modes.CTR(counter.to_bytes(16, "big"))).encryptor()
    stream = encryptor.update(bytes(16 * blocks))
    codes = []
    for b in range(blocks):
        block = stream[16 * b:16 * b + 16]
        codes.append(sum(((block[k // 8] >> (7 - k % 8)) & 1) << k for k in range(CHIPS)))
    return codes


def signed(value: int, width: int) -> int:
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def consistent_reference(seen: bool, d0: int, d1: int, tolerance: int, pn_floor: int, peak: int,
                         noise: int) -> bool:
    return seen and abs(d1 - d0) <= tolerance and 256 * peak > pn_floor * noise


async def reset(dut) -> None:
    # reset is asserted before the first clock edge, so that no checker samples random state
    for name in UNIT_INPUTS:
        getattr(dut, name).value = 0
    dut.rst_n.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
    await ClockCycles(dut.clk, 3)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)


async def pulse(dut, name: str, value: int = 1) -> None:
    """Hold an input high for the cycle that starts at the next rising edge."""
    getattr(dut, name).value = value
    await FallingEdge(dut.clk)
    getattr(dut, name).value = 0


async def aes_job(dut, key: int, block: int) -> tuple[int, int]:
    """Run one block on the core; returns (cycles from start to done, output)."""
    dut.aes_key.value = key
    dut.aes_block_in.value = block
    await pulse(dut, "aes_start")
    cycles = 1
    while not int(dut.aes_done.value):
        await FallingEdge(dut.clk)
        cycles += 1
        assert cycles < 40, "core never finished"
    return cycles, int(dut.aes_block_out.value)


@cocotb.test()
async def aes_fips_vectors(dut):
    """Appendix B and Appendix C.1 of FIPS-197, with the core latency."""
    await reset(dut)
    for key, plain, cipher in FIPS_VECTORS:
        cycles, output = await aes_job(dut, key, plain)
        assert output == cipher, f"key {key:032x}: got {output:032x}, expected {cipher:032x}"
        assert cycles == JOB_CYCLES - 1, f"done {cycles} cycles after start"


@cocotb.test()
async def aes_random_blocks(dut):
    """Random keys and blocks against the cryptography package, back to back."""
    await reset(dut)
    rng = seeded()
    for _ in range(64):
        key, plain = rng.getrandbits(128), rng.getrandbits(128)
        _, output = await aes_job(dut, key, plain)
        assert output == aes_reference(key, plain), f"key {key:032x} block {plain:032x}"


@cocotb.test()
async def aes_abort_and_restart(dut):
    """An abort cancels the job without done; a restart in mid-job starts over."""
    await reset(dut)
    key, plain, cipher = FIPS_VECTORS[0]
    dut.aes_key.value = key
    dut.aes_block_in.value = plain
    await pulse(dut, "aes_start")
    for _ in range(4):
        await FallingEdge(dut.clk)
    await pulse(dut, "aes_abort")
    for _ in range(20):
        assert not int(dut.aes_done.value), "done after abort"
        await FallingEdge(dut.clk)
    assert not int(dut.aes_busy.value)
    dut.aes_block_in.value = FIPS_VECTORS[1][1]
    dut.aes_key.value = FIPS_VECTORS[1][0]
    await pulse(dut, "aes_start")
    for _ in range(5):
        await FallingEdge(dut.clk)
    dut.aes_key.value = key
    dut.aes_block_in.value = plain
    cycles, output = await aes_job(dut, key, plain)
    assert output == cipher and cycles == JOB_CYCLES - 1


async def run_channel(dut, direction: str, key: int, counter: int, blocks: int, rng: random.Random,
                      max_wait: int = 30) -> None:
    """Start a channel, take every block after a random wait and check code, order and timing."""
    expected = sequence_codes(key, counter, blocks)
    valid = getattr(dut, f"{direction}_valid")
    block = getattr(dut, f"{direction}_block")
    neg = getattr(dut, f"{direction}_neg")
    take = "acq_take" if direction == "acq" else "tx_take"
    start = "rx_start" if direction == "acq" else "tx_start"
    dut.key.value = key
    getattr(dut, "rx_counter" if direction == "acq" else "tx_counter").value = counter
    getattr(dut, "rx_blocks" if direction == "acq" else "tx_blocks").value = blocks
    await pulse(dut, start)
    since = 1
    for b in range(blocks):
        while not int(valid.value):
            await FallingEdge(dut.clk)
            since += 1
            assert since <= CODE_DELAY, f"block {b} not valid {CODE_DELAY} cycles after start or take"
        assert since == CODE_DELAY, f"block {b} valid {since} cycles after start or take"
        assert int(block.value) == b, f"block index {int(block.value)}, expected {b}"
        assert int(neg.value) == expected[b], f"block {b}: code {int(neg.value):032x}, expected {expected[b]:032x}"
        wait = rng.randrange(max_wait)
        for _ in range(wait):
            await FallingEdge(dut.clk)
            assert int(valid.value) and int(block.value) == b, "code changed before take"
        await pulse(dut, take)
        since = 1
        assert not int(valid.value), "valid after take"
    for _ in range(2 * CODE_DELAY):
        await FallingEdge(dut.clk)
        assert not int(valid.value), "code after the last block"


@cocotb.test()
async def channel_transmit_blocks(dut):
    """Transmit channel, K = 8, counter crossing a 32-bit word boundary."""
    await reset(dut)
    rng = seeded()
    await run_channel(dut, "tx", rng.getrandbits(128), (5 << 64) | 0xFFFF_FFFF_FFFF_FFFC, 8, rng)


@cocotb.test()
async def channel_receive_blocks(dut):
    """Receive channel, K = 64, with the counter wrapping modulo 2^128 inside the range."""
    await reset(dut)
    rng = seeded()
    await run_channel(dut, "acq", rng.getrandbits(128), WORD - 30, 64, rng, max_wait=50)


@cocotb.test()
async def channel_fips_key(dut):
    """Block 0 from the Appendix C.1 key and input, as in the specification example."""
    await reset(dut)
    key, plain, _ = FIPS_VECTORS[1]
    await run_channel(dut, "tx", key, plain, 1, seeded())
    assert sequence_codes(key, plain, 1)[0] & 0x87 == 0x86


@cocotb.test()
async def channel_restart_and_abort(dut):
    """An abort in mid-job leaves no code; a start of the other direction clears a channel."""
    await reset(dut)
    rng = seeded()
    key, counter = rng.getrandbits(128), rng.getrandbits(120)
    dut.key.value = key
    dut.tx_counter.value = counter
    dut.tx_blocks.value = 4
    await pulse(dut, "tx_start")
    for _ in range(5):
        await FallingEdge(dut.clk)
    await pulse(dut, "tx_abort")
    for _ in range(2 * CODE_DELAY):
        assert not int(dut.tx_valid.value), "code after abort"
        await FallingEdge(dut.clk)

    # a late transmit leaves block 0, and the receive start clears it
    await pulse(dut, "tx_start")
    for _ in range(CODE_DELAY):
        await FallingEdge(dut.clk)
    assert int(dut.tx_valid.value)
    await run_channel(dut, "acq", key, counter + 100, 3, rng)
    assert not int(dut.tx_valid.value), "transmit code survived the receive start"

    # a receive start that loses against its own abort leaves the transmit job alone
    dut.tx_blocks.value = 2
    await pulse(dut, "tx_start")
    for _ in range(3):
        await FallingEdge(dut.clk)
    dut.rx_abort.value = 1
    await pulse(dut, "rx_start")
    dut.rx_abort.value = 0
    for _ in range(CODE_DELAY - 5):
        await FallingEdge(dut.clk)
    assert int(dut.tx_valid.value) and int(dut.tx_block.value) == 0, "transmit job lost"
    assert int(dut.tx_neg.value) == sequence_codes(key, counter, 1)[0]
    await pulse(dut, "tx_abort")

    # K = 0 prepares nothing
    dut.rx_blocks.value = 0
    await pulse(dut, "rx_start")
    for _ in range(2 * CODE_DELAY):
        assert not int(dut.acq_valid.value)
        await FallingEdge(dut.clk)


async def check_case(dut, seen: bool, d0: int, d1: int, tolerance: int, pn_floor: int, peak: int,
                     noise: int, abort_at: int | None = None, stop: str = "rx_abort") -> None:
    """One receive with a sequence result in cycle c; abort_at k raises stop (rx_abort, or rx_start
    for a new receive without an abort) in cycle c + k."""
    dut.tolerance.value = tolerance
    dut.pn_floor.value = pn_floor
    dut.rx_blocks.value = 0
    await pulse(dut, "rx_start")
    if seen:
        dut.unit_offset.value = d0 & 0x7FF
        await pulse(dut, "unit_valid")
        dut.unit_offset.value = (d0 + 7) & 0x7FF
    await FallingEdge(dut.clk)
    dut.sequence_offset.value = d1 & 0x7FF
    dut.sequence_peak.value = peak
    dut.sequence_noise.value = noise
    dut.sequence_valid.value = 1
    getattr(dut, stop).value = int(abort_at == 0)
    await FallingEdge(dut.clk)
    dut.sequence_valid.value = 0
    getattr(dut, stop).value = 0
    for cycle in range(1, CHECK_DELAY + 3):
        getattr(dut, stop).value = int(abort_at == cycle)
        if cycle == CHECK_DELAY and abort_at is None:
            assert int(dut.result_valid.value), "no result 3 cycles after the sequence result"
            expected = consistent_reference(seen, d0, d1, tolerance, pn_floor, peak, noise)
            assert int(dut.result_consistent.value) == expected, (
                f"d0 {d0} d1 {d1} tol {tolerance} pn {pn_floor:#x} peak {peak} noise {noise}")
            assert signed(int(dut.result_offset.value), 11) == d1
            assert int(dut.result_peak.value) == peak and int(dut.result_noise.value) == noise
        else:
            assert not int(dut.result_valid.value), f"result in cycle c + {cycle}"
        await FallingEdge(dut.clk)
        getattr(dut, stop).value = 0
    if abort_at is None or stop != "rx_abort":
        await pulse(dut, "rx_abort")


@cocotb.test()
async def check_boundaries(dut):
    """Tolerance and peak-to-noise boundaries, a missing preamble result and the wrap of d."""
    await reset(dut)
    await check_case(dut, True, 3, 5, 2, 0x0300, 301, 100)
    await check_case(dut, True, 3, 6, 2, 0x0300, 301, 100)
    await check_case(dut, True, 5, 3, 2, 0x0300, 301, 100)
    await check_case(dut, True, 3, 5, 2, 0x0300, 300, 100)
    await check_case(dut, True, 3, 5, 2, 0x0180, 151, 100)
    await check_case(dut, True, 3, 5, 2, 0x0180, 150, 100)
    await check_case(dut, False, 0, 0, 255, 0, 1, 0)
    await check_case(dut, True, 0, 0, 0, 0, 0, 0)
    await check_case(dut, True, -508, 507, 255, 0, 1, 1)
    await check_case(dut, True, -1024, 1023, 255, 0xFFFF, (1 << 25) - 1, (1 << 25) - 1)
    await check_case(dut, True, 2, -2, 4, 0x0001, 1, (1 << 25) - 1)


@cocotb.test()
async def check_random(dut):
    """Random offsets, floors and magnitudes against the rule."""
    await reset(dut)
    rng = seeded()
    for _ in range(200):
        d0 = rng.randrange(-512, 512)
        d1 = d0 + rng.randrange(-12, 13) if rng.random() < 0.7 else rng.randrange(-1024, 1024)
        d1 = max(-1024, min(1023, d1))
        noise = rng.getrandbits(rng.choice([4, 12, 25]))
        pn_floor = rng.getrandbits(16)
        peak = min((1 << 25) - 1, (pn_floor * noise) // 256 + rng.randrange(-3, 4)) if rng.random() < 0.5 \
            else rng.getrandbits(25)
        await check_case(dut, rng.random() < 0.95, d0, d1, rng.randrange(0, 16), pn_floor,
                         max(0, peak), noise)


@cocotb.test()
async def check_abort_cancels(dut):
    """A receive abort in any of the three cycles of the check cancels the result."""
    await reset(dut)
    for abort_at in range(3):
        await check_case(dut, True, 1, 1, 0, 0x0100, 10, 1, abort_at=abort_at)


@cocotb.test()
async def check_start_cancels(dut):
    """A receive start without an abort in any of the three cycles of the check cancels the result."""
    await reset(dut)
    for start_at in range(3):
        await check_case(dut, True, 1, 1, 0, 0x0100, 10, 1, abort_at=start_at, stop="rx_start")


def model_block0(key: int, counter: int) -> int:
    return code_neg(block_code(key, counter, CHIPS))


async def handover(dut, first: str, stop_at: int, gap: int | None, rng: random.Random) -> None:
    """Start `first`, stop it stop_at cycles into its job and start the other direction gap
    cycles after the stop; gap None lets the other start be the stop."""
    second = "acq" if first == "tx" else "tx"
    command = {"tx": "tx", "acq": "rx"}
    key, tx_counter, rx_counter = rng.getrandbits(128), rng.getrandbits(128), rng.getrandbits(128)
    dut.key.value = key
    dut.tx_counter.value = tx_counter
    dut.rx_counter.value = rx_counter
    dut.tx_blocks.value = 4
    dut.rx_blocks.value = 3
    expected = model_block0(key, tx_counter if second == "tx" else rx_counter)
    first_valid = getattr(dut, f"{first}_valid")
    second_valid = getattr(dut, f"{second}_valid")
    label = f"{first} stopped {stop_at} cycles into its job, gap {gap}"

    # job of the first direction starts in the cycle after its start
    await pulse(dut, f"{command[first]}_start")
    for _ in range(stop_at):
        await FallingEdge(dut.clk)
    assert not int(first_valid.value), f"{label}: job finished before the stop"

    # stop, then the other start
    if gap is not None:
        getattr(dut, f"{command[first]}_abort").value = 1
        for _ in range(gap):
            await FallingEdge(dut.clk)
            getattr(dut, f"{command[first]}_abort").value = 0
    await pulse(dut, f"{command[second]}_start")
    getattr(dut, f"{command[first]}_abort").value = 0

    for since in range(1, 2 * CODE_DELAY + 1):
        assert not int(first_valid.value), f"{label}: stopped code on the port {since} cycles after the start"
        if since < CODE_DELAY:
            assert not int(second_valid.value), f"{label}: block 0 valid {since} cycles after the start"
        else:
            assert int(second_valid.value), f"{label}: block 0 not valid {since} cycles after the start"
            assert int(getattr(dut, f"{second}_block").value) == 0, f"{label}: block index"
            neg = int(getattr(dut, f"{second}_neg").value)
            assert neg == expected, f"{label}: code {neg:032x}, expected {expected:032x}"
        await FallingEdge(dut.clk)

    await pulse(dut, f"{command[second]}_abort")


@cocotb.test()
async def channel_handover_in_job(dut):
    """A stop in mid-job cancels the job at once, so the other direction gets block 0 on time."""
    await reset(dut)
    rng = seeded()
    for first in ("tx", "acq"):
        for stop_at in range(1, JOB_CYCLES - 1):
            for gap in (None, 0, 1):
                await handover(dut, first, stop_at, gap, rng)
