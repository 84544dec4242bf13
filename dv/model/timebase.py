"""Timebase arithmetic shared by the model units."""

from __future__ import annotations

LANES = 3
TB_STEP = 192
UNITS_PER_NS = 64
TIME_BITS = 40
TIME_MASK = (1 << TIME_BITS) - 1


def time_add(time: int, delta: int) -> int:
    return (int(time) + int(delta)) & TIME_MASK


def signed_time(value: int) -> int:
    """A 40-bit difference read as two's complement."""
    value = int(value) & TIME_MASK
    return value - (1 << TIME_BITS) if value >> (TIME_BITS - 1) else value


def time_difference(later: int, earlier: int) -> int:
    return signed_time(int(later) - int(earlier))
