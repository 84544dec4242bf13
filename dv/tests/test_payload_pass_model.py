from __future__ import annotations

import os
from dataclasses import dataclass

import numpy as np
import pytest

from model import channel, regs, tx
from model.acq import Detection
from model.receive import ReceiveChain, RxConfig, search_receptions
from model.rxin import PortStream
from model.sfd import pattern_errors
from model.timebase import TB_STEP, TIME_MASK, UNITS_PER_NS
from test_rx import BOOT_TIME, INVARIANT_UNITS, SETTLE_CYCLES
from test_rx_short_preamble import seeded_prompt

# ITC_PAYLOAD_PASS_FULL=1 opens a receive at every 32nd payload symbol, restarts on each of the first 16 payload
# symbols and every 37th after them at every second sample of the reach of the burst, adds the symbol length one
# above the spacing rule, and runs the opened receives and the restarts on the pattern to the end of the frame
FULL = os.environ.get("ITC_PAYLOAD_PASS_FULL") == "1"

PREAMBLE = 24
PEAK_TAP = 5
PAYLOAD_BYTES = 60
ADC_GAIN = 16.0
DELAY_UNITS = 1000.0
LEAD_CYCLES = 64
FRAME_LEAD_SYMBOLS = 12
TAIL_CYCLES = 400
START_LEAD_SYMBOLS = 6
SEED_LEAD_SYMBOLS = 3.5
BURST_REACH_NS = 8
HEAD_FIRST = 5
HEAD_LAST = 16
RUN_SYMBOLS = 64
# a preamble restart that leaves a run of 19 decisions ahead of the pattern
PREAMBLE_SEED = -20

PATTERNS = {
    "thirteen": ((1, 1, 0, 0, -1, 0, -1, 0, -1, 0, 1, -1, 0), 13),
    "alternating": ((1, -1, 1, 1, -1, -1, 1, -1), 8),
    "minus_sixteen": ((-1,) * 16, 16),
}

LENGTHS = (8, 16, 31)
BURSTS = (1, 5, 16)


def payload_data(name: str) -> bytes:
    if name == "zeros":
        return bytes(PAYLOAD_BYTES)
    if name == "ones":
        return b"\xff" * PAYLOAD_BYTES
    if name == "fives":
        return b"\x55" * PAYLOAD_BYTES
    if name == "pair":
        data = bytearray(PAYLOAD_BYTES)
        data[45], data[46] = 0x3C, 0x1F
        return bytes(data)
    rng = np.random.default_rng(4402)
    return bytes(rng.integers(0, 256, PAYLOAD_BYTES, dtype=np.uint8).tolist())


DATA = ("zeros", "ones", "fives", "pair", "random")


# payload layout rules of the configuration checks

def spacing_limit(length: int, burst: int) -> int:
    return 3 * 8 * length + 32 * (burst + 1)


def silence_limit(length: int, blocks: int = 0) -> int:
    return 8 * length * (blocks + 2) + 8


def layout_errors(length: int, pay: tx.PayConfig, blocks: int = 0) -> list[str]:
    errors = []
    if not 1 <= pay.burst <= 16:
        errors.append(f"burst {pay.burst} outside 1 to 16")
    if pay.sym_ns < spacing_limit(length, pay.burst):
        errors.append(f"symbol {pay.sym_ns} ns below {spacing_limit(length, pay.burst)} ns")
    if pay.gap_ns < silence_limit(length, blocks):
        errors.append(f"gap {pay.gap_ns} ns below {silence_limit(length, blocks)} ns")
    return errors


def shift_lag(code) -> int | None:
    chips = np.asarray(code, dtype=np.int64)
    peak = int(chips @ chips)
    for lag in range(1, len(chips) // 2 + 1):
        if abs(int(chips @ np.roll(chips, -lag))) == peak:
            return lag
    return None


def five_chip_code(length: int) -> tuple[int, ...]:
    return (1,) * 5 + (0,) * (length - 5)


def receive_config(length: int, pattern, match_min: int) -> RxConfig:
    return RxConfig(code=five_chip_code(length), preamble=PREAMBLE, pattern=tuple(pattern), match_min=match_min,
                    acc_symbols=4, lock_symbols=0, peak_tap=PEAK_TAP, peak_frac=0x40, sb_window=0,
                    agc_enable=False, gain_init=12, window_log2=6, dc_shift=0, nco_freq=0)


def accepted(cfg: RxConfig) -> list[str]:
    values = {regs.BY_ADDRESS[address].name: word for address, word in cfg.registers().items()
              if address in regs.BY_ADDRESS}
    errors = regs.receive_errors(values, cfg.code_words())
    if shift_lag(cfg.code) is not None:
        errors.append(f"code equal to its shift by {shift_lag(cfg.code)} chips")
    return errors


# stimulus

@dataclass
class PayloadFrame:
    length: int
    pay: tx.PayConfig
    pattern: tuple
    ports: PortStream
    reception: object
    marker_tx: int
    burst_tx: np.ndarray
    end_cycle: int

    @property
    def period(self) -> int:
        return 8 * self.length

    def arrival(self, tx_time: int) -> float:
        return float(self.reception.arrival_time(int(tx_time), 0))

    @staticmethod
    def cycle_of(time: float) -> int:
        return int(((int(time) - BOOT_TIME) & TIME_MASK) // TB_STEP)

    def marker_error(self, timestamp: int) -> float:
        """Timestamp against the arrival of the frame's marker, in units."""
        truth = self.arrival(self.marker_tx)
        whole = int(np.floor(truth))
        step = (timestamp - whole + (1 << 39)) % (1 << 40) - (1 << 39)
        return step - (truth - whole)


def lay_frame(length: int, pay: tx.PayConfig, data: bytes, pattern) -> PayloadFrame:
    config = tx.TxConfig(code=five_chip_code(length), preamble_symbols=PREAMBLE, pattern=tuple(pattern), pay=pay,
                         payload=data)
    assert not tx.config_errors(config), tx.config_errors(config)
    chip0 = BOOT_TIME + UNITS_PER_NS * 8 * length * FRAME_LEAD_SYMBOLS
    frame = tx.ItcTx().frame_at(config, chip0, chip0)
    times, values = frame.pulses()
    link = channel.Channel(delay=DELAY_UNITS, antenna_delays=(0.0,), antenna_phases=(0.0,), adc_gain=ADC_GAIN)
    rows = (int(times[-1]) - BOOT_TIME) // TB_STEP + TAIL_CYCLES
    reception = link.generate(values.astype(float), times, BOOT_TIME, int(rows))
    ports = PortStream.uniform(reception.start_time, reception.i[0], reception.q[0], reception.valid)
    marker = chip0 + tx.CHIP_UNITS * config.chips_per_frame
    return PayloadFrame(length, pay, tuple(pattern), ports, reception, marker, frame.payload_times[::pay.burst],
                        int(rows) - 1)


# receives

@dataclass
class Seen:
    kind: str
    outcome: object
    error: float | None = None
    head: bool = False
    live: bool = False


def judge(frame: PayloadFrame, outcome, seed_sym: int | None = None) -> Seen:
    head = live = False
    if seed_sym is not None:
        values = [decision.value for decision in outcome.units["sfd"].decisions + outcome.units["sfd"].after_match
                  if (decision.sym - seed_sym) & 0xFFFF < 0x8000]
        head = len(values) > HEAD_LAST and sum(value != 1 for value in values[HEAD_FIRST:HEAD_LAST + 1]) <= 1
        live = any(values[1:])
    if outcome.committed:
        return Seen("committed", outcome, frame.marker_error(outcome.timestamp), head, live)
    if "CIR_SHORT" in outcome.events:
        return Seen("refused", outcome, None, head, live)
    return Seen("open" if outcome.end is None else "+".join(outcome.events), outcome, None, head, live)


def prompt_time(outcome, sym: int, cfg: RxConfig) -> int:
    record = next(record for record in outcome.units["framing"].records if record.sym == sym)
    return record.start_time + UNITS_PER_NS * cfg.peak_tap


def receive(frame: PayloadFrame, cfg: RxConfig, ports: PortStream, start: int, detection: Detection,
            full: bool) -> tuple[Seen, int | None]:
    """A receive from a detection, with the symbol of its seeded restart.

    Unless full is set, the receive is cut RUN_SYMBOLS symbols after the first window that follows the head of
    its run, and it runs to the end of the stream only when the head passes. A failed head is final, so no later
    window of that receive can be taken.
    """
    third = frame.period / 3
    cut = detection.cycle + round((SEED_LEAD_SYMBOLS + 2 + len(cfg.pattern) + HEAD_LAST + RUN_SYMBOLS) * third)
    limit = None if full else cut
    while True:
        outcome = ReceiveChain().run(cfg, ports, start, settle_cycles=SETTLE_CYCLES, detection=detection,
                                     end_limit=limit)
        try:
            sym = seeded_prompt(outcome)
        except StopIteration:
            sym = None
        seen = judge(frame, outcome, sym)
        if limit is None or not seen.head or seen.kind != "open":
            return seen, sym
        limit = None


def restart(frame: PayloadFrame, cfg: RxConfig, target: float, full: bool) -> tuple[Seen | None, float]:
    """A receive from a forced detection whose seeded restart has its prompt at the target time.

    The detection sets the lattice, so it is placed a few symbols ahead of the target and moved by whole
    symbols until the seed lands on the sample nearest the target.
    """
    third = frame.period / 3
    peak = (int(np.floor(target)) + UNITS_PER_NS // 2) & TIME_MASK
    cycle = frame.cycle_of(target) - round(SEED_LEAD_SYMBOLS * third)
    landed = float("nan")
    for _ in range(4):
        detection = Detection(cycle, peak, peak, 0, 0)
        start = cycle - round(START_LEAD_SYMBOLS * third)
        seen, sym = receive(frame, cfg, frame.ports, start, detection, full)
        if sym is None:
            return None, landed
        landed = (prompt_time(seen.outcome, sym, cfg) - target + (1 << 39)) % (1 << 40) - (1 << 39)
        step = round(landed / (UNITS_PER_NS * frame.period))
        if step == 0:
            return (seen if abs(landed) <= UNITS_PER_NS // 2 else None), landed
        cycle -= round(step * third)
    return None, landed


def layouts(full: bool):
    for length in LENGTHS:
        for burst in BURSTS:
            symbols = [spacing_limit(length, burst)]
            if full:
                symbols.append(symbols[0] + 1)
            for symbol in symbols:
                pay = tx.PayConfig(sym_ns=symbol, burst=burst, bytes=PAYLOAD_BYTES, burst_code=0,
                                   gap_ns=silence_limit(length))
                yield pytest.param(length, pay, id=f"L{length}-B{burst}-S{symbol}")


def describe(frame: PayloadFrame, name: str) -> str:
    pay = frame.pay
    return f"L {frame.length}, B {pay.burst}, S {pay.sym_ns} ns, G {pay.gap_ns} ns, data {name}"


# the hazard that the layout rules remove

DENSE = tx.PayConfig(sym_ns=128, burst=5, bytes=PAYLOAD_BYTES, burst_code=0, gap_ns=2000)
DENSE_OPENINGS = (29.5, 30.0, 31.3)
# payload symbols 360 to 372 of the pair form the thirteen-symbol pattern
DENSE_MARKER_SYMBOLS = (380, 395)


def test_dense_payload_commits_far_marker():
    """128 ns symbols with bursts of five pulses after a gap of 2,000 ns, which the spacing rule refuses.

    The model's transmitter sends it all the same. A receive opened about 30 payload symbols in, and restarts on
    payload symbols 0, 30 and 200, pass the head of the run on the pair and commit a marker some 389 payload
    symbols behind the frame's own. All-zero and all-one data pass the head too.
    """
    pattern, match_min = PATTERNS["thirteen"]
    cfg = receive_config(16, pattern, match_min)
    assert not accepted(cfg), accepted(cfg)
    assert layout_errors(16, DENSE) == ["symbol 128 ns below 576 ns"]
    symbol_units = UNITS_PER_NS * DENSE.sym_ns
    low, high = DENSE_MARKER_SYMBOLS

    failures = []
    lines = []
    frame = lay_frame(16, DENSE, payload_data("pair"), pattern)
    for opening in DENSE_OPENINGS:
        time = frame.arrival(frame.marker_tx + UNITS_PER_NS * (DENSE.gap_ns + int(opening * DENSE.sym_ns)))
        outcome = ReceiveChain().run(cfg, frame.ports, frame.cycle_of(time), settle_cycles=SETTLE_CYCLES)
        seen = judge(frame, outcome, seeded_prompt(outcome))
        line = f"pair, opened at payload symbol {opening}: {seen.kind}, head {'passed' if seen.head else 'failed'}"
        if seen.error is not None:
            line += f", {seen.error / symbol_units:+.2f} payload symbols from the marker"
        lines.append(line)
        if not (seen.kind == "committed" and seen.head and low < seen.error / symbol_units < high):
            failures.append(line)

    for data in ("zeros", "ones", "pair"):
        frame = lay_frame(16, DENSE, payload_data(data), pattern)
        for symbol in (0, 30, 200):
            seen, _ = restart(frame, cfg, frame.arrival(int(frame.burst_tx[symbol])), True)
            if seen is None:
                failures.append(f"{data}, restart on payload symbol {symbol}: no seeded restart there")
                continue
            line = (f"{data}, restart on payload symbol {symbol}: {seen.kind}, "
                    f"head {'passed' if seen.head else 'failed'}")
            if seen.error is not None:
                line += f", {seen.error / symbol_units:+.2f} payload symbols from the marker"
            lines.append(line)
            far = seen.kind == "committed" and low < seen.error / symbol_units < high
            if not seen.head or (data == "pair") != far:
                failures.append(line)
    print("\n" + "\n".join(lines))
    assert not failures, "\n".join(failures)


# receives opened in a payload at the boundary of the layout rules

def openings(frame: PayloadFrame, full: bool) -> list[int]:
    count = frame.pay.symbols
    if full:
        return list(range(0, count - 20, 32))
    return [30, count // 2]


@pytest.mark.parametrize("length, pay", list(layouts(FULL)))
def test_receive_opened_in_payload(length, pay):
    assert not layout_errors(length, pay)
    frames = {name: lay_frame(length, pay, payload_data(name), PATTERNS["thirteen"][0]) for name in DATA}

    # the search does not depend on the pattern, so it runs once on every opening
    cases = []
    streams = []
    for name, frame in frames.items():
        for opening in openings(frame, FULL):
            time = frame.arrival(frame.marker_tx + UNITS_PER_NS * (pay.gap_ns + opening * pay.sym_ns))
            cases.append((name, opening, frame.cycle_of(time)))
    first = min(cycle for _, _, cycle in cases)
    span = max(frame.end_cycle for frame in frames.values()) - first + LEAD_CYCLES
    for name, opening, cycle in cases:
        ports = frames[name].ports
        rows = slice(cycle - LEAD_CYCLES, min(cycle - LEAD_CYCLES + span, ports.cycles))
        pad = span - (rows.stop - rows.start)
        i_samples = np.concatenate([ports.adc_i[rows], np.zeros((pad, 3), dtype=np.int64)])
        q_samples = np.concatenate([ports.adc_q[rows], np.zeros((pad, 3), dtype=np.int64)])
        streams.append(PortStream.uniform(int(ports.tb[rows.start]), i_samples, q_samples))
    cfg = receive_config(length, *PATTERNS["thirteen"])
    detections = search_receptions(cfg, streams, LEAD_CYCLES, SETTLE_CYCLES)

    failures = []
    counts = {}
    for (name, opening, _), stream, detection in zip(cases, streams, detections):
        frame = frames[name]
        if detection is None:
            counts["not acquired"] = counts.get("not acquired", 0) + len(PATTERNS)
            continue
        for pattern_name, (pattern, match_min) in PATTERNS.items():
            cfg = receive_config(length, pattern, match_min)
            assert not accepted(cfg), accepted(cfg)
            seen, _ = receive(frame, cfg, stream, LEAD_CYCLES, detection, FULL)
            counts[seen.kind] = counts.get(seen.kind, 0) + 1
            counts["live"] = counts.get("live", 0) + seen.live
            counts["head passed"] = counts.get("head passed", 0) + seen.head
            if seen.kind == "committed" or seen.head:
                failures.append(f"{describe(frame, name)}, pattern {pattern_name}, opened at payload symbol "
                                f"{opening}: {seen.kind}, head {'passed' if seen.head else 'failed'}"
                                + ("" if seen.error is None else
                                   f", marker {seen.error / (UNITS_PER_NS * frame.period):+.2f} symbols "
                                   f"from the frame's"))
    print(f"\nL {length}, B {pay.burst}, S {pay.sym_ns}, G {pay.gap_ns}: {len(cases) * len(PATTERNS)} receives, "
          + ", ".join(f"{kind} {count}" for kind, count in sorted(counts.items())))
    assert not failures, "\n".join(failures)


# restarts seeded inside a payload

def payload_symbols(frame: PayloadFrame, full: bool) -> list[int]:
    count = frame.pay.symbols
    if full:
        return list(range(16)) + list(range(16, count, 37))
    # the first symbols after the gap, the stretch ahead of the pair's bytes and the tail
    return [0, 1, 2, 3, 30, 200, 340, 352, count - 8]


def burst_offsets(pay: tx.PayConfig, full: bool) -> list[int]:
    """Prompt positions in ns after the first pulse of a burst."""
    reach = tx.BURST_SPACING_NS * (pay.burst - 1) + BURST_REACH_NS
    if full:
        return list(range(-BURST_REACH_NS, reach + 1, 2))
    return sorted({-3, 0, 2, tx.BURST_SPACING_NS * (pay.burst // 2), reach - 2})


@pytest.mark.parametrize("data", DATA)
@pytest.mark.parametrize("length, pay", list(layouts(FULL)))
def test_restart_in_payload(length, pay, data):
    assert not layout_errors(length, pay)
    failures = []
    lines = []
    for pattern_name, (pattern, match_min) in PATTERNS.items():
        cfg = receive_config(length, pattern, match_min)
        assert not accepted(cfg), accepted(cfg)
        frame = lay_frame(length, pay, payload_data(data), pattern)
        counts = {}
        heads = live = 0
        for symbol in payload_symbols(frame, FULL):
            for offset in burst_offsets(pay, FULL):
                target = frame.arrival(int(frame.burst_tx[symbol])) + UNITS_PER_NS * offset
                seen, landed = restart(frame, cfg, target, False)
                if seen is None:
                    failures.append(f"{describe(frame, data)}, symbol {symbol}, offset {offset} ns: no seeded "
                                    f"restart at the target ({landed:.0f} units off)")
                    continue
                counts[seen.kind] = counts.get(seen.kind, 0) + 1
                heads += seen.head
                live += seen.live
                if seen.kind == "committed" or seen.head:
                    failures.append(f"{describe(frame, data)}, pattern {pattern_name}, restart at payload symbol "
                                    f"{symbol} + {offset} ns: {seen.kind}, head {'passed' if seen.head else 'failed'}"
                                    + ("" if seen.error is None else
                                       f", marker {seen.error / (UNITS_PER_NS * frame.period):+.2f} symbols "
                                       f"from the frame's"))
        lines.append(f"  {pattern_name}: {sum(counts.values())} restarts, "
                     + ", ".join(f"{kind} {count}" for kind, count in sorted(counts.items()))
                     + f", {live} with a decision other than 0 after the seed, heads passed {heads}")
    print(f"\nL {length}, B {pay.burst}, S {pay.sym_ns}, G {pay.gap_ns}, data {data}\n" + "\n".join(lines))
    assert not failures, "\n".join(failures)


# restarts seeded on the pattern with the payload right after the gap

@pytest.mark.parametrize("pattern_name", list(PATTERNS))
@pytest.mark.parametrize("length, pay", list(layouts(FULL)))
def test_restart_on_pattern(length, pay, pattern_name):
    assert not layout_errors(length, pay)
    pattern, match_min = PATTERNS[pattern_name]
    assert not pattern_errors(pattern, match_min)
    cfg = receive_config(length, pattern, match_min)
    assert not accepted(cfg), accepted(cfg)
    size = len(pattern)
    failures = []
    lines = []
    for data in DATA:
        frame = lay_frame(length, pay, payload_data(data), pattern)
        counts = {}
        for seed in [PREAMBLE_SEED] + list(range(size)):
            chip = frame.marker_tx - tx.CHIP_UNITS * frame.length * (size - seed)
            seen, landed = restart(frame, cfg, frame.arrival(chip), FULL)
            label = f"{describe(frame, data)}, pattern {pattern_name}, restart on pattern symbol {seed}"
            if seen is None:
                failures.append(f"{label}: no seeded restart there ({landed:.0f} units off)")
                continue
            true = seen.kind == "committed" and abs(seen.error) <= INVARIANT_UNITS
            kind = "true" if true else seen.kind
            counts[kind] = counts.get(kind, 0) + 1
            if seed >= 0 and seen.head:
                counts["head passed"] = counts.get("head passed", 0) + 1
            if seed < 0:
                if not true:
                    failures.append(f"{label}: {seen.kind}"
                                    + ("" if seen.error is None else f", {seen.error:+.1f} units from the arrival"))
            elif seen.kind == "committed" and not true:
                failures.append(f"{label}: marker {seen.error / (UNITS_PER_NS * frame.period):+.2f} symbols "
                                f"({seen.error:+.1f} units) from the frame's")
        lines.append(f"  {data}: " + ", ".join(f"{kind} {count}" for kind, count in sorted(counts.items())))
    print(f"\nL {length}, B {pay.burst}, S {pay.sym_ns}, G {pay.gap_ns}, pattern {pattern_name}: "
          f"{len(DATA) * (size + 1)} restarts\n" + "\n".join(lines))
    assert not failures, "\n".join(failures)
