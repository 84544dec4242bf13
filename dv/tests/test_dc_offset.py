import cocotb
import numpy as np
import pytest

from itc_env import run
from model.receive import port_stream_from_reception
from test_rx import (
    ANTENNAS,
    CODE_31,
    INVARIANT_UNITS,
    boot,
    check_physics,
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
    single_link,
)

# ADC steps on I and Q of each antenna
OFFSETS = ((5, -4), (-6, 3), (3, 6), (-4, -5))
DC_SHIFT = 8
ADC_RMS = 5.0
# the receive opens about 20 loop time constants ahead of the preamble
LEAD_SYMBOLS = 20.0
# an offset d left in the samples adds 2 d sum(code) to every tap of every accumulated symbol
RESIDUAL_FRACTION = 0.25


def offset_frame(cfg, link, player_time, offsets):
    frame = make_frame(cfg, link, player_time, lead_symbols=LEAD_SYMBOLS)
    reception = frame.reception
    for antenna, (offset_i, offset_q) in enumerate(offsets):
        reception.i[antenna] = np.clip(reception.i[antenna] + offset_i, -32, 31)
        reception.q[antenna] = np.clip(reception.q[antenna] + offset_q, -32, 31)
    frame.ports = [port_stream_from_reception(reception, antenna) for antenna in range(ANTENNAS)]
    return frame


def residual_limit(cfg, offsets) -> float:
    smallest = min(abs(value) for pair in offsets for value in pair)
    return RESIDUAL_FRACTION * 2 * smallest * abs(sum(cfg.code)) * cfg.acc_symbols


async def offset_receive(dut, cfg, precondition=None, message=""):
    """The frame with the offsets of every antenna against the model, the invariant and the frame without them."""
    tb = await boot(dut)
    link = single_link(adc_rms=ADC_RMS)
    await each(tb.antennas, configure, cfg)
    player_time = player_start(tb)

    clean = make_frame(cfg.replace(dc_shift=0), link, player_time, lead_symbols=LEAD_SYMBOLS)
    model_receive(clean)
    frame = offset_frame(cfg, link, player_time, OFFSETS)
    assert np.all(np.abs(frame.reception.i) < 31) and np.all(np.abs(frame.reception.q) < 31), (
        "the offset drives the ADC into saturation")
    model_receive(frame)
    require(frame, lambda outcome: outcome.committed, "the model frame does not commit")
    if precondition is not None:
        require(frame, precondition, message)

    # without tracking the offset must show in CIR0, or the case could not fail
    limit = residual_limit(cfg, OFFSETS)
    untracked = offset_frame(cfg.replace(dc_shift=0), link, player_time, OFFSETS)
    model_receive(untracked)
    for index in range(ANTENNAS):
        shift = np.abs(untracked.outcomes[index].cir_i - clean.outcomes[index].cir_i).min()
        assert shift > limit, f"antenna {index}: the offset moves CIR0 by only {shift} without tracking"

    await receive_frame(tb, frame, configure_first=False)
    failures = await check_receive(tb, frame, range(ANTENNAS))
    failures += await check_physics(dut, tb, frame, link, limit=INVARIANT_UNITS)

    # the offset left in CIR0 against the same frame without it
    for index in range(ANTENNAS):
        cir_i, cir_q = await read_cir(tb[index], cfg.period)
        seen = np.array([signed32(int(value)) for value in cir_i]), np.array([signed32(int(value)) for value in cir_q])
        reference = clean.outcomes[index].cir_i, clean.outcomes[index].cir_q
        residual = max(int(np.abs(seen[part] - reference[part]).max()) for part in range(2))
        dut._log.info(f"antenna {index}: offset {OFFSETS[index]}, largest CIR0 change {residual}, limit {limit:.0f}")
        if residual > limit:
            failures.append(f"antenna {index}: CIR0 is {residual} off the frame without the offset, limit {limit:.0f}")
    report(failures)


@cocotb.test()
async def constant_offset_removed(dut):
    await offset_receive(dut, rx_config(code=CODE_31, dc_shift=DC_SHIFT))


@cocotb.test()
async def offset_with_gain_steps(dut):
    """The gain loop steps up three times before lock, and the held samples of each settle leave the estimate."""
    cfg = rx_config(code=CODE_31, dc_shift=DC_SHIFT, agc_enable=True, gain_init=28, window_log2=5,
                    power_high=0xFFFF, power_low=0xFFF0)
    await offset_receive(dut, cfg, lambda outcome: [event.code for event in outcome.gain_events] == [28, 29, 30, 31],
                         "the gain does not step up to 31")


CASES = ["constant_offset_removed", "offset_with_gain_steps"]
EXPECTED_FAILURES: dict[str, str] = {}


@pytest.mark.parametrize(
    "case",
    [pytest.param(case, marks=pytest.mark.xfail(reason=EXPECTED_FAILURES[case], strict=True))
     if case in EXPECTED_FAILURES else case for case in CASES],
)
def test_dc_offset(case):
    run("test_dc_offset", testcase=case)
