"""Accumulation averages of itc_sfd, written from the start-of-frame specification."""

from __future__ import annotations

TIME_BITS = 40
TIME_MASK = (1 << TIME_BITS) - 1
PHASE_MASK = (1 << 64) - 1
TURN = 1 << 32


def delta(a: int, b: int, bits: int = TIME_BITS) -> int:
    value = (a - b) & ((1 << bits) - 1)
    return value - (1 << bits) if value >> (bits - 1) else value


def signed(value: int, bits: int) -> int:
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def mean(total: int, count: int) -> int:
    return (2 * total + count) // (2 * count)


def symbol_values(records):
    """x, u, f of every record (sym, start_time, mu, nco_phase, nco_freq), in order."""
    values = {}
    base = records[0]
    previous = None
    u = 0
    for sym, time, mu, phase, freq in records:
        x = delta(time, base[1]) * 256 + mu
        if previous is not None:
            samples = (delta(time, previous[1]) >> 6) & 0xFFF
            expect = signed(previous[4], 32) * samples
            u = (u + expect + signed(phase - previous[3] - expect, 32)) & PHASE_MASK
        values[sym] = (x, u, signed(freq, 32))
        previous = (sym, time, mu, phase, freq)
    return values


def averages(records, events):
    """events: (acc_count, last_sym) changes in order, the last one at acc_done."""
    values = symbol_values(records)
    first = None
    for count, last in events:
        if count == 0:
            first = None
            continue
        x, u, f = values[last]
        if count == 1:
            first = last
            first_u = u
            sum_x, sum_u, sum_f = x, 0, f
        else:
            sum_x += x
            sum_u = (sum_u + u - first_u) & PHASE_MASK
            sum_f += f
    count, last = events[-1]
    mean_x = mean(sum_x, count)
    mean_u = mean(signed(sum_u, 64), count)
    mean_f = mean(sum_f, count)
    base_time, base_phase = records[0][1], records[0][3]
    return dict(first_sym=first, last_sym=last, mean_x=mean_x, base_time=base_time,
                centre_time=(base_time + ((mean_x + 128) >> 8)) & TIME_MASK,
                centre_phase=(base_phase + first_u + mean_u) % TURN,
                centre_freq=mean_f % TURN)
