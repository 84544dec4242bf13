from __future__ import annotations

import os
from dataclasses import dataclass, field

import cocotb
import numpy as np
import pytest
from cocotb.triggers import FallingEdge, RisingEdge, Timer
from cocotb.utils import get_sim_time
from cocotbext.apb.constants import ApbProt

from itc_env import (REGISTERS, STATUS_BITS, Testbench, drive_write_setup, release_write, run, status_mask, time_add,
                     time_difference)
from itc_env.harness import CLOCK_PERIOD_PS
from model import channel, de_gen, dem, listen, sts, tx
from model.receive import ListenPhase, ReceiveChain, RxConfig, port_stream_from_reception
from model.timebase import TB_STEP, TIME_MASK, UNITS_PER_NS

BOOT_TIME = 0x00_3456_7800
CODE_8 = (1, 0, 0, 1, -1, 0, 0, 1)
CODE_16 = (-1, 1, 0, 1, -1, 1, -1, -1, 1, 1, -1, -1, -1, -1, 0, -1)
PATTERN = (1, -1, 1, 1, -1, -1, 1, -1)
TRACKING = {"dll_prop_shift": 2, "dll_rate_shift": 0, "carrier_shift": 4}
KEY = 0x2B7E_1516_28AE_D2A6_ABF7_1588_09CF_4F3C
STS_SETTINGS = dict(tolerance=2, pn_floor=0x0800)
SEQUENCE_BLOCKS = 2
PAYLOAD_SYMBOL_NS = 256
PAYLOAD_GAP_NS = 1232
CHANNEL_WINDOW = 8

SETTLE_CYCLES = 8
PLAYER_LEAD_CYCLES = 64
FIRST_COMMAND_ROW = 8
START_CYCLES = 3
# slots, strobes and the front-end enables are quiet from the second cycle after the abort is judged
QUIET_CYCLES = 2
RESTART_DELAY_MAX = 64
TURN_DELAY_CYCLES = 64
# a receive ends at most this long after the last pulse of its frame
END_BOUND_CYCLES = 1000
TAIL_CYCLES = 1200
STATE_READ_DELAY = 12
STATE_MARGIN = 3

IRQ_ALL = status_mask(*STATUS_BITS)
RF_RX_ON, RF_TX_ON, RF_LISTEN_ON = 1, 2, 4
CMD = REGISTERS["CMD"].address
OP_RECEIVE, OP_TRANSMIT, OP_LISTEN, OP_ABORT = 1, 2, 3, 4
KEY_WINDOW = 0x0500
RX_COUNTER = KEY_WINDOW + 0x20
RX_BUF = 0x0900
CIR0, CIR1 = 0x4000, 0x6000
RESULT_ADDRESSES = (0x0200, 0x0204, 0x0208, 0x020C, 0x0210, *range(0x0214, 0x022C, 4), 0x022C, 0x0230, 0x0234,
                    0x0238, 0x023C, 0x0240, 0x0244, 0x0248, 0x0290, 0x0294, 0x0250, 0x0254, 0x0258, 0x025C, 0x0260,
                    0x0270, 0x0274, 0x0278, 0x0280, 0x0284, 0x0288, 0x028C)
TX_INFO, TX_TS_LO, TX_TS_HI = 0x0270, 0x0274, 0x0278
LISTEN = listen.LedConfig(100, 5, 30, 1, de_delay_ns=5, dump_ns=2, reset_ns=2, sb_window=4, handoff=True)
# one sweep position per 4 ns of the 64 ns symbol of L = 8, so the found phase repeats with the symbols
HANDOFF = listen.LedConfig(64, 4, 30, 1, de_delay_ns=5, dump_ns=2, reset_ns=2, sb_window=0, handoff=True)
HANDOFF_WINDOW_NS = 8
LED_INFO, LED_RESULT, LED_START_LO, LED_START_HI = 0x0280, 0x0284, 0x0288, 0x028C

RECEIVE_PHASES = ("gain_settle", "acquisition", "accumulation", "first_path", "sfd_wait", "sequence", "payload")
KINDS = {
    "receive_receive": RECEIVE_PHASES,
    "receive_transmit_turnaround": RECEIVE_PHASES[:5],
    "listen_handoff_receive": RECEIVE_PHASES[:5],
    "listen_receive": ("listen_sweep",),
    "transmit_receive": ("transmit_chips",),
}
OPERATIONS = {"receive_receive": 2, "receive_transmit_turnaround": 3, "listen_handoff_receive": 3, "listen_receive": 2,
              "transmit_receive": 2}
STATE_PHASE = {"search": 1, "seed": 2, "accumulate": 3, "first_path": 4, "sfd": 5, "groups": 7}


def words_of(value: int) -> list[int]:
    return [(value >> (32 * index)) & 0xFFFFFFFF for index in range(4)]


# planning

@dataclass
class ReceiveExpect:
    """One receive of the model as itc_top must show it."""

    start: int
    end: int | None
    events: set
    groups: dict
    cir0: tuple | None = None
    cir1: tuple | None = None
    rx_buf: bytes | None = None
    gain: list = field(default_factory=list)
    end_exact: bool = True
    latest_end: int | None = None
    phases: dict = field(default_factory=dict)
    boundaries: list = field(default_factory=list)


@dataclass
class Plan:
    """One sequence on one instance: stimulus, exact command cycles and what the model gives."""

    kind: str
    phase: str
    cfg: RxConfig
    sts_cfg: sts.StsConfig
    pay: tx.PayConfig
    counters: list
    listen_cfg: listen.LedConfig = LISTEN
    handed: ListenPhase | None = None
    player_time: int = 0
    rows: int = 0
    i: np.ndarray | None = None
    q: np.ndarray | None = None
    valid: np.ndarray | None = None
    de_bits: np.ndarray | None = None
    commands: list = field(default_factory=list)
    counter_write: int | None = None
    abort: int | None = None
    delay: int = 0
    receives: list = field(default_factory=list)
    status: set = field(default_factory=set)
    groups: dict = field(default_factory=dict)
    frames: int = 0
    pulses: list = field(default_factory=list)
    strobes: dict = field(default_factory=dict)
    edges: dict = field(default_factory=dict)
    state_phase: int | None = None
    status_at_abort: set = field(default_factory=set)
    wait_row: int = 0
    ports: object = None

    def time_of(self, row: int) -> int:
        return (self.player_time + TB_STEP * row) & TIME_MASK

    def row_of(self, time: int) -> int:
        return time_difference(time, self.player_time) // TB_STEP

    def describe(self) -> str:
        commands = ", ".join(f"{name} at row {row}" for row, name in self.commands)
        return (f"{self.kind}, player start 0x{self.player_time:010x}, abort in {self.phase} judged in row "
                f"{self.abort}, next start {self.delay} cycles after the earliest; commands {commands}")


def receive_config(rng, phase: str) -> tuple[RxConfig, sts.StsConfig, tx.PayConfig]:
    code = CODE_16 if phase == "sequence" else CODE_8
    peak = int(rng.integers(4, 8 * len(code) - 4))
    changes = dict(code=code, preamble=int(rng.integers(36, 56)), pattern=PATTERN, match_min=len(PATTERN),
                   acc_symbols=int(rng.choice([8, 12, 16])), lock_symbols=4, peak_tap=peak, noise_mult=0x30,
                   peak_frac=0x80, noise_log2=4, sb_window=8, chan_window=CHANNEL_WINDOW, agc_enable=False,
                   gain_init=12, window_log2=6, dc_shift=0, nco_freq=0)
    if phase == "gain_settle" and rng.random() < 0.5:
        changes.update(agc_enable=True, gain_init=28, window_log2=5, power_high=0xFFFF, power_low=0xFFF0)
    if phase in ("sequence", "payload") or rng.random() < 0.5:
        changes.update(TRACKING)
    sts_cfg = sts.StsConfig(SEQUENCE_BLOCKS if phase == "sequence" else 0, **STS_SETTINGS)
    pay = tx.PayConfig()
    if phase == "payload":
        pay = tx.PayConfig(sym_ns=PAYLOAD_SYMBOL_NS, burst=1, bytes=int(rng.integers(0, 3)), burst_code=0,
                           gap_ns=PAYLOAD_GAP_NS)
    return RxConfig(**changes), sts_cfg, pay


def link_of(rng, cfg: RxConfig) -> channel.Channel:
    chips = sum(abs(chip) for chip in cfg.code)
    snr = 30.0 - 10.0 * np.log10(cfg.acc_symbols * chips) + float(rng.uniform(0.0, 6.0))
    return channel.Channel(delay=float(rng.uniform(900.0, 1100.0)), antenna_delays=(0.0,), antenna_phases=(0.0,),
                           clock_offset_ppm=float(rng.uniform(-12.0, 12.0)), snr_db=snr, snr_mode="peak",
                           adc_gain=9.0, seed=int(rng.integers(1 << 30)))


def transmit_config(plan: Plan, counter: int, payload: bytes = b"") -> tx.TxConfig:
    cfg = plan.cfg
    return tx.TxConfig(code=cfg.code, preamble_symbols=cfg.preamble, pattern=cfg.pattern, ant_delay=0,
                       sts=plan.sts_cfg, key=KEY, counter=counter, pay=plan.pay, payload=payload)


def air_pulses(plan: Plan, counter: int, first_chip: int, rng) -> tuple[np.ndarray, np.ndarray]:
    """Pulses of one frame whose chip 0 leaves at first_chip, in transmitter time."""
    payload = bytes(rng.integers(0, 256, plan.pay.bytes, dtype=np.uint8).tolist())
    frame = tx.ItcTx().frame_at(transmit_config(plan, counter, payload), first_chip, first_chip)
    times, values = frame.pulses()
    return times.astype(np.int64), values.astype(float)


def symbol_units(cfg: RxConfig) -> int:
    return 64 * cfg.period


def lay_out(plan: Plan, link, frames, tail_row: int) -> None:
    """ADC stream of the frames (times, values) from the player start to tail_row."""
    times = np.concatenate([item[0] for item in frames]) if frames else np.zeros(0, dtype=np.int64)
    values = np.concatenate([item[1] for item in frames]) if frames else np.zeros(0)
    order = np.argsort(times, kind="stable")
    plan.rows = tail_row
    reception = link.generate(values[order], times[order], plan.player_time, tail_row)
    plan.i, plan.q, plan.valid = reception.i[0], reception.q[0], reception.valid
    plan.ports = port_stream_from_reception(reception, 0)


def receive_outcome(plan: Plan, start: int, number: int, counter: int, abort: int | None = None,
                    handed: ListenPhase | None = None) -> ReceiveExpect:
    """A fresh receive of the model from start, with its sequence and payload groups and the end rule."""
    cfg = plan.cfg
    outcome = ReceiveChain().run(cfg, plan.ports, start, frame=number, settle_cycles=SETTLE_CYCLES,
                                 abort_cycle=abort, listen=handed, sts_blocks=plan.sts_cfg.blocks, key=KEY,
                                 counter=counter)
    units = outcome.units
    expect = ReceiveExpect(start, outcome.end, set(outcome.events), dict(outcome.group or {}))
    if outcome.committed:
        expect.cir0 = (outcome.cir_i, outcome.cir_q)
        commit = outcome.end
        expect.events.discard("OP_END")
        pending = []
        if plan.sts_cfg.blocks:
            sequence = sts.receive_sequence(cfg, plan.sts_cfg, units, KEY, counter)
            result = None if sequence is None else sequence.result_cycle
            pending.append(("sequence", result, result, sequence))
        if plan.pay.enabled:
            payload = dem.receive_payload(cfg, plan.pay, units, start=start)
            result = None if payload is None else payload.result_cycle
            last_half = None if payload is None else payload.last_half_cycle
            pending.append(("payload", last_half, result, payload))
        natural = commit
        for _, first, last, _ in pending:
            natural = None if natural is None or last is None else max(natural, last)
        end = natural if abort is None or (natural is not None and natural <= abort) else abort
        if end is None:
            expect.end = None
            return expect
        if end == abort and (natural is None or abort < natural):
            expect.events.add("ABORTED")
        for name, first, last, result in pending:
            # an aborted payload must stop before its last half, because only a bound is given for its result
            closing = None if first is None else first if name == "payload" else first - 1
            expect.phases[name] = (commit + 1, closing)
            if last is None or last > end:
                if name == "payload" and first is not None and first < end <= last:
                    raise ValueError("an abort between the last payload half and its result is not planned")
                continue
            if name == "sequence":
                expect.groups.update(result.group(number))
                expect.events.update(result.events)
                expect.cir1 = (result.bank_i, result.bank_q)
            else:
                expect.groups.update(result.group(number))
                expect.events.update(result.events)
                expect.rx_buf = result.data
                expect.end_exact = False
                expect.latest_end = last
        expect.end = end
        expect.events.add("OP_END")
        expect.boundaries.append((commit + 1, "groups"))
    end = expect.end if expect.end is not None else plan.rows
    expect.gain = [(event.cycle, event.code) for event in units["rxin"].gain_events if event.cycle <= end]
    phases_of(plan, expect, outcome)
    return expect


def phases_of(plan: Plan, expect: ReceiveExpect, outcome) -> None:
    """Cycle windows of the receive phases, from the model's pipeline events."""
    units = outcome.units
    start = expect.start
    gains = [event.cycle for event in units["rxin"].gain_events]
    if gains:
        expect.phases["gain_settle"] = (gains[0], gains[0] + SETTLE_CYCLES + 3)
    detection = units.get("detection")
    accumulation = units.get("accumulation")
    fpd = units.get("fpd")
    sfd = units.get("sfd")
    search_from = start + SETTLE_CYCLES + 4
    boundaries = [(start, "search")]
    if detection is None:
        expect.phases["acquisition"] = (search_from, search_from + 2000)
        expect.boundaries = boundaries + expect.boundaries
        return
    boundaries.append((detection.cycle + 1, "seed"))
    counts = [cycle for cycle, count in (accumulation.count_events if accumulation else []) if count]
    first_count = counts[0] if counts else None
    expect.phases["acquisition"] = (search_from, (first_count if first_count is not None else detection.cycle + 1)
                                    - 1)
    if first_count is not None:
        boundaries.append((first_count + 1, "accumulate"))
        if accumulation.done_cycle is not None:
            expect.phases["accumulation"] = (first_count, accumulation.done_cycle - 1)
            boundaries.append((accumulation.done_cycle + 1, "first_path"))
            if fpd is not None and fpd.cycle is not None:
                expect.phases["first_path"] = (accumulation.done_cycle, fpd.cycle - 1)
                boundaries.append((fpd.cycle + 1, "sfd"))
                if sfd is not None and sfd.cycle is not None and "RX_TS" in outcome.events:
                    expect.phases["sfd_wait"] = (fpd.cycle, sfd.cycle - 1)
    if accumulation is not None and getattr(accumulation, "restarts", None):
        boundaries = []
    expect.boundaries = boundaries + expect.boundaries


def state_phase(expect: ReceiveExpect, abort: int) -> int | None:
    """STATE[7:4] after an abort judged in cycle abort, or None near a step of the phase."""
    if not expect.boundaries:
        return None
    value = None
    for cycle, name in sorted(expect.boundaries):
        if abs(cycle - abort) <= STATE_MARGIN:
            return None
        if cycle <= abort:
            value = STATE_PHASE[name]
    return value


def pick_abort(rng, window: tuple[int, int]) -> int:
    first, last = window
    draw = rng.random()
    if draw < 0.15:
        return first
    if draw < 0.3:
        return last
    return int(rng.integers(first, last + 1))


def pick_delay(rng) -> int:
    return 0 if rng.random() < 0.3 else int(rng.integers(1, RESTART_DELAY_MAX + 1))


def usable(window) -> bool:
    return window is not None and window[1] is not None and window[1] >= window[0]


def choose_phase(expect: ReceiveExpect, wanted: str, allowed) -> str:
    if usable(expect.phases.get(wanted)):
        return wanted
    for name in allowed:
        if usable(expect.phases.get(name)):
            return name
    raise ValueError(f"no phase of {list(allowed)} in the modelled receive")


def transmit_frame(plan: Plan, access: int):
    """The model transmit of an immediate start whose CMD access is in row access."""
    config = transmit_config(plan, plan.counters[0])
    chip0 = tx.immediate_chip0(plan.time_of(access + START_CYCLES))
    decision = tx.decide(chip0, lambda cycle: plan.time_of(access + 2 + cycle))
    frame = tx.ItcTx().frame_at(config, chip0, plan.time_of(access + 2 + decision.cycle))
    cycles = tx.ItcTx.output_cycles(decision, config)
    return frame, {name: access + 2 + cycle for name, cycle in cycles.items()}


def plan_receive_first(plan: Plan, rng, link) -> None:
    """Receive 1 aborted in plan.phase, then receive 2 or a transmit with its turnaround receive.

    The noise and frame 1 do not depend on frame 2, so receive 1 is modelled with frame 1 alone to place the
    abort, and frame 2 then follows the start of the next receive on the same stream.
    """
    cfg = plan.cfg
    symbol = symbol_units(cfg)
    access1 = FIRST_COMMAND_ROW
    commands = []
    if plan.kind == "listen_handoff_receive":
        commands = [(access1, "LISTEN")]
        access1 = plan_handoff(plan, rng, access1)
    start1 = access1 + START_CYCLES
    first1 = aligned(plan, link, plan.player_time + TB_STEP * start1 + int(rng.uniform(0.3, 2.5) * symbol), rng)
    frame1 = air_pulses(plan, plan.counters[0], first1, rng)
    frame1_end = int(frame1[0][-1])
    end_bound = (frame1_end - plan.player_time) // TB_STEP + END_BOUND_CYCLES
    frame_rows = (int(frame1[0][-1]) - first1) // TB_STEP
    turn_rows = 2 * frame_rows + TURN_DELAY_CYCLES + 40 if plan.kind == "receive_transmit_turnaround" else 0
    rows = end_bound + RESTART_DELAY_MAX + turn_rows + 3 * symbol // TB_STEP + frame_rows + TAIL_CYCLES \
        + END_BOUND_CYCLES
    lay_out(plan, link, [frame1], rows)

    natural = receive_outcome(plan, start1, plan.frames + 1, plan.counters[0], handed=plan.handed)
    if natural.end is None or natural.end > end_bound:
        raise ValueError(f"receive 1 ends at {natural.end}, beyond the planned bound {end_bound}")
    # with a sequence, the counter of receive 2 is written while receive 1 runs, so the abort comes later
    allowed = ("sfd_wait", "first_path", "accumulation") if plan.sts_cfg.blocks else KINDS[plan.kind]
    plan.phase = choose_phase(natural, plan.phase, allowed)
    abort = pick_abort(rng, natural.phases[plan.phase])
    plan.abort = abort
    plan.state_phase = state_phase(natural, abort)
    plan.delay = pick_delay(rng)
    access2 = abort + 1 + plan.delay
    plan.commands = commands + [(access1, "RECEIVE"), (abort - 1, "ABORT")]
    if plan.sts_cfg.blocks:
        plan.counter_write = plan.counters[1]

    if plan.kind != "receive_transmit_turnaround":
        start2 = access2 + START_CYCLES
    else:
        frame, cycles = transmit_frame(plan, access2)
        start2 = plan.row_of(time_add(frame.marker_time, TURN_DELAY_CYCLES * TB_STEP)) + 1
    first2 = max(plan.player_time + TB_STEP * start2 + int(rng.uniform(-1.0, 2.5) * symbol), frame1_end + symbol)
    first2 = aligned(plan, link, first2, rng)
    frame2 = air_pulses(plan, plan.counters[1], first2, rng)
    if (int(frame2[0][-1]) - plan.player_time) // TB_STEP + TAIL_CYCLES > rows:
        raise ValueError("frame 2 does not fit the stimulus")
    lay_out(plan, link, [frame1, frame2], rows)

    first = receive_outcome(plan, start1, plan.frames + 1, plan.counters[0], abort=abort, handed=plan.handed)
    if "ABORTED" not in first.events or first.end != abort:
        raise ValueError(f"receive 1 does not end by the abort on the whole stimulus {sorted(first.events)}")
    plan.receives.append(first)
    plan.status |= first.events
    plan.status_at_abort = set(plan.status)
    plan.groups.update(first.groups)
    if plan.kind != "receive_transmit_turnaround":
        plan.commands.append((access2, "RECEIVE"))
        second = receive_outcome(plan, start2, plan.frames + 2, plan.counters[1], handed=plan.handed)
        finish_receive(plan, second, plan.frames + 2, plan.counters[1], plan.handed)
        plan.frames += 2
        return

    plan.commands.append((access2, "TRANSMIT_TURN"))
    plan.pulses = list(zip(*[array.tolist() for array in frame.pulses()]))
    plan.edges[RF_TX_ON] = ([plan.time_of(cycles["rf_on"])], [plan.time_of(cycles["rf_off"])])
    plan.status |= {"TX_DONE", "OP_END"}
    number = plan.frames + 2
    plan.groups.update({TX_INFO: number | 1 << 16, TX_TS_LO: frame.timestamp & 0xFFFFFFFF,
                        TX_TS_HI: frame.timestamp >> 32 & 0xFF})
    third = receive_outcome(plan, start2, number + 1, plan.counters[1])
    finish_receive(plan, third, number + 1, plan.counters[1])
    plan.frames += 3


def plan_handoff(plan: Plan, rng, access: int) -> int:
    """A complete listen with hand-off from the CMD access in row access; returns the row for the next CMD."""
    cfg = plan.listen_cfg
    timing = listen.immediate_start(plan.time_of(access + 2))
    found = int(rng.integers(0, cfg.positions))
    plan.de_bits = np.array([int(listen.position_of_pair(pair, cfg.positions, cfg.pg) == found)
                             for pair in range(cfg.pairs)])
    result = listen.ItcLed().sweep(cfg, timing, plan.de_bits)
    plan.handed = ListenPhase(True, result.phase_time, cfg.ts_ns)
    start_row = plan.row_of(timing.start_time)
    _, last = listen.listen_on_cycles(cfg, timing.start_lane)
    plan.strobes = listen.expected_masks(cfg, timing.start_time, timing.start_lane)
    plan.edges[RF_LISTEN_ON] = ([plan.time_of(start_row)], [plan.time_of(start_row + last + 1)])
    plan.status |= {"LISTEN_DONE", "OP_END"}
    number = plan.frames + 1
    plan.groups.update({LED_INFO: number | 1 << 16,
                        LED_RESULT: result.found_index | result.max_index << 16 | result.max_value << 26,
                        LED_START_LO: result.sweep_start & 0xFFFFFFFF, LED_START_HI: result.sweep_start >> 32 & 0xFF})
    plan.frames += 1
    return start_row + last + listen.ItcLed.result_cycle_bound(cfg, result.max_index) + 16


def aligned(plan: Plan, link, first_chip: int, rng) -> int:
    """With a handed phase, chip 0 moved later so that the first path arrives just after the phase."""
    if plan.handed is None:
        return first_chip
    period = UNITS_PER_NS * plan.handed.period_ns
    offset = int(rng.integers(-HANDOFF_WINDOW_NS * UNITS_PER_NS // 2, HANDOFF_WINDOW_NS * UNITS_PER_NS // 2))
    arrival = first_chip + int(link.delay)
    return first_chip + (plan.handed.phase_time + offset - arrival) % period


def finish_receive(plan: Plan, expect: ReceiveExpect, number: int, counter: int, handed=None) -> None:
    """The last receive of a sequence, closed by an abort at the end of the stimulus if it has no end there."""
    if expect.end is None or expect.end > plan.rows - 20:
        cleanup = plan.rows - 20
        expect = receive_outcome(plan, expect.start, number, counter, abort=cleanup, handed=handed)
        plan.commands.append((cleanup - 1, "ABORT"))
    plan.receives.append(expect)
    plan.status |= expect.events
    plan.groups.update(expect.groups)
    plan.wait_row = (expect.latest_end if not expect.end_exact else expect.end) + 8


def plan_transmit_first(plan: Plan, rng, link) -> None:
    """A transmit aborted during its chips, then a receive."""
    access1 = FIRST_COMMAND_ROW
    frame, cycles = transmit_frame(plan, access1)
    last_row = plan.row_of(frame.last_pulse & TIME_MASK)
    abort = pick_abort(rng, (cycles["chip0"], last_row - 1))
    plan.abort = abort
    plan.delay = pick_delay(rng)
    access2 = abort + 1 + plan.delay
    plan.commands = [(access1, "TRANSMIT"), (abort - 1, "ABORT"), (access2, "RECEIVE")]
    quiet = plan.time_of(abort + QUIET_CYCLES)
    plan.pulses = [(time, value) for time, value in zip(*[array.tolist() for array in frame.pulses()])
                   if time_difference(time & TIME_MASK, quiet) < 0]
    plan.edges[RF_TX_ON] = ([plan.time_of(cycles["rf_on"])], [quiet])
    plan.status |= {"ABORTED", "OP_END"}
    plan.status_at_abort = set(plan.status)
    receive_after(plan, rng, link, access2, plan.frames + 2)


def plan_listen_first(plan: Plan, rng, link) -> None:
    """A listen with hand-off aborted during its sweep, then a receive with the listen window enabled."""
    access1 = FIRST_COMMAND_ROW
    timing = listen.immediate_start(plan.time_of(access1 + 2))
    start_row = plan.row_of(timing.start_time)
    _, last = listen.listen_on_cycles(LISTEN, timing.start_lane)
    abort = pick_abort(rng, (start_row, start_row + last - 1))
    plan.abort = abort
    plan.delay = pick_delay(rng)
    access2 = abort + 1 + plan.delay
    plan.commands = [(access1, "LISTEN"), (abort - 1, "ABORT"), (access2, "RECEIVE")]
    quiet = plan.time_of(abort + QUIET_CYCLES)
    masks = listen.expected_masks(LISTEN, timing.start_time, timing.start_lane)
    plan.strobes = {time: value for time, value in masks.items() if time_difference(time, quiet) < 0}
    plan.edges[RF_LISTEN_ON] = ([plan.time_of(start_row)], [quiet])
    plan.de_bits = de_gen.random_bits(LISTEN.pairs, seed=int(rng.integers(1 << 30)))
    plan.status |= {"ABORTED", "OP_END"}
    plan.status_at_abort = set(plan.status)
    # the listen start withdrew every earlier hand-off and the aborted sweep hands none
    receive_after(plan, rng, link, access2, plan.frames + 2, ListenPhase(False, 0, 0))


def receive_after(plan: Plan, rng, link, access: int, number: int, handed=None) -> None:
    start = access + START_CYCLES
    first = plan.player_time + TB_STEP * start + int(rng.uniform(-1.0, 2.5) * symbol_units(plan.cfg))
    frame = air_pulses(plan, plan.counters[0], first, rng)
    tail = (int(frame[0][-1]) - plan.player_time) // TB_STEP + TAIL_CYCLES
    lay_out(plan, link, [frame], tail)
    expect = receive_outcome(plan, start, number, plan.counters[0], handed=handed)
    finish_receive(plan, expect, number, plan.counters[0], handed)
    plan.frames += 2


def choose(rng, kind: str, phase: str, frames: int, counter: int) -> Plan:
    """Configuration of one sequence, drawn before the instance is configured."""
    cfg, sts_cfg, pay = receive_config(rng, phase)
    if kind != "receive_receive" and phase in ("sequence", "payload"):
        raise ValueError(f"{kind} runs without sequence and payload")
    if kind in ("listen_receive", "listen_handoff_receive"):
        cfg = cfg.replace(window_enable=True, window_ns=HANDOFF_WINDOW_NS)
    blocks = sts_cfg.blocks
    plan = Plan(kind, phase, cfg, sts_cfg, pay, [counter, counter + blocks], frames=frames)
    if kind == "listen_handoff_receive":
        plan.listen_cfg = HANDOFF
    return plan


def lay_plan(plan: Plan, rng, player_time: int) -> Plan:
    """Stimulus, command rows and expectations of a chosen sequence from the player start on."""
    plan.player_time = player_time
    link = link_of(rng, plan.cfg)
    if plan.kind in ("receive_receive", "receive_transmit_turnaround", "listen_handoff_receive"):
        plan_receive_first(plan, rng, link)
    elif plan.kind == "transmit_receive":
        plan_transmit_first(plan, rng, link)
    else:
        plan_listen_first(plan, rng, link)
    plan.edges[RF_RX_ON] = ([plan.time_of(item.start) for item in plan.receives],
                            [plan.time_of(item.end + 1) for item in plan.receives])
    plan.wait_row = max(plan.wait_row, max(row for row, _ in plan.commands) + 8)
    return plan


# testbench steps

async def middle_of(tb, time: int, label: str) -> None:
    """Return at the falling edge of the cycle with tb_time == time."""
    await FallingEdge(tb.clk)
    ahead = time_difference(time, tb.time) // TB_STEP
    assert ahead >= 0, f"{label}: the cycle has passed"
    if ahead > 8:
        # a quarter period keeps the timer away from both clock edges
        await Timer((ahead - 4) * CLOCK_PERIOD_PS + CLOCK_PERIOD_PS // 4, unit="ps")
    while tb.time != time:
        await FallingEdge(tb.clk)
        assert time_difference(time, tb.time) >= 0, f"{label}: the cycle was skipped"


async def write_in_row(tb, plan: Plan, antenna, address: int, value: int, row: int) -> None:
    """A write whose access phase is the cycle of the given row, driven on the pins."""
    handle = antenna.handle
    access_time = plan.time_of(row)
    assert antenna.apb.idle, f"antenna {antenna.index}: the APB master is busy"
    # a write right after the previous one drives its setup phase at the edge that ended that access
    back_to_back = getattr(antenna, "pin_write_end", None) == (get_sim_time(), time_add(access_time, -2 * TB_STEP))
    if not back_to_back:
        await middle_of(tb, time_add(access_time, -2 * TB_STEP), f"antenna {antenna.index} access in row {row}")
        await RisingEdge(tb.clk)
    drive_write_setup(handle, address, value)
    await RisingEdge(tb.clk)
    handle.apb_penable.value = 1
    await RisingEdge(tb.clk)
    ready = int(handle.apb_pready.value)
    seen = int(tb.dut.tb_time.value)
    release_write(handle)
    antenna.pin_write_end = (get_sim_time(), seen)
    assert ready and seen == access_time, f"antenna {antenna.index}: write not completed in row {row}"


COMMAND_WORDS = {"RECEIVE": OP_RECEIVE, "TRANSMIT": OP_TRANSMIT, "TRANSMIT_TURN": OP_TRANSMIT | 1 << 8,
                 "LISTEN": OP_LISTEN, "ABORT": OP_ABORT}


class Lane:
    """One instance running its own sequences, with the result registers it must show."""

    def __init__(self, tb, antenna, seed: int):
        self.tb = tb
        self.antenna = antenna
        self.index = antenna.index
        self.rng = np.random.default_rng([seed, antenna.index])
        self.frames = 0
        self.counter = 0x100
        self.groups = {address: 0 for address in RESULT_ADDRESSES}

    async def configure(self, plan: Plan) -> None:
        antenna = self.antenna
        for address, value in plan.cfg.registers().items():
            await antenna.write_address(address, value)
        await antenna.write("STS_CFG", plan.sts_cfg.register())
        cfg0, cfg1 = plan.pay.registers()
        await antenna.write("PAY_CFG0", cfg0)
        await antenna.write("PAY_CFG1", cfg1)
        await antenna.write("TX_ANT_DELAY", 0)
        await antenna.write("TURN_DELAY", TURN_DELAY_CYCLES * TB_STEP)
        await antenna.write("LED_CFG0", plan.listen_cfg.cfg0())
        await antenna.write("LED_CFG1", plan.listen_cfg.cfg1())
        await antenna.write("LED_CFG2", plan.listen_cfg.cfg2())
        if plan.sts_cfg.blocks:
            for index, word in enumerate(words_of(KEY) + words_of(plan.counters[0]) + words_of(plan.counters[0])):
                await antenna.apb.write(KEY_WINDOW + 4 * index, word, prot=ApbProt(0))
        await antenna.write("IRQ_EN", IRQ_ALL)
        await antenna.clear_status()
        for recorder in antenna.recorders:
            await recorder.clear()

    def choose(self, kind: str, phase: str) -> Plan:
        return choose(self.rng, kind, phase, self.frames, self.counter)

    def lay(self, chosen: Plan, player_time: int) -> Plan:
        """The stimulus of a chosen sequence; a draw that the model cannot use is drawn again."""
        reasons = []
        for _ in range(4):
            plan = Plan(chosen.kind, chosen.phase, chosen.cfg, chosen.sts_cfg, chosen.pay, list(chosen.counters),
                        chosen.listen_cfg, frames=chosen.frames)
            try:
                return lay_plan(plan, self.rng, player_time)
            except ValueError as error:
                reasons.append(str(error))
        raise AssertionError(f"antenna {self.index}: no usable {chosen.kind} in {chosen.phase}: {reasons}")

    async def execute(self, plan: Plan) -> dict:
        antenna = self.antenna
        antenna.de.de_delay_ns.value = plan.listen_cfg.de_delay_ns
        if plan.de_bits is not None:
            await antenna.play_de(plan.de_bits)
        antenna.arm_adc(plan.i, plan.q, plan.player_time, plan.valid)
        seen = {}
        for number, (row, name) in enumerate(plan.commands):
            await write_in_row(self.tb, plan, antenna, CMD, COMMAND_WORDS[name], row)
            if number == 0 and plan.counter_write is not None:
                for index, word in enumerate(words_of(plan.counter_write)):
                    await antenna.apb.write(RX_COUNTER + 4 * index, word, prot=ApbProt(0))
            # between the abort and a late enough restart, the abort must show in STATUS and STATE
            if name == "ABORT" and plan.time_of(row) == plan.time_of(plan.abort - 1) \
                    and plan.delay >= STATE_READ_DELAY:
                seen["status"] = await antenna.read("STATUS")
                if plan.state_phase is not None:
                    seen["state"] = await antenna.read("STATE")
        remaining = time_difference(plan.time_of(plan.wait_row), self.tb.time) // TB_STEP
        if remaining > 0:
            await self.tb.cycles(remaining)
        return seen

    async def check(self, plan: Plan, seen: dict) -> list[str]:
        antenna = self.antenna
        label = f"antenna {self.index} ({plan.describe()})"
        failures = []
        if "state" in seen and (seen["state"] >> 4 & 0xF) != plan.state_phase:
            failures.append(f"{label}: STATE phase {seen['state'] >> 4 & 0xF} after the abort, model "
                            f"{plan.state_phase}")
        if "status" in seen and seen["status"] != status_mask(*plan.status_at_abort):
            failures.append(f"{label}: STATUS 0x{seen['status']:08x} after the abort, model "
                            f"0x{status_mask(*plan.status_at_abort):08x} {sorted(plan.status_at_abort)}")
        status = await antenna.read("STATUS")
        expected = status_mask(*plan.status)
        if status != expected:
            failures.append(f"{label}: STATUS 0x{status:08x}, model 0x{expected:08x} {sorted(plan.status)}")
        self.groups.update(plan.groups)
        for address in RESULT_ADDRESSES:
            value = await antenna.read_address(address)
            if value != self.groups[address]:
                failures.append(f"{label}: 0x{address:04x} reads 0x{value:08x}, model 0x{self.groups[address]:08x}")
        last = plan.receives[-1]
        period = plan.cfg.period
        for base, taps, name in ((CIR0, last.cir0, "CIR0"), (CIR1, last.cir1, "CIR1")):
            if taps is None:
                continue
            for tap in range(period):
                value = (await antenna.read_address(base + 8 * tap), await antenna.read_address(base + 8 * tap + 4))
                wanted = (int(taps[0][tap]) & 0xFFFFFFFF, int(taps[1][tap]) & 0xFFFFFFFF)
                if value != wanted:
                    failures.append(f"{label}: {name} tap {tap} reads {value}, model {wanted}")
                    break
        if last.rx_buf is not None:
            words = [await antenna.read_address(RX_BUF + 4 * word) for word in range(32)]
            if words != tx.buffer_words(last.rx_buf):
                failures.append(f"{label}: RX_BUF {[hex(word) for word in words[:4]]}, model "
                                f"{[hex(word) for word in tx.buffer_words(last.rx_buf)[:4]]}")
        failures += await self.check_ports(plan, label)
        return failures

    async def check_ports(self, plan: Plan, label: str) -> list[str]:
        antenna = self.antenna
        failures = []
        times, data = await antenna.event_recorder.read()
        for bit, name in ((RF_RX_ON, "rf_rx_on"), (RF_TX_ON, "rf_tx_on"), (RF_LISTEN_ON, "rf_listen_on")):
            rises, falls = level_edges(times, data, bit)
            wanted_rises, wanted_falls = plan.edges.get(bit, ([], []))
            if bit == RF_RX_ON and not plan.receives[-1].end_exact:
                latest = plan.time_of(plan.receives[-1].latest_end + 1)
                earliest = plan.time_of(plan.receives[-1].phases["payload"][1] + 2)
                if falls and time_difference(falls[-1], earliest) >= 0 and time_difference(latest, falls[-1]) >= 0:
                    wanted_falls = wanted_falls[:-1] + [falls[-1]]
            if rises != wanted_rises or falls != wanted_falls:
                failures.append(f"{label}: {name} rose at {hexes(rises)} and fell at {hexes(falls)}, model "
                                f"{hexes(wanted_rises)} and {hexes(wanted_falls)}")
        gain_times, gain_codes = await antenna.gain_recorder.read()
        recorded = [(int(time), int(code)) for time, code in zip(gain_times, gain_codes)]
        modelled = [(plan.time_of(cycle), code) for receive in plan.receives for cycle, code in receive.gain]
        if recorded != modelled:
            failures.append(f"{label}: gain pulses {[(hex(t), c) for t, c in recorded]}, model "
                            f"{[(hex(t), c) for t, c in modelled]}")
        chip_times, chips = await antenna.tx_pulses()
        sent = [(int(time) & TIME_MASK, int(chip)) for time, chip in zip(chip_times, chips)]
        wanted = [(int(time) & TIME_MASK, int(value)) for time, value in plan.pulses]
        if sent != wanted:
            first = next((index for index, (a, b) in enumerate(zip(sent, wanted)) if a != b), min(len(sent),
                                                                                                len(wanted)))
            failures.append(f"{label}: {len(sent)} pulses sent, model {len(wanted)}, first difference at pulse "
                            f"{first}")
        record = await antenna.strobes()
        strobes = {}
        for index, time in enumerate(record["tb_time"]):
            masks = {key: int(record[key][index]) for key in ("int_plus", "int_minus", "dump", "reset")}
            if any(masks.values()):
                strobes[int(time)] = masks
        if strobes != plan.strobes:
            extra = sorted(set(strobes) - set(plan.strobes), key=lambda time: time_difference(time, plan.player_time))
            missing = sorted(set(plan.strobes) - set(strobes))
            failures.append(f"{label}: strobe cycles differ from the model, {len(extra)} extra from "
                            f"{hexes(extra[:1])}, {len(missing)} missing")
        return failures


def level_edges(times, data, bit: int) -> tuple[list[int], list[int]]:
    rises, falls = [], []
    previous = 0
    for time, value in zip(times, data):
        level = int(value) & bit
        if level and not previous:
            rises.append(int(time))
        if previous and not level:
            falls.append(int(time))
        previous = level
    return rises, falls


def hexes(times) -> list[str]:
    return [f"0x{int(time):010x}" for time in times]


async def run_round(tb, lanes, choices) -> tuple[list[str], int, int]:
    """One sequence on every instance at once; returns the failures, the operations and those bit-exact."""
    plans = [None] * len(lanes)
    results = [[] for _ in lanes]

    async def one(position, lane, kind, phase):
        chosen = lane.choose(kind, phase)
        await lane.configure(chosen)
        plan = lane.lay(chosen, time_add(tb.time, TB_STEP * PLAYER_LEAD_CYCLES))
        plans[position] = plan
        seen = await lane.execute(plan)
        results[position] = await lane.check(plan, seen)
        lane.frames = plan.frames & 0xFFFF
        lane.counter = plan.counters[-1] + plan.sts_cfg.blocks

    tasks = [cocotb.start_soon(one(position, lane, *choice))
             for position, (lane, choice) in enumerate(zip(lanes, choices)) if choice is not None]
    for task in tasks:
        await task
    operations = exact = 0
    for plan, lane, found in zip(plans, lanes, results):
        if plan is None:
            continue
        tb.dut._log.info(f"antenna {lane.index}: {plan.describe()}; receives end with "
                         f"{[sorted(receive.events) for receive in plan.receives]}"
                         f"{'' if not found else ', FAILED'}")
        operations += OPERATIONS[plan.kind]
        exact += 0 if found else OPERATIONS[plan.kind]
    return [failure for found in results for failure in found], operations, exact


async def sequences(dut, seed: int, table=None, operations: int = 0):
    """Rounds from the table, or random rounds until the number of operations is reached."""
    tb = Testbench(dut, seed=seed)
    await tb.start(start_time=BOOT_TIME)
    lanes = [Lane(tb, antenna, seed) for antenna in tb.antennas]
    rng = np.random.default_rng([seed, 99])
    failures = []
    run_count = exact_count = 0
    rounds = 0
    while (table is not None and rounds < len(table)) or (table is None and run_count < operations):
        if table is not None:
            choices = table[rounds]
        else:
            kinds = [str(rng.choice(list(KINDS))) for _ in lanes]
            choices = [(kind, str(rng.choice(KINDS[kind]))) for kind in kinds]
        found, count, exact = await run_round(tb, lanes, choices)
        failures += found
        run_count += count
        exact_count += exact
        rounds += 1
        tb.dut._log.info(f"after round {rounds}: {run_count} operations, {exact_count} in sequences bit-exact "
                         f"with the model")
    assert not failures, "\n".join(failures)


# cases of make test: the phases named, with the abort cycle and the restart delay drawn from the seed
PHASE_TABLES = {
    "phases_receive": (1604, [[("receive_receive", "acquisition"), ("receive_receive", "accumulation"),
                               ("receive_receive", "first_path"), ("receive_transmit_turnaround", "acquisition")]]),
    "phases_groups": (1602, [[("receive_receive", "sfd_wait"), ("receive_receive", "sequence"),
                              ("receive_receive", "payload"), ("receive_transmit_turnaround", "accumulation")]]),
    "phases_other": (1603, [[("transmit_receive", "transmit_chips"), ("listen_receive", "listen_sweep"),
                             ("receive_transmit_turnaround", "sfd_wait"), ("listen_handoff_receive", "first_path")]]),
    "gain_settle_restart": (1601, [[("receive_receive", "gain_settle"),
                                    ("receive_transmit_turnaround", "gain_settle"),
                                    ("receive_receive", "gain_settle"), ("receive_receive", "gain_settle")]]),
}


@cocotb.test()
async def phases_receive(dut):
    """Receives aborted in acquisition, accumulation and first-path search, each followed by a fresh receive,
    and one aborted in acquisition followed by a transmit and its turnaround receive."""
    seed, table = PHASE_TABLES["phases_receive"]
    await sequences(dut, seed, table)


@cocotb.test()
async def phases_groups(dut):
    """Receives aborted in the start-of-frame wait, the sequence pass and the payload, each followed by a fresh
    receive, and a receive aborted in accumulation followed by a transmit and its turnaround receive."""
    seed, table = PHASE_TABLES["phases_groups"]
    await sequences(dut, seed, table)


@cocotb.test()
async def phases_other(dut):
    """A transmit aborted during its chips and a listen aborted during its sweep, each followed by a receive, a
    receive aborted in the start-of-frame wait followed by a transmit and its turnaround receive, and a listen that
    hands off its phase followed by a receive aborted in first-path search and a receive that uses the phase."""
    seed, table = PHASE_TABLES["phases_other"]
    await sequences(dut, seed, table)


@cocotb.test()
async def gain_settle_restart(dut):
    """Receives aborted while the front end settles their first gain, followed by a fresh receive or a transmit
    and its turnaround receive."""
    seed, table = PHASE_TABLES["gain_settle_restart"]
    await sequences(dut, seed, table)


@cocotb.test()
async def soak(dut):
    """Random sequences until ITC_ABORT_OPERATIONS operations have run."""
    await sequences(dut, int(os.environ.get("ITC_ABORT_SEED", 1700)), operations=int(os.environ[SOAK_VARIABLE]))


SOAK_VARIABLE = "ITC_ABORT_OPERATIONS"
ABORT_TESTS = list(PHASE_TABLES)
# cases that the RTL fails, each with its reason
EXPECTED_FAILURES: dict[str, str] = {}


@pytest.mark.parametrize(
    "case",
    [pytest.param(case, marks=pytest.mark.xfail(reason=EXPECTED_FAILURES[case], strict=True))
     if case in EXPECTED_FAILURES else case for case in ABORT_TESTS],
)
def test_abort_restart(case):
    run("test_abort_restart", testcase=case)
