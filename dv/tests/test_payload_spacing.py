import cocotb
import numpy as np
import pytest

from itc_env import run, status_mask, time_add, time_difference
from model import channel, regs, tx
from model.receive import ReceiveChain, RxConfig, msequence, port_stream_from_reception
from model.timebase import TB_STEP, TIME_MASK
from test_regs import bench, keep_adc_valid
from test_rx import (
    RF_RX_ON,
    SETTLE_CYCLES,
    CommandWatch,
    Frame,
    boot,
    check_receive,
    configure,
    level_edges,
    report,
)
from test_code_shift import start_and_check
from test_sts import TX_BUF_WINDOW, model_air

# a payload symbol of N ns with a burst of five pulses 8 ns apart is a symbol of this code
PULSE_CODE = (1, 1, 1, 1, 1) + (0,) * 11
PATTERN = (1, 1, 0, 0, -1, 0, -1, 0, -1, 0, 1, -1, 0)
CODE_8 = (1, 0, 0, 1, -1, 0, 0, 1)
CODE_127 = msequence(7)
LOOKALIKE_BYTES = {45: 0x3C, 46: 0x1F}
PAYLOAD_BYTES = 60
BURST = 5
# S = 3 N + 32 (B + 1) and G = 8 L (K + 2) + 8 at L = 16 with B = 5 and K = 0
SPACED_SYMBOL = 576
SILENT_GAP = 264

PLAYER_LEAD_CYCLES = 200
TRANSMIT_LEAD_CYCLES = 100
TAIL_CYCLES = 2000
PATH_DELAY = 1000.0
ANTENNA_DELAYS = (0.0, 0.0, 23.0, 58.0)
PULSE_STEPS = 30.0
# payload symbol at which the receive of each instance opens, after the frame's pattern
OPEN_SYMBOLS = {1: 30.0, 2: 31.5, 3: 64.25}


def receive_config(code=PULSE_CODE, peak_tap: int = 5, window: int = 0) -> RxConfig:
    return RxConfig(code=tuple(code), preamble=24, pattern=PATTERN, match_min=len(PATTERN), acc_symbols=4,
                    lock_symbols=0, peak_tap=peak_tap, noise_mult=0x30, peak_frac=0x40, noise_log2=4, sb_window=0,
                    chan_window=window, agc_enable=False, gain_init=12, window_log2=6, dc_shift=0, nco_freq=0)


def lookalike_data() -> bytes:
    data = bytearray(PAYLOAD_BYTES)
    for index, value in LOOKALIKE_BYTES.items():
        data[index] = value
    return bytes(data)


# layout checks

def named_values(cfg: RxConfig) -> tuple[dict[str, int], list[int]]:
    """Staging registers by name and the CODE words of a receive configuration."""
    values = {"TX_ANT_DELAY": 0, "STS_CFG": 0, "PAY_CFG0": 0, "PAY_CFG1": 0}
    words = cfg.code_words()
    for address, value in cfg.registers().items():
        if address in regs.BY_ADDRESS:
            values[regs.BY_ADDRESS[address].name] = value
    return values, words


def layout(symbol: int, burst: int, gap: int, blocks: int = 0) -> dict[str, int]:
    return {"SYMBOL": symbol, "BURST": burst, "GAP": gap, "BYTES": PAYLOAD_BYTES, "K": blocks}


def issue_cases():
    """(label, operation, turn, configuration, field changes, accepted)."""
    transmit, receive = regs.OP_TRANSMIT, regs.OP_RECEIVE
    return [
        ("transmit S 128 with B 5 at L 16", transmit, False, receive_config(), layout(128, BURST, 2000), False),
        ("receive S 128 with B 5 at L 16", receive, False, receive_config(window=8), layout(128, BURST, 2000),
         False),
    ]


def boundary_cases():
    transmit, receive = regs.OP_TRANSMIT, regs.OP_RECEIVE
    short = receive_config()
    spread = receive_config(window=8)
    eight = receive_config(code=CODE_8, peak_tap=20)
    long = receive_config(code=CODE_127, peak_tap=0, window=8)
    return [
        # transmit spacing and silence
        ("transmit S 576 at L 16 B 5", transmit, False, short, layout(576, 5, 264), True),
        ("transmit S 575 at L 16 B 5", transmit, False, short, layout(575, 5, 264), False),
        ("transmit G 263 at L 16 K 0", transmit, False, short, layout(576, 5, 263), False),
        ("transmit G 520 at L 16 K 2", transmit, False, short, layout(576, 5, 520, 2), True),
        ("transmit G 519 at L 16 K 2", transmit, False, short, layout(576, 5, 519, 2), False),
        ("transmit S 256 at L 8 B 1", transmit, False, eight, layout(256, 1, 136), True),
        ("transmit S 255 at L 8 B 1", transmit, False, eight, layout(255, 1, 136), False),
        ("transmit G 135 at L 8 K 0", transmit, False, eight, layout(256, 1, 135), False),
        ("transmit S 3592 at L 127 B 16", transmit, False, long, layout(3592, 16, 2040), True),
        ("transmit S 3591 at L 127 B 16", transmit, False, long, layout(3591, 16, 2040), False),
        # receive spacing, first-path budget and silence
        ("receive S 576 at L 16 B 5", receive, False, spread, layout(576, 5, 1200), True),
        ("receive S 575 at L 16 B 5", receive, False, spread, layout(575, 5, 1200), False),
        ("receive G 1199 at L 16 K 0", receive, False, spread, layout(576, 5, 1199), False),
        ("receive G 1456 at L 16 K 2", receive, False, spread, layout(576, 5, 1456, 2), True),
        ("receive G 1455 at L 16 K 2", receive, False, spread, layout(576, 5, 1455, 2), False),
        ("receive G 2040 at L 127 K 0", receive, False, long, layout(3592, 16, 2040), True),
        ("receive G 2039 at L 127 K 0", receive, False, long, layout(3592, 16, 2039), False),
        ("receive S 3591 at L 127 B 16", receive, False, long, layout(3591, 16, 2040), False),
        ("receive G 3056 at L 127 K 1", receive, False, long, layout(3592, 16, 3056, 1), True),
        ("receive G 3055 at L 127 K 1", receive, False, long, layout(3592, 16, 3055, 1), False),
        # a turnaround takes the receive rules
        ("turnaround G 1200 at L 16 K 0", transmit, True, spread, layout(576, 5, 1200), True),
        ("turnaround G 1199 at L 16 K 0", transmit, True, spread, layout(576, 5, 1199), False),
    ]


def spec_errors(op: int, turn: bool, values: dict[str, int]) -> list[str]:
    """The layout rules of the specification, written out apart from the model."""
    length, burst = regs.field(values, "L"), regs.field(values, "BURST")
    blocks, gap, symbol = regs.field(values, "K"), regs.field(values, "GAP"), regs.field(values, "SYMBOL")
    errors = []
    if symbol < 3 * 8 * length + 32 * (burst + 1):
        errors.append("spacing")
    if gap < 8 * length * (blocks + 2) + 8:
        errors.append("silence")
    if (op == regs.OP_RECEIVE or turn) and gap < 8 * length * blocks + 1200:
        errors.append("first-path budget")
    return errors


async def judge_cases(tb, instance, cases) -> list[str]:
    """Start every case on one instance and compare CFG_ERR, STATE and the RF enables with the model."""
    failures = []
    code = None
    for label, op, turn, cfg, changes, accepted in cases:
        values, words = named_values(cfg)
        for name, value in changes.items():
            regs.put_field(values, name, value)
        assert bool(spec_errors(op, turn, values)) != accepted, f"{label}: the case is not at the rule it names"
        if words != code:
            for index, word in enumerate(words):
                await instance.write(regs.WINDOW_BY_NAME["CODE"].first + 4 * index, word)
            code = words
        for name, value in values.items():
            if instance.model.values[name] != value:
                await instance.write(name, value)
        # a fresh high-water mark for the cases with sequence blocks
        await instance.write(regs.WINDOW_BY_NAME["KEY"].first, 0)

        outcome = instance.model.judge(regs.Command(op, regs.WHEN_NOW, turn))
        layout_errors = set(regs.receive_payload_errors(values) + regs.transmit_payload_errors(values))
        if accepted:
            assert outcome.kind == "accepted", f"{label}: the model refuses {outcome.errors}"
        else:
            assert outcome.kind == "config" and set(outcome.errors) <= layout_errors, (
                f"{label}: the model judges {outcome.kind} {outcome.errors}, not a layout rule alone")

        failures += await start_and_check(tb, instance, label, op, turn, accepted)
    return failures


@cocotb.test()
async def repeated_code_layout_refused(dut):
    """A payload of T_sym 128 ns with bursts of five pulses at L = 16, which repeats the code, is refused for
    transmit and receive."""
    tb, instances = await bench(dut)
    keep_adc_valid(tb, instances[0], cycles=20_000)
    report(await judge_cases(tb, instances[0], issue_cases()))


@cocotb.test()
async def layout_boundaries(dut):
    """Spacing, silence and first-path budget, each at its last accepted and first refused value."""
    tb, instances = await bench(dut)
    keep_adc_valid(tb, instances[0], cycles=60_000)
    report(await judge_cases(tb, instances[0], boundary_cases()))


# a receive opened in a spaced payload

async def open_receive(tb, antenna, open_time: int) -> None:
    """CMD RECEIVE, WHEN 0, so that the receive opens in about the cycle of open_time."""
    cycles = time_difference(open_time, tb.time) // TB_STEP - 3
    assert cycles > 0, f"antenna {antenna.index}: the opening time has passed"
    await tb.cycles(cycles)
    await antenna.command("RECEIVE")


@cocotb.test()
async def receive_opened_in_payload(dut):
    """A frame sent by instance 0 at the shortest spaced layout, with bytes that complete the pattern in the
    payload, and receives without payload opened after its pattern: no timestamp group commits, and every
    receive ends as the model gives."""
    tb = await boot(dut)
    cfg = receive_config()
    pay = tx.PayConfig(sym_ns=SPACED_SYMBOL, burst=BURST, bytes=PAYLOAD_BYTES, burst_code=0, gap_ns=SILENT_GAP)
    data = lookalike_data()
    config = tx.TxConfig(code=PULSE_CODE, preamble_symbols=cfg.preamble, pattern=PATTERN, pay=pay, payload=data)
    sender, receivers = tb[0], tb.antennas[1:]

    for antenna in tb.antennas:
        await configure(antenna, cfg)
        await antenna.clear_status()
    cfg0, cfg1 = pay.registers()
    await sender.write("PAY_CFG0", cfg0)
    await sender.write("PAY_CFG1", cfg1)
    for index, word in enumerate(tx.buffer_words(data)[:(len(data) + 3) // 4]):
        await sender.write_address(TX_BUF_WINDOW + 4 * index, word)

    # the air of the model transmitter, played to the receivers as instance 0 sends it
    player_time = time_add(tb.time, TB_STEP * PLAYER_LEAD_CYCLES)
    chip0 = player_time + TB_STEP * TRANSMIT_LEAD_CYCLES + 37
    air = model_air(config, chip0)
    link = channel.Channel(delay=PATH_DELAY, antenna_delays=ANTENNA_DELAYS, antenna_phases=(0.0,) * 4,
                           adc_gain=PULSE_STEPS)
    span = (int(air.times[-1]) - player_time) // TB_STEP + TAIL_CYCLES
    reception = link.generate(air.values, air.times, player_time, span)
    ports = [port_stream_from_reception(reception, antenna) for antenna in range(len(ANTENNA_DELAYS))]
    frame = Frame(cfg, player_time, player_time, chip0 & TIME_MASK, air.marker & TIME_MASK, reception, ports, 0)
    for antenna in receivers:
        antenna.arm_adc(reception.i[antenna.index], reception.q[antenna.index], player_time, reception.valid)
    await sender.write_start_time(chip0 & TIME_MASK)
    await sender.command("TRANSMIT", when="AT_TIME")

    for index, symbol in sorted(OPEN_SYMBOLS.items(), key=lambda item: item[1]):
        marker = int(np.floor(reception.arrival_time(air.marker, index)))
        await open_receive(tb, tb[index], time_add(marker, int(64 * (SILENT_GAP + symbol * SPACED_SYMBOL))))

    frame_end = time_add(air.marker, 64 * config.end_ns + TB_STEP * 100)
    await tb.cycles(time_difference(frame_end, tb.time) // TB_STEP)
    failures = []
    status = await sender.read("STATUS")
    if status != status_mask("TX_DONE", "OP_END"):
        failures.append(f"antenna 0: STATUS 0x{status:08x} after the transmit")
    chip_times, chips = await sender.tx_pulses()
    if not (np.array_equal(chip_times & TIME_MASK, air.times & TIME_MASK) and np.array_equal(chips, air.values)):
        failures.append(f"antenna 0: {chip_times.size} pulses sent, differing from the {air.times.size} of the model")

    # every receive still running ends with an abort
    watches = [CommandWatch(tb, antenna) for antenna in receivers]
    for antenna in receivers:
        await antenna.command("ABORT")
    await tb.cycles(4)
    for watch in watches:
        watch.stop()

    frame.outcomes = [None] * len(ANTENNA_DELAYS)
    for antenna, watch in zip(receivers, watches):
        times, events = await antenna.event_recorder.read()
        rises = level_edges(times, events, RF_RX_ON, rising=True)
        assert rises, f"antenna {antenna.index}: rf_rx_on never rose"
        start = time_difference(rises[0], player_time) // TB_STEP
        abort = time_difference(watch.times[-1], player_time) // TB_STEP + 1
        outcome = ReceiveChain().run(cfg, ports[antenna.index], start, settle_cycles=SETTLE_CYCLES, abort_cycle=abort)
        frame.outcomes[antenna.index] = outcome
        opened = (time_difference(rises[0], int(reception.arrival_time(air.marker, antenna.index)))
                  / 64 - SILENT_GAP) / SPACED_SYMBOL
        dut._log.info(f"antenna {antenna.index}: opened at payload symbol {opened:.2f}, model {outcome.events}")
        assert opened > 0, f"antenna {antenna.index}: the receive opens before the payload"
        accumulation = outcome.units.get("accumulation")
        assert not outcome.committed and accumulation is not None and accumulation.done_cycle is not None, (
            f"antenna {antenna.index}: the model receive does not accumulate in the payload, or it commits")

    failures += await check_receive(tb, frame, [antenna.index for antenna in receivers], read_cir_taps=False)
    for antenna in receivers:
        info = await antenna.read("RX_INFO")
        if info & (1 << 16) or (await antenna.read("STATUS")) & status_mask("RX_TS"):
            failures.append(f"antenna {antenna.index}: a timestamp group committed, RX_INFO 0x{info:08x}")
    report(failures)


CASES = ["repeated_code_layout_refused", "layout_boundaries", "receive_opened_in_payload"]


@pytest.mark.parametrize("case", CASES)
def test_payload_spacing(case):
    run("test_payload_spacing", testcase=case)
