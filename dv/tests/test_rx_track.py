from __future__ import annotations

import cocotb
import numpy as np
import pytest
from cocotb.triggers import ReadOnly, RisingEdge

from itc_env import run, time_add, time_difference
from model import channel
from model.receive import (
    CLOCK_OFFSET,
    NCO_FREQ_RX,
    NCO_PHASE,
    NCO_TIME_HI,
    NCO_TIME_LO,
    ReceiveChain,
    search_receptions,
)
from model.timebase import LANES, TB_STEP, TIME_MASK
from model.trk import ItcTrk
from test_rx import (
    ANTENNAS,
    BOOT_TIME,
    CARRIER_HZ,
    CODE_31,
    CODE_127,
    IRQ,
    LATENCY_LIMIT_CYCLES,
    PLAYER_LEAD_CYCLES,
    RECEIVE_LEAD_CYCLES,
    SETTLE_CYCLES,
    arrival_error,
    boost,
    boot,
    check_receive,
    configure,
    each,
    first_path_phase,
    level_edges,
    make_frame,
    model_receive,
    player_start,
    read_group,
    read_timestamp,
    receive_frame,
    report,
    require,
    rx_config,
    signed32,
)

TRACKING = {"dll_prop_shift": 2, "dll_rate_shift": 0, "carrier_shift": 4}
INVARIANT_UNITS = 3.0
OFFSET_ACCURACY_PPM = 2.0
PPM_UNITS = (1 << 32) * 1e-6
PEAK_TO_NOISE_DB = 30.0
LEAD_SYMBOLS = 1.3
BASE_DELAY = 1000.0
PHASE_TOLERANCE = 0.15
GRID_FRACTIONS = 64
GRID_SEED = 900
UNIT_PS = 1000.0 / 64.0
OUTPUT_DELAY = 14
CORR_IN_W = 7
LANE_BITS = 2 * CORR_IN_W + 3

# positions (lane, fraction) of the four instances in each simulator run of the invariant
RTL_POSITIONS = {
    "invariant_positions_first": [(0, 0), (1, 17), (2, 34), (0, 51)],
    "invariant_positions_second": [(1, 8), (2, 25), (0, 42), (1, 59)],
    "invariant_positions_across_wrap": [(2, 4), (0, 29), (1, 46), (2, 63)],
}


def track_config(code=CODE_31, **changes):
    values = {"preamble": 64, "acc_symbols": 32, **TRACKING}
    values.update(changes)
    return rx_config(code=code, **values)


def peak_snr(cfg) -> float:
    """Per-sample peak SNR that gives the accumulated peak-to-noise of the ranging target."""
    return PEAK_TO_NOISE_DB - 10.0 * np.log10(cfg.acc_symbols * sum(abs(chip) for chip in cfg.code))


def marker_offset(cfg, lead_symbols: float = LEAD_SYMBOLS) -> int:
    """Marker time at the transmitter less the player start, as make_frame lays the frame out."""
    chips = cfg.code_len * (cfg.preamble + len(cfg.pattern))
    return TB_STEP * RECEIVE_LEAD_CYCLES + int(64 * lead_symbols * cfg.period) + 512 * chips


def position_link(cfg, positions, lead_symbols: float = LEAD_SYMBOLS, **options) -> channel.Channel:
    """Noiseless single path with the marker arrival of instance a on lane and fraction positions[a]."""
    lane, fraction = positions[0]
    offset = marker_offset(cfg, lead_symbols)
    base = BASE_DELAY - BASE_DELAY % TB_STEP
    delay = base + (64 * lane + fraction - offset - base) % TB_STEP
    delays = [0.0]
    for index, (other_lane, other_fraction) in enumerate(positions[1:], start=1):
        step = (64 * (other_lane - lane) + other_fraction - fraction) % TB_STEP
        delays.append(float(step + TB_STEP * index))
    return channel.Channel(delay=float(delay), antenna_delays=tuple(delays), antenna_phases=(0.0,) * len(delays),
                           **options)


def position_of(frame, antenna: int) -> tuple[int, int]:
    offset = (frame.arrival(antenna) - frame.player_time) % (1 << 40)
    whole = int(np.floor(offset + 1e-6)) % TB_STEP
    return whole // 64, whole % 64


def wrap_player_time(cfg, link, boot_time: int = BOOT_TIME) -> int:
    """Player start for which the timebase wraps at the middle accumulated symbol of instance 0."""
    frame = make_frame(cfg, link, boot_time, lead_symbols=LEAD_SYMBOLS)
    outcome = ReceiveChain().run(cfg, frame.ports[0], frame.start, settle_cycles=SETTLE_CYCLES)
    assert outcome.committed, f"the pilot frame does not commit {outcome.events}"
    accumulation = outcome.units["accumulation"]
    records = outcome.units["framing"].records
    middle = records[accumulation.first_sym + cfg.acc_symbols // 2].r + frame.start
    return ((1 << 40) - TB_STEP * middle) & TIME_MASK


def wraps_inside_accumulation(outcome) -> bool:
    accumulation = outcome.units["accumulation"]
    records = outcome.units["framing"].records
    first = records[accumulation.first_sym].start_time
    last = records[accumulation.first_sym + accumulation.count - 1].start_time
    return last < first


def offset_ppm(group) -> float:
    return signed32(group[CLOCK_OFFSET]) / PPM_UNITS


def centre_time(group) -> int:
    return group[NCO_TIME_LO] | group[NCO_TIME_HI] << 32


def referred_phase(group, common_time: int) -> float:
    """First-path phase plus the NCO phase, carried from the centre time to common_time at NCO_FREQ_RX."""
    turns = (group[NCO_PHASE] + signed32(group[NCO_FREQ_RX]) * time_difference(common_time, centre_time(group))
             / 64.0) / 2.0 ** 32
    return first_path_phase(group) + 2.0 * np.pi * turns


def expected_phase_difference(link, index: int) -> float:
    delay_s = (link.antenna_delays[index] - link.antenna_delays[0]) / 64e9
    return -2.0 * np.pi * CARRIER_HZ * link.ratio * delay_s + link.antenna_phases[index] - link.antenna_phases[0]


def wrapped(angle: float) -> float:
    return float(np.angle(np.exp(1j * angle)))


def tune_preamble(cfg, link, gap: int, lead_symbols: float = LEAD_SYMBOLS):
    """Preamble length that leaves `gap` symbols from the last accumulated symbol to the marker."""
    frame = make_frame(cfg, link, BOOT_TIME, lead_symbols=lead_symbols)
    outcome = ReceiveChain().run(cfg, frame.ports[0], frame.start, settle_cycles=SETTLE_CYCLES)
    assert outcome.committed, f"the pilot frame does not commit {outcome.events}"
    marker = outcome.units["sfd"].marker_sym
    last = outcome.units["accumulation"].last_sym
    return cfg.replace(preamble=cfg.preamble + gap - (marker - last))


def model_errors(frame) -> list[float]:
    return [arrival_error(frame, outcome.timestamp, index) for index, outcome in enumerate(frame.outcomes)]


async def check_physics(dut, tb, frame, units: float = INVARIANT_UNITS) -> list[str]:
    """Timestamp minus antenna delay within `units` of the arrival, in the simulator and in the model."""
    failures = []
    for index in range(ANTENNAS):
        error = arrival_error(frame, await read_timestamp(tb[index]), index)
        modelled = arrival_error(frame, frame.outcomes[index].timestamp, index)
        dut._log.info(f"antenna {index} at {position_of(frame, index)}: timestamp minus antenna delay "
                      f"{error:+.2f} units from the arrival (model {modelled:+.2f})")
        if abs(error) > units:
            failures.append(f"antenna {index}: timestamp {error:+.2f} units from the arrival")
    return failures


async def check_offsets(dut, tb, frame, ppm: float) -> list[str]:
    failures = []
    for index in range(ANTENNAS):
        seen = signed32(await tb[index].read("CLOCK_OFFSET")) / PPM_UNITS
        dut._log.info(f"antenna {index}: CLOCK_OFFSET {seen:+.3f} ppm, true {ppm:+.1f} ppm")
        if abs(seen - ppm) > OFFSET_ACCURACY_PPM:
            failures.append(f"antenna {index}: CLOCK_OFFSET {seen:+.3f} ppm against {ppm:+.1f} ppm")
    return failures


class StreamWatch:
    """Records the lanes of trk_acq_stream with sym_start or skip set or use_lag clear, by tb_time."""

    def __init__(self, tb, antenna):
        self.tb = tb
        self.stream = antenna.handle.u_dut.trk_acq_stream
        self.starts: set[tuple[int, int]] = set()
        self.dropped: set[tuple[int, int]] = set()
        self.skipped: set[tuple[int, int]] = set()
        self.task = cocotb.start_soon(self._watch())

    async def _watch(self):
        # trk_stream_t from its most significant bit: valid, hold, framed, seeded, tag, lanes 2 to 0 of
        # (use_lag, sym_start, skip, i, q)
        while True:
            await RisingEdge(self.tb.clk)
            await ReadOnly()
            value = self.stream.value
            if not value.is_resolvable:
                continue
            word = int(value)
            width = len(value)
            if not (word >> (width - 1)) & 1:
                continue
            time = int(self.tb.dut.tb_time.value)
            for lane in range(LANES):
                flags = (word >> (LANE_BITS * lane + 2 * CORR_IN_W)) & 7
                if flags & 1:
                    self.skipped.add((time, lane))
                if flags & 2:
                    self.starts.add((time, lane))
                if not flags & 4:
                    self.dropped.add((time, lane))

    def stop(self):
        self.task.cancel()


class RecordWatch:
    """Records every symbol record on trk_sfd_sym."""

    FIELDS = (("nco_freq", 32), ("nco_turns", 16), ("nco_phase", 32), ("rate", 32), ("mu", 16), ("start_time", 40),
              ("sym", 16))

    def __init__(self, tb, antenna):
        self.tb = tb
        self.signal = antenna.handle.u_dut.trk_sfd_sym
        self.records: list[dict] = []
        self.task = cocotb.start_soon(self._watch())

    async def _watch(self):
        while True:
            await RisingEdge(self.tb.clk)
            await ReadOnly()
            value = self.signal.value
            if not value.is_resolvable:
                continue
            word = int(value)
            if not (word >> (len(value) - 1)) & 1:
                continue
            record = {}
            for name, width in self.FIELDS:
                record[name] = word & ((1 << width) - 1)
                word >>= width
            self.records.append(record)

    def stop(self):
        self.task.cancel()


def compare_records(frame, watches) -> list[str]:
    """First symbol record of each instance whose sample fields (start time, NCO phase) or loop fields (mu, rate,
    NCO word) differ from the model's, up to the end of the receive."""
    groups = (("sym", "start_time", "nco_phase", "nco_turns"), ("mu", "rate", "nco_freq"))
    failures = []
    for index, watch in enumerate(watches):
        outcome = frame.outcomes[index]
        modelled = [record for record in outcome.units["framing"].records if record.cycle <= outcome.end]
        if len(watch.records) < len(modelled):
            failures.append(f"antenna {index}: {len(watch.records)} records, model {len(modelled)}")
        for names in groups:
            for number, (model_record, seen) in enumerate(zip(modelled, watch.records)):
                expected = {"sym": model_record.sym, "start_time": model_record.start_time,
                            "mu": model_record.mu & 0xFFFF, "rate": model_record.rate & 0xFFFFFFFF,
                            "nco_phase": model_record.nco_phase, "nco_turns": model_record.nco_turns & 0xFFFF,
                            "nco_freq": model_record.nco_freq}
                wrong = {name: (hex(seen[name]), hex(expected[name])) for name in names if seen[name] != expected[name]}
                if wrong:
                    failures.append(f"antenna {index}: record of symbol {number} differs (seen, model): {wrong}")
                    break
    return failures


async def run_frame(tb, frame, read_cir_taps: bool = True, labels: bool = False) -> list[str]:
    """Play a modelled frame on all four instances and compare the results and the symbol records."""
    records = [RecordWatch(tb, antenna) for antenna in tb.antennas]
    streams = [StreamWatch(tb, antenna) for antenna in tb.antennas] if labels else []
    await receive_frame(tb, frame, configure_first=False)
    for watch in records + streams:
        watch.stop()
    failures = await check_receive(tb, frame, range(ANTENNAS), read_cir_taps=read_cir_taps)
    failures += compare_records(frame, records)
    if labels:
        failures += compare_labels(frame, streams)
    return failures


def model_labels(frame, outcome, until_cycle: int):
    """(tb_time, lane) of the model's sym_start lanes, dropped lags and skip lanes up to a clock cycle."""
    trk = outcome.units["trk"]
    labels = (trk.sym_start, ~trk.use_lag, trk.skip)
    found = (set(), set(), set())
    for flags, lanes in zip(labels, found):
        for row, lane in zip(*np.nonzero(flags & trk.valid[:, None])):
            cycle = outcome.start + OUTPUT_DELAY + int(row)
            if cycle <= until_cycle:
                lanes.add((frame.time_of(cycle), int(lane)))
    return found


def compare_labels(frame, watches) -> list[str]:
    failures = []
    for index, watch in enumerate(watches):
        outcome = frame.outcomes[index]
        starts, dropped, skipped = model_labels(frame, outcome, outcome.end)
        end = frame.time_of(outcome.end)
        seen_starts = {item for item in watch.starts if time_difference(item[0], end) <= 0}
        seen_dropped = {item for item in watch.dropped if time_difference(item[0], end) <= 0}
        seen_skipped = {item for item in watch.skipped if time_difference(item[0], end) <= 0}
        if seen_starts != starts:
            extra = sorted(seen_starts - starts)[:3]
            missing = sorted(starts - seen_starts)[:3]
            failures.append(f"antenna {index}: symbol starts differ, extra {extra}, missing {missing}")
        if seen_dropped != dropped:
            failures.append(f"antenna {index}: dropped lags {sorted(seen_dropped)[:4]}, model {sorted(dropped)[:4]}")
        if seen_skipped != skipped:
            failures.append(f"antenna {index}: skip lanes {sorted(seen_skipped)[:4]}, model {sorted(skipped)[:4]}")
    return failures


def slips_at_lead_samples(cfg, outcome) -> list[str]:
    """Every slip lies on the lead sample of its symbol (tap p - 1 of the unslipped framing), every symbol lasts
    N - s, an early slip marks its lead sample as skip and a late slip drops the sample after it."""
    assert cfg.peak_tap > 0, "with p = 0 the lead sample belongs to the symbol before"
    failures = []
    framing = outcome.units["framing"]
    starts = framing.starts_list
    slips = dict(framing.slips)
    for number in range(len(starts) - 1):
        length = starts[number + 1] - starts[number]
        slip = slips.get(starts[number] + cfg.peak_tap - 1, 0)
        if length != cfg.period - slip:
            failures.append(f"symbol {number} lasts {length} samples with slip {slip}")
    for sample in slips:
        number = int(np.searchsorted(starts, sample, side="right")) - 1
        if sample - starts[number] != cfg.peak_tap - 1:
            failures.append(f"slip at sample {sample}, tap {sample - starts[number]} of symbol {number}")
    early = sorted(sample for sample, slip in slips.items() if slip == 1)
    late = sorted(sample + 1 for sample, slip in slips.items() if slip == -1)
    if sorted(framing.skips) != early:
        failures.append(f"skip lanes {sorted(framing.skips)[:4]}, early slips at {early[:4]}")
    if sorted(framing.dropped) != late:
        failures.append(f"dropped lags {sorted(framing.dropped)[:4]}, after late slips at {late[:4]}")
    return failures


# model-only sweeps

def test_invariant_grid_model():
    """All 64 fractions on all three lanes, across a wrap inside the accumulation, within 3 units."""
    cfg = track_config()
    frames = []
    positions = [(lane, fraction) for lane in range(LANES) for fraction in range(GRID_FRACTIONS)]
    player_time = wrap_player_time(cfg, position_link(cfg, [(0, 0)]))
    for position in positions:
        frames.append(make_frame(cfg, position_link(cfg, [position]), player_time, lead_symbols=LEAD_SYMBOLS))
    detections = search_receptions(cfg, [frame.ports[0] for frame in frames], frames[0].start)
    failures = []
    errors = []
    for position, frame, detection in zip(positions, frames, detections):
        assert position_of(frame, 0) == position, f"stimulus at {position_of(frame, 0)}, wanted {position}"
        outcome = ReceiveChain().run(cfg, frame.ports[0], frame.start, settle_cycles=SETTLE_CYCLES,
                                     detection=detection)
        if not outcome.committed:
            failures.append(f"{position}: no timestamp {outcome.events}")
            continue
        if not wraps_inside_accumulation(outcome):
            failures.append(f"{position}: the timebase does not wrap inside the accumulation")
        error = arrival_error(frame, outcome.timestamp, 0)
        errors.append(error)
        if abs(error) > INVARIANT_UNITS:
            failures.append(f"lane {position[0]} fraction {position[1]}: {error:+.2f} units")
    print(f"\ninvariant grid: {len(errors)} positions, error from {min(errors):+.2f} to {max(errors):+.2f} units")
    report(failures)


def test_negative_delay_without_slip_model():
    """Noiseless 0 ppm path 20/64 sample ahead of the acquired peak lag, so the loop settles at a delay near -0.31.

    The slip hysteresis must hold the delay there without an early slip inside the accumulation.
    """
    cfg = track_config()
    frame = make_frame(cfg, position_link(cfg, [(1, 44)]), BOOT_TIME, lead_symbols=LEAD_SYMBOLS)
    outcome = ReceiveChain().run(cfg, frame.ports[0], frame.start, settle_cycles=SETTLE_CYCLES)
    assert outcome.committed, outcome.events
    framing = outcome.units["framing"]
    accumulation = outcome.units["accumulation"]
    first = accumulation.first_sym
    last = first + accumulation.count - 1
    settled = framing.records[last].mu / (1 << 14)
    starts = framing.starts_list
    inside = [slip for slip in framing.slips if starts[first] <= slip[0] < starts[last + 1]]
    error = arrival_error(frame, outcome.timestamp, 0)
    print(f"\nnegative delay: settled mu {settled:+.3f}, slips {framing.slips}, error {error:+.2f} units")
    assert -0.5 < settled < -0.25, f"the loop settles at mu {settled:+.3f}, outside the case"
    assert not inside, f"slips inside the accumulation {inside}"
    assert abs(error) <= INVARIANT_UNITS, f"timestamp {error:+.2f} units from the arrival"


def test_loops_off_keep_the_framing():
    """With every shift 0 the tracking model gives the framing path's stream, records and seeded flag."""
    cfg = rx_config()
    frame = make_frame(cfg, position_link(cfg, [(1, 20)], snr_db=10.0, seed=4), BOOT_TIME)
    plain = ReceiveChain().run(cfg, frame.ports[0], frame.start, settle_cycles=SETTLE_CYCLES)
    assert plain.committed, plain.events
    chain = ReceiveChain()
    rxin = chain.rxin.run(cfg, frame.ports[0], frame.start, frame.ports[0].cycles + 1, None, SETTLE_CYCLES)
    detection = plain.units["detection"]
    tracked, framing = ItcTrk().track(cfg, rxin, frame.start, detection.cycle, detection.peak_time,
                                      ReceiveChain.acq_offset(cfg, frame.start))
    reference = plain.units["trk"]
    for name in ("i", "q", "sym_start", "use_lag", "framed", "seeded"):
        assert np.array_equal(getattr(tracked, name), getattr(reference, name)), name
    assert [vars(record) for record in framing.records] == [vars(record) for record in
                                                            plain.units["framing"].records]


@pytest.mark.parametrize("ppm", [40.0, -40.0, 0.0])
def test_clock_offset_accuracy_model(ppm):
    """CLOCK_OFFSET within the specified 2 ppm at 30 dB with L = 127, over several packets."""
    cfg = track_config(code=CODE_127, peak_tap=300, noise_mult=0x40, peak_frac=0x60, noise_log2=6, sb_window=32)
    rng = np.random.default_rng(int(1000 + ppm))
    frames = []
    for _ in range(6):
        link = channel.Channel(delay=BASE_DELAY + float(rng.uniform(0.0, 64.0 * cfg.period)), antenna_delays=(0.0,),
                               antenna_phases=(0.0,), clock_offset_ppm=ppm, snr_db=peak_snr(cfg), snr_mode="peak",
                               carrier_phase=float(rng.uniform(0.0, 2.0 * np.pi)), seed=int(rng.integers(1 << 31)))
        frames.append(make_frame(cfg, link, BOOT_TIME, lead_symbols=LEAD_SYMBOLS))
    detections = search_receptions(cfg, [frame.ports[0] for frame in frames], frames[0].start)
    seen = []
    for frame, detection in zip(frames, detections):
        outcome = ReceiveChain().run(cfg, frame.ports[0], frame.start, settle_cycles=SETTLE_CYCLES,
                                     detection=detection)
        framing = outcome.units.get("framing")
        assert framing is not None and framing.updates, f"no loop update {outcome.events}"
        # the estimate at the end of the preamble
        marker = outcome.units["sfd"].marker_sym if outcome.units["sfd"].marker_sym is not None else None
        last = [update for update in framing.updates if marker is None or update.sym < marker]
        seen.append(last[-1].rate / PPM_UNITS)
    print(f"\nclock offset {ppm:+.0f} ppm: estimates {[round(value, 2) for value in seen]}")
    assert all(abs(value - ppm) <= OFFSET_ACCURACY_PPM for value in seen), seen


def test_loops_hold_after_sequence_blocks():
    """The loops update through the pattern and K = 4 sequence blocks and hold from then on."""
    cfg = track_config(preamble=56)
    # four preamble symbols stand in for the sequence blocks, despread with the preamble code
    frame = make_frame(cfg, position_link(cfg, [(0, 10)], clock_offset_ppm=30.0), BOOT_TIME,
                       pattern=cfg.pattern + (1,) * 4, tail_cycles=2400)
    outcome = ReceiveChain().run(cfg, frame.ports[0], frame.start, settle_cycles=SETTLE_CYCLES, sts_blocks=4,
                                 sts_codes=[cfg.code] * 4)
    assert outcome.committed, outcome.events
    marker = outcome.units["sfd"].marker_sym
    symbols = [update.sym for update in outcome.units["framing"].updates]
    pattern = range(marker - len(cfg.pattern), marker)
    assert all(symbol in symbols for symbol in pattern), f"pattern symbols without an update: {symbols[-12:]}"
    assert max(symbols) == marker + 3, f"last update from symbol {max(symbols)}, marker {marker}"


def test_long_packet_rate_hold_model():
    """1,024-symbol packet at L = 127 with the accumulation about 990 symbols before the marker.

    25 ppm keeps the carrier step per symbol below a quarter turn, which the decision-weighted seed needs.
    """
    cfg = track_config(code=CODE_127, peak_tap=500, preamble=1030, acc_symbols=32, noise_mult=0x40, peak_frac=0x80,
                       noise_log2=8, sb_window=64)
    frame = make_frame(cfg, position_link(cfg, [(1, 33)], clock_offset_ppm=25.0), BOOT_TIME)
    outcome = ReceiveChain().run(cfg, frame.ports[0], frame.start, settle_cycles=SETTLE_CYCLES)
    assert outcome.committed, outcome.events
    distance = outcome.units["sfd"].marker_sym - outcome.units["accumulation"].last_sym
    assert distance > 950, f"marker only {distance} symbols after the accumulation"
    error = arrival_error(frame, outcome.timestamp, 0)
    print(f"\nlong packet at 25 ppm: marker {distance} symbols after the accumulation, error {error:+.2f} units")
    assert abs(error) <= INVARIANT_UNITS, f"timestamp {error:+.2f} units from the arrival"


# through itc_top

async def invariant_run(dut, name: str, wrap: bool):
    start_time = ((1 << 40) - TB_STEP * 20000) & TIME_MASK if wrap else BOOT_TIME
    tb = await boot(dut, start_time=start_time)
    cfg = track_config()
    positions = RTL_POSITIONS[name]
    link = position_link(cfg, positions)
    await each(tb.antennas, configure, cfg)
    if wrap:
        player_time = wrap_player_time(cfg, link)
        await tb.cycles(time_difference(player_time, tb.time) // TB_STEP - PLAYER_LEAD_CYCLES)
    else:
        player_time = player_start(tb)
    frame = make_frame(cfg, link, player_time, lead_symbols=LEAD_SYMBOLS)
    model_receive(frame)
    for index, position in enumerate(positions):
        assert position_of(frame, index) == position, f"antenna {index} at {position_of(frame, index)}"
    require(frame, lambda outcome: outcome.committed, "the model frame does not commit")
    if wrap:
        require(frame, wraps_inside_accumulation, "the timebase does not wrap inside the accumulation")
    failures = await run_frame(tb, frame)
    failures += await check_physics(dut, tb, frame)
    report(failures)


@cocotb.test()
async def invariant_positions_first(dut):
    """3-unit invariant at four lane and fraction positions, one per instance."""
    await invariant_run(dut, "invariant_positions_first", wrap=False)


@cocotb.test()
async def invariant_positions_second(dut):
    """3-unit invariant at four more positions."""
    await invariant_run(dut, "invariant_positions_second", wrap=False)


@cocotb.test()
async def invariant_positions_across_wrap(dut):
    """3-unit invariant at four more positions with the timebase wrapping inside the accumulation."""
    await invariant_run(dut, "invariant_positions_across_wrap", wrap=True)


def offset_frame(tb, cfg, ppm: float, seed: int, player_time: int | None = None,
                 peak_to_noise: float = PEAK_TO_NOISE_DB, **options):
    """Frame at a given accumulated peak-to-noise; the first of a dozen fixed seeds whose model frame commits
    on every instance."""
    snr = peak_snr(cfg) + peak_to_noise - PEAK_TO_NOISE_DB
    for attempt in range(12):
        link = channel.Channel(delay=BASE_DELAY + 37.0 * attempt, antenna_delays=(0.0, 23.0, 58.0, 83.0),
                               antenna_phases=(0.0, 0.4, -1.1, 2.0), clock_offset_ppm=ppm, snr_db=snr,
                               snr_mode="peak", seed=seed + attempt, **options)
        frame = make_frame(cfg, link, player_start(tb) if player_time is None else player_time,
                           lead_symbols=LEAD_SYMBOLS)
        model_receive(frame)
        if all(outcome.committed for outcome in frame.outcomes):
            return frame, link
    raise AssertionError(f"no seed from {seed} gives a committed frame on every instance")


@cocotb.test()
async def clock_offset_plus_40_slips_at_prompt(dut):
    """+40 ppm at L = 31 and 30 dB: CLOCK_OFFSET within 2 ppm, the stream labels of the simulator equal the
    model's, and every slip lies at the lead sample just ahead of the prompt lag's window start.

    The preamble is 128 symbols because the slip hysteresis lets the delay drift up to a whole sample, about
    100 symbols at this offset, before the first slip.
    """
    tb = await boot(dut)
    cfg = track_config(peak_frac=0x60, noise_mult=0x40, preamble=128)
    await each(tb.antennas, configure, cfg)
    frame, link = offset_frame(tb, cfg, 40.0, seed=4000)
    for outcome in frame.outcomes:
        assert outcome.units["framing"].slips, "no slip in the frame"
        assert not slips_at_lead_samples(cfg, outcome), slips_at_lead_samples(cfg, outcome)
    failures = await run_frame(tb, frame, read_cir_taps=False, labels=True)
    failures += await check_offsets(dut, tb, frame, 40.0)
    report(failures)


@cocotb.test()
async def clock_offset_minus_40_wrap_in_accumulation(dut):
    """-40 ppm (320 kHz residual, eight NCO turns per 32 symbols) with 64 accumulated symbols and a timebase
    wrap after the 31st: the means are taken across both wraps."""
    tb = await boot(dut, start_time=((1 << 40) - TB_STEP * 40000) & TIME_MASK)
    cfg = track_config(preamble=90, acc_symbols=64, peak_frac=0x60, noise_mult=0x40)
    await each(tb.antennas, configure, cfg)
    pilot, _ = offset_frame(tb, cfg, -40.0, seed=5000, player_time=BOOT_TIME)
    outcome = pilot.outcomes[0]
    records = outcome.units["framing"].records
    row = records[outcome.units["accumulation"].first_sym + 31].r + pilot.start
    player_time = ((1 << 40) - TB_STEP * (row + 60)) & TIME_MASK
    await tb.cycles(time_difference(player_time, tb.time) // TB_STEP - PLAYER_LEAD_CYCLES)
    frame, link = offset_frame(tb, cfg, -40.0, seed=5000, player_time=player_time)
    require(frame, wraps_inside_accumulation, "the timebase does not wrap inside the accumulation")
    for outcome in frame.outcomes:
        turns = [record.nco_turns for record in outcome.units["framing"].records]
        assert max(turns) - min(turns) > 2, "the NCO phase does not wrap during the accumulation"
    failures = await run_frame(tb, frame, read_cir_taps=False)
    failures += await check_offsets(dut, tb, frame, -40.0)
    report(failures)


@cocotb.test()
async def clock_offset_zero_timestamp_latency(dut):
    """0 ppm at L = 127 with p = N - 1 and 40 dB: CLOCK_OFFSET within 2 ppm and the timestamp within 600 cycles."""
    tb = await boot(dut)
    cfg = track_config(code=CODE_127, peak_tap=1015, noise_mult=0x40, peak_frac=0x60, noise_log2=6, sb_window=32)
    await each(tb.antennas, configure, cfg)
    frame, link = offset_frame(tb, cfg, 0.0, seed=6000, peak_to_noise=40.0)
    failures = await run_frame(tb, frame, read_cir_taps=False)
    failures += await check_offsets(dut, tb, frame, 0.0)
    for index in range(ANTENNAS):
        times, data = await tb[index].event_recorder.read()
        rises = level_edges(times, data, IRQ, rising=True)
        assert rises, f"antenna {index}: irq never rose"
        ready = time_add(rises[0], -TB_STEP)
        latency = time_difference(ready, int(np.floor(frame.arrival(index)))) / TB_STEP
        dut._log.info(f"antenna {index}: timestamp ready {latency:.1f} cycles after the end of the pattern")
        if latency > LATENCY_LIMIT_CYCLES:
            failures.append(f"antenna {index}: timestamp ready {latency:.1f} cycles after the pattern")
    report(failures)


@cocotb.test()
async def first_path_phases_referred_to_one_time(dut):
    """30 dB over 54 symbols at +25 ppm: NCO_PHASE, NCO_TIME and NCO_FREQ_RX refer the four first-path
    phases to one time, where their differences match the antenna delays."""
    tb = await boot(dut)
    cfg = track_config(preamble=80, acc_symbols=54)
    await each(tb.antennas, configure, cfg)
    frame, link = offset_frame(tb, cfg, 25.0, seed=7000)
    failures = await run_frame(tb, frame, read_cir_taps=False)
    groups = [await read_group(tb[index], frame.outcomes[index].group.keys()) for index in range(ANTENNAS)]
    common = centre_time(groups[0])
    phases = [referred_phase(group, common) for group in groups]
    for index in range(1, ANTENNAS):
        seen = wrapped(phases[index] - phases[0])
        expected = wrapped(expected_phase_difference(link, index))
        dut._log.info(f"antenna {index}: referred phase difference {seen:+.3f} rad, channel {expected:+.3f} rad")
        if abs(wrapped(seen - expected)) > PHASE_TOLERANCE:
            failures.append(f"antenna {index}: phase difference off by {wrapped(seen - expected):+.3f} rad")
    report(failures)


@cocotb.test()
async def marker_reference_half_sample_off_grid(dut):
    """Noiseless path half a sample off the grid, DLL gain 1/8, 30 accumulated symbols and the marker 8 symbols
    later: the DLL pulls the path in during the accumulation, and the timestamp, taken from the mean reference,
    stays within 3 units.

    The rate comes from the carrier loop as recommended. With the DLL integrator at 1/256 per symbol
    (dll_rate_shift 16) the rate is still about 30 ppm off at the marker after the pull-in, which the
    extrapolation turns into 9 to 13 units.
    """
    tb = await boot(dut)
    base = track_config(pattern=(1, -1, 1, -1), match_min=4, acc_symbols=30, dll_prop_shift=3)
    positions = [(0, 32), (1, 32), (2, 32), (0, 32)]
    cfg = tune_preamble(base, position_link(base, positions), gap=8)
    await each(tb.antennas, configure, cfg)
    frame = make_frame(cfg, position_link(cfg, positions), player_start(tb), lead_symbols=LEAD_SYMBOLS)
    model_receive(frame)
    require(frame, lambda outcome: outcome.committed
            and outcome.units["sfd"].marker_sym - outcome.units["accumulation"].last_sym == 8,
            "the marker is not 8 symbols after the accumulation")
    failures = await run_frame(tb, frame)
    failures += await check_physics(dut, tb, frame)
    report(failures)


@cocotb.test()
async def loops_follow_weighted_pattern_decisions(dut):
    """+40 ppm with a 16-symbol pattern of zeros and sign changes: the loops run through it, weighted by
    the decisions and skipped at 0, and the timestamp stays within 3 units.

    A symbol with an early slip has no early lag and makes no DLL update whatever its decision. On antenna 0
    pattern symbol 2 is such a symbol.
    """
    tb = await boot(dut)
    pattern = (1, 0, -1, -1, 1, 1, 0, -1, 1, -1, -1, 0, 1, 1, -1, 1)
    cfg = track_config(preamble=56, pattern=pattern, match_min=len(pattern))
    await each(tb.antennas, configure, cfg)
    frame = make_frame(cfg, position_link(cfg, [(0, 5), (1, 21), (2, 37), (0, 53)], clock_offset_ppm=40.0),
                       player_start(tb), lead_symbols=LEAD_SYMBOLS)
    model_receive(frame)
    require(frame, lambda outcome: outcome.committed, "the model frame does not commit")
    for outcome in frame.outcomes:
        marker = outcome.units["sfd"].marker_sym
        decisions = {decision.sym: decision.value for decision in outcome.units["framing"].decisions}
        framing = outcome.units["framing"]
        updated = {update.sym for update in framing.updates if update.dll}
        early = {int(np.searchsorted(framing.starts_list, sample, side="right")) - 1
                 for sample, slip in framing.slips if slip == 1}
        for offset, value in enumerate(pattern):
            symbol = marker - len(pattern) + offset
            expected = value != 0 and symbol not in early
            assert decisions[symbol] == value, f"pattern symbol {offset} decided {decisions[symbol]}"
            assert (symbol in updated) == expected, f"pattern symbol {offset}: DLL update {symbol in updated}"
    failures = await run_frame(tb, frame)
    failures += await check_physics(dut, tb, frame)
    failures += await check_offsets(dut, tb, frame, 40.0)
    report(failures)


@cocotb.test()
async def centre_phase_of_fixed_word(dut):
    """100 kHz carrier offset taken out by the register word with the carrier loop off, 32 symbols with the
    centre 20.5 symbols before the marker: NCO_PHASE is the phase at NCO_TIME, not at the marker."""
    tb = await boot(dut)
    word = round(100e3 / 1e9 * (1 << 32))
    ppm = 100e3 / CARRIER_HZ * 1e6
    base = track_config(pattern=(1, -1, 1, -1), match_min=4, carrier_shift=0, nco_freq=word)
    positions = [(0, 12), (1, 40), (2, 3), (1, 60)]
    cfg = tune_preamble(base, position_link(base, positions, clock_offset_ppm=ppm), gap=5)
    await each(tb.antennas, configure, cfg)
    frame = make_frame(cfg, position_link(cfg, positions, clock_offset_ppm=ppm), player_start(tb),
                       lead_symbols=LEAD_SYMBOLS)
    model_receive(frame)
    require(frame, lambda outcome: outcome.committed
            and outcome.units["sfd"].marker_sym - outcome.units["accumulation"].last_sym == 5,
            "the centre is not 20.5 symbols before the marker")
    failures = await run_frame(tb, frame, read_cir_taps=False)
    for index in range(ANTENNAS):
        group = await read_group(tb[index], [NCO_PHASE, NCO_TIME_LO, NCO_TIME_HI])
        expected = (word * centre_time(group)) >> 6
        difference = signed32(group[NCO_PHASE] - expected)
        marker = frame.outcomes[index].units["sfd"].marker
        dut._log.info(f"antenna {index}: NCO_PHASE 0x{group[NCO_PHASE]:08x}, phase at NCO_TIME 0x"
                      f"{expected & 0xFFFFFFFF:08x}, at the marker 0x{marker.nco_phase:08x}")
        if abs(difference) > word:
            failures.append(f"antenna {index}: NCO_PHASE {difference} from the phase at NCO_TIME")
    report(failures)


@cocotb.test()
async def centre_sums_restart_after_gain_step(dut):
    """A gain step at accumulated symbol 10 of 24 restarts the mean sums with bank 0."""
    tb = await boot(dut)
    cfg = track_config(preamble=80, acc_symbols=24, lock_symbols=20, agc_enable=True, gain_init=1, window_log2=6,
                       power_high=600, power_low=0)
    await each(tb.antennas, configure, cfg)
    link = position_link(cfg, [(0, 9), (1, 26), (2, 43), (0, 60)], clock_offset_ppm=-20.0)
    frame = make_frame(cfg, link, player_start(tb), lead_symbols=LEAD_SYMBOLS)
    model_receive(frame)
    plain = frame.outcomes[0]
    records = plain.units["framing"].records
    step_row = records[plain.units["accumulation"].first_sym + 10].r + frame.start

    # a clipped pulse biases the first-path fraction, which the invariant does not allow for
    reception = frame.reception
    peak = max(int(np.abs(reception.i).max()), int(np.abs(reception.q).max()))
    assert round(peak * 1.3) <= 31, f"a step of 1.3 would clip the ADC peak of {peak}"
    boost(frame, step_row, 1.3)
    model_receive(frame)
    require(frame, lambda outcome: outcome.committed and len(outcome.units["accumulation"].restarts) == 1,
            "no single restart by a gain step")
    for outcome in frame.outcomes:
        accumulation = outcome.units["accumulation"]
        records = outcome.units["framing"].records
        kept = records[accumulation.first_sym:accumulation.first_sym + accumulation.count]
        t_0 = records[0].start_time
        mean = np.mean([time_difference(record.start_time, t_0) + record.mu / 256.0 for record in kept])
        centre = outcome.units["sfd"].centre.time
        assert abs(time_difference(centre, t_0) - mean) <= 1.0, "the centre time is not the mean of the final run"
    failures = await run_frame(tb, frame)
    failures += await check_physics(dut, tb, frame)
    report(failures)


@cocotb.test()
async def long_packet_rate_hold(dut):
    """1,024-symbol packet at 40 ppm with the accumulation about 990 symbols before the marker."""
    tb = await boot(dut)
    cfg = track_config(preamble=1030, acc_symbols=32)
    await each(tb.antennas, configure, cfg)
    frame = make_frame(cfg, position_link(cfg, [(2, 14), (0, 31), (1, 48), (2, 1)], clock_offset_ppm=40.0),
                       player_start(tb), lead_symbols=LEAD_SYMBOLS)
    model_receive(frame)
    require(frame, lambda outcome: outcome.committed
            and outcome.units["sfd"].marker_sym - outcome.units["accumulation"].last_sym > 950,
            "the marker is not about 990 symbols after the accumulation")
    failures = await run_frame(tb, frame, read_cir_taps=False)
    failures += await check_physics(dut, tb, frame)
    failures += await check_offsets(dut, tb, frame, 40.0)
    report(failures)


TRACK_TESTS = [
    "invariant_positions_first",
    "invariant_positions_second",
    "invariant_positions_across_wrap",
    "clock_offset_plus_40_slips_at_prompt",
    "clock_offset_minus_40_wrap_in_accumulation",
    "clock_offset_zero_timestamp_latency",
    "first_path_phases_referred_to_one_time",
    "marker_reference_half_sample_off_grid",
    "loops_follow_weighted_pattern_decisions",
    "centre_phase_of_fixed_word",
    "centre_sums_restart_after_gain_step",
    "long_packet_rate_hold",
]
EXPECTED_FAILURES: dict[str, str] = {}


@pytest.mark.parametrize(
    "case",
    [pytest.param(case, marks=pytest.mark.xfail(reason=EXPECTED_FAILURES[case], strict=True))
     if case in EXPECTED_FAILURES else case for case in TRACK_TESTS],
)
def test_rx_track(case):
    run("test_rx_track", testcase=case)
