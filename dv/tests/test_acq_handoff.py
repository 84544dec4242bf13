import cocotb
import numpy as np
import pytest

from itc_env import REGISTERS, run, status_mask, time_difference
from itc_env.regmap import RX_PHASES
from model.receive import ReceiveChain
from model.timebase import TB_STEP, TIME_MASK
from test_rx import (
    ANTENNAS,
    CODE_31,
    CODE_127,
    SETTLE_CYCLES,
    boot,
    check_receive,
    configure,
    each,
    launch,
    make_frame,
    model_receive,
    player_start,
    receive_frame,
    report,
    rx_config,
    single_link,
    wait_for_cycle,
)

ANTENNA_DELAYS = (0.0, 56.0, 57.0, 113.0)
FIRST_DELAY = 3100.0
FULL_SCALE = 30.0
PEAK_MARGIN = 1.02
PEAK_TAP = 500
SILENT_SYMBOLS = 400
SILENT_CHECKS = 8
# one gain step from code 1 to 0 when the preamble power first passes the threshold, placed by the
# window length and the preamble start so that it lands in the peak scan
STEP_LEAD_SYMBOLS = 5.0
STEP_WINDOW_LOG2 = 8
STEP_POWER_HIGH = 100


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


def receive_phase(state: int) -> int:
    return REGISTERS["STATE"].fields["RX_PHASE"].get(state)


@cocotb.test()
async def long_silence_before_packet(dut):
    """The receive opens 400 symbols before a noiseless L = 31 packet. The all-zero input arms the detector but
    never passes the Trigg-Leach test, so every instance stays in search until the packet and then acquires and
    times it bit-exact with the model."""
    tb = await boot(dut)
    cfg = rx_config(code=CODE_31, peak_tap=60)
    link = single_link(delay=FIRST_DELAY, delays=ANTENNA_DELAYS)
    frame = make_frame(cfg, link, player_start(tb), lead_symbols=SILENT_SYMBOLS)
    model_receive(frame)

    # the stimulus is exactly zero up to the pulse tails ahead of the first chip
    silent = time_difference(frame.first_chip, frame.player_time) // TB_STEP - 1
    for index in range(ANTENNAS):
        assert not np.any(frame.reception.i[index][:silent]) and not np.any(frame.reception.q[index][:silent]), (
            f"antenna {index}: the input before the packet is not silent")
        outcome = frame.outcomes[index]
        detection = outcome.units.get("detection")
        assert "RX_TS" in outcome.events and detection is not None, f"antenna {index}: model {outcome.events}"
        # a lag is the start of its correlation window, which spans 8 (L - 1) ns
        reach = time_difference(detection.first_hit_time, frame.first_chip) + 512 * (cfg.code_len - 1)
        assert detection.first_hits == 1 and reach >= 0, f"antenna {index}: the model's first hit precedes the packet"

    await each(tb.antennas, configure, cfg)
    await launch(tb, frame, range(ANTENNAS))
    failures = []
    checks = np.linspace(frame.start + 32 * cfg.period // 3, silent, SILENT_CHECKS).astype(int)
    for cycle in checks:
        await wait_for_cycle(tb, frame, int(cycle))
        for antenna in tb.antennas:
            phase = receive_phase(await antenna.read("STATE"))
            if phase != RX_PHASES["SEARCH"]:
                failures.append(f"antenna {antenna.index}: receive phase {phase} in silent cycle {cycle}")
    await wait_for_cycle(tb, frame, max(outcome.end for outcome in frame.outcomes) + 4)

    failures += await check_receive(tb, frame, range(ANTENNAS))
    report(failures)


@cocotb.test()
async def gain_step_in_scan(dut):
    """A gain step whose held samples fall inside the peak scan drops the first hit. The search resumes at the
    next arm and acquires on a later first hit, with the gain pulses, the timestamp group and CIR0 bit-exact."""
    tb = await boot(dut)
    cfg = rx_config(code=CODE_31, peak_tap=60, agc_enable=True, gain_init=1, power_low=0,
                    power_high=STEP_POWER_HIGH, window_log2=STEP_WINDOW_LOG2)
    link = single_link(delay=FIRST_DELAY, delays=ANTENNA_DELAYS, snr_db=30.0, seed=5)
    frame = make_frame(cfg, link, player_start(tb), lead_symbols=STEP_LEAD_SYMBOLS)
    chains = [ReceiveChain() for _ in range(ANTENNAS)]
    frame.outcomes = [chain.run(cfg, ports, frame.start, frame=1, settle_cycles=SETTLE_CYCLES)
                      for chain, ports in zip(chains, frame.ports)]
    for index, (chain, outcome) in enumerate(zip(chains, frame.outcomes)):
        reasons = [reason for reason, _ in chain.acq.dropped]
        assert reasons == ["scan"] and "RX_TS" in outcome.events, (
            f"antenna {index}: the model gives up {reasons} and ends with {outcome.events}")
        assert [event.code for event in outcome.gain_events] == [1, 0], f"antenna {index}: gain steps"

    await receive_frame(tb, frame)
    report(await check_receive(tb, frame, range(ANTENNAS)))


CASES = ["noiseless_l127_peak_tap", "noiseless_l127_exact_handoff", "long_silence_before_packet",
         "gain_step_in_scan"]
EXPECTED_FAILURES: dict[str, str] = {}


@pytest.mark.parametrize(
    "case",
    [pytest.param(case, marks=pytest.mark.xfail(reason=EXPECTED_FAILURES[case], strict=True))
     if case in EXPECTED_FAILURES else case for case in CASES],
)
def test_acq_handoff(case):
    run("test_acq_handoff", testcase=case)
