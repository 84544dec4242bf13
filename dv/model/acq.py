"""itc_acq: ternary correlator, lag energy and running mean, statistic, warm-up, Trigg-Leach test,
peak scan, dwell verification, listen window."""

from __future__ import annotations

from dataclasses import dataclass, field

import numpy as np

from .timebase import LANES, TIME_MASK

CHIP_SAMPLES = 8
MEAN_SHIFT = 5
FILL_CYCLES = 1 << MEAN_SHIFT
KAPPA_FRACTION = 6
EPS_BITS = 24
SCALE_BITS = 8
STAT_STAGES = 8
LAMBDA_SCALE = 16
DETECT_DELAY = 2
SYM_NONE = (1 << 16) - 1
SYM_MASK = (1 << 16) - 1


def chips_from_code(pos: int, neg: int, length: int) -> np.ndarray:
    chips = np.zeros(length, dtype=np.int64)
    for k in range(length):
        plus = (pos >> k) & 1
        minus = (neg >> k) & 1
        chips[k] = 1 if plus and not minus else -1 if minus and not plus else 0
    return chips


def line_delay(length: int) -> tuple[int, int]:
    """(e, D) of the delay line for code length L."""
    e = (length - 1) % 3
    return e, (CHIP_SAMPLES * (length - 1) + e) // 3


def statistic_scale(length: int) -> int:
    """Scale shift G of eps, max(0, ceil(log2 L^2) - 8)."""
    square = int(length) ** 2
    return max(0, (square - 1).bit_length() - SCALE_BITS)


def latency(length: int) -> int:
    """Cycles from a trk_acq_stream cycle to the acq_unit_stream cycle with its three lags."""
    return line_delay(length)[1] + STAT_STAGES


def correlate(chips: np.ndarray, x: np.ndarray) -> np.ndarray:
    """y(t) = sum_k c(k) x(t + 8k) for every lag whose window lies inside x (last axis)."""
    length = chips.size
    span = CHIP_SAMPLES * (length - 1)
    lags = x.shape[-1] - span
    if lags <= 0:
        return np.zeros(x.shape[:-1] + (0,), dtype=np.int64)
    y = np.zeros(x.shape[:-1] + (lags,), dtype=np.int64)
    for k, chip in enumerate(chips.tolist()):
        if chip:
            window = x[..., CHIP_SAMPLES * k:CHIP_SAMPLES * k + lags]
            if chip > 0:
                y += window
            else:
                y -= window
    return y


def window_all(flags: np.ndarray, width: int) -> np.ndarray:
    """out[r] = all(flags[r:r+width]); cycles whose window runs past the end are False."""
    bad = np.concatenate([[0], np.cumsum(~flags)])
    count = flags.size - width + 1
    out = np.zeros(flags.size, dtype=bool)
    if count > 0:
        out[:count] = (bad[width:width + count] - bad[:count]) == 0
    return out


def window_any(flags: np.ndarray, width: int) -> np.ndarray:
    hits = np.concatenate([[0], np.cumsum(flags)])
    count = flags.size - width + 1
    out = np.zeros(flags.size, dtype=bool)
    if count > 0:
        out[:count] = (hits[width:width + count] - hits[:count]) > 0
    return out


@dataclass
class AcqStream:
    """acq_unit_stream by output index r (lags 3r to 3r + 2), clock cycle = offset + r."""

    offset: int
    valid: np.ndarray
    hold: np.ndarray
    framed: np.ndarray
    seeded: np.ndarray
    tag: np.ndarray
    y_i: np.ndarray
    y_q: np.ndarray
    energy: np.ndarray
    eps: np.ndarray
    tap: np.ndarray
    sym: np.ndarray
    sym_start: np.ndarray
    use_lag: np.ndarray
    skip: np.ndarray | None = None
    sts: np.ndarray | None = None

    @property
    def cycles(self) -> int:
        return self.valid.size

    def lane_time(self, r: int, lane: int) -> int:
        return (int(self.tag[r]) + 64 * lane) & TIME_MASK


@dataclass
class ArmEvents:
    """Arm and disarm events of the warm-up, by output index."""

    arms: list[tuple[int, int]] = field(default_factory=list)
    disarms: list[int] = field(default_factory=list)


def running_statistic(energy: np.ndarray, valid: np.ndarray, hold: np.ndarray, framed: np.ndarray,
                      kappa: int, stop: int | None = None, scale: int = 0):
    """Running mean, measured flags and eps for a batch.

    energy has shape (batch, cycles, 3), the flags (batch, cycles). Returns eps (batch, cycles, 3),
    measured (batch, cycles) and mean (batch, cycles, 3), the state before each cycle's update.
    Cycles from `stop` on are left unmeasured. scale is G of statistic_scale.
    """
    batch, cycles, _ = energy.shape
    stop = cycles if stop is None else min(stop, cycles)
    qualified = valid & ~hold & ~framed
    restart = valid & hold
    mean = np.zeros((batch, LANES), dtype=np.int64)
    filled = np.zeros(batch, dtype=np.int64)
    measured = np.zeros((batch, cycles), dtype=bool)
    before = np.zeros((batch, cycles, LANES), dtype=np.int64)
    for r in range(stop):
        qualify = qualified[:, r]
        reset = restart[:, r]
        if reset.any():
            mean[reset] = 0
            filled[reset] = 0
        if not qualify.any():
            continue
        before[:, r] = mean
        full = filled >= FILL_CYCLES
        measured[:, r] = qualify & full
        lanes = energy[:, r]
        leak = np.where(full[:, None], mean >> MEAN_SHIFT, 0)
        mean = np.where(qualify[:, None], mean - leak + lanes, mean)
        filled = np.where(qualify & ~full, filled + 1, filled)
    shift = MEAN_SHIFT + KAPPA_FRACTION
    eps = ((energy << shift) - int(kappa) * before) >> (shift + int(scale))
    eps = np.where(measured[:, :, None], eps, 0)
    return eps, measured, before


def warmup_events(measured: np.ndarray, restart: np.ndarray, tag: np.ndarray, warmup: int, period: int,
                  stop: int | None = None) -> ArmEvents:
    """Arm at measured lag number W N of a fill, disarm at every held cycle (one batch row)."""
    events = ArmEvents()
    cycles = measured.size
    stop = cycles if stop is None else min(stop, cycles)
    target = int(warmup) * period
    restarts = np.flatnonzero(restart[:stop])
    bounds = [0, *(restarts + 1).tolist(), stop]
    for segment, (first, last) in enumerate(zip(bounds[:-1], bounds[1:])):
        if segment:
            events.disarms.append(first - 1)
        rows = np.flatnonzero(measured[first:last] & ~restart[first:last]) + first
        if rows.size * LANES > target:
            row = int(rows[target // LANES])
            lane = target % LANES
            events.arms.append((row, (int(tag[row]) + 64 * lane) & TIME_MASK))
    return events


@dataclass
class Detection:
    cycle: int
    peak_time: int
    candidate_time: int
    first_hits: int
    first_hit_time: int


class ItcAcq:
    """Correlator stream and the acquisition decision on the returned Trigg-Leach state."""

    def __init__(self):
        self.reset()

    def reset(self) -> None:
        self.detection: Detection | None = None
        # first hits given up, as (reason, first-hit time)
        self.dropped: list[tuple[str, int]] = []

    @staticmethod
    def chips(cfg) -> np.ndarray:
        return chips_from_code(cfg.code_pos, cfg.code_neg, int(cfg.code_len))

    def correlation(self, cfg, trk) -> tuple[np.ndarray, np.ndarray]:
        chips = self.chips(cfg)
        cycles = trk.cycles
        y_i = np.zeros(LANES * cycles, dtype=np.int64)
        y_q = np.zeros(LANES * cycles, dtype=np.int64)
        correlated_i = correlate(chips, trk.i.reshape(-1))
        y_i[:correlated_i.size] = correlated_i
        y_q[:correlated_i.size] = correlate(chips, trk.q.reshape(-1))
        return y_i.reshape(cycles, LANES), y_q.reshape(cycles, LANES)

    def stream(self, cfg, trk, offset: int, correlation=None) -> AcqStream:
        """acq_unit_stream of a trk stream; offset is the clock cycle of output index 0."""
        length = int(cfg.code_len)
        e, delay = line_delay(length)
        cycles = trk.cycles
        y_i, y_q = self.correlation(cfg, trk) if correlation is None else correlation

        span_cycles = (2 + CHIP_SAMPLES * (length - 1)) // LANES + 1
        valid = window_all(trk.valid, span_cycles)
        hold = window_any(trk.hold, span_cycles) & (np.arange(cycles) + span_cycles <= cycles)
        framed = window_all(trk.framed, span_cycles)
        seeded = window_all(trk.seeded, span_cycles)

        tag = np.zeros(cycles, dtype=np.int64)
        ahead = np.arange(cycles) + delay
        inside = ahead < cycles
        tag[inside] = (trk.tag[ahead[inside]] - 64 * (CHIP_SAMPLES * (length - 1) + e)) & TIME_MASK

        sym_start = trk.sym_start & valid[:, None]
        use_lag = trk.use_lag & valid[:, None]
        skip = np.zeros((cycles, LANES), dtype=bool) if trk.skip is None else trk.skip & valid[:, None]
        tap, sym = self._numbering(valid, sym_start, use_lag, 8 * length, skip)
        energy = y_i ** 2 + y_q ** 2
        return AcqStream(offset, valid, hold, framed, seeded, tag, y_i, y_q, energy,
                         np.zeros((cycles, LANES), dtype=np.int64), tap, sym, sym_start, use_lag, skip)

    @staticmethod
    def _numbering(valid: np.ndarray, sym_start: np.ndarray, use_lag: np.ndarray, period: int,
                   skip: np.ndarray | None = None):
        cycles = valid.size
        tap = np.zeros((cycles, LANES), dtype=np.int64)
        sym = np.full((cycles, LANES), SYM_NONE, dtype=np.int64)
        first_valid = np.flatnonzero(valid)
        if not first_valid.size:
            return tap, sym
        origin = LANES * int(first_valid[0])
        samples = np.arange(LANES * cycles, dtype=np.int64)
        starts = np.flatnonzero(sym_start.reshape(-1))
        flat_tap = np.where(samples >= origin, (samples - origin) % period, 0)
        flat_sym = np.full(samples.size, SYM_NONE, dtype=np.int64)
        if starts.size:
            index = np.searchsorted(starts, samples, side="right") - 1
            after = index >= 0

            # from the first sym_start on, a lane with use_lag steps the next tap and a skip lane its own
            stepped = np.concatenate([[0], np.cumsum(use_lag.reshape(-1), dtype=np.int64)])
            first = starts[index[after]]
            taps = stepped[samples[after]] - stepped[first]
            if skip is not None:
                skipped = np.concatenate([[0], np.cumsum(skip.reshape(-1), dtype=np.int64)])
                taps += skipped[samples[after] + 1] - skipped[first]
            flat_tap[after] = taps % period
            flat_sym[after] = index[after] & SYM_MASK
        tap = flat_tap.reshape(cycles, LANES)
        sym = flat_sym.reshape(cycles, LANES)
        return tap, sym

    def statistic(self, cfg, stream: AcqStream, stop: int | None = None) -> ArmEvents:
        """Fill eps of the stream up to output index stop and return the warm-up events."""
        eps, measured, _ = running_statistic(stream.energy[None], stream.valid[None], stream.hold[None],
                                             stream.framed[None], int(cfg.kappa), stop,
                                             statistic_scale(cfg.code_len))
        stream.eps = eps[0]
        return warmup_events(measured[0], stream.valid & stream.hold, stream.tag, int(cfg.warmup),
                             8 * int(cfg.code_len), stop)

    def decide(self, cfg, returned, arms: ArmEvents, acq_offset: int, listen=None) -> Detection | None:
        """First hit, peak scan and dwell on the returned Trigg-Leach stream.

        returned has per returned index q: valid, tag, tap (q, 3), ef (q, 3), ea (q, 3) and offset (its
        clock cycle at q = 0). Arm and disarm take effect for returned cycles from the clock cycle of their
        output cycle on. listen is led_acq_phase as the unit held it from start.
        """
        period = 8 * int(cfg.code_len)
        dwell = int(cfg.dwell)
        self.dropped = []
        hits = (returned.ef > 0) & (LAMBDA_SCALE * returned.ef >= int(cfg.lambda_) * returned.ea)
        hits &= returned.valid[:, None]
        times = (returned.tag[:, None] + 64 * np.arange(LANES)[None, :]) & TIME_MASK
        inside = self._window(cfg, returned, times, listen)

        # arm state per returned cycle; epoch counts the arm and disarm events seen so far
        changes = sorted([(acq_offset + r, 1, time) for r, time in arms.arms]
                         + [(acq_offset + r, 0, 0) for r in arms.disarms])
        cycle_of = returned.offset + np.arange(returned.valid.size)
        change_cycles = np.array([change[0] for change in changes], dtype=np.int64)
        change_times = np.array([change[2] if change[1] else -1 for change in changes] + [-1], dtype=np.int64)
        epoch = np.searchsorted(change_cycles, cycle_of, side="right")
        arm_time = change_times[epoch - 1]

        armed = np.zeros_like(hits)
        has_arm = arm_time >= 0
        if has_arm.any():
            delta = (times - arm_time[:, None]) & TIME_MASK
            armed = has_arm[:, None] & (delta < (1 << 39))
        searchable = hits & armed & inside

        # returned lanes of the valid cycles in stream order, as the scan counts them
        valid_rows = np.flatnonzero(returned.valid)
        lane_row = np.repeat(valid_rows, LANES)
        lane_ef = returned.ef[valid_rows].reshape(-1)
        lane_inside = inside[valid_rows].reshape(-1)
        lane_time = times[valid_rows].reshape(-1)
        lane_tap = returned.tap[valid_rows].reshape(-1)
        lane_hit = hits[valid_rows].reshape(-1)
        block_tap = self._block_taps(lane_ef, lane_inside, lane_tap, period)

        q = 0
        first_hits = 0
        total = returned.valid.size
        span = period // LANES + LANES
        while q < total:
            rows = np.flatnonzero(searchable[q:].any(axis=1))
            if not rows.size:
                return None
            q = q + int(rows[0])
            lane = int(np.flatnonzero(searchable[q])[0])
            first_hit = int(times[q, lane])
            first_hits += 1
            cycle_start = LANES * int(np.searchsorted(valid_rows, q))
            look_back = cycle_start // period - 1
            tap_back = int(block_tap[look_back]) if look_back >= 0 else -1

            # peak scan over the next N returned lanes
            position = cycle_start + lane
            last = position + period
            if last >= lane_row.size:
                return None
            scan_end = int(lane_row[last])
            changed = np.flatnonzero(epoch[q + 1:scan_end + 1] != epoch[q])
            if changed.size:
                self.dropped.append(("scan", first_hit))
                q = q + 1 + int(changed[0])
                continue
            scanned = lane_inside[position + 1:last + 1]
            if not scanned.any():
                self.dropped.append(("window", first_hit))
                q = scan_end + 1
                continue
            best = position + 1 + int(np.argmax(np.where(scanned, lane_ef[position + 1:last + 1],
                                                         np.iinfo(np.int64).min)))
            candidate = int(lane_time[best])
            # a path between two samples can move its maximum to the next tap, across the wrap as well
            near = (int(lane_tap[best]) - tap_back + 1) % period <= 2
            confirmed = tap_back >= 0 and near and bool(lane_hit[best])
            if dwell == 0 or (dwell == 1 and confirmed):
                self.detection = Detection(int(cycle_of[scan_end]) + DETECT_DELAY, candidate, candidate,
                                           first_hits, first_hit)
                return self.detection

            # dwell from the returned cycle that ends the scan, where a confirmed scan is the first symbol
            centre = (candidate + 64 * period) & TIME_MASK
            passed = int(confirmed)
            resume = None
            cursor = scan_end
            while True:
                outcome = self._dwell(hits, times, returned.valid, epoch, epoch[q], centre, cursor, total, span)
                if outcome is None:
                    return None
                kind, close = outcome
                if kind in ("dropped", "fail"):
                    self.dropped.append(("dwell" if kind == "dropped" else "fail", first_hit))
                    resume = close if kind == "dropped" else close + 1
                    break
                passed += 1
                if passed == dwell:
                    self.detection = Detection(int(cycle_of[close]) + DETECT_DELAY, centre, candidate,
                                               first_hits, first_hit)
                    return self.detection
                centre = (centre + 64 * period) & TIME_MASK
                cursor = close + 1
            q = resume
        return None

    @staticmethod
    def _block_taps(ef: np.ndarray, inside: np.ndarray, tap: np.ndarray, period: int) -> np.ndarray:
        """Tap of the largest e_f inside the window of every complete block of N lanes, -1 for none."""
        blocks = ef.size // period
        lanes = blocks * period
        shape = (blocks, period)
        masked = np.where(inside[:lanes], ef[:lanes], np.iinfo(np.int64).min).reshape(shape)
        best = np.argmax(masked, axis=1)
        found = inside[:lanes].reshape(shape).any(axis=1)
        taps = tap[:lanes].reshape(shape)[np.arange(blocks), best]
        return np.where(found, taps, -1)

    @staticmethod
    def _dwell(hits, times, valid, epoch, arm_epoch, centre, cursor, total, span):
        """Dwell symbol centred on `centre`, read from returned cycle cursor on.

        Returns (outcome, cycle): "pass" or "fail" with the closing cycle, "dropped" with the cycle of the
        disarm, or None when the stream ends first.
        """
        width = span
        while True:
            stop = min(total, cursor + width)
            changed = np.flatnonzero(epoch[cursor:stop] != arm_epoch)
            drop = cursor + int(changed[0]) if changed.size else None
            offsets = ((times[cursor:stop] - centre + (1 << 39)) & TIME_MASK) - (1 << 39)
            live = valid[cursor:stop, None]
            closing = np.flatnonzero(((offsets >= 64) & live).reshape(-1))
            if closing.size:
                position = int(closing[0])
                close = cursor + position // LANES
                if drop is not None and drop <= close:
                    return "dropped", drop
                triple = np.isin(offsets, (-64, 0, 64)) & hits[cursor:stop] & live
                passed = bool(triple.reshape(-1)[:position + 1].any())
                return ("pass" if passed else "fail"), close
            if drop is not None:
                return "dropped", drop
            if stop >= total:
                return None
            width *= 2

    @staticmethod
    def _window(cfg, returned, times, listen) -> np.ndarray:
        inside = np.ones(times.shape, dtype=bool)
        if not (cfg.window_enable and listen is not None and listen.valid and listen.period_ns):
            return inside
        period = 64 * int(listen.period_ns)
        half = 64 * int(cfg.window_ns)
        delta = ((times - int(listen.phase_time)) & TIME_MASK) % period
        inside = (delta <= half) | (delta >= period - half)
        # the running phase is derived over 18 cycles after the first returned cycle and after a tag step
        steps = np.ones(returned.valid.size, dtype=bool)
        steps[1:] = ((returned.tag[1:] - returned.tag[:-1]) & TIME_MASK) != 192
        blind = np.zeros(returned.valid.size, dtype=bool)
        for index in np.flatnonzero(steps & returned.valid):
            blind[index:index + 18] = True
        inside &= ~blind[:, None]
        return inside
