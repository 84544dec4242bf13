"""Reference of start-of-frame detection and timestamp assembly, written from its specification."""

from __future__ import annotations

from dataclasses import dataclass, field

import numpy as np

REF_FULL = 64
REF_LOG2 = 6
REF_W = 21
DECISION_LATENCY = 5
TIME_MASK = (1 << 40) - 1
SYM_MOD = 1 << 16


@dataclass
class SfdConfig:
    length: int
    peak_tap: int
    sfd_len: int
    pos: int
    neg: int
    match_min: int


@dataclass
class Events:
    """Per-cycle side inputs: records, first-path result and acc_done."""

    records: dict = field(default_factory=dict)    # cycle -> (sym, time, mu, phase, freq)
    first_path: tuple | None = None                # (cycle, offset, frac)
    acc_done: tuple | None = None                  # (cycle, last_sym)


@dataclass
class SfdResult:
    decisions: list = field(default_factory=list)  # (cycle, sym, d)
    match_cycle: int | None = None
    marker_sym: int | None = None
    result: tuple | None = None                    # (cycle, short, timestamp, marker_sym, record)
    reference_clears: int = 0


def pattern(cfg: SfdConfig) -> list:
    symbols = []
    for m in range(cfg.sfd_len):
        plus = cfg.pos >> m & 1
        minus = cfg.neg >> m & 1
        symbols.append(1 if plus and not minus else -1 if minus and not plus else 0)
    return symbols


def wrap(value: int, bits: int) -> int:
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def run(cfg: SfdConfig, stream, events: Events) -> SfdResult:
    res = SfdResult()
    s_i = s_q = 0
    count = 0
    matched = False
    history = []
    want = pattern(cfg)
    for c in range(len(stream.valid)):
        if not (stream.valid[c] and stream.framed[c]):
            continue
        hold = bool(stream.hold[c])
        prompt = None
        bump = 0
        for lane in range(3):
            if lane > 0 and stream.sym_start[c, lane]:
                bump = 1
            if (prompt is None and stream.tap[c, lane] == cfg.peak_tap
                    and stream.use_lag[c, lane]):
                prompt = (lane, (int(stream.sym[c]) + bump) % SYM_MOD)
        match_now = False
        if prompt is not None:
            lane, sym = prompt
            y_i = int(stream.y_i[c, lane])
            y_q = int(stream.y_q[c, lane])
            if hold:
                d = 0
            elif count == 0:
                d = 1
            else:
                z = y_i * s_i + y_q * s_q
                power = s_i * s_i + s_q * s_q
                scaled = 2 * count * z
                d = 1 if scaled > power else -1 if scaled < -power else 0
            res.decisions.append((c + DECISION_LATENCY, sym, d))
            history.append(d)
            if (not matched and len(history) >= cfg.sfd_len
                    and sum(history[-cfg.sfd_len + m] == want[m] for m in range(cfg.sfd_len))
                    >= cfg.match_min):
                match_now = True
            if not matched and d != 0:
                if count == REF_FULL:
                    s_i = s_i - (s_i >> REF_LOG2) + d * y_i
                    s_q = s_q - (s_q >> REF_LOG2) + d * y_q
                else:
                    s_i += d * y_i
                    s_q += d * y_q
                    count += 1
                assert abs(s_i) < 1 << (REF_W - 1) and abs(s_q) < 1 << (REF_W - 1)
            if match_now:
                matched = True
                res.match_cycle = c + DECISION_LATENCY
                res.marker_sym = (sym + 1) % SYM_MOD
        if hold and not matched:
            s_i = s_q = 0
            count = 0
            res.reference_clears += 1

    if res.match_cycle is None:
        return res
    m = res.match_cycle
    record_cycle = None
    record = None
    for cycle in sorted(events.records):
        if events.records[cycle][0] == res.marker_sym:
            record_cycle, record = cycle, events.records[cycle]
    if record is None:
        return res
    done = events.acc_done
    short = done is None or done[0] >= m
    if not short:
        first_symbol = (res.marker_sym - cfg.sfd_len) % SYM_MOD
        short = wrap(done[1] - first_symbol, 16) >= 0
    if short:
        cycle = max(m + 3, record_cycle + 4)
        res.result = (cycle, 1, 0, res.marker_sym, record)
        return res
    if events.first_path is None:
        return res
    f_cycle, offset, frac = events.first_path
    mu = wrap(record[2], 16)
    stamp = (record[1] + 64 * (cfg.peak_tap + offset) + ((mu + 128) >> 8) + frac) & TIME_MASK
    cycle = max(m + 3, record_cycle + 4, f_cycle + 3)
    res.result = (cycle, 0, stamp, res.marker_sym, record)
    return res
