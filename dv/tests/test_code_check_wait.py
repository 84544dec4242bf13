import cocotb
import pytest
from cocotb.triggers import RisingEdge

from itc_env import run
from model import regs
from model.regs import BY_NAME, WINDOW_BY_NAME, command_word, status
from test_control import base_values, reset_pulse
from test_regs import Trace, bench, keep_adc_valid, until_cycle

# PREADY of a CMD write is high in the first cycle of its access phase or in w + 12, whichever is later, with w
# the PREADY cycle of the last write that changed L, a chip below L, the peak fraction or the searchback window
PASS_CYCLES = 12
WAIT_LIMIT = 10
SETTLE_CYCLES = 3 * PASS_CYCLES

CHIP_FIELDS = {1: 0b01, -1: 0b11, 0: 0b00}
BASE_CHIPS = (1, 0, -1, 1, 0, 0, 1, -1)

# L 8 base code, R(1) = -3 of R(0) = 5, so lag 1 decides from b = 0xA1 down; chip 5 set to -1 makes R(1) = -4
# of 6, where chip 4 would also make R(4) = -R(0) and bring in the shift rule
SHORT = {"L": 8, "FRACTION": 0xA2, "SEARCHBACK": 16}
SHORT_CODE = dict(enumerate(BASE_CHIPS))
# L 127, chips 0 and 60: R(60) = R(67) = 1 of R(0) = 2, refused below b = 0x88 once the window reaches lag 60;
# chip 120 set to +1 makes R(60) = 2 of 3
LONG = {"L": 127, "FRACTION": 0x88, "SEARCHBACK": 1023}
LONG_CODE = {0: 1, 60: 1}
# chips 0 and 63 of opposite sign at b = 0x80: lag 63 (equal to lag 64) decides from a window of 497 on
EDGE = {"L": 127, "FRACTION": 0x80, "SEARCHBACK": 496}
EDGE_CODE = {0: 1, 63: -1}


def code_words(chips: dict[int, int]) -> list[int]:
    words = [0] * WINDOW_BY_NAME["CODE"].words
    for index, chip in chips.items():
        words[index // 16] |= CHIP_FIELDS[chip] << (2 * (index % 16))
    return words


def code_address(index: int) -> int:
    return WINDOW_BY_NAME["CODE"].first + 4 * (index // 16)


class Checker:
    """One instance, its model, a trace of its outputs and the problems found so far."""

    def __init__(self, tb, instance):
        self.tb = tb
        self.instance = instance
        self.model = instance.model
        self.trace = Trace(tb, instance.antenna).start()
        self.problems: list[str] = []

    def note(self, text: str) -> None:
        self.problems.append(text)

    def finish(self) -> None:
        self.trace.stop()
        assert not self.problems, "\n".join(self.problems)

    async def configure(self, fields: dict[str, int], chips: dict[int, int]) -> None:
        """Load a receive configuration and wait until any check pass has ended."""
        values, _ = base_values()
        for name, value in fields.items():
            regs.put_field(values, name, value)
        for name, value in values.items():
            if self.model.values[name] != value:
                await self.instance.write(name, value)
        for index, word in enumerate(code_words(chips)):
            if self.model.windows["CODE"][index] != word:
                await self.instance.write(WINDOW_BY_NAME["CODE"].first + 4 * index, word)
        await self.tb.cycles(SETTLE_CYCLES)

    # single writes

    async def chip(self, index: int, chip: int, access: int | None = None):
        """Write one chip, back to back or with its PREADY in cycle `access` (two or more cycles away)."""
        word = self.model.windows["CODE"][index // 16]
        shift = 2 * (index % 16)
        word = (word & ~(0b11 << shift)) | CHIP_FIELDS[chip] << shift
        if access is not None:
            await until_cycle(self.tb, access - 2)
        return await self.instance.write(code_address(index), word)

    async def field(self, name: str, value: int):
        values = dict(self.model.values)
        regs.put_field(values, name, value)
        register = regs.FIELDS[name][0]
        return await self.instance.write(register, values[register])

    async def low_byte(self, register: str, value: int):
        return await self.instance.write(register, (self.model.values[register] & ~0xFF) | value)

    # command and its outcome

    def expect_lag(self, label: str, lag: int | None) -> None:
        found = regs.sidelobe_lag(self.model.staging(), self.model.code_words)
        assert found == lag, f"{label}: the model decides at lag {found}, the case is built for lag {lag}"

    async def command(self, label: str, change: int, after: int | None = None, delay: int = 0,
                      waits_expected: bool = True) -> None:
        """CMD OP 1, set up `delay` cycles after the cycle that follows the last transfer (in cycle `after`).

        The wait of the CMD write counts from the change in cycle `change`. With waits_expected False no
        checked field changed, so the write completes at once.
        """
        after = change if after is None else after
        self.model.busy = False
        outcome = self.model.judge(regs.Command(regs.OP_RECEIVE, regs.WHEN_NOW, False))
        if delay:
            await until_cycle(self.tb, after + delay)
        access = after + 2 + delay
        response = await self.instance.command(regs.OP_RECEIVE)
        done = response.cycle
        began = done - response.wait_states

        # wait states
        if began != access:
            self.note(f"{label}: CMD access phase began in cycle {began}, planned {access}")
        if waits_expected:
            if done < change + PASS_CYCLES:
                self.note(f"{label}: CMD PREADY in cycle w + {done - change}, the check is current only for"
                          f" w + {PASS_CYCLES} on ({response.wait_states} wait states)")
            if response.wait_states > WAIT_LIMIT:
                self.note(f"{label}: CMD took {response.wait_states} wait states, limit {WAIT_LIMIT}")
            if done > max(access, change + PASS_CYCLES):
                self.note(f"{label}: CMD PREADY in cycle w + {done - change}, after the end of the check pass"
                          f" in w + {PASS_CYCLES}, access phase from w + {access - change}")
        elif response.wait_states:
            self.note(f"{label}: CMD took {response.wait_states} wait states with no checked field changed")

        # start or refusal, judged from the STATUS read in cycle a + 2
        value = await self.instance.status()
        state = await self.instance.state()
        if outcome.kind == "accepted":
            if value & status("CFG_ERR") or state["op"] != regs.OP_RECEIVE or state["frame"] != self.model.frame:
                self.note(f"{label}: the model starts the receive, STATUS {regs.status_names(value)},"
                          f" STATE {state}")
            levels = [self.trace.value(cycle, "rf_rx_on") for cycle in range(done, done + 4)]
            if levels != [0, 0, 0, 1]:
                self.note(f"{label}: rf_rx_on {levels} in cycles a to a + 3, expected to rise in a + 3")
            abort = await self.instance.abort()
            if abort.wait_states:
                self.note(f"{label}: abort took {abort.wait_states} wait states with no checked field changed")
            self.model.end_operation()
            value = await self.instance.status()
            if value != status("ABORTED", "OP_END"):
                self.note(f"{label}: STATUS after the abort {regs.status_names(value)}")
        else:
            if value != status("CFG_ERR") or state["op"] != 0 or state["frame"] != self.model.frame:
                self.note(f"{label}: the model refuses ({', '.join(outcome.errors)}), STATUS"
                          f" {regs.status_names(value)}, STATE {state}")
            if self.trace.cycles_where("rf_rx_on", done, done + 4):
                self.note(f"{label}: rf_rx_on rose after a refused start")
            if state["op"]:
                await self.instance.abort()
                self.model.end_operation()
        await self.instance.clear_status()
        self.model.busy = False


async def start(dut) -> Checker:
    tb, instances = await bench(dut)
    instance = instances[0]
    keep_adc_valid(tb, instance, cycles=100_000)
    return Checker(tb, instance)


# cases


@cocotb.test()
async def refused_code_waits(dut):
    checker = await start(dut)

    # lag 1 at L 8
    await checker.configure(SHORT, SHORT_CODE)
    write = await checker.chip(5, -1)
    checker.expect_lag("L 8 chip 5 to -1", 1)
    await checker.command("L 8 chip 5 to -1", write.cycle)

    # lag 60 at L 127
    await checker.configure(LONG, LONG_CODE)
    write = await checker.chip(120, 1)
    checker.expect_lag("L 127 chip 120 to +1", 60)
    await checker.command("L 127 chip 120 to +1", write.cycle)

    # lag 63 at L 127, the last group
    await checker.configure({**EDGE, "SEARCHBACK": 1023}, {0: 1})
    write = await checker.chip(63, -1)
    checker.expect_lag("L 127 chip 63 to -1", 63)
    await checker.command("L 127 chip 63 to -1", write.cycle)
    checker.finish()


@cocotb.test()
async def accepted_code_starts(dut):
    checker = await start(dut)

    await checker.configure(SHORT, {**SHORT_CODE, 5: -1})
    write = await checker.chip(5, 0)
    checker.expect_lag("L 8 chip 5 to 0", None)
    await checker.command("L 8 chip 5 to 0", write.cycle)

    await checker.configure(LONG, {**LONG_CODE, 120: 1})
    write = await checker.chip(120, 0)
    checker.expect_lag("L 127 chip 120 to 0", None)
    await checker.command("L 127 chip 120 to 0", write.cycle)

    await checker.configure({**EDGE, "SEARCHBACK": 1023}, EDGE_CODE)
    write = await checker.chip(63, 0)
    checker.expect_lag("L 127 chip 63 to 0", None)
    await checker.command("L 127 chip 63 to 0", write.cycle)
    checker.finish()


@cocotb.test()
async def command_delay_after_change(dut):
    """CMD set up 1 to 14 cycles after the change, alternately refused and accepted."""
    checker = await start(dut)
    await checker.configure(LONG, LONG_CODE)
    for delay in range(14):
        chip = 1 if delay % 2 == 0 else 0
        write = await checker.chip(120, chip)
        await checker.command(f"chip 120 to {chip:+d}, CMD {delay} cycles later", write.cycle, delay=delay)
        await checker.tb.cycles(SETTLE_CYCLES)
    checker.finish()


@cocotb.test()
async def change_during_pass(dut):
    """A second chip write 2 to 5 cycles after the first; the CMD sees the result of the second code only."""
    checker = await start(dut)
    # (label, fields, code, chip, settled value, first value and its lag, second value and its lag)
    plans = [
        ("L 8 accepted to refused", SHORT, SHORT_CODE, 5, 1, (0, None), (-1, 1)),
        ("L 8 refused to accepted", SHORT, SHORT_CODE, 5, 1, (-1, 1), (0, None)),
        ("L 127 accepted to refused", LONG, LONG_CODE, 120, -1, (0, None), (1, 60)),
        ("L 127 refused to accepted", LONG, LONG_CODE, 120, -1, (1, 60), (0, None)),
        # the second code is the settled one, whose pass had ended before the first write
        ("L 127 back to the settled refused code", LONG, LONG_CODE, 120, 1, (0, None), (1, 60)),
        ("L 127 back to the settled accepted code", LONG, LONG_CODE, 120, 0, (1, 60), (0, None)),
    ]
    for label, fields, chips, index, settled, (first, first_lag), (second, second_lag) in plans:
        for gap in range(2, 6):
            name = f"{label}, second write {gap} cycles after the first"
            await checker.configure(fields, {**chips, index: settled})
            write = await checker.chip(index, first)
            checker.expect_lag(f"{name}, first code", first_lag)
            second_write = await checker.chip(index, second, access=write.cycle + gap if gap > 2 else None)
            if second_write.cycle != write.cycle + gap:
                checker.note(f"{name}: written in cycle w + {second_write.cycle - write.cycle}")
            checker.expect_lag(name, second_lag)
            await checker.command(name, second_write.cycle)
    checker.finish()


@cocotb.test()
async def unchanged_fields_no_wait(dut):
    checker = await start(dut)
    configurations = [
        ("L 127 accepted", LONG, LONG_CODE),
        ("L 127 refused", LONG, {**LONG_CODE, 120: 1}),
        ("L 8 refused", {**SHORT, "FRACTION": 0xA1}, SHORT_CODE),
    ]
    for label, fields, chips in configurations:
        await checker.configure(fields, chips)
        length = regs.field(checker.model.values, "L")
        window = regs.field(checker.model.values, "SEARCHBACK")
        word = checker.model.windows["CODE"][0]
        writes = [
            ("RX_ACC", lambda: checker.field("ACC", 32)),
            ("RX_ACC back", lambda: checker.field("ACC", 64)),
            ("same CODE word", lambda: checker.instance.write(code_address(0), word)),
            ("CODE_CFG preamble only", lambda: checker.field("NPRE", 20)),
            ("FPD_CFG0 noise factor only", lambda: checker.low_byte("FPD_CFG0", 0x30)),
            ("FPD_CFG0 channel window only", lambda: checker.field("WINDOW", 12)),
            ("same FPD_CFG1", lambda: checker.field("SEARCHBACK", window)),
            (f"chip {length}, from L on", lambda: checker.chip(length, -1)),
            ("IRQ_EN", lambda: checker.instance.write("IRQ_EN", 0)),
        ]
        for name, write in writes:
            response = await write()
            await checker.command(f"{label}, {name}", response.cycle, waits_expected=False)

        # a write of an unchecked field in the middle of a pass does not restart it
        await checker.configure(fields, chips)
        change = await checker.chip(0, -1)
        unchecked = await checker.field("ACC", 32)
        await checker.command(f"{label}, RX_ACC two cycles into a pass", change.cycle, after=unchecked.cycle)
    checker.finish()


@cocotb.test()
async def single_field_flips(dut):
    """Peak fraction, searchback window or L alone flips the result, and the CMD that follows at once sees it."""
    checker = await start(dut)
    sequences = [
        (SHORT, SHORT_CODE, [("FRACTION", 0xA1, 1), ("SEARCHBACK", 0, None), ("SEARCHBACK", 1, 1),
                             ("FRACTION", 0xA2, None)]),
        (LONG, LONG_CODE, [("FRACTION", 0x87, 60), ("SEARCHBACK", 472, None), ("SEARCHBACK", 473, 60),
                           ("FRACTION", 0x88, None), ("L", 120, 60), ("L", 127, None)]),
        (EDGE, EDGE_CODE, [("SEARCHBACK", 497, 63), ("SEARCHBACK", 496, None), ("SEARCHBACK", 1023, 63),
                           ("FRACTION", 0x88, None), ("FRACTION", 0x87, 63)]),
    ]
    for fields, chips, steps in sequences:
        await checker.configure(fields, chips)
        for name, value, lag in steps:
            label = f"L {regs.field(checker.model.values, 'L')}, {name} to {value}"
            write = await checker.field(name, value)
            checker.expect_lag(label, lag)
            await checker.command(label, write.cycle)
            await checker.tb.cycles(SETTLE_CYCLES)
    checker.finish()


@cocotb.test()
async def abort_waits_too(dut):
    """An abort right after a change of the peak fraction or the window waits for the pass like any CMD write."""
    checker = await start(dut)
    instance = checker.instance
    for name, value in (("FRACTION", 0xA1), ("SEARCHBACK", 0)):
        await checker.configure(SHORT, SHORT_CODE)
        checker.model.busy = False
        assert checker.model.judge(regs.Command(regs.OP_RECEIVE, regs.WHEN_NOW, False)).kind == "accepted"
        await instance.command(regs.OP_RECEIVE)
        await checker.tb.cycles(20)
        label = f"abort after {name} to {value}"

        # the running receive keeps its active copy, so the change only restarts the check
        write = await checker.field(name, value)
        abort = await instance.abort()
        if abort.cycle != write.cycle + PASS_CYCLES:
            checker.note(f"{label}: PREADY in cycle w + {abort.cycle - write.cycle}, expected w + {PASS_CYCLES}")
        await checker.tb.cycles(4)
        levels = [checker.trace.value(cycle, "rf_rx_on") for cycle in range(abort.cycle, abort.cycle + 3)]
        if levels != [1, 1, 0]:
            checker.note(f"{label}: rf_rx_on {levels} in cycles a to a + 2, expected to fall in a + 2")
        checker.model.end_operation()
        seen = await instance.status()
        if seen != status("ABORTED", "OP_END"):
            checker.note(f"{label}: STATUS {regs.status_names(seen)}")
        await instance.clear_status()
    checker.finish()


@cocotb.test()
async def command_after_reset(dut):
    """The pass also starts in the first cycle out of reset, X + 2, so a CMD completes in X + 13."""
    checker = await start(dut)
    instance, port, tb = checker.instance, checker.instance.port, checker.tb
    command = command_word(regs.OP_RECEIVE)
    # setup phase in the first cycle out of reset, then in the last cycle of reset
    for edges in (2, 1):
        await checker.configure(SHORT, SHORT_CODE)
        release = await reset_pulse(tb, instance)
        for _ in range(edges):
            await RisingEdge(tb.clk)
        port.drive_setup(BY_NAME["CMD"].address, True, command, 0xF, 0)
        await RisingEdge(tb.clk)
        response = await port.finish()
        label = f"CMD set up in cycle X + {edges}"
        if response.cycle != release + 1 + PASS_CYCLES:
            checker.note(f"{label}: PREADY in cycle X + {response.cycle - release}, expected X + {1 + PASS_CYCLES}")
        # the reset values refuse every receive
        value = await instance.status()
        if value != status("CFG_ERR"):
            checker.note(f"{label}: STATUS {regs.status_names(value)} with the reset configuration")
        await instance.clear_status()
    checker.finish()


CODE_CHECK_WAIT_TESTS = [
    "refused_code_waits",
    "accepted_code_starts",
    "command_delay_after_change",
    "change_during_pass",
    "unchanged_fields_no_wait",
    "single_field_flips",
    "abort_waits_too",
    "command_after_reset",
]
EXPECTED_FAILURES: dict[str, str] = {}


@pytest.mark.parametrize(
    "case",
    [pytest.param(case, marks=pytest.mark.xfail(reason=EXPECTED_FAILURES[case], strict=True))
     if case in EXPECTED_FAILURES else case for case in CODE_CHECK_WAIT_TESTS],
)
def test_code_check_wait(case):
    run("test_code_check_wait", testcase=case)
