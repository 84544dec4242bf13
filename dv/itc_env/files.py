from __future__ import annotations

from pathlib import Path

import numpy as np

LANES = 3
SAMPLE_BITS = 6
TIME_BITS = 40
TIME_MASK = (1 << TIME_BITS) - 1
ADC_VALID_BIT = 2 * LANES * SAMPLE_BITS


def adc_file_name(antenna: int) -> str:
    return f"antenna{antenna}_adc.hex"


def de_file_name(antenna: int) -> str:
    return f"antenna{antenna}_de.hex"


def record_file_name(antenna: int, name: str) -> str:
    return f"antenna{antenna}_{name}.hex"


def pack_adc_words(i_samples, q_samples, valid=None) -> np.ndarray:
    """Pack (cycles, 3) signed I and Q samples into player words.

    Word layout: bit 36 valid, Q lanes in [35:18], I lanes in [17:0], lane 0 lowest.
    """
    i_samples = np.asarray(i_samples, dtype=np.int64)
    q_samples = np.asarray(q_samples, dtype=np.int64)
    if i_samples.shape != q_samples.shape or i_samples.ndim != 2 or i_samples.shape[1] != LANES:
        raise ValueError("samples must be arrays of shape (cycles, 3)")
    low = -(1 << (SAMPLE_BITS - 1))
    high = (1 << (SAMPLE_BITS - 1)) - 1
    if i_samples.min(initial=0) < low or q_samples.min(initial=0) < low:
        raise ValueError("sample below the 6-bit range")
    if i_samples.max(initial=0) > high or q_samples.max(initial=0) > high:
        raise ValueError("sample above the 6-bit range")
    mask = (1 << SAMPLE_BITS) - 1
    words = np.zeros(i_samples.shape[0], dtype=np.int64)
    for lane in range(LANES):
        words |= (i_samples[:, lane] & mask) << (SAMPLE_BITS * lane)
        words |= (q_samples[:, lane] & mask) << (SAMPLE_BITS * (LANES + lane))
    if valid is None:
        valid = np.ones(i_samples.shape[0], dtype=bool)
    valid = np.asarray(valid, dtype=bool)
    if valid.shape != (i_samples.shape[0],):
        raise ValueError("valid must have one entry per cycle")
    words |= valid.astype(np.int64) << ADC_VALID_BIT
    return words


def unpack_adc_words(words):
    words = np.asarray(words, dtype=np.int64)
    mask = (1 << SAMPLE_BITS) - 1
    sign = 1 << (SAMPLE_BITS - 1)
    i_samples = np.empty((words.size, LANES), dtype=np.int64)
    q_samples = np.empty((words.size, LANES), dtype=np.int64)
    for lane in range(LANES):
        i_field = (words >> (SAMPLE_BITS * lane)) & mask
        q_field = (words >> (SAMPLE_BITS * (LANES + lane))) & mask
        i_samples[:, lane] = (i_field ^ sign) - sign
        q_samples[:, lane] = (q_field ^ sign) - sign
    valid = ((words >> ADC_VALID_BIT) & 1).astype(bool)
    return i_samples, q_samples, valid


def write_hex(path, values, digits: int) -> None:
    values = np.asarray(values, dtype=np.int64)
    text = "\n".join(f"{int(value):0{digits}x}" for value in values)
    Path(path).write_text(text + "\n" if values.size else "")


def write_adc_file(path, i_samples, q_samples, valid=None) -> int:
    """Write a player file and return its length in cycles."""
    words = pack_adc_words(i_samples, q_samples, valid)
    write_hex(path, words, 10)
    return int(words.size)


def write_de_file(path, bits) -> int:
    bits = np.asarray(bits, dtype=np.int64)
    if np.any((bits != 0) & (bits != 1)):
        raise ValueError("DE bits must be 0 or 1")
    write_hex(path, bits, 1)
    return int(bits.size)


def read_record_file(path, data_width: int):
    """Return (tb_time, data) arrays from a recorder dump; an absent file is an empty record."""
    path = Path(path)
    if not path.exists():
        return np.zeros(0, dtype=np.int64), np.zeros(0, dtype=np.int64)
    entries = [int(line, 16) for line in path.read_text().split() if not line.startswith("//")]
    entries = np.array(entries, dtype=object)
    data_mask = (1 << data_width) - 1
    times = np.array([(entry >> data_width) & TIME_MASK for entry in entries], dtype=np.int64)
    data = np.array([entry & data_mask for entry in entries], dtype=np.int64)
    return times, data


def split_tx_record(times, data):
    """Recorder data {fine_delay, neg, pos} into (tb_time, pos mask, neg mask, fine_delay)."""
    data = np.asarray(data, dtype=np.int64)
    positive = data & 0x7
    negative = (data >> 3) & 0x7
    fine_delay = (data >> 6) & 0x3F
    return np.asarray(times, dtype=np.int64), positive, negative, fine_delay


def split_strobe_record(times, data):
    """Recorder data {reset, dump, int_minus, int_plus} into four mask arrays."""
    data = np.asarray(data, dtype=np.int64)
    return {
        "tb_time": np.asarray(times, dtype=np.int64),
        "int_plus": data & 0x7,
        "int_minus": (data >> 3) & 0x7,
        "dump": (data >> 6) & 0x7,
        "reset": (data >> 9) & 0x7,
    }


def pulses_from_tx_record(times, data):
    """Turn recorded pulse slots into (chip_times, chips) for the channel generator.

    Slot k of a cycle leaves at tb_time + 64*k + fine_delay. Times are unwrapped
    across the 2^40 boundary relative to the first pulse.
    """
    times, positive, negative, fine_delay = split_tx_record(times, data)
    if np.any(positive & negative):
        raise ValueError("a slot carries both polarities")
    chip_times = []
    chips = []
    for time, pos, neg, fine in zip(times, positive, negative, fine_delay):
        for slot in range(LANES):
            bit = 1 << slot
            if pos & bit or neg & bit:
                chip_times.append(int(time) + 64 * slot + int(fine))
                chips.append(1 if pos & bit else -1)
    chip_times = np.array(chip_times, dtype=np.int64)
    if chip_times.size:
        first = chip_times[0]
        offset = (chip_times - first) & TIME_MASK
        chip_times = first + offset
    return chip_times, np.array(chips, dtype=np.int64)
