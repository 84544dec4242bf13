from __future__ import annotations

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge, Timer

CLOCK_NS = 3
MARKER_SYM = 100
SEQUENCE_LIMIT = 1 << 15
PAST_LIMIT = 64
TURN_STEP = 256
CARRIER_SHIFT = 4
SYMBOL_CYCLES = 64 / 3
POLL_CYCLES = 50_000
STREAM_LATENCY = 8
RESTART_AFTER = 60


async def reset(dut):
    # rst_n is low before the first edge, so that the bound checker never sees the random initial state
    dut.rst_n.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=False))
    dut.run.value = 0
    dut.restart.value = 0
    dut.marker_sym.value = MARKER_SYM
    dut.stop_sym.value = MARKER_SYM + SEQUENCE_LIMIT + PAST_LIMIT
    dut.carrier_shift.value = CARRIER_SHIFT
    dut.turn_step.value = TURN_STEP
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 3)
    dut.rst_n.value = 1
    await ClockCycles(dut.clk, 2)


@cocotb.test()
async def sequence_end_holds_past_the_limit(dut):
    """L = 8, K = 0 and a prompt that turns by 1/256 turn per symbol, so that every carrier update moves the
    NCO word. The match comes with symbol 99, and the run goes on to 64 symbols past marker + 2^15, where the
    16-bit distance to the marker reads as negative again. The word and CLOCK_OFFSET must not move after the
    update of the last symbol before the marker."""
    await reset(dut)
    dut.run.value = 1
    limit = int((MARKER_SYM + SEQUENCE_LIMIT + PAST_LIMIT + 8) * SYMBOL_CYCLES) + 1000
    waited = 0
    while not int(dut.done.value):
        assert waited < limit, f"the run did not reach symbol {MARKER_SYM + SEQUENCE_LIMIT + PAST_LIMIT} " \
                               f"in {waited} cycles, last record {int(dut.last_record_sym.value)}"
        await Timer(POLL_CYCLES * CLOCK_NS, unit="ns")
        waited += POLL_CYCLES
    await ClockCycles(dut.clk, 40)
    await RisingEdge(dut.clk)

    before = int(dut.freq_changes_before.value)
    after = int(dut.freq_changes_after.value)
    offset_after = int(dut.offset_changes_after.value)
    past = int(dut.decisions_past_limit.value)
    dut._log.info(f"NCO word changes before the marker {before}, after {after}; CLOCK_OFFSET changes after "
                  f"{offset_after}; decisions past marker + 2^15 {past}; last record "
                  f"{int(dut.last_record_sym.value)}")
    assert before >= MARKER_SYM // 2, f"the carrier loop moved the word only {before} times before the marker"
    assert past >= PAST_LIMIT, f"only {past} decisions past marker + 2^15"
    assert after == 0 and offset_after == 0, \
        f"the loops moved after the sequence end: word {after} times, CLOCK_OFFSET {offset_after} times"


@cocotb.test()
async def restart_without_abort(dut):
    """A start while a receive runs, with the stream from the front end valid in the start cycle. Those samples
    belong to the earlier receive, so trk_acq_stream must stay invalid for exactly STREAM_LATENCY cycles after
    the start, and the bound checker must find no output of the earlier receive."""
    await reset(dut)
    dut.run.value = 1
    await ClockCycles(dut.clk, RESTART_AFTER)
    await RisingEdge(dut.clk)
    dut.restart.value = 1
    await RisingEdge(dut.clk)
    dut.restart.value = 0
    seen = []
    for _ in range(2 * STREAM_LATENCY):
        await RisingEdge(dut.clk)
        seen.append(int(dut.stream_valid.value))
    first_zero = seen.index(0)
    back = seen.index(1, first_zero)
    assert back - first_zero == STREAM_LATENCY, \
        f"trk_acq_stream is invalid for {back - first_zero} cycles after the start, not {STREAM_LATENCY}: {seen}"
