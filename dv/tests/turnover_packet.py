from __future__ import annotations

import dataclasses

import cocotb
import numpy as np

from itc_env import run, time_difference
from long_receive import ChangeWatch, compare_all_records, model_changes, records_of, seen_changes
from model.receive import port_stream_from_reception
from sfd_long_preamble import (
    LEAD_SYMBOLS,
    PATTERNS,
    long_config,
    packet_frame,
    recorded_decisions,
    run_packet,
    signed,
    true_marker,
)
from test_rx import (
    ANTENNAS,
    BOOT_TIME,
    Frame,
    arrival_error,
    boot,
    check_receive,
    configure,
    each,
    make_frame,
    model_receive,
    player_start,
    read_timestamp,
    receive_frame,
)

LENGTH = 127
NUMBER = 84
SEED_ERROR_DEGREES = 14.97
SEED_ERROR_TOLERANCE = 0.1
# past 120 degrees the first direction of the reference would decide the prompts -1
TURN_MIN_DEGREES = 120.0
NCO_WIDTH = 33
OFFSET_WIDTH = 32
WORD_MASK = 0xFFFFFFFF


def turnover_config():
    return long_config(LENGTH, *PATTERNS[list(PATTERNS)[NUMBER % len(PATTERNS)]])


def turnover_frame(player_time: int) -> Frame:
    """Packet 84 at L = 127 of the long-preamble run, played at player_time, the same samples into every
    instance."""
    _, cfg, link, _ = packet_frame(LENGTH, NUMBER)
    assert cfg == turnover_config()
    frame = make_frame(cfg, link, player_time, lead_symbols=LEAD_SYMBOLS)
    reception = frame.reception
    everywhere = (0.0,) * ANTENNAS
    frame.reception = dataclasses.replace(
        reception, i=np.repeat(reception.i, ANTENNAS, axis=0), q=np.repeat(reception.q, ANTENNAS, axis=0),
        channel=dataclasses.replace(link, antenna_delays=everywhere, antenna_phases=everywhere))
    frame.ports = [port_stream_from_reception(frame.reception, index) for index in range(ANTENNAS)]
    return frame


@dataclasses.dataclass
class Turnover:
    committed: bool
    marker: int | None
    true_marker: int | None
    error: float | None
    seed_sym: int | None
    seed_error: float | None
    turn: float | None
    decisions: dict

    def describe(self) -> str:
        values = list(self.decisions.values())
        return (f"marker {self.marker} of true {self.true_marker}, timestamp {self.error:+.1f} units from the "
                f"arrival, seed at symbol {self.seed_sym} off by {self.seed_error:+.2f} degrees per symbol, "
                f"reference turned by {self.turn:+.1f} degrees before the pattern, preamble decisions from the seed "
                f"{values.count(1)} of +1, {values.count(0)} of 0 and {values.count(-1)} of -1")


def turnover_of(frame: Frame, outcome) -> Turnover:
    cfg = frame.cfg
    framing = outcome.units["framing"]
    sfd = outcome.units.get("sfd")
    marker = true_marker(frame, framing, cfg)
    error = float(arrival_error(frame, outcome.timestamp, 0)) if outcome.committed else None
    decider = recorded_decisions(cfg, outcome.units["acq"])
    seed = decider.seed_sym
    seed_error = turn = None
    decisions = {}
    if seed is not None and marker is not None:
        # the first carrier word after the seed, as a phase step per symbol against the true offset
        link = frame.reception.channel
        records = {record.sym: record for record in framing.records}
        words = [signed(records[sym].nco_freq, 32) for sym in sorted(records)
                 if sym >= seed - 2 and records[sym].nco_freq != cfg.nco_freq]
        if words:
            truth = link.clock_offset_ppm * 1e-6 * link.carrier_hz / 1e9 * (1 << 32)
            seed_error = (words[0] - truth) / (1 << 32) * 360.0 * cfg.period

        # direction of the reference each preamble prompt was decided against
        first = marker - len(cfg.pattern)
        taken = [(sym, decider.taken[sym]) for sym in sorted(decider.taken) if seed <= sym < first]
        decisions = {sym: state[0] for sym, state in taken}
        angles = np.unwrap([np.angle(state[3] + 1j * state[4]) for _, state in taken if state[5]])
        if angles.size:
            turn = float(np.degrees(angles[-1] - angles[0]))
    return Turnover(outcome.committed, sfd.marker_sym if sfd else None, marker, error, seed, seed_error, turn,
                    decisions)


def model_failures(frame: Frame) -> list[str]:
    """The stimulus does what the case names in every instance: a right timestamp after a seed about 15 degrees
    per symbol off, with the reference turned over on the way."""
    cfg = frame.cfg
    failures = []
    for index, outcome in enumerate(frame.outcomes):
        found = turnover_of(frame, outcome)
        if not found.committed or found.marker != found.true_marker or abs(found.error) > 32 * cfg.period:
            failures.append(f"antenna {index}: {outcome.events}, marker {found.marker} of true {found.true_marker}, "
                            f"timestamp error {found.error}")
        elif found.seed_error is None or abs(found.seed_error - SEED_ERROR_DEGREES) > SEED_ERROR_TOLERANCE:
            failures.append(f"antenna {index}: carrier seed off by {found.seed_error} degrees per symbol")
        elif found.turn is None or abs(found.turn) < TURN_MIN_DEGREES:
            failures.append(f"antenna {index}: reference turned by {found.turn} degrees")
    return failures


def test_turnover_packet_model():
    """Model only: the packet played at another time is decided as in the long-preamble run."""
    original = run_packet((LENGTH, NUMBER))
    frame = turnover_frame(BOOT_TIME)
    model_receive(frame)
    failures = model_failures(frame)
    assert not failures, "\n".join(failures)
    found = turnover_of(frame, frame.outcomes[0])
    print(f"\nL {LENGTH} packet {NUMBER} ({original.pattern}, {original.ppm:+.2f} ppm): {found.describe()}")
    # the arrival is taken in floating point at another time, so the error is compared to a thousandth of a unit
    if found.seed_sym != original.seed_sym or abs(found.error - original.error) > 1e-3:
        failures.append(f"seed at symbol {found.seed_sym} and error {found.error}, long-preamble run "
                        f"{original.seed_sym} and {original.error}")
    assert not failures, "\n".join(failures)


def loop_failures(frame: Frame, index: int, nco: ChangeWatch, offset: ChangeWatch) -> tuple[list[int], list[str]]:
    """Counts and failures of the changes of the NCO word and of CLOCK_OFFSET from the start to the end of the
    receive, compared in value and tb_time."""
    outcome = frame.outcomes[index]
    start_time = frame.time_of(outcome.start)
    end_time = frame.time_of(outcome.end)
    words, offsets = model_changes(frame, outcome.units["framing"], outcome.end)
    seen_words = [(time, value & WORD_MASK) for time, value in
                  seen_changes(nco, start_time, lambda raw: raw if raw >> 32 & 1 else None) if value is not None]
    seen_offsets = seen_changes(offset, start_time, lambda raw: raw & WORD_MASK)
    failures = []
    counts = []
    for name, seen, modelled in (("NCO word", seen_words, words), ("CLOCK_OFFSET", seen_offsets, offsets)):
        seen = [item for item in seen if time_difference(item[0], end_time) <= 0]
        counts.append(len(seen))
        if not modelled:
            failures.append(f"antenna {index}: the model makes no {name} change")
        if seen != modelled:
            first = next((number for number, (a, b) in enumerate(zip(seen, modelled)) if a != b),
                         min(len(seen), len(modelled)))
            shown = [[(hex(time), hex(value)) for time, value in changes[first:first + 1]]
                     for changes in (seen, modelled)]
            failures.append(f"antenna {index}: {len(seen)} {name} changes, model {len(modelled)}, change {first} is "
                            f"{shown[0]}, model {shown[1]}")
    return counts, failures


@cocotb.test()
async def turnover_packet(dut):
    """L = 127 packet 84 of the long-preamble run into four instances: a 1,024-symbol preamble at the
    acquisition-target SNR, a carrier seed about 15 degrees per symbol off and a start-of-frame reference that
    turns over before the pattern. STATUS, the timestamp group, CIR0, the edges, the gain pulses, every symbol
    record and every change of the NCO word and CLOCK_OFFSET are bit-exact with the model."""
    tb = await boot(dut)
    await each(tb.antennas, configure, turnover_config())
    frame = turnover_frame(player_start(tb))
    model_receive(frame)
    failures = model_failures(frame)
    assert not failures, "\n".join(failures)
    dut._log.info(f"model: {turnover_of(frame, frame.outcomes[0]).describe()}; receive ends in cycle "
                  f"{frame.outcomes[0].end} of {frame.ports[0].cycles}")

    # watched by value change, because a wait for every clock edge would cost more than the simulation
    records = [ChangeWatch(tb, antenna.handle.u_dut.trk_sfd_sym) for antenna in tb.antennas]
    nco = [ChangeWatch(tb, antenna.handle.u_dut.trk_rxin_nco) for antenna in tb.antennas]
    offset = [ChangeWatch(tb, antenna.handle.u_dut.trk_ctl_result) for antenna in tb.antennas]
    assert len(nco[0].signal) == NCO_WIDTH and len(offset[0].signal) == OFFSET_WIDTH, (
        f"trk_rxin_nco has {len(nco[0].signal)} bits and trk_ctl_result {len(offset[0].signal)}, the test reads a "
        f"valid bit above a 32-bit word and a 32-bit offset")
    await receive_frame(tb, frame, configure_first=False)
    for watch in records + nco + offset:
        watch.stop()

    failures = await check_receive(tb, frame, range(ANTENNAS), end_edges=True)
    for index in range(ANTENNAS):
        outcome = frame.outcomes[index]
        failures += [f"antenna {index}: {text}"
                     for text in compare_all_records(outcome, records_of(records[index]), outcome.end)]
        counts, found = loop_failures(frame, index, nco[index], offset[index])
        failures += found
        timestamp = await read_timestamp(tb[index])
        dut._log.info(f"antenna {index}: timestamp 0x{timestamp:010x}, {arrival_error(frame, timestamp, index):+.1f} "
                      f"units from the arrival, model {arrival_error(frame, outcome.timestamp, index):+.1f}; "
                      f"{len(records_of(records[index]))} symbol records, {counts[0]} NCO word and {counts[1]} "
                      f"CLOCK_OFFSET changes")
    dut._log.info(f"{ANTENNAS - len({text.split(':')[0] for text in failures})} of {ANTENNAS} instances bit-exact")
    assert not failures, "\n".join(failures)


# about 350,000 cycles at four instances, so it runs outside make test (make turnover-packet)
def test_turnover_packet():
    run("turnover_packet", testcase="turnover_packet")
