"""itc_cir: Trigg-Leach smoothing of every lag in bank 1, coherent accumulation into bank 0, lock,
status and the two read ports."""

from __future__ import annotations

from dataclasses import dataclass, field

import numpy as np

from .timebase import LANES

CIR_BITS = 24
CIR_MASK = (1 << CIR_BITS) - 1
RETURN_DELAY = 6
LOCK_DELAY = 2
COUNT_DELAY = 2
DONE_DELAY = 10
SYM_MASK = (1 << 16) - 1
TAPS_PER_WORD = 8

WAIT, RUN, DONE, OWE = range(4)


def wrap24(values):
    values = np.asarray(values, dtype=np.int64) & CIR_MASK
    return np.where(values >> (CIR_BITS - 1), values - (1 << CIR_BITS), values)


def owed_tap(cfg) -> int:
    """Tap (p - 1) mod N, which a symbol with an early slip does not hold."""
    return (int(cfg.peak_tap) - 1) % (8 * int(cfg.code_len))


def slip_taps(cfg) -> tuple[int, int]:
    """Taps (p - 2) mod N and (p - 1) mod N, which bank 0 takes from the neighbours of an early slip."""
    return (owed_tap(cfg) - 1) % (8 * int(cfg.code_len)), owed_tap(cfg)


def straddled(tap: np.ndarray, period: int, before: int) -> np.ndarray:
    """Lanes of tap `before` followed by a lane two taps on: the lane ahead of the lead sample of an early slip."""
    out = np.zeros(tap.size, dtype=bool)
    out[:-1] = (tap[:-1] == before) & (tap[1:] == (before + 2) % period)
    return out


def slip_sum(hits: list[tuple[int, int] | None], owed: tuple[int, int] | None) -> tuple[int, int]:
    """Sum of one slip tap over the accumulated symbols in order, each entry the (I, Q) of its hit or None.

    A symbol without a hit takes the mean of the hits on either side, rounded down, or the later hit alone
    when no earlier symbol of the accumulation has one. `owed` is the first hit after the accumulation, which
    makes up the symbols before it and is not accumulated itself.
    """
    total = [0, 0]
    earlier = None
    missing = 0
    for value in list(hits) + [owed]:
        if value is None:
            missing += 1
            continue
        for part in range(2):
            mean = value[part] if earlier is None else (earlier[part] + value[part]) >> 1
            total[part] += missing * mean
        if value is not owed:
            total[0] += value[0]
            total[1] += value[1]
        missing = 0
        earlier = value
    return total[0], total[1]


def accumulation_shift(symbols: int) -> int:
    symbols = int(symbols)
    if symbols <= 1:
        return 0
    return max(0, (symbols - 1).bit_length() - 10)


@dataclass
class TlState:
    """Trigg-Leach state of one receive, batched over a leading axis."""

    ef: np.ndarray
    ea: np.ndarray

    @classmethod
    def zeros(cls, batch: int, period: int) -> "TlState":
        return cls(np.zeros((batch, period), dtype=np.int64), np.zeros((batch, period), dtype=np.int64))


def tl_update(ef, ea, eps, shift: int):
    return ef + ((eps - ef) >> shift), ea + ((np.abs(eps) - ea) >> shift)


def tl_pass(eps: np.ndarray, engaged: np.ndarray, updated: np.ndarray, period: int, shift: int,
            state: TlState | None = None):
    """Returned e_f and e_a of every lag, in stream order.

    eps, engaged and updated have shape (batch, lags), the first lag on tap 0 and every lag one tap
    further. Returns (ef, ea, state).
    """
    batch, lags = eps.shape
    if state is None:
        state = TlState.zeros(batch, period)
    blocks = -(-lags // period)
    padded = blocks * period

    def blocked(values, fill):
        out = np.full((batch, padded), fill, dtype=values.dtype)
        out[:, :lags] = values
        return out.reshape(batch, blocks, period)

    eps_b = blocked(eps, 0)
    engaged_b = blocked(engaged, False)
    updated_b = blocked(updated & engaged, False)
    ef_out = np.zeros((batch, blocks, period), dtype=np.int64)
    ea_out = np.zeros((batch, blocks, period), dtype=np.int64)
    ef, ea = state.ef, state.ea
    for block in range(blocks):
        new_ef, new_ea = tl_update(ef, ea, eps_b[:, block], shift)
        update = updated_b[:, block]
        ef = np.where(update, new_ef, ef)
        ea = np.where(update, new_ea, ea)
        show = engaged_b[:, block]
        ef_out[:, block] = np.where(show, ef, 0)
        ea_out[:, block] = np.where(show, ea, 0)
    state = TlState(ef, ea)
    return ef_out.reshape(batch, padded)[:, :lags], ea_out.reshape(batch, padded)[:, :lags], state


@dataclass
class TlBank:
    """Bank 1 after the Trigg-Leach pass: e_f signed and e_a unsigned per tap, where written is set."""

    ef: np.ndarray
    ea: np.ndarray
    written: np.ndarray


@dataclass
class Returned:
    """cir_acq_tl by acq output index r, clock cycle = offset + r."""

    offset: int
    valid: np.ndarray
    tag: np.ndarray
    tap: np.ndarray
    ef: np.ndarray
    ea: np.ndarray
    bank: TlBank | None = None


def tl_bank(acq, cycles: int, period: int, ef: np.ndarray, ea: np.ndarray) -> TlBank:
    """Bank 1 from the returned state of the engaged lanes of the first `cycles` stream cycles.

    A visit is written only when the lane after it is in a valid cycle that is not framed, so the
    visit in flight at the first framed cycle, at a gap or at the end of the stream keeps its word
    as the previous visit left it.
    """
    valid = acq.valid[:cycles]
    unframed = np.repeat((valid & ~acq.framed[:cycles])[:, None], LANES, axis=1).reshape(-1)
    taps = acq.tap[:cycles].reshape(-1)
    engaged = unframed & (taps < period)
    word = np.where(engaged, taps // TAPS_PER_WORD, -1)

    # visits as runs of engaged lanes in one word
    follows = np.zeros(engaged.size, dtype=bool)
    follows[:-1] = unframed[1:]
    same = np.zeros(engaged.size, dtype=bool)
    same[:-1] = engaged[1:] & (word[1:] == word[:-1])
    last_lane = engaged & ~same
    written_visit = last_lane & follows
    visit = np.cumsum(np.concatenate([[True], ~same[:-1]]))
    written_lanes = np.flatnonzero(engaged & np.isin(visit, visit[written_visit]))

    bank_ef = np.zeros(period, dtype=np.int64)
    bank_ea = np.zeros(period, dtype=np.int64)
    written = np.zeros(period, dtype=bool)
    for number in np.unique(word[written_lanes]).tolist():
        written[TAPS_PER_WORD * number:TAPS_PER_WORD * (number + 1)] = True
    last = written_lanes[::-1][np.unique(taps[written_lanes][::-1], return_index=True)[1]]
    bank_ef[taps[last]] = ef.reshape(-1)[last]
    bank_ea[taps[last]] = ea.reshape(-1)[last]
    return TlBank(bank_ef, bank_ea, written)


@dataclass
class Accumulation:
    """Outcome of the accumulation operator; cycles are clock cycles."""

    bank_i: np.ndarray
    bank_q: np.ndarray
    count: int
    done_cycle: int | None
    lock_cycle: int | None
    last_sym: int
    first_sym: int | None
    symbols: list[int] = field(default_factory=list)
    final_sym: int | None = None
    owed: int = 0
    owed_lanes: list[int] = field(default_factory=list)
    cut: str | None = None
    cut_cycle: int | None = None
    restarts: list[int] = field(default_factory=list)
    count_events: list[tuple[int, int]] = field(default_factory=list)

    def count_at(self, cycle: int) -> int:
        value = 0
        for when, count in self.count_events:
            if when <= cycle:
                value = count
        return value


class ItcCir:
    """Engine of both banks as functions of the acq_unit_stream of one receive."""

    def __init__(self):
        self.reset()

    def reset(self) -> None:
        """The engine model keeps no state between receives."""

    @staticmethod
    def owned(cycle: int, start: int, abort: int | None = None) -> bool:
        """Ownership of both banks in a cycle, from the cycle after start up to the abort cycle."""
        return start < cycle and (abort is None or cycle <= abort)

    @staticmethod
    def apb_refused(cycle: int, start: int, abort: int | None = None) -> bool:
        """An APB tap read in this cycle answers err: the banks are owned or start is pulsed."""
        return cycle == start or ItcCir.owned(cycle, start, abort)

    @staticmethod
    def apb_read(refused: bool, values_i, values_q, tap: int, imag: bool) -> tuple[int, bool]:
        """Answer of the APB tap port: (data, err), the 24-bit field sign-extended to 32 bits."""
        if refused:
            return 0, True
        value = int(values_q[tap] if imag else values_i[tap]) & CIR_MASK
        if value >> (CIR_BITS - 1):
            value -= 1 << CIR_BITS
        return value & 0xFFFFFFFF, False

    def trigg_leach(self, cfg, acq, stop: int | None = None) -> Returned:
        """Return stream of the Trigg-Leach pass over acq output indices below stop, and bank 1 after it."""
        period = 8 * int(cfg.code_len)
        cycles = acq.cycles if stop is None else min(stop, acq.cycles)
        tap = acq.tap[:cycles]
        valid = acq.valid[:cycles]
        engaged_cycle = valid & ~acq.framed[:cycles]
        engaged = np.repeat(engaged_cycle[:, None], LANES, axis=1) & (tap < period)
        updated = engaged & ~acq.hold[:cycles, None] & acq.use_lag[:cycles]
        ef = np.zeros((cycles, LANES), dtype=np.int64)
        ea = np.zeros((cycles, LANES), dtype=np.int64)
        first = np.flatnonzero(valid)
        if first.size:
            origin = LANES * int(first[0])
            lags = LANES * cycles - origin
            flat_ef, flat_ea, _ = tl_pass(acq.eps[:cycles].reshape(1, -1)[:, origin:],
                                          engaged.reshape(1, -1)[:, origin:],
                                          updated.reshape(1, -1)[:, origin:], period, int(cfg.rho_shift))
            ef.reshape(-1)[origin:origin + lags] = flat_ef[0]
            ea.reshape(-1)[origin:origin + lags] = flat_ea[0]
        bank = tl_bank(acq, cycles, period, ef, ea)
        return Returned(acq.offset + RETURN_DELAY, valid.copy(), acq.tag[:cycles].copy(), tap.copy(), ef, ea, bank)

    def accumulate(self, cfg, acq) -> Accumulation:
        """The accumulation operator over the whole acq stream, lane by lane in stream order."""
        period = 8 * int(cfg.code_len)
        target = int(cfg.acc_symbols)
        lock_target = int(cfg.lock_symbols)
        shift = accumulation_shift(target)
        valid = acq.valid
        hold = acq.hold
        framed = acq.framed
        seeded = acq.seeded
        sequence = np.zeros(valid.size, dtype=bool) if acq.sts is None else acq.sts.any(axis=1)

        # a sequence cycle changes no accumulation state, apart from ending OWE
        plain = np.repeat((valid & ~sequence)[:, None], LANES, axis=1).reshape(-1)
        starts_flat = np.flatnonzero(acq.sym_start.reshape(-1) & plain)
        held_rows = np.flatnonzero(valid & hold & ~sequence)

        state = WAIT
        count = 0
        lock_cycle = None
        done_cycle = None
        last_sym = 0
        first_sym = None
        running_from = None
        running_to = None
        symbols: list[int] = []
        restarts: list[int] = []
        count_events: list[tuple[int, int]] = []
        sym_flat = acq.sym.reshape(-1)
        position = 0
        cursor = 0

        tap_flat = acq.tap.reshape(-1)
        use_flat = acq.use_lag.reshape(-1)
        slips = slip_taps(cfg)
        words = {tap // TAPS_PER_WORD for tap in slips}
        cut_lane = straddled(tap_flat, period, slips[0])
        hit_flat = plain & use_flat & np.isin(tap_flat, slips) & ~cut_lane
        owed = 0
        owed_lanes: list[int] = []
        final_sym = None
        cut = None
        cut_cycle = None

        def owed_taps(low, high):
            """Slip taps whose last accumulated symbols in [low, high) have no hit."""
            bounds = starts_flat[(starts_flat >= low) & (starts_flat <= high)]
            last = bounds[-2:]
            lanes = np.arange(last[0], last[1])
            return [tap for tap in slips if not np.any(hit_flat[lanes] & (tap_flat[lanes] == tap))]

        def owe(lane, pending):
            """Scan from the lane that completed the count; returns (WAIT, held lane), (DONE, DONE lane, owed
            lanes, final_sym), (cut, cut lane, owed lanes) when a sequence cycle or a gap ends it, or (None,)
            at the end of the stream."""
            pending = set(pending)
            taken = []
            last = None
            closing = None
            total = tap_flat.size
            while lane < total:
                row = lane // LANES
                if sequence[row]:
                    return ("sequence", lane, taken)
                if not valid[row]:
                    # the visit that runs into the gap is not written
                    visit = lane - 1
                    word = tap_flat[visit] // TAPS_PER_WORD
                    if word in words:
                        while visit >= 0 and tap_flat[visit] // TAPS_PER_WORD == word:
                            visit -= 1
                    return ("gap", lane, [taken_lane for taken_lane in taken if taken_lane <= visit])
                if hold[row]:
                    return (WAIT, lane)
                word = tap_flat[lane] // TAPS_PER_WORD
                if pending and word in words and hit_flat[lane] and int(tap_flat[lane]) in pending:
                    taken.append(lane)
                    pending.discard(int(tap_flat[lane]))
                    last = int(sym_flat[lane])
                    closing = word
                elif not pending and word != closing:
                    # only the rest of the closing visit is engaged, even when the next word is the other slip word
                    return (DONE, lane, taken, last)
                lane += 1
            return (None,)

        def lock(at_row):
            nonlocal lock_cycle
            if lock_cycle is None:
                lock_cycle = acq.offset + at_row + LOCK_DELAY

        while state != DONE:
            if state == WAIT:
                found = None
                while position < starts_flat.size:
                    sample = int(starts_flat[position])
                    row = sample // LANES
                    position += 1
                    if sample < cursor:
                        continue
                    if valid[row] and framed[row] and seeded[row] and not hold[row]:
                        found = sample
                        break
                if found is None:
                    break
                state = RUN
                count = 0
                running_from = found
                first_sym = int(sym_flat[found])
                symbols = [first_sym]
                count_events.append((acq.offset + found // LANES + COUNT_DELAY, 0))
                if lock_target == 0:
                    lock(found // LANES)
                cursor = found + 1
                continue

            # run: the next held lane or the next symbol start, whichever comes first
            next_start = None
            while position < starts_flat.size:
                sample = int(starts_flat[position])
                if sample >= cursor:
                    next_start = sample
                    break
                position += 1
            held_index = np.searchsorted(held_rows, cursor // LANES)
            next_held = None
            if held_index < held_rows.size:
                next_held = max(LANES * int(held_rows[held_index]), cursor)
            if next_held is not None and (next_start is None or next_held <= next_start):
                restarts.append(acq.offset + next_held // LANES)
                count = 0
                count_events.append((acq.offset + next_held // LANES + COUNT_DELAY, 0))
                state = WAIT
                cursor = next_held + 1
                continue
            if next_start is None:
                break
            position += 1
            count += 1
            last_sym = (int(sym_flat[next_start]) - 1) & SYM_MASK
            row = next_start // LANES
            count_events.append((acq.offset + row + COUNT_DELAY, count))
            if count == lock_target:
                lock(row)
            if count == target:
                lock(row)
                pending = owed_taps(running_from, next_start)
                owed = len(pending)
                if not owed:
                    state = DONE
                    final_sym = last_sym
                    done_cycle = acq.offset + row + DONE_DELAY
                    running_to = next_start
                    break
                outcome = owe(next_start, pending)
                if outcome[0] == WAIT:
                    restarts.append(acq.offset + outcome[1] // LANES)
                    count = 0
                    count_events.append((acq.offset + outcome[1] // LANES + COUNT_DELAY, 0))
                    state = WAIT
                    cursor = outcome[1] + 1
                    continue
                state = DONE
                if outcome[0] == DONE:
                    _, done_lane, owed_lanes, final_sym = outcome
                    done_cycle = acq.offset + done_lane // LANES + DONE_DELAY
                    running_to = next_start
                elif outcome[0] is not None:
                    cut, cut_lane, owed_lanes = outcome
                    cut_cycle = acq.offset + cut_lane // LANES
                    running_to = next_start
                break
            symbols.append(int(sym_flat[next_start]))
            cursor = next_start + 1

        # bank 0 as the engine leaves it once the count is complete, also after a cut OWE, which gives no acc_done
        bank_i = np.zeros(period, dtype=np.int64)
        bank_q = np.zeros(period, dtype=np.int64)
        if running_to is not None:
            # every lane from the start that entered RUN up to the start that completed the count, with the two
            # slip taps made up per symbol from their hits and the owed lanes after them
            span = np.arange(running_from, running_to)
            taps = tap_flat[span]
            update = use_flat[span] & plain[span] & (taps < period) & ~np.isin(taps, slips)
            np.add.at(bank_i, taps[update], acq.y_i.reshape(-1)[span][update] >> shift)
            np.add.at(bank_q, taps[update], acq.y_q.reshape(-1)[span][update] >> shift)
            bounds = starts_flat[(starts_flat >= running_from) & (starts_flat < running_to)]
            for tap in slips:
                hits: list[tuple[int, int] | None] = [None] * bounds.size
                for lane in span[hit_flat[span] & (tap_flat[span] == tap)].tolist():
                    number = int(np.searchsorted(bounds, lane, side="right")) - 1
                    hits[number] = (int(acq.y_i.reshape(-1)[lane]) >> shift, int(acq.y_q.reshape(-1)[lane]) >> shift)
                owed_hit = None
                for lane in owed_lanes:
                    if tap_flat[lane] == tap:
                        owed_hit = (int(acq.y_i.reshape(-1)[lane]) >> shift, int(acq.y_q.reshape(-1)[lane]) >> shift)
                value_i, value_q = slip_sum(hits, owed_hit)
                bank_i[tap] += value_i
                bank_q[tap] += value_q
            bank_i = wrap24(bank_i)
            bank_q = wrap24(bank_q)
        return Accumulation(bank_i=bank_i, bank_q=bank_q, count=count, done_cycle=done_cycle,
                            lock_cycle=lock_cycle, last_sym=last_sym, first_sym=first_sym, symbols=symbols,
                            restarts=restarts, count_events=count_events, final_sym=final_sym,
                            owed=owed, owed_lanes=owed_lanes, cut=cut, cut_cycle=cut_cycle)
