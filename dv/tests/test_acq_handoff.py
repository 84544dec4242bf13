import cocotb
import numpy as np
import pytest

from itc_env import run, status_mask, time_difference
from model.timebase import TIME_MASK
from test_rx import (
    ANTENNAS,
    CODE_127,
    boot,
    check_receive,
    configure,
    each,
    make_frame,
    model_receive,
    player_start,
    receive_frame,
    report,
    rx_config,
    single_link,
)

ANTENNA_DELAYS = (0.0, 56.0, 57.0, 113.0)
FIRST_DELAY = 3100.0
FULL_SCALE = 30.0
PEAK_MARGIN = 1.02
PEAK_TAP = 500


def full_scale_link():
    """A noiseless link whose largest sample on any antenna is about FULL_SCALE LSB."""
    probe = single_link(delay=FIRST_DELAY, delays=ANTENNA_DELAYS)
    cfg = rx_config(code=CODE_127, peak_tap=PEAK_TAP, preamble=32)
    frame = make_frame(cfg, probe, 0)
    largest = max(np.max(np.abs(frame.reception.i)), np.max(np.abs(frame.reception.q)))
    return single_link(delay=FIRST_DELAY, delays=ANTENNA_DELAYS, adc_rms=probe.adc_rms * FULL_SCALE / largest)


def peak_lag(frame, antenna: int) -> tuple[int, float]:
    """Sample of the largest noiseless code correlation over one symbol, and its ratio to the next lag."""
    code = np.asarray(frame.cfg.code)
    period = frame.cfg.period
    samples = frame.reception.clean[antenna]
    first = int(np.ceil(time_difference(frame.first_chip, frame.reception.start_time) / 64)) + 4 * period
    lags = np.arange(first, first + period)
    correlation = np.zeros(period, dtype=complex)
    for index, chip in enumerate(code):
        if chip:
            correlation += chip * samples[lags + 8 * index]
    magnitude = np.abs(correlation)
    best = int(np.argmax(magnitude))
    neighbours = max(magnitude[(best - 1) % period], magnitude[(best + 1) % period])
    return int(lags[best]), float(magnitude[best] / neighbours)


def handoff_offset(frame, outcome, lag: int) -> int | None:
    """Hand-off lag of the model minus the peak lag, in samples, folded into one symbol."""
    detection = outcome.units.get("detection")
    if detection is None:
        return None
    peak_time = (frame.reception.start_time + 64 * lag) & TIME_MASK
    offset = time_difference(detection.peak_time, peak_time)
    symbol = 64 * frame.cfg.period
    folded = (offset + symbol // 2) % symbol - symbol // 2
    return folded // 64 if folded % 64 == 0 else folded / 64


async def noiseless_receive(dut):
    tb = await boot(dut)
    cfg = rx_config(code=CODE_127, peak_tap=PEAK_TAP, preamble=32)
    await each(tb.antennas, configure, cfg)
    frame = make_frame(cfg, full_scale_link(), player_start(tb))
    model_receive(frame)
    for index in range(ANTENNAS):
        lag, ratio = peak_lag(frame, index)
        assert ratio > PEAK_MARGIN, f"antenna {index}: the peak lag leads its neighbour by only {ratio:.3f}"
    await receive_frame(tb, frame, configure_first=False)
    return tb, frame


@cocotb.test()
async def noiseless_l127_peak_tap(dut):
    tb, frame = await noiseless_receive(dut)
    failures = []
    for index in range(ANTENNAS):
        status = await tb[index].read("STATUS")
        peak = (await tb[index].read("FP_TAP") >> 16) & 0x3FF
        dut._log.info(f"antenna {index}: STATUS {status:#x}, peak tap {peak}")
        if not status & status_mask("RX_TS"):
            failures.append(f"antenna {index}: no timestamp, STATUS {status:#x}")
        elif peak != PEAK_TAP:
            failures.append(f"antenna {index}: peak at tap {peak}, handed off {PEAK_TAP - peak} samples off")
    report(failures)


@cocotb.test()
async def noiseless_l127_exact_handoff(dut):
    tb, frame = await noiseless_receive(dut)

    # the model against the noiseless correlation peak
    failures = []
    for index in range(ANTENNAS):
        lag, _ = peak_lag(frame, index)
        offset = handoff_offset(frame, frame.outcomes[index], lag)
        if offset != 0:
            failures.append(f"antenna {index}: the model hands off {offset} samples from the peak lag")
        if "RX_TS" not in frame.outcomes[index].events:
            failures.append(f"antenna {index}: the model receive ends with {frame.outcomes[index].events}")

    # the design against the model, CIR0 included, so a lag one sample off shifts every tap
    failures += await check_receive(tb, frame, range(ANTENNAS))
    report(failures)


CASES = ["noiseless_l127_peak_tap", "noiseless_l127_exact_handoff"]
EXPECTED_FAILURES: dict[str, str] = {}


@pytest.mark.parametrize(
    "case",
    [pytest.param(case, marks=pytest.mark.xfail(reason=EXPECTED_FAILURES[case], strict=False))
     if case in EXPECTED_FAILURES else case for case in CASES],
)
def test_acq_handoff(case):
    run("test_acq_handoff", testcase=case)
