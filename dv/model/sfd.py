"""itc_sfd: per-symbol ternary decisions against the reference, pattern match, CIR-short rule, the
accumulation means and the timestamp from the marker reference."""

from __future__ import annotations

from dataclasses import dataclass, field

import numpy as np

from .timebase import TIME_MASK

REF_COUNT = 64
REF_SHIFT = 6
DECISION_DELAY = 3
MATCH_DELAY = 0
RESULT_DELAY = 3
REFUSAL_DELAY = 8
RECORD_DELAY = 4
REFERENCE_DELAY = 5
SYM_MASK = (1 << 16) - 1
WORD_MASK = (1 << 32) - 1
SAMPLE_COUNT_MASK = (1 << 12) - 1
RUN_MIN = 16
RUN_TOLERANCE = 16
HEAD_LENGTH = 16
HEAD_SKIP = 4
HEAD_OTHERS = 1
RUN_STOP = (1 << 16) - 1


def pattern_symbols(pos: int, neg: int, length: int) -> list[int]:
    symbols = []
    for m in range(length):
        plus = (pos >> m) & 1
        minus = (neg >> m) & 1
        symbols.append(1 if plus and not minus else -1 if minus and not plus else 0)
    return symbols


def wrap_margin(cfg) -> int:
    """1 when the taps that first-path detection reads below a peak at p wrap through tap 0, so that they hold
    the symbol after the one they were accumulated in."""
    period = 8 * int(cfg.code_len)
    return int(int(cfg.peak_tap) < min(int(cfg.sb_window), period // 2 - 1) + 4)


def negated_threshold(pattern, minimum: int) -> int:
    """T_neg: one above the negated count of any noiseless window of preamble symbols running into the
    pattern, and at least match_min. Above M it is never reached."""
    length = len(pattern)
    worst = 0
    for j in range(length + 1):
        window = preamble_window(pattern, j)
        worst = max(worst, sum(1 for m in range(length) if window[m] == -pattern[m]))
    return max(int(minimum), worst + 1)


def preamble_window(pattern, j: int) -> list[int]:
    """W_j: M - j preamble symbols followed by pattern symbols 0 to j - 1."""
    length = len(pattern)
    return [1] * (length - j) + list(pattern[:j])


def silence_window(pattern, j: int) -> list[int]:
    """V_j: pattern symbols j to M - 1 followed by j symbols of silence."""
    return list(pattern[j:]) + [0] * j


def pattern_errors(pattern, minimum: int) -> list[str]:
    """Patterns that a window of the preamble, of silence, or of either joined to the pattern comes too close to:
    an agreement of match_min, or of match_min - 1 with one position off by one step."""
    errors = []
    length = len(pattern)

    for j in range(length):
        window = preamble_window(pattern, j)
        agreement = sum(1 for m in range(length) if window[m] == pattern[m])
        one_step = any(abs(window[m] - pattern[m]) == 1 for m in range(length))
        if agreement >= minimum or (agreement == minimum - 1 and one_step):
            errors.append(f"preamble window W_{j} too close to the pattern")
            break

    # after it only the pattern symbols of the window count for the step
    for j in range(1, length + 1):
        window = silence_window(pattern, j)
        agreement = sum(1 for m in range(length) if window[m] == pattern[m])
        one_step = any(abs(window[m] - pattern[m]) == 1 for m in range(length - j))
        if agreement >= minimum or (agreement == minimum - 1 and one_step):
            errors.append(f"silence window V_{j} too close to the pattern")
            break
    return errors


@dataclass
class Decision:
    sym: int
    value: int
    cycle: int
    y_i: int
    y_q: int


@dataclass
class Centre:
    time: int = 0
    phase: int = 0
    freq: int = 0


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
    centre: Centre = field(default_factory=Centre)
    reference: int | None = None
    refused_sym: int | None = None
    refused_cycle: int | None = None
    refusal: str | None = None


class Decider:
    """Decisions and pattern search in stream order, one prompt or held cycle at a time."""

    def __init__(self, cfg):
        self.pattern = pattern_symbols(cfg.sfd_pos, cfg.sfd_neg, int(cfg.sfd_len))
        self.minimum = int(cfg.match_min)
        self.negated_minimum = negated_threshold(self.pattern, self.minimum)
        self.s_i = self.s_q = 0
        self.n = 0
        self.decisions: list[Decision] = []
        self.match_sym: int | None = None
        self.match_cycle: int | None = None
        self.refused_sym: int | None = None
        self.refused_cycle: int | None = None
        self.refusal: str | None = None
        self.seed_seen = False
        # decisions numbered from the last restart, None before the seeded restart
        self.number: int | None = None
        self.recent: list[int] = []
        self.run_length = 0
        self.run_others = 0
        self.head_others = 0

    @property
    def searching(self) -> bool:
        return self.match_sym is None and self.refused_sym is None

    def prompt(self, y_i: int, y_q: int, held: bool, sym: int, cycle: int, seeded: bool = False) -> Decision:
        """The prompt lane of one symbol; cycle is the clock cycle of its decision."""
        if seeded and not self.seed_seen:
            self.seed_seen = True
            self.clear()
            if self.searching:
                self.restart_run()

        if held:
            value = 0
        elif self.n == 0:
            value = 1
        else:
            z = y_i * self.s_i + y_q * self.s_q
            power = self.s_i * self.s_i + self.s_q * self.s_q
            value = 1 if 2 * self.n * z > power else -1 if 2 * self.n * z < -power else 0
        if value and self.match_sym is None:
            if self.n < REF_COUNT:
                self.s_i += value * y_i
                self.s_q += value * y_q
                self.n += 1
            else:
                self.s_i += value * y_i - (self.s_i >> REF_SHIFT)
                self.s_q += value * y_q - (self.s_q >> REF_SHIFT)
        decision = Decision(sym, value, cycle, y_i, y_q)
        self.decisions.append(decision)
        if self.searching and self.number is not None:
            self.search(value, sym, cycle)
        return decision

    def restart_run(self) -> None:
        self.number = 0
        self.recent = []
        self.run_length = self.run_others = self.head_others = 0

    def search(self, value: int, sym: int, cycle: int) -> None:
        """Decision number i against the window of numbers i - M + 1 to i and the run of numbers 1 to i - M."""
        length = len(self.pattern)
        number = self.number
        self.number += 1
        self.recent = (self.recent + [value])[-(length + 1):]

        # the decision just ahead of the window joins the run, never the restart's own
        if number >= length + 1:
            other = int(self.recent[0] != 1)
            if HEAD_SKIP <= self.run_length < HEAD_LENGTH:
                self.head_others += other
            self.run_length = min(self.run_length + 1, RUN_STOP)
            self.run_others = min(self.run_others + other, RUN_STOP)
        if number < length - 1:
            return
        window = self.recent[-length:]
        count = sum(1 for m in range(length) if window[m] == self.pattern[m])
        negated = sum(1 for m in range(length) if window[m] == -self.pattern[m])
        stopped = RUN_STOP in (self.run_length, self.run_others)
        qualified = (self.run_length >= RUN_MIN and self.head_others <= HEAD_OTHERS
                     and RUN_TOLERANCE * self.run_others <= self.run_length and not stopped)
        if count >= self.minimum and qualified:
            self.match_sym, self.match_cycle = sym, cycle + MATCH_DELAY
        elif count >= self.minimum:
            self.refused_sym, self.refused_cycle, self.refusal = sym, cycle, "run"
        elif negated >= self.negated_minimum:
            self.refused_sym, self.refused_cycle, self.refusal = sym, cycle, "negated"

    def clear(self) -> None:
        if self.match_sym is None:
            self.s_i = self.s_q = 0
            self.n = 0

    def held(self) -> None:
        """A gain step restarts the reference and the run, after the prompt of its own cycle."""
        self.clear()
        if self.searching and self.number is not None:
            self.restart_run()


def prompt_lanes(cfg, acq) -> np.ndarray:
    """Prompt mask of the acq stream: tap p, use_lag, valid and framed, from the first symbol start on."""
    framed = acq.valid & acq.framed
    prompt = (acq.tap == int(cfg.peak_tap)) & acq.use_lag & framed[:, None]

    # a tap-p lane ahead of the first symbol start belongs to no symbol
    starts = np.flatnonzero((acq.sym_start & acq.valid[:, None]).reshape(-1))
    first_start = int(starts[0]) if starts.size else prompt.size
    prompt.reshape(-1)[:first_start] = False
    return prompt


def signed40(value: int) -> int:
    value = int(value) & TIME_MASK
    return value - (1 << 40) if value >> 39 else value


def wrap32(value: int) -> int:
    value = int(value) & WORD_MASK
    return value - (1 << 32) if value >> 31 else value


def rounded_mean(total: int, count: int) -> int:
    return (2 * total + count) // (2 * count)


def symbol_values(records) -> tuple[list[int], list[int], list[int]]:
    """x(j), f(j) and u(j) of every record, in record order."""
    t_0 = records[0].start_time
    xs, fs, us = [], [], []
    unwrapped = 0
    for j, record in enumerate(records):
        xs.append(signed40(record.start_time - t_0) * 256 + record.mu)
        fs.append(wrap32(record.nco_freq))
        if j:
            previous = records[j - 1]
            samples = (signed40(record.start_time - previous.start_time) >> 6) & SAMPLE_COUNT_MASK
            expected = fs[j - 1] * samples
            step = expected + wrap32(record.nco_phase - previous.nco_phase - expected)
            unwrapped = wrap64(unwrapped + step)
        us.append(unwrapped)
    return xs, fs, us


def wrap64(value: int) -> int:
    value &= (1 << 64) - 1
    return value - (1 << 64) if value >> 63 else value


class ItcSfd:
    def __init__(self):
        self.reset()

    def reset(self) -> None:
        self.result: SfdResult | None = None
        self.refused: tuple = (None, None, None)

    def decide(self, cfg, acq) -> tuple[list[Decision], int | None, int | None]:
        """Decisions of every prompt lane and the match: (decisions, match symbol k, match cycle).

        Deciding goes on after the match with the reference frozen.
        """
        decider = Decider(cfg)
        framed = acq.valid & acq.framed
        held = framed & acq.hold
        prompt = prompt_lanes(cfg, acq)
        for row in np.flatnonzero(held | prompt.any(axis=1)).tolist():
            lanes = np.flatnonzero(prompt[row])
            if lanes.size:
                lane = int(lanes[0])
                decider.prompt(int(acq.y_i[row, lane]), int(acq.y_q[row, lane]), bool(held[row]),
                               int(acq.sym[row, lane]), acq.offset + row + DECISION_DELAY, bool(acq.seeded[row]))
            if held[row]:
                decider.held()
        self.refused = (decider.refused_sym, decider.refused_cycle, decider.refusal)
        return decider.decisions, decider.match_sym, decider.match_cycle

    @staticmethod
    def reference(cfg, records, accumulation, marker_sym: int):
        """(a8, centre) of the accumulated symbols, relative to t_0 of the first record."""
        period = 8 * int(cfg.code_len)
        count = int(accumulation.count)
        first = int(accumulation.first_sym)
        last = int(accumulation.last_sym)
        index = {record.sym: position for position, record in enumerate(records)}
        xs, fs, us = symbol_values(records)
        span = [index[(first + k) & SYM_MASK] for k in range(count)]
        sum_x = sum(xs[j] for j in span)
        u_f = us[span[0]]
        sum_u = sum(wrap64(us[j] - u_f) for j in span)
        sum_f = sum(fs[j] for j in span)
        mean_x = rounded_mean(sum_x, count)
        mean_u = rounded_mean(sum_u, count)
        mean_f = rounded_mean(sum_f, count)
        t_0 = records[0].start_time
        centre = Centre(time=(t_0 + ((mean_x + (1 << 7)) >> 8)) & TIME_MASK,
                        phase=(records[0].nco_phase + u_f + mean_u) & WORD_MASK,
                        freq=mean_f & WORD_MASK)
        marker = records[index[marker_sym]]
        rate = wrap32(marker.rate)
        period12 = (1 << 18) * period - ((64 * period * rate + (1 << 19)) >> 20)
        distance = ((marker_sym - first) & SYM_MASK) + ((marker_sym - last) & SYM_MASK)
        a8 = mean_x + ((distance * period12 + (1 << 4)) >> 5)
        return a8, centre

    def run(self, cfg, acq, records, fpd_result, accumulation, decisions=None) -> SfdResult:
        if decisions is None:
            decisions, match_sym, match_cycle = self.decide(cfg, acq)
        else:
            given = decisions
            decisions, match_sym, match_cycle = given[:3]
            refusal = tuple(given[3]) if len(given) > 3 else ()
            self.refused = (refusal + (None, None, None))[:3]
        refused_sym, refused_cycle, refusal = self.refused
        if match_sym is None and refused_cycle is not None:
            # a refusal ends the search with a short CIR and no marker
            matched = next(index for index, decision in enumerate(decisions) if decision.cycle == refused_cycle) + 1
            self.result = SfdResult(refused_cycle + REFUSAL_DELAY, None, True, 0, None, None,
                                    list(decisions[:matched]), list(decisions[matched:]),
                                    refused_sym=refused_sym, refused_cycle=refused_cycle, refusal=refusal)
            return self.result
        if match_sym is None:
            self.result = SfdResult(None, None, False, 0, None, None, list(decisions))
            return self.result
        matched = next(index for index, decision in enumerate(decisions) if decision.cycle == match_cycle) + 1
        decisions, after_match = list(decisions[:matched]), list(decisions[matched:])
        marker_sym = (match_sym + 1) & SYM_MASK
        marker = next((record for record in records if record.sym == marker_sym), None)
        length = int(cfg.sfd_len)
        done_seen = accumulation.done_cycle is not None and accumulation.done_cycle < match_cycle
        last = accumulation.last_sym if accumulation.final_sym is None else accumulation.final_sym
        short = (not done_seen
                 or ((last - (marker_sym - length - wrap_margin(cfg))) & SYM_MASK) < (1 << 15))
        inputs = [match_cycle + RESULT_DELAY, None if marker is None else marker.cycle + RECORD_DELAY]
        if not short:
            inputs.append(None if fpd_result is None else fpd_result.cycle + RESULT_DELAY)
        cycle = None if any(value is None for value in inputs) else max(inputs) + REFERENCE_DELAY
        timestamp = 0
        centre = Centre()
        reference = None
        if not short and marker is not None and fpd_result is not None:
            reference, centre = self.reference(cfg, records, accumulation, marker_sym)
            timestamp = (records[0].start_time + ((reference + (1 << 7)) >> 8)
                         + 64 * (int(cfg.peak_tap) + fpd_result.fp_offset) + fpd_result.fp_frac) & TIME_MASK
        self.result = SfdResult(cycle, match_cycle, short, timestamp, marker_sym, marker, decisions,
                                after_match, centre, reference)
        return self.result
