import cocotb
import pytest

from itc_env import run
from model import regs
from model.receive import ReceiveChain, RxConfig
from test_regs import Trace, bench, keep_adc_valid
from test_rx import (
    ANTENNAS,
    INVARIANT_UNITS,
    SETTLE_CYCLES,
    arrival_error,
    boot,
    check_receive,
    clear_records,
    configure,
    make_frame,
    player_start,
    read_timestamp,
    receive_frame,
    report,
    require,
)
from test_rx_track import position_link, position_of

PATTERN = (1, -1, 1, 1, -1, -1, 1, -1)
LEAD_SYMBOLS = 3.3
SHIFT_ERROR = "code equal to a cyclic shift of itself or of its negation"

NEGATED_HALF = (1, 0, 0, 0, -1, 0, 0, 0)
REPEATED_HALF = (1, 0, 0, 0, 1, 0, 0, 0)
REPEATED_BLOCK = (1, 0, -1, 1, 0, 0, 1, 0) * 2
THIRDS = (1, 0, 0, 1, 0, 0, 1, 0, 0)
# R(0) = 3 and R(4) = -2, the largest sidelobe short of the shift rule at L = 8
BOUNDARY = (1, 0, 0, 0, -1, 0, 1, 0)

# pulse peak in ADC steps, positions (lane, fraction) of the marker arrival and the peak tap of every instance
FRAMES = [
    (29.0, [(0, 5), (1, 40), (2, 17), (0, 58)], (0, 31, 32, 63)),
    (30.0, [(1, 22), (2, 47), (0, 33), (1, 9)], (12, 27, 40, 51)),
    (31.0, [(2, 61), (0, 14), (1, 30), (2, 2)], (5, 20, 36, 57)),
]


def shift_config(code, peak_tap: int = 40, fraction: int = 0x40, searchback: int = 16) -> RxConfig:
    return RxConfig(code=tuple(code), preamble=32, pattern=PATTERN, match_min=len(PATTERN), acc_symbols=4,
                    lock_symbols=0, peak_tap=peak_tap, noise_mult=0x30, peak_frac=fraction, noise_log2=4,
                    sb_window=searchback, chan_window=0, agc_enable=False, gain_init=12, window_log2=6,
                    dc_shift=0, nco_freq=0)


# start checks

def check_cases():
    """(label, configuration, operation, turn, accepted)."""
    receive, transmit = regs.OP_RECEIVE, regs.OP_TRANSMIT
    block = shift_config(REPEATED_BLOCK, peak_tap=70, fraction=0xFF, searchback=8)
    return [
        ("R(4) = -R(0) at L 8", shift_config(NEGATED_HALF), receive, False, False),
        ("R(4) = R(0) at L 8", shift_config(REPEATED_HALF), receive, False, False),
        ("block sent twice at L 16", block, receive, False, False),
        ("R(3) = R(0) at L 9", shift_config(THIRDS), receive, False, False),
        ("turnaround R(4) = -R(0) at L 8", shift_config(NEGATED_HALF), transmit, True, False),
        ("turnaround block sent twice at L 16", block, transmit, True, False),
        ("transmit R(4) = -R(0) at L 8", shift_config(NEGATED_HALF), transmit, False, True),
        ("|R(4)| = 2 of R(0) = 3 at L 8", shift_config(BOUNDARY), receive, False, True),
        ("turnaround |R(4)| = 2 of R(0) = 3 at L 8", shift_config(BOUNDARY), transmit, True, True),
    ]


async def start_and_check(tb, instance, label: str, op: int, turn: bool, accepted: bool) -> list[str]:
    """Start one judged configuration and compare CFG_ERR, STATE, the RF enables and the frame number with the
    model. An accepted start is aborted again, and the status is cleared."""
    failures = []
    trace = Trace(tb, instance.antenna).start()
    command = await instance.command(op, turn=turn)
    state = await instance.state()
    await tb.cycles(20)
    trace.stop()
    value = await instance.status()
    if accepted:
        if value & regs.status("CFG_ERR") or state["op"] != op or state["frame"] != instance.model.frame:
            failures.append(f"{label}: STATUS {regs.status_names(value)}, STATE {state}, expected a start")
        await instance.abort()
        instance.model.judge(regs.Command(regs.OP_ABORT, regs.WHEN_NOW, False))
        value = await instance.status()
        if value & regs.status("ABORTED", "OP_END") != regs.status("ABORTED", "OP_END"):
            failures.append(f"{label}: STATUS {regs.status_names(value)} after the abort")
    else:
        started = [name for name in ("rf_rx_on", "rf_tx_on") if trace.cycles_where(name, first=command.cycle)]
        if value != regs.status("CFG_ERR") or state["op"] != 0 or state["frame"] != instance.model.frame:
            failures.append(f"{label}: STATUS {regs.status_names(value)}, STATE {state}, expected CFG_ERR "
                            f"and frame {instance.model.frame}")
        if started:
            failures.append(f"{label}: {', '.join(started)} rose after the refused start")
        if state["op"]:
            # keep the later cases apart from a start that should not have been taken
            await instance.abort()
            instance.model.frame = state["frame"]
    await instance.clear_status()
    return failures


@cocotb.test()
async def shift_codes_refused(dut):
    """A receive, or a transmit with TURN, whose code equals a cyclic shift of itself or of its negation is
    refused with CFG_ERR and nothing starts. The boundary code and a plain transmit start."""
    tb, instances = await bench(dut)
    instance = instances[0]
    keep_adc_valid(tb, instance, cycles=40_000)
    await instance.write("TX_ANT_DELAY", 0)
    await instance.write("STS_CFG", 0)
    await instance.write("PAY_CFG0", 0)
    failures = []

    for label, cfg, op, turn, accepted in check_cases():
        for address, value in cfg.registers().items():
            await instance.write(address, value)
        outcome = instance.model.judge(regs.Command(op, regs.WHEN_NOW, turn))
        if accepted:
            assert outcome.kind == "accepted", f"{label}: the model refuses {outcome.errors}"
        else:
            assert outcome.kind == "config" and outcome.errors == (SHIFT_ERROR,), (
                f"{label}: the model judges {outcome.kind} {outcome.errors}, not the shift rule alone")

        failures += await start_and_check(tb, instance, label, op, turn, accepted)
        await instance.clear_status()
    report(failures)


# timestamps of the boundary code

def model_frame(frame, peaks, number: int) -> None:
    frame.outcomes = [ReceiveChain().run(frame.cfg.replace(peak_tap=peak), ports, frame.start, frame=number,
                                         settle_cycles=SETTLE_CYCLES) for peak, ports in zip(peaks, frame.ports)]


@cocotb.test()
async def boundary_code_timestamps(dut):
    """The boundary code at peak taps on both sides of 32 and pulse peaks of 29 to 31 steps: every receive
    commits, bit-exact with the model, with RX_TS within 3 units of the arrival."""
    tb = await boot(dut)
    cfg = shift_config(BOUNDARY)
    failures = []
    for number, (level, positions, peaks) in enumerate(FRAMES, start=1):
        for antenna, peak in zip(tb.antennas, peaks):
            await clear_records(antenna)
            await configure(antenna, cfg.replace(peak_tap=peak))
        link = position_link(cfg, positions, lead_symbols=LEAD_SYMBOLS, adc_gain=level)
        frame = make_frame(cfg, link, player_start(tb), lead_symbols=LEAD_SYMBOLS)
        model_frame(frame, peaks, number)
        require(frame, lambda outcome: outcome.committed, "the model receive does not commit")
        await receive_frame(tb, frame, configure_first=False)

        label = f"{level:.0f} steps"
        failures += [f"{label}: {text}" for text in await check_receive(tb, frame, range(ANTENNAS),
                                                                         frame_number=number)]
        for index in range(ANTENNAS):
            error = arrival_error(frame, await read_timestamp(tb[index]), index)
            modelled = arrival_error(frame, frame.outcomes[index].timestamp, index)
            dut._log.info(f"{label}, antenna {index} at {position_of(frame, index)}, p {peaks[index]}: RX_TS "
                          f"{error:+.2f} units from the arrival (model {modelled:+.2f})")
            if abs(error) > INVARIANT_UNITS:
                failures.append(f"{label}, antenna {index}, p {peaks[index]}: RX_TS {error:+.2f} units from the "
                                f"arrival")
    report(failures)


CASES = ["shift_codes_refused", "boundary_code_timestamps"]


@pytest.mark.parametrize("case", CASES)
def test_code_shift(case):
    run("test_code_shift", testcase=case)
