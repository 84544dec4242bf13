"""Transaction model of itc_top, one class per unit with the unit boundaries of the architecture."""

from __future__ import annotations

from dataclasses import dataclass, field

from . import listen, tx
from .acq import ItcAcq
from .cir import ItcCir
from .fpd import ItcFpd
from .listen import ItcLed, LedConfig
from .receive import ListenPhase, ReceiveChain
from .regs import (
    ID_VALUE,
    OP_ABORT,
    OP_LISTEN,
    OP_RECEIVE,
    OP_TRANSMIT,
    STATUS_BITS,
    STATUS_MASK,
    WHEN_NOW,
    WHEN_SYNC,
    WHEN_TIME,
    status_names,
)
from .regs import status as status_bits
from .rxin import ItcRxin
from .sfd import ItcSfd
from .timebase import TB_STEP, TIME_MASK, UNITS_PER_NS, signed_time, time_add
from .trk import ItcTrk
from .tx import ItcTx, TxConfig

# control and result registers: (offset, writable mask or None for read-only)
CONTROL = {
    "ID": 0x0000,
    "CMD": 0x0004,
    "STATUS": 0x0008,
    "IRQ_EN": 0x000C,
    "STATE": 0x0010,
    "START_TIME_LO": 0x0014,
    "START_TIME_HI": 0x0018,
    "TURN_DELAY": 0x001C,
    "TB_LO": 0x0020,
    "TB_HI": 0x0024,
}

# shadowed configuration with the bits each register keeps
CONFIG_MASKS = {
    0x0100: 0x1F0FFF7F,   # CODE_CFG
    0x0104: 0xFFFFFFFF,   # SFD_PATTERN
    0x0108: 0x0000001F,   # SFD_MATCH
    0x010C: 0x07FF07FF,   # RX_ACC
    0x0110: 0x000003FF,   # RX_PEAK
    0x0114: 0x00FF0FFF,   # ACQ_CFG0
    0x0118: 0x83FF0FFF,   # ACQ_CFG1
    0x011C: 0x3F0FFFFF,   # FPD_CFG0
    0x0120: 0x000003FF,   # FPD_CFG1
    0x0124: 0x0F0F1F01,   # AGC_CFG
    0x0128: 0xFFFFFFFF,   # AGC_POWER
    0x012C: 0xFFFFFFFF,   # NCO_FREQ
    0x0130: 0x00FFFFFF,   # RX_PRE_TIMEOUT
    0x0134: 0x00FFFFFF,   # RX_SFD_TIMEOUT
    0x0138: 0x00FFFFFF,   # RX_FRAME_TIMEOUT
    0x013C: 0x0000FFFF,   # TX_ANT_DELAY
    0x0140: 0xFFFFFF7F,   # STS_CFG
    0x0144: 0x0FFFFFFF,   # PAY_CFG0
    0x0148: 0xFFFFFFFF,   # PAY_CFG1
    0x0150: 0x3F7F7FFF,   # LED_CFG0
    0x0154: 0x801F1FFF,   # LED_CFG1
    0x0158: 0x000003FF,   # LED_CFG2
    0x0160: 0x001F1F1F,   # TRK_CFG0
    0x0164: 0xFFFFFFFF,   # TRK_CFG1
}
CODE_CFG = 0x0100
SFD_PATTERN = 0x0104
TX_ANT_DELAY = 0x013C
LED_CFG0 = 0x0150
LED_CFG1 = 0x0154
LED_CFG2 = 0x0158

RESULTS = {
    "RX_INFO": 0x0200,
    "RX_TS_LO": 0x0204,
    "RX_TS_HI": 0x0208,
    "TX_INFO": 0x0270,
    "TX_TS_LO": 0x0274,
    "TX_TS_HI": 0x0278,
    "LED_INFO": 0x0280,
    "LED_RESULT": 0x0284,
    "LED_START_LO": 0x0288,
    "LED_START_HI": 0x028C,
}
RESULT_RANGE = (0x0200, 0x028C)

CODE_WINDOW = (0x0400, 0x041C)
KEY_WINDOW = (0x0500, 0x052C)
TX_BUF_WINDOW = (0x0800, 0x087C)
RX_BUF_WINDOW = (0x0900, 0x097C)
ADE_WINDOW = (0x1000, 0x1FFC)
CIR0_WINDOW = (0x4000, 0x5FFC)
CIR1_WINDOW = (0x6000, 0x7FFC)

RESULT_OFFSETS = {
    0x0200, 0x0204, 0x0208, 0x020C, 0x0210, *range(0x0214, 0x022C, 4), 0x022C, 0x0230, 0x0234, 0x0238,
    0x023C, 0x0240, 0x0244, 0x0248, 0x0250, 0x0254, 0x0258, 0x025C, 0x0260, 0x0270, 0x0274, 0x0278,
    0x0280, 0x0284, 0x0288, 0x028C, 0x0290, 0x0294,
}


def _in(window: tuple[int, int], address: int) -> bool:
    return window[0] <= address <= window[1]


def is_mapped(address: int) -> bool:
    if address & 3:
        return False
    if address in CONTROL.values() or address in CONFIG_MASKS or address in RESULT_OFFSETS:
        return True
    return any(_in(window, address) for window in (CODE_WINDOW, KEY_WINDOW, TX_BUF_WINDOW, RX_BUF_WINDOW,
                                                   ADE_WINDOW, CIR0_WINDOW, CIR1_WINDOW))


def strobe_merge(old: int, new: int, strobe: int) -> int:
    mask = 0
    for lane in range(4):
        if (strobe >> lane) & 1:
            mask |= 0xFF << (8 * lane)
    return (old & ~mask) | (new & mask)


@dataclass
class ResultGroup:
    frame: int = 0
    valid: bool = False
    words: dict[int, int] = field(default_factory=dict)


class ItcCtl:
    """Register file, shadowed configuration, status and result groups."""

    def __init__(self):
        self.reset()

    def reset(self) -> None:
        self.staging = {address: 0 for address in CONFIG_MASKS}
        self.code_staging = [0] * 8
        self.active = dict(self.staging)
        self.code_active = list(self.code_staging)
        self.status = 0
        self.irq_enable = 0
        self.start_time = 0
        self.start_copy = 0
        self.turn_delay = 0
        self.operation = 0
        self.waiting = False
        self.frame = 0
        self.tx_buffer = [0] * 32
        self.tx_group = ResultGroup()
        self.led_group = ResultGroup()
        self.captured_high: dict[int, int] = {}

    @property
    def irq(self) -> bool:
        return bool(self.status & self.irq_enable)

    def set_status(self, *names: str) -> None:
        self.status |= status_bits(*names)

    # configuration images

    def load_active(self) -> None:
        self.active = dict(self.staging)
        self.code_active = list(self.code_staging)

    def led_config(self, active: bool = True) -> LedConfig:
        source = self.active if active else self.staging
        return LedConfig.from_registers(source[LED_CFG0], source[LED_CFG1], source[LED_CFG2])

    def tx_config(self, active: bool = True) -> TxConfig:
        source = self.active if active else self.staging
        code = self.code_active if active else self.code_staging
        return TxConfig.from_registers(source[CODE_CFG], source[SFD_PATTERN], code, source[TX_ANT_DELAY])

    # APB

    def write(self, address: int, value: int, strobe: int = 0xF) -> bool:
        """Returns PSLVERR. Commands are left to the top."""
        if not is_mapped(address):
            return True
        value &= 0xFFFFFFFF
        if address == CONTROL["STATUS"]:
            clear = strobe_merge(0, value, strobe) & STATUS_MASK
            self.status &= ~clear
        elif address == CONTROL["IRQ_EN"]:
            self.irq_enable = strobe_merge(self.irq_enable, value, strobe) & STATUS_MASK
        elif address == CONTROL["START_TIME_LO"]:
            self.start_time = (self.start_time & ~0xFFFFFFFF) | strobe_merge(self.start_time & 0xFFFFFFFF,
                                                                             value, strobe)
        elif address == CONTROL["START_TIME_HI"]:
            high = strobe_merge(self.start_time >> 32, value, strobe) & 0xFF
            self.start_time = (self.start_time & 0xFFFFFFFF) | high << 32
        elif address == CONTROL["TURN_DELAY"]:
            self.turn_delay = strobe_merge(self.turn_delay, value, strobe)
        elif address in CONFIG_MASKS:
            self.staging[address] = strobe_merge(self.staging[address], value, strobe) & CONFIG_MASKS[address]
        elif _in(CODE_WINDOW, address):
            index = (address - CODE_WINDOW[0]) // 4
            self.code_staging[index] = strobe_merge(self.code_staging[index], value, strobe)
        elif _in(TX_BUF_WINDOW, address):
            index = (address - TX_BUF_WINDOW[0]) // 4
            self.tx_buffer[index] = strobe_merge(self.tx_buffer[index], value, strobe)
        return False

    def read_register(self, address: int, tb_now: int = 0) -> tuple[int, bool]:
        if not is_mapped(address):
            return 0, True
        if address == CONTROL["ID"]:
            return ID_VALUE, False
        if address == CONTROL["STATUS"]:
            return self.status, False
        if address == CONTROL["IRQ_EN"]:
            return self.irq_enable, False
        if address == CONTROL["STATE"]:
            return self.operation | int(self.waiting) << 3 | (self.frame & 0xFFFF) << 16, False
        if address == CONTROL["START_TIME_LO"]:
            return self.start_time & 0xFFFFFFFF, False
        if address == CONTROL["START_TIME_HI"]:
            return self.start_time >> 32, False
        if address == CONTROL["TURN_DELAY"]:
            return self.turn_delay, False
        if address in CONFIG_MASKS:
            return self.staging[address], False
        if _in(CODE_WINDOW, address):
            return self.code_staging[(address - CODE_WINDOW[0]) // 4], False
        if _in(TX_BUF_WINDOW, address):
            return self.tx_buffer[(address - TX_BUF_WINDOW[0]) // 4], False
        for group in (self.tx_group, self.led_group):
            if address in group.words:
                return group.words[address], False
        return 0, False

    # result groups

    def commit_tx(self, frame_number: int, timestamp: int) -> None:
        self.tx_group = ResultGroup(frame_number, True, {
            RESULTS["TX_INFO"]: (frame_number & 0xFFFF) | 1 << 16,
            RESULTS["TX_TS_LO"]: timestamp & 0xFFFFFFFF,
            RESULTS["TX_TS_HI"]: (timestamp >> 32) & 0xFF,
        })

    def commit_led(self, frame_number: int, result: listen.LedResult) -> None:
        self.led_group = ResultGroup(frame_number, True, {
            RESULTS["LED_INFO"]: (frame_number & 0xFFFF) | 1 << 16,
            RESULTS["LED_RESULT"]: (result.found_index | result.max_index << 16 | result.max_value << 26),
            RESULTS["LED_START_LO"]: result.sweep_start & 0xFFFFFFFF,
            RESULTS["LED_START_HI"]: (result.sweep_start >> 32) & 0xFF,
        })


class _UnbuiltUnit:
    """A unit of the architecture whose RTL is not built yet; it holds its place at the boundary."""

    name = ""

    def reset(self) -> None:
        pass

    def process(self, *args, **kwargs):
        raise NotImplementedError(f"{self.name} is not part of the design yet")


class ItcSts(_UnbuiltUnit):
    name = "itc_sts"


class ItcDem(_UnbuiltUnit):
    name = "itc_dem"


@dataclass
class ListenOutcome:
    accepted: bool
    config: LedConfig
    timing: listen.StartTiming | None = None
    result: listen.LedResult | None = None
    status: int = 0

    def masks(self) -> dict:
        return listen.expected_masks(self.config, self.timing.start_time, self.timing.start_lane)


@dataclass
class TransmitOutcome:
    accepted: bool
    config: TxConfig
    late: bool = False
    frame: tx.TxFrame | None = None
    decision: tx.FireDecision | None = None
    status: int = 0


class ItcTop:
    """itc_top as transactions: register accesses, commands and stimulus in, ports and registers out.

    Time enters as the tb_time of the cycles the control section names, so one
    model serves any latency between an APB access and the unit command. The
    receive units run as one chain over a receive (ReceiveChain).
    """

    def __init__(self):
        self.ctl = ItcCtl()
        self.receive = ReceiveChain()
        self.rxin = self.receive.rxin
        self.trk = self.receive.trk
        self.acq = self.receive.acq
        self.cir = self.receive.cir
        self.fpd = self.receive.fpd
        self.sfd = self.receive.sfd
        self.sts = ItcSts()
        self.dem = ItcDem()
        self.tx = ItcTx()
        self.led = ItcLed()
        self.units = [self.ctl, self.receive, self.sts, self.dem, self.tx, self.led]

    def reset(self) -> None:
        for unit in self.units:
            unit.reset()

    # register port

    def write(self, address: int, value: int, strobe: int = 0xF) -> bool:
        return self.ctl.write(address, value, strobe)

    def read(self, address: int) -> tuple[int, bool]:
        if _in(ADE_WINDOW, address) and not address & 3:
            data, error = self.led.read((address - ADE_WINDOW[0]) // 4)
            return data, error
        return self.ctl.read_register(address)

    def write_listen_config(self, cfg: LedConfig) -> None:
        self.write(LED_CFG0, cfg.cfg0())
        self.write(LED_CFG1, cfg.cfg1())
        self.write(LED_CFG2, cfg.cfg2())

    def write_tx_config(self, cfg: TxConfig) -> None:
        self.write(CODE_CFG, cfg.code_cfg())
        self.write(SFD_PATTERN, cfg.sfd_pattern())
        self.write(TX_ANT_DELAY, cfg.ant_delay)
        for index, word in enumerate(cfg.code_words()):
            self.write(CODE_WINDOW[0] + 4 * index, word)

    # operations

    def _judge(self, errors: list[str]) -> bool:
        """A start command: refused with BUSY or CFG_ERR, or accepted with a new frame number."""
        if self.ctl.operation:
            self.ctl.set_status("BUSY")
            return False
        if errors:
            self.ctl.set_status("CFG_ERR")
            return False
        self.ctl.load_active()
        self.ctl.start_copy = self.ctl.start_time
        self.ctl.frame = (self.ctl.frame + 1) & 0xFFFF
        return True

    def _end(self, *names: str) -> None:
        self.ctl.set_status("OP_END", *names)
        self.ctl.operation = 0
        self.ctl.waiting = False

    def abort(self, fired: bool = True) -> None:
        """CMD abort: ends a running or waiting operation, no effect while idle.

        fired tells whether a listen sweep had fired, because one still waiting for its
        start time leaves the ADE memory as it was.
        """
        if not self.ctl.operation:
            return
        if self.ctl.operation == OP_LISTEN:
            self.led.abort(fired)
        self._end("ABORTED")

    def tb_jump(self, fired: bool = True) -> None:
        """A timebase step without tb_sync: TB_JUMP, the end of every operation and the hand-off dropped.

        fired tells, for a listen, whether its sweep had fired, as for abort.
        """
        self.ctl.set_status("TB_JUMP")
        self.led.step()
        if not self.ctl.operation:
            return
        if self.ctl.operation == OP_LISTEN:
            self.led.abort(fired)
        self._end("TB_JUMP")

    def tb_sync(self, load: bool) -> None:
        """A tb_sync pulse: TS_INVALID while an operation runs, and a load is a step that drops the hand-off."""
        if self.ctl.operation and not self.ctl.waiting:
            self.ctl.set_status("TS_INVALID")
        if load:
            self.led.step()

    def listen_phase(self) -> ListenPhase:
        """led_acq_phase as a receive start takes it."""
        if not self.led.phase_valid:
            return ListenPhase(valid=False, phase_time=0, period_ns=0)
        phase_time, period_ns = self.led.phase
        return ListenPhase(valid=True, phase_time=phase_time, period_ns=period_ns)

    def start_listen(self) -> bool:
        if not self._judge(listen.config_errors(self.ctl.led_config(active=False))):
            return False
        self.ctl.operation = OP_LISTEN
        self.led.start()
        return True

    def finish_listen(self, bits, start: listen.StartTiming) -> ListenOutcome:
        cfg = self.ctl.led_config()
        result = self.led.sweep(cfg, start, bits)
        self.ctl.commit_led(self.ctl.frame, result)
        self._end("LISTEN_DONE")
        return ListenOutcome(True, cfg, start, result, self.ctl.status)

    def listen(self, bits, start: listen.StartTiming | None = None) -> ListenOutcome:
        """A complete listen operation; start is the sweep start that the command gives."""
        if not self.start_listen():
            return ListenOutcome(False, self.ctl.led_config(active=False), status=self.ctl.status)
        return self.finish_listen(bits, start or listen.StartTiming(0, 0, 0))

    def start_transmit(self) -> bool:
        if not self._judge(tx.config_errors(self.ctl.tx_config(active=False))):
            return False
        self.ctl.operation = OP_TRANSMIT
        return True

    def plan_transmit(self, when: int, tb_at_cycle) -> TransmitOutcome:
        """The transmitter's decision and frame without committing; tb_at_cycle(c) is tb_time c cycles after c_s."""
        cfg = self.ctl.tx_config()
        if when == WHEN_TIME:
            chip0 = tx.chip0_time(self.ctl.start_copy, cfg)
        else:
            chip0 = tx.immediate_chip0(tb_at_cycle(0))
        decision = tx.decide(chip0, tb_at_cycle)
        if decision.late:
            return TransmitOutcome(True, cfg, True, None, decision)
        frame = self.tx.frame_at(cfg, chip0, tb_at_cycle(decision.cycle))
        return TransmitOutcome(True, cfg, False, frame, decision)

    def finish_transmit(self, when: int, tb_at_cycle) -> TransmitOutcome:
        outcome = self.plan_transmit(when, tb_at_cycle)
        if outcome.late:
            self._end("TX_LATE")
        else:
            self.tx.send(outcome.frame)
            self.ctl.commit_tx(self.ctl.frame, outcome.frame.timestamp)
            self._end("TX_DONE")
        outcome.status = self.ctl.status
        return outcome

    def transmit(self, when: int, tb_at_cycle) -> TransmitOutcome:
        if not self.start_transmit():
            return TransmitOutcome(False, self.ctl.tx_config(active=False), status=self.ctl.status)
        return self.finish_transmit(when, tb_at_cycle)


__all__ = [
    "ItcAcq",
    "ItcCir",
    "ItcCtl",
    "ItcDem",
    "ItcFpd",
    "ItcLed",
    "ItcRxin",
    "ItcSfd",
    "ItcSts",
    "ItcTop",
    "ItcTrk",
    "ItcTx",
    "ListenOutcome",
    "TransmitOutcome",
    "STATUS_BITS",
    "TB_STEP",
    "TIME_MASK",
    "UNITS_PER_NS",
    "signed_time",
    "status_bits",
    "status_names",
    "time_add",
]
