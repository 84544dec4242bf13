"""Reference of the CIR engine, written from the CIR specification.

It walks the correlator stream lane by lane and keeps the banks as word images, so the
first-visit rule, the dropped visits and the undefined words after reset are explicit.
"""

from __future__ import annotations

from dataclasses import dataclass, field

import numpy as np

LANES = 3
TAPS_PER_WORD = 8
WORDS = 128
CIR_W = 24
TL_W = 24
CORR_W = 14
CHIP_NS = 8
TL_LATENCY = 6
LOCK_LATENCY = 2
DONE_LATENCY = 10
SYM_MOD = 1 << 16
ACC_SHIFT_FREE = 1024


def wrap(value: int, bits: int) -> int:
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


@dataclass
class Config:
    length: int
    acc_symbols: int
    lock_symbols: int
    rho_shift: int

    @property
    def taps(self) -> int:
        return CHIP_NS * self.length


@dataclass
class Stream:
    """One row per cycle of acq_cir_stream; lane arrays have shape (cycles, 3)."""

    valid: np.ndarray
    hold: np.ndarray
    framed: np.ndarray
    seeded: np.ndarray
    sym: np.ndarray
    use_lag: np.ndarray
    sym_start: np.ndarray
    tap: np.ndarray
    y_i: np.ndarray
    y_q: np.ndarray
    eps: np.ndarray

    @property
    def cycles(self) -> int:
        return len(self.valid)


@dataclass
class Result:
    tl: dict = field(default_factory=dict)          # input cycle -> [(tap, ef, ea)] * 3
    lock_cycle: int | None = None                   # cycle in which lock is first seen high
    done_cycle: int | None = None                   # cycle of the acc_done pulse
    acc_count: int = 0
    last_sym: int = 0
    restarts: int = 0
    banks: list = field(default_factory=lambda: [[None] * WORDS, [None] * WORDS])


def acc_shift(acc_symbols: int) -> int:
    if acc_symbols <= ACC_SHIFT_FREE:
        return 0
    return max(0, (acc_symbols - 1).bit_length() - 10)


def run(cfg: Config, stream: Stream) -> Result:
    """Model one receive: start before cycle 0, stream cycles 0.., no abort inside."""
    res = Result()
    n_taps = cfg.taps
    target = cfg.acc_symbols if cfg.acc_symbols else 1
    shift = acc_shift(cfg.acc_symbols)
    visited = [set(), set()]
    state = "WAIT"
    count = 0
    lock = False
    visit = None            # [bank, word, values, trigg]
    prev_engaged = False
    prev_key = None

    def close_visit(drop: bool) -> None:
        nonlocal visit
        if visit is not None and not drop:
            res.banks[visit[0]][visit[1]] = list(visit[2])
        visit = None

    for c in range(stream.cycles):
        valid = bool(stream.valid[c])
        hold = bool(stream.hold[c])
        framed = bool(stream.framed[c])
        seeded = bool(stream.seeded[c])
        lanes_out = []
        sym_inc = 0
        for l in range(LANES):
            tap = int(stream.tap[c, l])
            sym_start = bool(stream.sym_start[c, l])
            if sym_start and l > 0:
                sym_inc = 1
            lane_sym = (int(stream.sym[c]) + sym_inc) % SYM_MOD
            engaged = False
            trigg = False
            restart = False
            if valid and not framed and tap < n_taps:
                engaged = True
                trigg = True
            if valid and framed:
                if state == "WAIT":
                    if seeded and sym_start and not hold:
                        state = "RUN"
                        count = 0
                        visited[0] = set()
                        engaged = tap < n_taps
                        if cfg.lock_symbols == 0 and not lock:
                            lock = True
                            res.lock_cycle = c + LOCK_LATENCY
                elif state == "RUN":
                    if hold:
                        restart = True
                        res.restarts += 1
                        state = "WAIT"
                        count = 0
                    elif sym_start:
                        count += 1
                        res.acc_count = count
                        res.last_sym = (lane_sym - 1) % SYM_MOD
                        finish = count >= target
                        if (count >= cfg.lock_symbols or finish) and not lock:
                            lock = True
                            res.lock_cycle = c + LOCK_LATENCY
                        if finish:
                            state = "DONE"
                            res.done_cycle = c + DONE_LATENCY
                        else:
                            engaged = tap < n_taps
                    else:
                        engaged = tap < n_taps
            if restart:
                res.acc_count = 0
            bank = 1 if trigg else 0
            key = (bank, tap // TAPS_PER_WORD)

            # visit boundaries
            if visit is not None and (not engaged or not prev_engaged or key != prev_key):
                drop = restart or not valid or (visit[3] and framed)
                close_visit(drop)
            if engaged and visit is None:
                word = tap // TAPS_PER_WORD
                if word in visited[bank]:
                    image = res.banks[bank][word]
                    if image is None:
                        raise AssertionError(f"cycle {c}: read of unwritten word {word} in bank {bank}")
                    values = list(image)
                else:
                    values = [(0, 0)] * TAPS_PER_WORD
                    visited[bank].add(word)
                visit = [bank, word, values, trigg]

            # lane operator
            out = (tap, 0, 0)
            if engaged:
                slot = tap % TAPS_PER_WORD
                old_i, old_q = visit[2][slot]
                update = bool(stream.use_lag[c, l]) and not (trigg and hold)
                if update:
                    if trigg:
                        eps = int(stream.eps[c, l])
                        new_i = old_i + ((eps - old_i) >> cfg.rho_shift)
                        new_q = old_q + ((abs(eps) - old_q) >> cfg.rho_shift)
                        assert -(1 << 23) <= new_i < (1 << 23) and 0 <= new_q < (1 << 24)
                    else:
                        new_i = wrap(old_i + (int(stream.y_i[c, l]) >> shift), CIR_W)
                        new_q = wrap(old_q + (int(stream.y_q[c, l]) >> shift), CIR_W)
                    visit[2][slot] = (new_i, new_q)
                    if trigg:
                        out = (tap, new_i, new_q)
                elif trigg:
                    out = (tap, old_i, old_q)
            lanes_out.append(out)
            prev_engaged = engaged
            prev_key = key
        if valid:
            res.tl[c] = lanes_out
    close_visit(False)
    return res


def bank_taps(image: list, n_taps: int) -> list:
    """Flatten a bank image to taps 0..n_taps-1, None where undefined."""
    taps = []
    for t in range(n_taps):
        word = image[t // TAPS_PER_WORD]
        taps.append(None if word is None else word[t % TAPS_PER_WORD])
    return taps
