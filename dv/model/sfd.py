"""itc_sfd: per-symbol ternary decisions against the reference, pattern match, CIR-short rule and
timestamp assembly."""

from __future__ import annotations

from dataclasses import dataclass, field

import numpy as np

from .timebase import TIME_MASK

REF_COUNT = 64
REF_SHIFT = 6
DECISION_DELAY = 5
MATCH_DELAY = 0
RESULT_DELAY = 3
RECORD_DELAY = 4
SYM_MASK = (1 << 16) - 1


def pattern_symbols(pos: int, neg: int, length: int) -> list[int]:
    symbols = []
    for m in range(length):
        plus = (pos >> m) & 1
        minus = (neg >> m) & 1
        symbols.append(1 if plus and not minus else -1 if minus and not plus else 0)
    return symbols


@dataclass
class Decision:
    sym: int
    value: int
    cycle: int
    y_i: int
    y_q: int


@dataclass
class SfdResult:
    cycle: int | None
    match_cycle: int | None
    cir_short: bool
    timestamp: int
    marker_sym: int | None
    marker: object = None
    decisions: list[Decision] = field(default_factory=list)
    after_match: list[Decision] = field(default_factory=list)


class ItcSfd:
    def __init__(self):
        self.reset()

    def reset(self) -> None:
        self.result: SfdResult | None = None

    def decide(self, cfg, acq) -> tuple[list[Decision], int | None, int | None]:
        """Decisions of every prompt lane and the match: (decisions, match symbol k, match cycle).

        Deciding goes on after the match with the reference frozen.
        """
        peak_tap = int(cfg.peak_tap)
        pattern = pattern_symbols(cfg.sfd_pos, cfg.sfd_neg, int(cfg.sfd_len))
        length = len(pattern)
        minimum = int(cfg.match_min)
        s_i = s_q = 0
        n = 0
        decisions: list[Decision] = []
        history: list[int] = []
        match_sym = match_cycle = None
        framed = acq.valid & acq.framed
        held = framed & acq.hold
        prompt = (acq.tap == peak_tap) & acq.use_lag & framed[:, None]

        # a tap-p lane ahead of the first symbol start belongs to no symbol
        starts = np.flatnonzero((acq.sym_start & acq.valid[:, None]).reshape(-1))
        first_start = int(starts[0]) if starts.size else prompt.size
        prompt.reshape(-1)[:first_start] = False

        for row in np.flatnonzero(held | prompt.any(axis=1)).tolist():
            lanes = np.flatnonzero(prompt[row])
            if lanes.size:
                lane = int(lanes[0])
                y_i = int(acq.y_i[row, lane])
                y_q = int(acq.y_q[row, lane])
                if held[row]:
                    value = 0
                elif n == 0:
                    value = 1
                else:
                    z = y_i * s_i + y_q * s_q
                    power = s_i * s_i + s_q * s_q
                    value = 1 if 2 * n * z > power else -1 if 2 * n * z < -power else 0
                if value and match_sym is None:
                    if n < REF_COUNT:
                        s_i += value * y_i
                        s_q += value * y_q
                        n += 1
                    else:
                        s_i += value * y_i - (s_i >> REF_SHIFT)
                        s_q += value * y_q - (s_q >> REF_SHIFT)
                sym = int(acq.sym[row, lane])
                cycle = acq.offset + row + DECISION_DELAY
                decisions.append(Decision(sym, value, cycle, y_i, y_q))
                if match_sym is None:
                    history.append(value)
                    window = history[-length:]
                    if len(window) == length:
                        count = sum(1 for m in range(length) if window[m] == pattern[m])
                        if count >= minimum:
                            match_sym, match_cycle = sym, cycle + MATCH_DELAY

            # a gain step restarts the reference, after the prompt of its own cycle
            if held[row] and match_sym is None:
                s_i = s_q = 0
                n = 0
        return decisions, match_sym, match_cycle

    def run(self, cfg, acq, records, fpd_result, accumulation) -> SfdResult:
        decisions, match_sym, match_cycle = self.decide(cfg, acq)
        if match_sym is None:
            self.result = SfdResult(None, None, False, 0, None, None, decisions)
            return self.result
        matched = next(index for index, decision in enumerate(decisions) if decision.cycle == match_cycle) + 1
        decisions, after_match = decisions[:matched], decisions[matched:]
        marker_sym = (match_sym + 1) & SYM_MASK
        marker = next((record for record in records if record.sym == marker_sym), None)
        length = int(cfg.sfd_len)
        done_seen = accumulation.done_cycle is not None and accumulation.done_cycle < match_cycle
        short = (not done_seen
                 or ((accumulation.last_sym - (marker_sym - length)) & SYM_MASK) < (1 << 15))
        inputs = [match_cycle + RESULT_DELAY, None if marker is None else marker.cycle + RECORD_DELAY]
        if not short:
            inputs.append(None if fpd_result is None else fpd_result.cycle + RESULT_DELAY)
        cycle = None if any(value is None for value in inputs) else max(inputs)
        timestamp = 0
        if not short and marker is not None and fpd_result is not None:
            timestamp = (marker.start_time + 64 * (int(cfg.peak_tap) + fpd_result.fp_offset)
                         + ((marker.mu + (1 << 7)) >> 8) + fpd_result.fp_frac) & TIME_MASK
        self.result = SfdResult(cycle, match_cycle, short, timestamp, marker_sym, marker, decisions,
                                after_match)
        return self.result
