"""itc_dem: channel combining, soft values, residual carrier phase, Viterbi decoder and CRC-32."""

from __future__ import annotations

from dataclasses import dataclass, field

import numpy as np

from . import coding
from .trk import ItcTrk
from .tx import PayConfig, buffer_words

PAY_INFO = 0x0260
RX_BUF = 0x0900

STATES = coding.STATES
OUTPUTS = coding.branch_outputs()
# predecessors of state t: (t << 1 | j) & 63 for j = 0, 1, reached with input bit t >> 5
_TARGET = np.arange(STATES)
PREDECESSOR = np.stack([((_TARGET << 1) & (STATES - 1)) | j for j in (0, 1)], axis=1)
INPUT_BIT = _TARGET >> (coding.CONSTRAINT - 2)

POSITION_BITS = 24
POSITION_MASK = (1 << POSITION_BITS) - 1
CHAN_LEAD = 1
DEM_PIPE_NS = 24
SOFT_LIMIT = 31
VALUE_LIMIT = 2047
ERROR_LIMIT = 127
PHASE_MASK = (1 << 24) - 1
METRIC_BITS = 12
METRIC_START = -512
BLOCK_STEPS = 16
TRACE_DEPTH = 96


@dataclass
class ViterbiTrace:
    bits: np.ndarray
    metrics: np.ndarray
    decisions: np.ndarray

    def register_metrics(self) -> np.ndarray:
        """Path metrics as the 12-bit registers hold them."""
        return self.metrics & ((1 << METRIC_BITS) - 1)


def branch_metric(soft: np.ndarray, expected: np.ndarray) -> np.ndarray:
    signs = 1 - 2 * expected
    return (signs * soft).sum(axis=-1)


def acs(soft) -> tuple[np.ndarray, np.ndarray]:
    """Decisions and path metrics of every step, metrics unbounded (their 12-bit residues match the RTL)."""
    soft = np.asarray(soft, dtype=np.int64).reshape(-1, 2)
    steps = soft.shape[0]
    metrics = np.full(STATES, METRIC_START, dtype=np.int64)
    metrics[0] = 0
    history = np.zeros((steps, STATES), dtype=np.int64)
    decisions = np.zeros((steps, STATES), dtype=np.int64)
    for step in range(steps):
        candidates = np.empty((STATES, 2), dtype=np.int64)
        for j in (0, 1):
            source = PREDECESSOR[:, j]
            candidates[:, j] = metrics[source] + branch_metric(soft[step][None, :], OUTPUTS[source, INPUT_BIT])
        choice = (candidates[:, 1] > candidates[:, 0]).astype(np.int64)
        metrics = candidates[np.arange(STATES), choice]
        decisions[step] = choice
        history[step] = metrics
    return decisions, history


def traceback(decisions: np.ndarray, top: int, bottom: int) -> np.ndarray:
    """Bits of steps bottom to top, traced from state 0 at step top."""
    bits = np.zeros(top - bottom + 1, dtype=np.int64)
    state = 0
    for step in range(top, bottom - 1, -1):
        bits[step - bottom] = state >> (coding.CONSTRAINT - 2)
        state = int(PREDECESSOR[state, decisions[step, state]])
    return bits


def traceback_plan(steps: int) -> list[tuple[int, int, int, int]]:
    """(top, bottom, first kept, last kept) of every traceback in order, regular ones first."""
    plan = []
    block = 0
    while BLOCK_STEPS * block + TRACE_DEPTH + BLOCK_STEPS - 1 < steps - 1:
        low = BLOCK_STEPS * block
        plan.append((low + TRACE_DEPTH + BLOCK_STEPS - 1, low, low, low + BLOCK_STEPS - 1))
        block += 1
    low = BLOCK_STEPS * block
    if steps:
        plan.append((steps - 1, low, low, steps - 1))
    return plan


def viterbi_trace(soft_pairs) -> ViterbiTrace:
    """Every decoded bit of the tail-terminated block, tail included."""
    decisions, history = acs(soft_pairs)
    steps = decisions.shape[0]
    bits = np.zeros(steps, dtype=np.int64)
    for top, bottom, first, last in traceback_plan(steps):
        traced = traceback(decisions, top, bottom)
        bits[first:last + 1] = traced[first - bottom:last - bottom + 1]
    return ViterbiTrace(bits, history, decisions)


def viterbi_decode(soft_pairs) -> np.ndarray:
    """Decoded bits of every step, tail included, as the decoder's tracebacks give them."""
    return viterbi_trace(soft_pairs).bits


def decode_bytes(soft_pairs, byte_count: int) -> tuple[bytes, bytes, bool]:
    """(data, received CRC bytes, crc_ok)."""
    bits = viterbi_decode(soft_pairs)
    body = coding.bits_to_bytes(bits[:8 * (byte_count + coding.CRC_BYTES)])
    data, received = body[:byte_count], body[byte_count:]
    return data, received, coding.crc_bytes(data) == received


# combining and soft values

def bitlen(value: int) -> int:
    return int(value).bit_length()


def magnitude(i: int, q: int) -> int:
    a, b = abs(int(i)), abs(int(q))
    return max(a, b) + (min(a, b) >> 2)


def saturate(value: int, limit: int) -> int:
    return max(-limit, min(limit, int(value)))


def signed24(value):
    value = np.asarray(value, dtype=np.int64) & POSITION_MASK
    return np.where(value >> (POSITION_BITS - 1), value - (1 << POSITION_BITS), value)


def positions(sym_start_flat: np.ndarray, period: int) -> tuple[np.ndarray, int]:
    """Position of every sample from the first symbol start on; returns (positions, first sample)."""
    starts = np.flatnonzero(sym_start_flat)
    count = sym_start_flat.size
    out = np.zeros(count, dtype=np.int64)
    if not starts.size:
        return out, count
    index = np.arange(count, dtype=np.int64)
    symbol = np.searchsorted(starts, index, side="right") - 1
    inside = symbol >= 0
    out[inside] = (symbol[inside] * period + index[inside] - starts[symbol[inside]]) & POSITION_MASK
    return out, int(starts[0])


def despread(x: np.ndarray, chips: np.ndarray) -> np.ndarray:
    """D[i] = sum_b c_b x[i - 8 (B - 1) + 8 b], zero before the first sample."""
    burst = chips.size
    span = 8 * (burst - 1)
    padded = np.concatenate([np.zeros(span, dtype=np.int64), x])
    out = np.zeros(x.size, dtype=np.int64)
    for b, chip in enumerate(chips.tolist()):
        out += chip * padded[8 * b:8 * b + x.size]
    return out


@dataclass
class HalfValues:
    z_i: np.ndarray
    z_q: np.ndarray
    complete: np.ndarray


def combine(pay: PayConfig, x_i, x_q, position, first_sample: int, open_sample: int, edge0: int,
            window_i: np.ndarray, window_q: np.ndarray) -> HalfValues:
    """z of every half (2 per symbol) and the sample that completes it; -1 when the stream ends first."""
    symbols = pay.symbols
    width = window_i.size
    chips = pay.burst_chips()
    d_i = despread(np.asarray(x_i, dtype=np.int64), chips)
    d_q = despread(np.asarray(x_q, dtype=np.int64), chips)
    half = pay.half_ns()
    z_i = np.zeros(2 * symbols, dtype=np.int64)
    z_q = np.zeros(2 * symbols, dtype=np.int64)
    complete = np.full(2 * symbols, -1, dtype=np.int64)
    edge = edge0
    cursor = max(open_sample, first_sample)
    total = position.size
    for index in range(2 * symbols):
        if cursor >= total:
            break
        rel = signed24(position[cursor:] - edge)
        done = np.flatnonzero(rel >= width - 1)
        if not done.size:
            break
        last = cursor + int(done[0])
        rel = rel[:last - cursor + 1]
        take = np.flatnonzero((rel >= 0) & (rel < width))
        taps = rel[take]
        samples = cursor + take
        h_i, h_q = window_i[taps], window_q[taps]
        z_i[index] = int(np.sum(h_i * d_i[samples] + h_q * d_q[samples]))
        z_q[index] = int(np.sum(h_i * d_q[samples] - h_q * d_i[samples]))
        complete[index] = last
        cursor = last + 1
        edge = (edge + (half if index % 2 == 0 else pay.sym_ns - half)) & POSITION_MASK
    return HalfValues(z_i, z_q, complete)


def soft_values(z_i: np.ndarray, z_q: np.ndarray) -> tuple[np.ndarray, list[dict]]:
    """Scaling, rotation, soft pairs and the phase loop over the symbols in order."""
    from .rxin import COS_TABLE, SIN_TABLE

    symbols = z_i.size // 2
    soft = np.zeros((symbols, 2), dtype=np.int64)
    trace = []
    theta = 0
    nu = 0
    amplitude = None
    for n in range(symbols):
        pair = [(int(z_i[2 * n + h]), int(z_q[2 * n + h])) for h in (0, 1)]
        m = max(magnitude(*pair[0]), magnitude(*pair[1]))
        previous = m if amplitude is None else amplitude
        shift = max(0, bitlen(previous) - 7)
        amplitude = m if amplitude is None else amplitude + ((m - amplitude) >> 4)
        index = ((theta + (1 << 14)) >> 15) % 512
        c, s = int(COS_TABLE[index]), int(SIN_TABLE[index])
        u = []
        for i, q in pair:
            v_i = saturate(i >> shift, VALUE_LIMIT)
            v_q = saturate(q >> shift, VALUE_LIMIT)
            u.append(((v_i * c + v_q * s) >> 7, (v_q * c - v_i * s) >> 7))
        a, b = u[0][0], u[1][0]
        soft[n, 0] = saturate((abs(a) - abs(b) + 4) >> 3, SOFT_LIMIT)
        soft[n, 1] = saturate((a + b + 4) >> 3, SOFT_LIMIT)
        select = 0 if abs(a) >= abs(b) else 1
        polarity = 1 if u[select][0] >= 0 else -1
        error = saturate(polarity * u[select][1], ERROR_LIMIT)
        trace.append({"theta": theta, "nu": nu, "shift": shift, "u": u, "error": error})
        nu = (nu + (error << 7)) & PHASE_MASK
        theta = (theta + (error << 11) + nu) & PHASE_MASK
    return soft, trace


@dataclass
class PayloadOutcome:
    soft: np.ndarray
    data: bytes
    received_crc: bytes
    crc_ok: bool
    byte_count: int
    result_cycle: int | None = None
    last_half_cycle: int | None = None
    halves: HalfValues | None = field(default=None, repr=False)
    trace: list = field(default_factory=list, repr=False)

    def group(self, frame: int) -> dict[int, int]:
        return {PAY_INFO: (frame & 0xFFFF) | 1 << 16 | int(self.crc_ok) << 17 | (self.byte_count & 0x7F) << 24}

    @property
    def events(self) -> list[str]:
        return ["RX_PAYLOAD"] if self.crc_ok else ["RX_PAYLOAD", "CRC_FAIL"]

    def rx_buf_words(self) -> list[int]:
        return buffer_words(self.data)


# the decoder finishes a few tracebacks and the byte output after the last half; the specification gives no
# exact cycle, so this bound only sizes the wait of a test
RESULT_BOUND_CYCLES = 400


def channel_window(cfg, fpd, bank_i, bank_q) -> tuple[np.ndarray, np.ndarray]:
    """The W taps that itc_fpd sends, from one tap before the refined first path, scaled by the peak."""
    period = 8 * int(cfg.code_len)
    width = int(cfg.chan_window)
    taps = (int(fpd.fp_tap) - 1 + np.arange(width)) % period
    shift = max(0, bitlen(int(fpd.peak_mag)) - 7)
    return np.asarray(bank_i)[taps] >> shift, np.asarray(bank_q)[taps] >> shift


def receive_payload(cfg, pay: PayConfig, units: dict, start: int | None = None) -> PayloadOutcome | None:
    """The payload of one receive from the framed stream, the marker and the channel window."""
    if not pay.enabled:
        return None
    sfd = units.get("sfd")
    fpd = units.get("fpd")
    trk = units.get("trk")
    accumulation = units.get("accumulation")
    start = units.get("start") if start is None else start
    if sfd is None or sfd.cycle is None or sfd.cir_short or fpd is None or start is None:
        return None
    period = 8 * int(cfg.code_len)
    window_i, window_q = channel_window(cfg, fpd, accumulation.bank_i, accumulation.bank_q)
    position, first_sample = positions((trk.sym_start & trk.framed[:, None]).reshape(-1), period)

    # half (0, 0) opens with the cycle after the arming
    stream_delay = ItcTrk().output_cycle(start, 0) - start
    open_row = max(sfd.cycle + 1 - start - stream_delay, 0)
    edge0 = (int(sfd.marker_sym) * period + pay.gap_ns + int(cfg.peak_tap) + int(fpd.fp_offset) - CHAN_LEAD
             + 8 * (pay.burst - 1)) & POSITION_MASK
    halves = combine(pay, trk.i.reshape(-1), trk.q.reshape(-1), position, first_sample, 3 * open_row, edge0,
                     window_i, window_q)
    if np.any(halves.complete < 0):
        return PayloadOutcome(np.zeros((0, 2), dtype=np.int64), b"", b"", False, pay.bytes, None, None, halves)
    soft, trace = soft_values(halves.z_i, halves.z_q)
    data, received, crc_ok = decode_bytes(soft, pay.bytes)
    last_half_cycle = start + stream_delay + int(halves.complete[-1]) // 3
    return PayloadOutcome(soft, data, received, crc_ok, pay.bytes, last_half_cycle + RESULT_BOUND_CYCLES,
                          last_half_cycle, halves, trace)


__all__ = ["PayConfig", "PayloadOutcome", "ViterbiTrace", "decode_bytes", "receive_payload", "viterbi_decode",
           "viterbi_trace"]
