import cocotb
import numpy as np
import pytest

from itc_env import run, time_difference
from test_acq_handoff import full_scale_link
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
    read_cir,
    receive_frame,
    report,
    require,
    rx_config,
    signed32,
)

ACC_SYMBOLS = 1024
PEAK_TAP = 500
# the stream carries half ADC steps, so one symbol of the correlator gives twice the ADC correlation
STREAM_SCALE = 2
PEAK_TOLERANCE = 0.02
# a tap of bank 0 is 24 bits signed
TOP_OF_RANGE = 1 << 22


def symbol_peak(frame, antenna: int) -> float:
    """Largest noiseless code correlation of one symbol on the ADC samples, in ADC steps."""
    code = np.asarray(frame.cfg.code)
    period = frame.cfg.period
    first = int(np.ceil(time_difference(frame.first_chip, frame.reception.start_time) / 64)) + 8 * period
    lags = np.arange(first, first + period)
    samples = frame.reception.i[antenna].reshape(-1) + 1j * frame.reception.q[antenna].reshape(-1)
    correlation = np.zeros(period, dtype=complex)
    for index, chip in enumerate(code):
        if chip:
            correlation += chip * samples[lags + 8 * index]
    return float(np.max(np.abs(correlation)))


@cocotb.test()
async def full_scale_long_accumulation(dut):
    tb = await boot(dut)
    cfg = rx_config(code=CODE_127, peak_tap=PEAK_TAP, preamble=ACC_SYMBOLS + 16, acc_symbols=ACC_SYMBOLS,
                    lock_symbols=16, noise_mult=0x40, peak_frac=0x80, noise_log2=8, sb_window=64)
    await each(tb.antennas, configure, cfg)
    frame = make_frame(cfg, full_scale_link(), player_start(tb))
    model_receive(frame)
    require(frame, lambda outcome: outcome.committed, "the model frame does not commit")

    await receive_frame(tb, frame, configure_first=False)
    failures = await check_receive(tb, frame, range(ANTENNAS), read_cir_taps=False)

    # the peak of CIR0 against the accumulated ADC correlation, so that a wrapped sum cannot pass
    for index in range(ANTENNAS):
        cir_i, cir_q = await read_cir(tb[index], cfg.period)
        taps = np.array([signed32(int(value)) for value in cir_i]) + 1j * np.array([signed32(int(value))
                                                                                   for value in cir_q])
        expected_taps = frame.outcomes[index].cir_i + 1j * frame.outcomes[index].cir_q
        if not np.array_equal(taps, expected_taps):
            failures.append(f"antenna {index}: CIR0 differs from the model in {np.count_nonzero(taps != expected_taps)} taps")
        peak = float(np.max(np.abs(taps)))
        largest = max(np.max(np.abs(taps.real)), np.max(np.abs(taps.imag)))
        ideal = ACC_SYMBOLS * STREAM_SCALE * symbol_peak(frame, index)
        dut._log.info(f"antenna {index}: CIR0 peak {peak:.0f}, largest component {largest:.0f}, "
                      f"accumulated ADC correlation {ideal:.0f}")
        if abs(peak - ideal) > PEAK_TOLERANCE * ideal:
            failures.append(f"antenna {index}: CIR0 peak {peak:.0f}, ideal {ideal:.0f}")
        if largest < TOP_OF_RANGE:
            failures.append(f"antenna {index}: the largest tap component {largest:.0f} stays below 2^22")
    report(failures)


CASES = ["full_scale_long_accumulation"]
EXPECTED_FAILURES: dict[str, str] = {}


@pytest.mark.parametrize(
    "case",
    [pytest.param(case, marks=pytest.mark.xfail(reason=EXPECTED_FAILURES[case], strict=True))
     if case in EXPECTED_FAILURES else case for case in CASES],
)
def test_full_scale(case):
    run("test_full_scale", testcase=case)
