"""Payload coding shared by itc_tx and itc_dem: CRC-32, bit order on air and the (133, 171) code."""

from __future__ import annotations

import numpy as np

CRC_POLY_REFLECTED = 0xEDB88320
CRC_INIT = 0xFFFFFFFF
CRC_XOR = 0xFFFFFFFF
CRC_BYTES = 4
TAIL_BITS = 6
CONSTRAINT = 7
STATES = 1 << (CONSTRAINT - 1)
GENERATORS = (0o133, 0o171)


def _crc_table() -> list[int]:
    table = []
    for byte in range(256):
        value = byte
        for _ in range(8):
            value = (value >> 1) ^ (CRC_POLY_REFLECTED if value & 1 else 0)
        table.append(value)
    return table


CRC_TABLE = _crc_table()


def crc32(data: bytes) -> int:
    value = CRC_INIT
    for byte in bytes(data):
        value = (value >> 8) ^ CRC_TABLE[(value ^ byte) & 0xFF]
    return value ^ CRC_XOR


def crc_bytes(data: bytes) -> bytes:
    """The CRC-32 as it is appended to the payload, least significant byte first."""
    return crc32(data).to_bytes(CRC_BYTES, "little")


def bytes_to_bits(data: bytes) -> np.ndarray:
    """Bits in air order, every byte least significant bit first."""
    array = np.frombuffer(bytes(data), dtype=np.uint8)
    return np.unpackbits(array, bitorder="little").astype(np.int64)


def bits_to_bytes(bits) -> bytes:
    array = np.asarray(bits, dtype=np.uint8)
    return np.packbits(array, bitorder="little").tobytes()


def payload_bits(data: bytes) -> np.ndarray:
    """Data, then its CRC-32, then the zero tail that returns the encoder to state 0."""
    body = bytes(data) + crc_bytes(data)
    return np.concatenate([bytes_to_bits(body), np.zeros(TAIL_BITS, dtype=np.int64)])


def coded_length(byte_count: int) -> int:
    """Coded bit pairs, one per payload symbol."""
    return 8 * (byte_count + CRC_BYTES) + TAIL_BITS


def parity(value: int) -> int:
    return bin(value).count("1") & 1


def conv_encode(bits) -> np.ndarray:
    """(n, 2) coded pairs from zero state; column 0 is the 133 bit and column 1 the 171 bit.

    The shift register holds the input bit at bit 6 and the oldest bit at bit 0,
    so the most significant generator bit taps the newest input.
    """
    register = 0
    out = np.zeros((len(bits), 2), dtype=np.int64)
    for index, bit in enumerate(np.asarray(bits, dtype=np.int64).tolist()):
        register = (register >> 1) | (int(bit) & 1) << (CONSTRAINT - 1)
        out[index, 0] = parity(register & GENERATORS[0])
        out[index, 1] = parity(register & GENERATORS[1])
    return out


def branch_outputs() -> np.ndarray:
    """outputs[state, bit] = (c133, c171) for the transition from `state` (last six inputs, newest at bit 5)."""
    table = np.zeros((STATES, 2, 2), dtype=np.int64)
    for state in range(STATES):
        for bit in (0, 1):
            register = state | bit << (CONSTRAINT - 1)
            table[state, bit, 0] = parity(register & GENERATORS[0])
            table[state, bit, 1] = parity(register & GENERATORS[1])
    return table
