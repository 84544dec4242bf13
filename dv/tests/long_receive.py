from __future__ import annotations

import cocotb
import numpy as np
from cocotb.triggers import ReadOnly

from itc_env import run, time_difference
from model import channel, sts, tx
from model import trk as trk_unit
from model.receive import ReceiveChain
from test_rx import BOOT_TIME, CODE_8, SETTLE_CYCLES, rx_config, signed32
from test_rx_track import PPM_UNITS, RecordWatch
from test_sequence_end import ADC_GAIN, SEQUENCE_LIMIT
from test_sts import (
    KEY,
    PATTERN,
    boot,
    check_instance,
    configure,
    expect,
    model_air,
    player_start,
    receive_frame_of,
    run_receive,
)

ADC_DEPTH_LOG2 = 20
BUILD_NAME = "tb_long"
TAIL_CYCLES = 5000
NCO_WIDTH = 33
OFFSET_WIDTH = 32
WORD_MASK = 0xFFFFFFFF

# bursts of eight pulses that repeat the code, after a gap and at a symbol length of whole symbol periods, so that
# every burst lies on the prompt lag and is decided like a symbol; 35 bytes take 318 payload symbols, of which the
# last 53 lie past marker + 2^15
SYMBOL_NS = 3968
GAP_NS = 1_048_512
BYTES = 35
BURST = 8
BURST_CODE = 0x10
SEED = 4
DLL_RATE_SHIFT = 24


def layout():
    # a weak DLL rate integrator, so that an update past the limit would move CLOCK_OFFSET while the
    # preamble leaves the rate within a tenth of a ppm
    cfg = rx_config(code=CODE_8, peak_tap=20, preamble=64, pattern=PATTERN, match_min=len(PATTERN), sb_window=8,
                    chan_window=8, dll_prop_shift=2, dll_rate_shift=DLL_RATE_SHIFT, carrier_shift=4)
    pay = tx.PayConfig(sym_ns=SYMBOL_NS, burst=BURST, bytes=BYTES, burst_code=BURST_CODE, gap_ns=GAP_NS)
    rng = np.random.default_rng(SEED)
    data = bytes(rng.integers(0, 256, BYTES, dtype=np.uint8).tolist())
    config = tx.TxConfig(code=CODE_8, preamble_symbols=cfg.preamble, pattern=PATTERN, sts=sts.StsConfig(0),
                         pay=pay, payload=data)
    # noiseless and without a clock offset, because the coarse rate estimate of L = 8 would move the lattice by
    # several samples over two milliseconds and take the bursts off the prompt lag
    link = channel.Channel(delay=1000.0, antenna_delays=(0.0,), antenna_phases=(0.0,), adc_gain=ADC_GAIN, seed=SEED)
    return cfg, pay, data, config, link


class ChangeWatch:
    """tb_time and value of every change of a net of itc_top."""

    def __init__(self, tb, signal):
        self.tb = tb
        self.signal = signal
        self.changes: list[tuple[int, int]] = []
        self.task = cocotb.start_soon(self._watch())

    async def _watch(self):
        while True:
            await self.signal.value_change
            await ReadOnly()
            value = self.signal.value
            self.changes.append((int(self.tb.dut.tb_time.value), int(value) if value.is_resolvable else -1))

    def stop(self):
        self.task.cancel()


def past_limit(symbol: int, marker: int) -> bool:
    # the receive stays below 2^16 symbols, so the 16-bit symbol numbers do not wrap
    return symbol - marker >= SEQUENCE_LIMIT


def records_of(watch: ChangeWatch) -> list[dict]:
    """The symbol records among the changes of trk_sfd_sym, each a one-cycle pulse of its valid bit."""
    records = []
    width = len(watch.signal)
    for _, word in watch.changes:
        if word < 0 or not (word >> (width - 1)) & 1:
            continue
        record = {}
        for name, field_width in RecordWatch.FIELDS:
            record[name] = word & ((1 << field_width) - 1)
            word >>= field_width
        records.append(record)
    return records


def model_changes(frame, framing, end: int) -> tuple[list[tuple[int, int]], list[tuple[int, int]]]:
    """(tb_time, value) of every change of the NCO word and of the clock offset up to the end of the receive."""
    words, offsets = [], []
    for update in framing.updates:
        if update.cycle > end:
            break
        time = frame.time_of(update.cycle)
        if update.carrier and (not words or words[-1][1] != update.word & WORD_MASK):
            words.append((time, update.word & WORD_MASK))
        if (offsets[-1][1] if offsets else 0) != update.rate & WORD_MASK:
            offsets.append((time, update.rate & WORD_MASK))
    return words, offsets


def seen_changes(watch: ChangeWatch, after: int, decode) -> list[tuple[int, int]]:
    """Changes of the decoded value from the start of the receive on, in order."""
    changes = []
    last = None
    for time, raw in watch.changes:
        if time_difference(time, after) < 0:
            continue
        value = decode(raw)
        if value != last:
            changes.append((time, value))
        last = value
    return changes


def compare_all_records(outcome, records, until: int) -> list[str]:
    """Every symbol record against the model, field by field; the records up to cycle `until` must all be there."""
    modelled = outcome.units["framing"].records
    needed = sum(1 for record in modelled if record.cycle <= until)
    failures = []
    if len(records) < needed:
        failures.append(f"{len(records)} symbol records, model {needed} up to the last payload half")
    for number, (model_record, seen) in enumerate(zip(modelled, records)):
        expected = {"sym": model_record.sym, "start_time": model_record.start_time, "mu": model_record.mu & 0xFFFF,
                    "rate": model_record.rate & WORD_MASK, "nco_phase": model_record.nco_phase,
                    "nco_turns": model_record.nco_turns & 0xFFFF, "nco_freq": model_record.nco_freq}
        wrong = {name: (hex(seen[name]), hex(value)) for name, value in expected.items() if seen[name] != value}
        if wrong:
            failures.append(f"record of symbol {number} differs (seen, model): {wrong}")
            break
    return failures


@cocotb.test()
async def payload_past_sequence_limit(dut):
    """L = 8, K = 0, 35 bytes at 3,968 ns per symbol after a gap of 1,048,512 ns: the NCO word and CLOCK_OFFSET
    hold from the last loop update before the marker to the end of the receive, every symbol record and the
    payload are bit-exact with the model."""
    tb = await boot(dut)
    assert int(tb.dut.ADC_DEPTH_LOG2.value) >= ADC_DEPTH_LOG2, "the ADC player is too short for the frame"
    cfg, pay, data, config, link = layout()
    antenna = tb[0]
    await configure(antenna, cfg, sts.StsConfig(0), KEY, 0, 0, pay)

    frame = receive_frame_of(cfg, model_air(config, 0), link, player_start(tb), tail_cycles=TAIL_CYCLES)
    expected = expect(frame, [sts.StsConfig(0)], [KEY], [0], [pay])[0]
    outcome = expected.outcome
    sfd = outcome.units["sfd"]
    framing = outcome.units["framing"]
    marker = sfd.marker_sym
    late = [decision for decision in sfd.after_match if past_limit(decision.sym, marker)]
    weighted = sum(1 for decision in late if decision.value)
    dut._log.info(f"model: marker symbol {marker}, {len(framing.updates)} loop updates, the last for symbol "
                  f"{framing.updates[-1].sym}; {len(late)} decisions past marker + 2^15, {weighted} of them not 0; "
                  f"receive ends in cycle {expected.end} of {frame.ports[0].cycles}")
    assert outcome.committed and expected.payload.crc_ok and expected.payload.data == data, expected.events
    assert weighted, "no decision other than 0 past marker + 2^15"
    assert all(update.sym < marker for update in framing.updates), "the model updates the loops after the marker"
    assert expected.end < frame.ports[0].cycles, "the receive does not end inside the stimulus"

    # watched by value change, because a wait for every clock edge would cost more than the simulation
    records = ChangeWatch(tb, antenna.handle.u_dut.trk_sfd_sym)
    nco = ChangeWatch(tb, antenna.handle.u_dut.trk_rxin_nco)
    offset = ChangeWatch(tb, antenna.handle.u_dut.trk_ctl_result)
    assert len(nco.signal) == NCO_WIDTH and len(offset.signal) == OFFSET_WIDTH, (
        f"trk_rxin_nco has {len(nco.signal)} bits and trk_ctl_result {len(offset.signal)}, the test reads a valid "
        f"bit above a 32-bit word and a 32-bit offset")
    await run_receive(tb, frame, [expected], antennas=[0])
    for watch in (records, nco, offset):
        watch.stop()

    # the payload result cycle is only bounded, so the comparisons run to the last payload half, where the
    # receive still runs
    until = expected.payload.last_half_cycle
    failures = await check_instance(tb, frame, 0, expected, cir1=False, full=True)
    seen_records = records_of(records)
    failures += compare_all_records(outcome, seen_records, until)

    # the nets from the start of the receive to the last payload half
    start_time = frame.time_of(outcome.start)
    end_time = frame.time_of(until)
    words, offsets = model_changes(frame, framing, until)
    seen_words = [(time, value & WORD_MASK) for time, value in
                  seen_changes(nco, start_time, lambda raw: raw if raw >> 32 & 1 else None) if value is not None]
    seen_offsets = seen_changes(offset, start_time, lambda raw: raw & WORD_MASK)
    seen_words = [item for item in seen_words if time_difference(item[0], end_time) <= 0]
    seen_offsets = [item for item in seen_offsets if time_difference(item[0], end_time) <= 0]
    for name, seen, modelled in (("NCO word", seen_words, words), ("CLOCK_OFFSET", seen_offsets, offsets)):
        if seen != modelled:
            first = next((index for index, (a, b) in enumerate(zip(seen, modelled)) if a != b),
                         min(len(seen), len(modelled)))
            shown = [[(hex(time), hex(value)) for time, value in changes[first:first + 1]]
                     for changes in (seen, modelled)]
            failures.append(f"{len(seen)} {name} changes, model {len(modelled)}, change {first} is {shown[0]}, "
                            f"model {shown[1]}")

    # held from the last update, of a symbol ahead of the marker, to past marker + 2^15
    last_update = frame.time_of(framing.updates[-1].cycle)
    for name, changes in (("NCO word", seen_words), ("CLOCK_OFFSET", seen_offsets)):
        after = [hex(time) for time, _ in changes if time_difference(time, last_update) > 0]
        if after:
            failures.append(f"{name} changes after the last loop update of the model at {after[:4]}")
    beyond = [record for record in seen_records if past_limit(record["sym"], marker)]
    held = {(record["rate"], record["nco_freq"]) for record in beyond}
    final = (framing.updates[-1].rate & WORD_MASK, seen_words[-1][1] if seen_words else None)
    last_symbol = seen_records[-1]["sym"] if seen_records else None
    dut._log.info(f"RTL: {len(seen_words)} NCO word changes and {len(seen_offsets)} CLOCK_OFFSET changes, the last "
                  f"for symbol {framing.updates[-1].sym}; {len(seen_records)} records to symbol {last_symbol}, "
                  f"{len(beyond)} of them past marker + 2^15 with rate and word {[hex(value) for value in final]}; "
                  f"CLOCK_OFFSET {signed32(final[0])} ({signed32(final[0]) / PPM_UNITS:+.3f} ppm)")
    if not beyond or held != {final}:
        failures.append(f"records past marker + 2^15 carry rate and word {held}, last update {final}")
    assert not failures, "\n".join(failures)


class SixteenBitEnd(trk_unit.Tracker):
    """The loops with the end of the sequence taken again at every symbol from the 16-bit distance alone, as
    before the sequence end was made to last until the next start."""

    @property
    def sequence_ended(self):
        ended = getattr(self, "_ended", False)
        self._ended = False
        return ended

    @sequence_ended.setter
    def sequence_ended(self, value):
        self._ended = value


def test_sixteen_bit_end_moves_the_loops(monkeypatch):
    """Model only: the layout can show the fault of a 16-bit sequence-end test. With the 16-bit distance alone
    the decisions past marker + 2^15 update the DLL again, whose steps move the symbol records and whose rate
    integrator moves CLOCK_OFFSET. The NCO word would hold even then, because a carrier update needs two
    consecutive symbols decided other than 0, and the payload bursts of this layout lie 31 symbols apart."""
    cfg, _, _, config, link = layout()
    frame = receive_frame_of(cfg, model_air(config, 0), link, BOOT_TIME, tail_cycles=TAIL_CYCLES)
    monkeypatch.setattr(trk_unit, "Tracker", SixteenBitEnd)
    outcome = ReceiveChain().run(cfg, frame.ports[0], frame.start, settle_cycles=SETTLE_CYCLES)
    framing = outcome.units["framing"]
    marker = outcome.units["sfd"].marker_sym
    late = [update for update in framing.updates if update.sym >= marker]
    marker_cycle = next(record.cycle for record in framing.records if record.sym == marker)
    before = framing.clock_offset(marker_cycle)
    offsets = [framing.clock_offset(update.cycle) for update in late]
    print(f"\n16-bit end: {len(late)} loop updates after the marker, from symbol {late[0].sym if late else None}, "
          f"{sum(1 for update in late if update.step)} with a step; CLOCK_OFFSET {before} at the marker, "
          f"{offsets[:4]} after")
    assert late and all(past_limit(update.sym, marker) for update in late), [update.sym for update in late][:4]
    assert any(update.step for update in late), "no DLL step past marker + 2^15"
    assert any(value != before for value in offsets), "CLOCK_OFFSET would not move"
    assert not any(update.carrier for update in late), "a carrier update past marker + 2^15"


# about 770,000 cycles with an ADC player of 2^20 cycles, so it runs outside make test (make long-receive)
def test_payload_past_sequence_limit():
    run("long_receive", testcase="payload_past_sequence_limit", name=BUILD_NAME,
        parameters={"ADC_DEPTH_LOG2": ADC_DEPTH_LOG2})
