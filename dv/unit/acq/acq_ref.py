"""Reference for the correlator and acquisition unit, written from doc/acq.rst."""

from __future__ import annotations

from dataclasses import dataclass, field

import numpy as np

LANES = 3
CHIP_NS = 8
TB_STEP = 192
UNITS = 64
TIME_MASK = (1 << 40) - 1
SYM_MASK = (1 << 16) - 1
TL_MAX = (1 << 23) - 1
TL_MIN = -(1 << 23)
MEAN_SHIFT = 5
FILL_CYCLES = 1 << MEAN_SHIFT
EXTRA_STAGES = 8
PHASE_CYCLES = 18


@dataclass
class Config:
    length: int
    pos: int
    neg: int
    kappa: int = 0xC0
    rho_shift: int = 2
    lam: int = 0x0C
    warmup: int = 4
    dwell: int = 2
    window_enable: int = 0
    window_ns: int = 4
    phase_valid: int = 0
    phase_time: int = 0
    period_ns: int = 0
    tag_start: int = 0
    abort_at: int = 0
    tl_latency: int = 3


@dataclass
class Stream:
    """Per input cycle: flags (cycles,), lane flags and samples (cycles, 3)."""

    valid: np.ndarray
    hold: np.ndarray
    framed: np.ndarray
    seeded: np.ndarray
    use_lag: np.ndarray
    sym_start: np.ndarray
    xi: np.ndarray
    xq: np.ndarray

    @property
    def cycles(self) -> int:
        return int(self.valid.size)


@dataclass
class Expected:
    lanes: dict = field(default_factory=dict)
    detections: list = field(default_factory=list)
    arm_events: list = field(default_factory=list)
    stats: dict = field(default_factory=dict)


def chips(cfg: Config) -> np.ndarray:
    code = np.zeros(cfg.length, dtype=np.int64)
    for k in range(cfg.length):
        p = (cfg.pos >> k) & 1
        n = (cfg.neg >> k) & 1
        if p and not n:
            code[k] = 1
        elif n and not p:
            code[k] = -1
    return code


def latency(length: int) -> tuple[int, int]:
    """Return (e, D): the input delay in samples and the span in cycles."""
    e = (length - 1) % 3
    d = (8 * (length - 1) + e) // 3
    return e, d


def to_words(stream: Stream) -> np.ndarray:
    """Player words {valid, hold, framed, seeded, lane2, lane1, lane0}, lane = {use_lag, sym_start, i, q}."""
    words = []
    for c in range(stream.cycles):
        word = int(stream.valid[c])
        word = (word << 1) | int(stream.hold[c])
        word = (word << 1) | int(stream.framed[c])
        word = (word << 1) | int(stream.seeded[c])
        for lane in reversed(range(LANES)):
            word = (word << 1) | int(stream.use_lag[c, lane])
            word = (word << 1) | int(stream.sym_start[c, lane])
            word = (word << 7) | (int(stream.xi[c, lane]) & 0x7F)
            word = (word << 7) | (int(stream.xq[c, lane]) & 0x7F)
        words.append(word)
    return words


def _ceil_shift(value: int, shift: int) -> int:
    return -((-value) >> shift)


def _window_prefix(flags: np.ndarray) -> np.ndarray:
    return np.concatenate(([0], np.cumsum(flags.astype(np.int64))))


def expected(cfg: Config, stream: Stream, slots: int) -> Expected:
    """Every output slot o (cycle o after start) and the detections."""
    length = cfg.length
    taps = CHIP_NS * length
    e, d = latency(length)
    code = chips(cfg)
    span = CHIP_NS * (length - 1) + LANES

    cycles = stream.cycles
    in_op = np.ones(cycles, dtype=bool)
    if cfg.abort_at:
        in_op[cfg.abort_at:] = False
    samples = 3 * cycles
    sample_cycle = np.arange(samples) // 3
    valid_s = np.repeat(stream.valid.astype(bool) & in_op, 3)
    hold_s = np.repeat(stream.hold.astype(bool) & in_op, 3)
    framed_s = np.repeat(stream.framed.astype(bool) & in_op, 3)
    seeded_s = np.repeat(stream.seeded.astype(bool) & in_op, 3)
    xi = stream.xi.reshape(-1).astype(np.int64)
    xq = stream.xq.reshape(-1).astype(np.int64)
    use_lag = stream.use_lag.reshape(-1).astype(bool)
    sym_start = stream.sym_start.reshape(-1).astype(bool)
    del sample_cycle

    valid_p = _window_prefix(valid_s)
    hold_p = _window_prefix(hold_s)
    framed_p = _window_prefix(framed_s)
    seeded_p = _window_prefix(seeded_s)

    def span_count(prefix, first):
        last = min(first + span, samples)
        return int(prefix[last] - prefix[first])

    out = Expected()
    tap_state = 0
    started = False
    seen = False
    sym_state = SYM_MASK
    mean = [0, 0, 0]
    fill = 0
    warm = 0
    armed = False
    arm_time = 0
    warm_lags = cfg.warmup * taps

    for slot in range(slots):
        lag_cycle = slot - d - EXTRA_STAGES
        valid = False
        if lag_cycle >= 0 and 3 * lag_cycle + span <= samples:
            first = 3 * lag_cycle
            valid = span_count(valid_p, first) == span
        if cfg.abort_at and slot > cfg.abort_at:
            valid = False
        record = None
        if valid:
            first = 3 * lag_cycle
            record = {
                "hold": int(span_count(hold_p, first) > 0),
                "framed": int(span_count(framed_p, first) == span),
                "seeded": int(span_count(seeded_p, first) == span),
                "tag": (cfg.tag_start + TB_STEP * lag_cycle) & TIME_MASK,
                "lanes": [],
            }
            for lane in range(LANES):
                t = first + lane
                idx = t + CHIP_NS * np.arange(length)
                yi = int(np.dot(code, xi[idx]))
                yq = int(np.dot(code, xq[idx]))
                record["lanes"].append({
                    "use_lag": int(use_lag[t]),
                    "sym_start": int(sym_start[t]),
                    "yi": yi,
                    "yq": yq,
                })

        # tap and symbol numbers
        go = started or valid
        tap = tap_state
        sym = sym_state
        for lane in range(LANES):
            flags = record["lanes"][lane] if record else {"use_lag": 0, "sym_start": 0}
            if flags["sym_start"]:
                tap = 0
                sym = (sym + 1) & SYM_MASK
                seen = True
            if record:
                flags["tap"] = tap if go else 0
                if lane == 0:
                    record["sym"] = sym
            step = tap + (flags["use_lag"] if seen else 1)
            tap = 0 if step == taps else step
        tap_state = tap if go else 0
        sym_state = sym
        started = go

        # statistic and warm-up
        qualified = bool(record) and not record["hold"] and not record["framed"]
        held = bool(record) and record["hold"]
        eps = [0, 0, 0]
        if held:
            mean = [0, 0, 0]
            fill = 0
            warm = 0
            if armed:
                out.arm_events.append((slot, False, 0))
            armed = False
        elif qualified:
            fill_done = fill == FILL_CYCLES
            for lane in range(LANES):
                lane_rec = record["lanes"][lane]
                energy = lane_rec["yi"] ** 2 + lane_rec["yq"] ** 2
                if fill_done:
                    value = energy - _ceil_shift(cfg.kappa * mean[lane], MEAN_SHIFT + 6)
                    eps[lane] = max(TL_MIN, min(TL_MAX, value))
                    mean[lane] = mean[lane] - (mean[lane] >> MEAN_SHIFT) + energy
                else:
                    mean[lane] += energy
            if not fill_done:
                fill += 1
            elif not armed:
                if warm + 2 >= warm_lags:
                    armed = True
                    arm_time = (record["tag"] + UNITS * (warm_lags - warm)) & TIME_MASK
                    out.arm_events.append((slot, True, arm_time))
                else:
                    warm += 3
        if record:
            for lane in range(LANES):
                record["lanes"][lane]["eps"] = eps[lane]
            out.lanes[slot] = record

    out.detections = _decide(cfg, out, slots)
    return out


def _decide(cfg: Config, out: Expected, slots: int) -> list:
    """Trigg-Leach stand-in of the testbench, then the detector, cycle by cycle."""
    taps = CHIP_NS * cfg.length
    sym_units = UNITS * taps
    ef_mem = np.zeros(1024, dtype=np.int64)
    ea_mem = np.zeros(1024, dtype=np.int64)
    returns = {}
    for slot, record in sorted(out.lanes.items()):
        if record["framed"]:
            continue
        lanes = []
        for lane in record["lanes"]:
            tap = lane["tap"]
            eps = lane["eps"]
            ef = int(ef_mem[tap])
            ea = int(ea_mem[tap])
            ef = ef + ((eps - ef) >> cfg.rho_shift)
            ea = ea + ((abs(eps) - ea) >> cfg.rho_shift)
            ef_mem[tap] = ef
            ea_mem[tap] = ea
            lanes.append((ef, ea))
        returns[slot + cfg.tl_latency + 1] = (record["tag"], lanes)

    arm_at = {slot - 1: (state, time) for slot, state, time in out.arm_events}
    armed = False
    arm_time = 0
    window_active = cfg.window_enable and cfg.phase_valid and cfg.period_ns != 0
    period = cfg.period_ns * UNITS
    half = cfg.window_ns * UNITS
    have_last = False
    last_tag = 0
    ready_at = None
    state = "search"
    centre = 0
    count = 0
    triple_hit = False
    centre_hit = False
    scan_left = 0
    scan_from = 0
    best = None
    detections = []
    stats = out.stats
    stats.update(candidates=0, scans=0, scan_moves=0, scan_ties=0, scan_ties_in_cycle=0, empty_scans=0, passes=0, side_passes=0,
                 drops=0, disarms=0, scan_disarms=0, first_hits=[])

    def signed(value):
        value &= TIME_MASK
        return value - (1 << 40) if value >> 39 else value

    def dwell_cycle(cycle, times, hits):
        """One returned cycle of the dwell symbol centred on centre."""
        nonlocal state, centre, count, triple_hit, centre_hit
        offsets = [signed(times[k] - centre) for k in range(LANES)]
        in_triple = [off in (-UNITS, 0, UNITS) for off in offsets]
        closing = any(off >= UNITS for off in offsets)
        hit_now = any(t and h for t, h in zip(in_triple, hits))
        centre_now = any(off == 0 and h for off, h in zip(offsets, hits))
        if closing:
            if triple_hit or hit_now:
                stats["passes"] += 1
                if not (centre_hit or centre_now):
                    stats["side_passes"] += 1
                if count + 1 == cfg.dwell:
                    detections.append((cycle + 1, centre))
                    state = "done"
                else:
                    centre = (centre + sym_units) & TIME_MASK
                    count += 1
                    triple_hit = False
                    centre_hit = False
            else:
                stats["drops"] += 1
                state = "search"
        else:
            triple_hit = triple_hit or hit_now
            centre_hit = centre_hit or centre_now

    def scan_lanes(cycle, lanes, times, hits, inside, first):
        """Scanned lanes from lane first on; at the end of the scan the candidate is taken."""
        nonlocal state, centre, count, triple_hit, centre_hit, scan_left, best
        for k in range(first, LANES):
            ef = lanes[k][0]
            if inside[k] and best is not None and ef == best[0]:
                stats["scan_ties"] += 1
                if best[1] - times[k] + UNITS * k in range(0, UNITS * LANES, UNITS):
                    stats["scan_ties_in_cycle"] += 1
            if inside[k] and (best is None or ef > best[0]):
                best = (ef, times[k])
            scan_left -= 1
            if scan_left == 0:
                break
        if scan_left:
            return
        if best is None:
            stats["empty_scans"] += 1
            state = "search"
            return
        if best[1] != ((scan_from + sym_units) & TIME_MASK):
            stats["scan_moves"] += 1
        if cfg.dwell == 0:
            detections.append((cycle + 1, best[1]))
            state = "done"
            return
        # the first dwell symbol takes the whole cycle that ends the scan
        centre = (best[1] + sym_units) & TIME_MASK
        count = 0
        triple_hit = False
        centre_hit = False
        state = "dwell"
        dwell_cycle(cycle, times, hits)

    for cycle in range(slots + cfg.tl_latency + 8):
        if cycle in arm_at:
            armed, arm_time = arm_at[cycle]
        if cfg.abort_at and cycle > cfg.abort_at:
            break
        if cycle not in returns or state == "done":
            continue
        tag, lanes = returns[cycle]
        contiguous = have_last and tag == ((last_tag + TB_STEP) & TIME_MASK)
        if window_active:
            have_last = True
            last_tag = tag
            if not contiguous:
                ready_at = cycle + PHASE_CYCLES
        times = [(tag + UNITS * k) & TIME_MASK for k in range(LANES)]
        hits = [ef > 0 and 16 * ef >= cfg.lam * ea for ef, ea in lanes]
        inside = []
        for k in range(LANES):
            if not window_active:
                inside.append(True)
                continue
            ok = ready_at is not None and cycle >= ready_at and contiguous
            delta = ((times[k] - cfg.phase_time) & TIME_MASK) % period
            inside.append(ok and (delta <= half or delta >= period - half))
        if state == "search":
            for k in range(LANES):
                lane_armed = armed and signed(times[k] - arm_time) >= 0
                if lane_armed and inside[k] and hits[k]:
                    stats["candidates"] += 1
                    stats["scans"] += 1
                    stats["first_hits"].append(times[k])
                    state = "scan"
                    scan_left = taps
                    scan_from = times[k]
                    best = None
                    scan_lanes(cycle, lanes, times, hits, inside, k + 1)
                    break
        elif not armed:
            stats["disarms"] += 1
            if state == "scan":
                stats["scan_disarms"] += 1
            state = "search"
        elif state == "scan":
            scan_lanes(cycle, lanes, times, hits, inside, 0)
        elif state == "dwell":
            dwell_cycle(cycle, times, hits)
    return detections
