"""itc_sts: AES-128 counter-mode block codes, the counter mark, the sequence CIR in bank 1 and the
consistency check."""

from __future__ import annotations

from dataclasses import dataclass

import numpy as np
from cryptography.hazmat.primitives.ciphers import Cipher, algorithms, modes

from . import acq as acq_unit
from .cir import wrap24
from .fpd import ItcFpd
from .timebase import LANES

BLOCKS_MAX = 64
COUNTER_BITS = 128
COUNTER_MASK = (1 << COUNTER_BITS) - 1
MIN_LENGTH = 16
BLOCK_CHIPS_MIN = 28

# floor of the sequence peak fraction (u0.8) from K·L block chips on
FRACTION_FLOORS = ((2136, 0x20), (949, 0x30), (532, 0x40), (339, 0x50), (235, 0x60), (172, 0x70), (130, 0x80),
                   (102, 0x90), (82, 0xA0), (66, 0xB0), (53, 0xC0), (46, 0xD0), (38, 0xE0), (28, 0xF0))
DONE_DELAY = 10
RESULT_DELAY = 3
PN_FRACTION = 8
STS_INFO = 0x0250
STS_FP = 0x0254
STS_PEAK = 0x0258
STS_NOISE = 0x025C


@dataclass(frozen=True)
class StsConfig:
    blocks: int = 0
    tolerance: int = 0
    pn_floor: int = 0

    def register(self) -> int:
        return (self.blocks & 0x7F) | (self.tolerance & 0xFF) << 8 | (self.pn_floor & 0xFFFF) << 16

    @classmethod
    def from_registers(cls, sts_cfg: int) -> "StsConfig":
        return cls(sts_cfg & 0x7F, (sts_cfg >> 8) & 0xFF, (sts_cfg >> 16) & 0xFFFF)


def words_of(value: int) -> list[int]:
    """KEY window words of a 128-bit value, least significant word first."""
    return [(value >> (32 * index)) & 0xFFFFFFFF for index in range(4)]


def value_of(words) -> int:
    return sum((int(word) & 0xFFFFFFFF) << (32 * index) for index, word in enumerate(words))


def aes_block(key: int, counter: int) -> int:
    """AES-128 of the counter, both as 128-bit values with byte 0 of the cipher in bits [127:120]."""
    engine = Cipher(algorithms.AES((key & COUNTER_MASK).to_bytes(16, "big")), modes.ECB()).encryptor()
    data = engine.update((counter & COUNTER_MASK).to_bytes(16, "big")) + engine.finalize()
    return int.from_bytes(data, "big")


def block_code(key: int, counter: int, length: int) -> np.ndarray:
    """Chips of one block: chip k is -1 where keystream bit k (bit 127 - k of the block) is set."""
    keystream = aes_block(key, counter)
    bits = np.array([(keystream >> (COUNTER_BITS - 1 - k)) & 1 for k in range(length)], dtype=np.int64)
    return 1 - 2 * bits


def frame_codes(key: int, start_counter: int, blocks: int, length: int) -> list[np.ndarray]:
    return [block_code(key, (start_counter + block) & COUNTER_MASK, length) for block in range(blocks)]


def code_neg(chips: np.ndarray) -> int:
    """The neg field of sts_code_t for a block."""
    return sum(1 << k for k, chip in enumerate(np.asarray(chips).tolist()) if chip < 0)


class CounterMark:
    """The high-water mark H of the key, shared by transmit and receive, 129 bits wide."""

    def __init__(self):
        self.reset()

    def reset(self) -> None:
        self.mark = 0

    def write_key(self) -> None:
        self.mark = 0

    def fits(self, counter: int, blocks: int) -> bool:
        return counter >= self.mark and counter + blocks <= 1 << COUNTER_BITS

    def accept(self, counter: int, blocks: int) -> bool:
        """A receive or transmit start with K = blocks; an accepted range moves H to its end."""
        if blocks == 0:
            return True
        if not self.fits(counter, blocks):
            return False
        self.mark = counter + blocks
        return True

    def accept_turnaround(self, tx_counter: int, rx_counter: int, blocks: int) -> bool:
        """A transmit with TURN: the receive range must start at or after the end of the transmit range."""
        if blocks == 0:
            return True
        if not self.fits(tx_counter, blocks) or rx_counter < tx_counter + blocks:
            return False
        if rx_counter + blocks > 1 << COUNTER_BITS:
            return False
        self.mark = rx_counter + blocks
        return True


def receive_errors(sts_cfg: StsConfig, length: int) -> list[str]:
    """Sequence checks of a receive start, apart from the counter rule."""
    errors = []
    if sts_cfg.blocks > BLOCKS_MAX:
        errors.append(f"{sts_cfg.blocks} sequence blocks above {BLOCKS_MAX}")
    if sts_cfg.blocks and length < MIN_LENGTH:
        errors.append(f"a sequence needs L >= {MIN_LENGTH}, not {length}")
    if sts_cfg.blocks and sts_cfg.blocks * length < BLOCK_CHIPS_MIN:
        errors.append(f"a sequence needs K·L >= {BLOCK_CHIPS_MIN}, not {sts_cfg.blocks * length}")
    return errors


def fraction_floor(blocks: int, length: int) -> int:
    chips = blocks * length
    for least, floor in FRACTION_FLOORS:
        if chips >= least:
            return floor
    return 0


def sequence_fraction(peak_frac: int, blocks: int, length: int) -> int:
    """Peak fraction of the bank-1 passes: b or the floor for K·L, whichever is larger."""
    return max(int(peak_frac) & 0xFF, fraction_floor(blocks, length))


def start_tap(peak_tap: int, period: int) -> int:
    """s0, the tap of the coefficient switch: p - N/2 aligned down to a CIR word, modulo N."""
    return (((peak_tap - period // 2) // 8) * 8) % period


@dataclass
class StsOutcome:
    bank_i: np.ndarray
    bank_q: np.ndarray
    fpd: object
    consistent: bool
    fp_offset: int
    peak_mag: int
    noise: int
    first_lane: int
    end_lane: int
    done_cycle: int | None
    result_cycle: int | None
    codes: list

    def group(self, frame: int) -> dict[int, int]:
        return {
            STS_INFO: (frame & 0xFFFF) | 1 << 16 | int(self.consistent) << 17,
            STS_FP: self.fp_offset & 0x7FF,
            STS_PEAK: self.peak_mag,
            STS_NOISE: self.noise,
        }

    @property
    def events(self) -> list[str]:
        return ["RX_STS"] if self.consistent else ["RX_STS", "STS_FAIL"]


def consistent(sts_cfg: StsConfig, preamble_offset: int, fp_offset: int, peak_mag: int, noise: int) -> bool:
    """Both first paths within the tolerance, and the peak above pn_floor (u8.8) times the noise."""
    close = abs(fp_offset - preamble_offset) <= sts_cfg.tolerance
    strong = peak_mag << PN_FRACTION > sts_cfg.pn_floor * noise
    return close and strong


def block_lanes(cfg, acq, marker_sym: int, blocks: int) -> list[tuple[int, int]]:
    """Flat lane ranges [first, end) of the blocks, each from the first valid lane with tap s0 of its symbol."""
    period = 8 * int(cfg.code_len)
    h = (int(cfg.peak_tap) - period // 2) // 8
    s0 = (8 * h) % period
    sigma = -1 if h < 0 else 0
    tap = acq.tap.reshape(-1)
    sym = acq.sym.reshape(-1)
    valid = np.repeat(acq.valid, LANES)
    switch = np.flatnonzero(valid & (tap == s0))
    switch_sym = sym[switch]
    starts = []
    for block in range(blocks + 1):
        wanted = (marker_sym + sigma + block) & acq_unit.SYM_MASK
        hits = switch[switch_sym == wanted]
        if not hits.size:
            break
        starts.append(int(hits[0]))
    return [(starts[b], starts[b + 1]) for b in range(len(starts) - 1)]


@dataclass
class SequenceLanes:
    """y of every lane in the K blocks, correlated with its block code, and the sts flags of acq_unit_stream."""

    y_i: np.ndarray
    y_q: np.ndarray
    sts: np.ndarray
    sts_first: np.ndarray
    spans: list
    codes: list


def sequence_lanes(cfg, acq, trk, marker_sym: int, codes) -> SequenceLanes:
    """The lanes that the correlator despreads with the block codes, for the chain to splice into its stream."""
    length = int(cfg.code_len)
    spans = block_lanes(cfg, acq, marker_sym, len(codes))
    x_i = trk.i.reshape(-1)
    x_q = trk.q.reshape(-1)
    span = acq_unit.CHIP_SAMPLES * (length - 1)
    shape = acq.y_i.shape
    y_i = np.zeros(shape, dtype=np.int64).reshape(-1)
    y_q = np.zeros(shape, dtype=np.int64).reshape(-1)
    flags = np.zeros(y_i.size, dtype=bool)
    first = np.zeros(y_i.size, dtype=bool)
    kept = []
    for block, (begin, end) in enumerate(spans):
        if end + span > x_i.size:
            break
        chips = np.asarray(codes[block], dtype=np.int64)
        y_i[begin:end] = acq_unit.correlate(chips, x_i[begin:end + span])
        y_q[begin:end] = acq_unit.correlate(chips, x_q[begin:end + span])
        flags[begin:end] = True
        if block == 0:
            first[begin:end] = True
        kept.append((begin, end))
    valid = np.repeat(acq.valid, LANES)
    return SequenceLanes(y_i.reshape(shape), y_q.reshape(shape), (flags & valid).reshape(shape),
                         (first & valid).reshape(shape), kept, codes)


def receive_sequence(cfg, sts_cfg: StsConfig, units: dict, key: int, counter: int) -> StsOutcome | None:
    """Bank 1 over the K blocks after the match, the fpd passes on it and the consistency check."""
    blocks = int(sts_cfg.blocks)
    sfd = units.get("sfd")
    acq = units.get("acq")
    trk = units.get("trk")
    preamble = units.get("fpd")
    if blocks == 0 or sfd is None or sfd.marker_sym is None or acq is None:
        return None
    period = 8 * int(cfg.code_len)
    codes = frame_codes(key, counter, blocks, int(cfg.code_len))
    lanes = sequence_lanes(cfg, acq, trk, int(sfd.marker_sym), codes)
    tap = acq.tap.reshape(-1)
    use = (acq.use_lag & acq.valid[:, None]).reshape(-1)
    keep = lanes.sts.reshape(-1) & use & (tap < period)
    bank_i = np.zeros(period, dtype=np.int64)
    bank_q = np.zeros(period, dtype=np.int64)
    np.add.at(bank_i, tap[keep], lanes.y_i.reshape(-1)[keep])
    np.add.at(bank_q, tap[keep], lanes.y_q.reshape(-1)[keep])
    bank_i = wrap24(bank_i)
    bank_q = wrap24(bank_q)

    spans = lanes.spans
    complete = len(spans) == blocks
    first_lane = spans[0][0] if spans else -1
    end_lane = spans[-1][1] if spans else -1
    done_cycle = acq.offset + end_lane // LANES + DONE_DELAY if complete else None

    # the bank-1 passes wait for the preamble result and its channel window
    start_cycle = None
    if done_cycle is not None and preamble is not None and preamble.cycle is not None:
        start_cycle = max(done_cycle, preamble.cycle + int(cfg.chan_window))
    fraction = sequence_fraction(cfg.peak_frac, blocks, int(cfg.code_len))
    fpd = ItcFpd().run(cfg, bank_i, bank_q, start_cycle, peak_frac=fraction, near_frac=int(cfg.peak_frac) & 0xFF)
    flag = consistent(sts_cfg, preamble.fp_offset if preamble else 0, fpd.fp_offset, fpd.peak_mag, fpd.noise)
    result_cycle = None if fpd.cycle is None else fpd.cycle + RESULT_DELAY
    return StsOutcome(bank_i, bank_q, fpd, flag, fpd.fp_offset, fpd.peak_mag, fpd.noise, first_lane, end_lane,
                      done_cycle, result_cycle, lanes.codes)
