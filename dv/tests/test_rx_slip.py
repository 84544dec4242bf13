from __future__ import annotations

import dataclasses

import cocotb
import numpy as np
import pytest

from itc_env import run, time_difference
from model import sts, tx
from model.acq import AcqStream
from model.cir import COUNT_DELAY, DONE_DELAY, TAPS_PER_WORD, ItcCir, accumulation_shift, slip_taps, wrap24
from model.fpd import ItcFpd
from model.receive import ReceiveChain, RxConfig, search_receptions
from model.timebase import LANES, TB_STEP, TIME_MASK
from model.trk import FARROW_PAD, MU_SHIFT, farrow
from test_rx import (
    ANTENNAS,
    BOOT_TIME,
    CODE_31,
    CODE_127,
    SETTLE_CYCLES,
    arrival_error,
    boot,
    configure,
    each,
    make_frame,
    model_receive,
    player_start,
    read_cir,
    report,
    require,
)
from test_rx_track import (
    INVARIANT_UNITS,
    LEAD_SYMBOLS,
    TRACKING,
    check_physics,
    position_link,
    position_of,
    run_frame,
    track_config,
)
from test_sts import (
    CIR1,
    KEY,
    STS_DEFAULT,
    check_instance,
    compare_taps,
    link_of,
    model_air,
    receive_frame_of,
)
from test_sts import PATTERN as STS_PATTERN
from test_sts import configure as configure_sequence
from test_sts import expect as expect_sequence
from test_sts import rx_config as sts_rx_config
from test_sts import run_receive as run_sequence_receive

OFFSET_PPM = 40.0
MIN_SLIPS = 3
GRID_FRACTIONS = 64
LABEL_RESIDUAL = 0.4

# fewest accumulated symbols that hold three slips of a kind at 40 ppm from any start, at one slip per
# 1/(40e-6 N) symbols; a late slip first needs the delay to climb to 3/2 against 1/2 for an early one
SLIP_SETTINGS = {
    (31, 1): {"code": CODE_31, "preamble": 340, "acc_symbols": 320},
    (31, -1): {"code": CODE_31, "preamble": 420, "acc_symbols": 400},
    (127, 1): {"code": CODE_127, "preamble": 100, "acc_symbols": 80},
    (127, -1): {"code": CODE_127, "preamble": 120, "acc_symbols": 100},
}
LONG_CODE = {"noise_mult": 0x40, "peak_frac": 0x60, "noise_log2": 6, "sb_window": 32}

# single-path positions (lane, fraction) at which the loop holds the path within LABEL_RESIDUAL of a lane
# from the first accumulated symbol on, so that every lane holds one lag
LABEL_POSITIONS = {(40.0, 31): (1, 20), (40.0, 127): (1, 20), (-40.0, 31): (1, 48), (-40.0, 127): (1, 32)}

# four instances per simulator run, fractions 16 apart
RTL_POSITIONS = {
    "slip_early_l31": [(0, 3), (1, 19), (2, 35), (0, 51)],
    "slip_late_l31": [(1, 11), (2, 27), (0, 43), (1, 59)],
    "slip_early_l127": [(2, 6), (0, 22), (1, 38), (2, 54)],
    "slip_late_l127": [(0, 14), (1, 30), (2, 46), (0, 62)],
    "invariant_plus_40_first": [(0, 0), (1, 16), (2, 32), (0, 48)],
    "invariant_plus_40_second": [(1, 8), (2, 24), (0, 40), (1, 56)],
    "invariant_minus_40_first": [(2, 4), (0, 20), (1, 36), (2, 52)],
    "invariant_minus_40_second": [(0, 12), (1, 28), (2, 44), (0, 60)],
}


# p = 0 at +40 ppm with 81 accumulated symbols, the last of them shortened by an early slip: the owed lane of tap
# N - 1 in symbol 88 holds the first pattern symbol at a delay of -1 when the pattern starts at 89, and a preamble
# symbol when it starts at 90
WRAP_SHORT_PREAMBLE = 95
WRAP_ACC_SYMBOLS = 81
WRAP_PATTERN = (-1, 1, -1, 1, 1, -1, 1, -1)

# +40 ppm at L = 127 with two sequence blocks and p = N - 1: the 35 symbols from symbol 8 end with the last pattern
# symbol, and its early slip leaves taps p - 2 and p - 1 owed. Their lanes lie at the end of the marker symbol, past
# its switch tap s0 = 504, so the first sequence cycle ends OWE before either is taken. The slip stays in that symbol
# for arrivals from 21.5 to 23.5 units after the link delay, and whole samples between the instances put them on
# all three lanes
OWED_SEQUENCE = dict(preamble=40, acc_symbols=35, peak_tap=1015, blocks=2, counter=9, delay=1040.0,
                     antenna_delays=(22.5, 86.5, 150.5, 214.5))


# short accumulations from the first seeded symbol, while the delay-lock loop still pulls in, with the arrival
# moved across the symbol in steps of 42 cycles so that the early slip falls on every accumulated symbol in turn
SHORT_SETTINGS = {"preamble": 80, "lock_symbols": 0, "sb_window": 16}
SHORT_COUNTS = (8, 12, 16, 20, 27)
SHORT_SHIFTS = 8
SHORT_SHIFT_CYCLES = 42


def slip_config(length: int, ppm: float, **changes):
    settings = SLIP_SETTINGS[(length, 1 if ppm > 0 else -1)]
    if length == 127:
        settings = {**settings, **LONG_CODE}
    return track_config(**{**settings, **changes})


def short_config(ppm: float, acc_symbols: int):
    return slip_config(127, ppm, acc_symbols=acc_symbols, **SHORT_SETTINGS)


def short_frame(cfg, positions, ppm: float, shift: int, player_time: int = BOOT_TIME):
    """Frame of position_link moved `shift` cycles later, which keeps every lane and fraction."""
    link = position_link(cfg, positions, clock_offset_ppm=ppm)
    link = dataclasses.replace(link, delay=link.delay + TB_STEP * shift)
    return make_frame(cfg, link, player_time, lead_symbols=LEAD_SYMBOLS)


def accumulated_span(outcome) -> tuple[int, int]:
    """Samples from the first accumulated symbol start up to the start that completed the accumulation."""
    accumulation = outcome.units["accumulation"]
    starts = outcome.units["framing"].starts_list
    return starts[accumulation.first_sym], starts[accumulation.first_sym + accumulation.count]


def slips_inside(outcome, kind: int) -> int:
    low, high = accumulated_span(outcome)
    return sum(1 for sample, slip in outcome.units["framing"].slips if slip == kind and low <= sample < high)


def owed_end(outcome) -> int:
    """Sample after the last lane that bank 0 took, the last owed lane of tap p - 1 when there is one."""
    accumulation = outcome.units["accumulation"]
    _, high = accumulated_span(outcome)
    return max([high] + [lane + 1 for lane in accumulation.owed_lanes])


def transmitted_lags(frame, outcome, antenna: int = 0, high: int | None = None):
    """Lag of the transmitted symbol that every lane of the accumulation holds, from the channel's arrivals.

    A lane correlates the samples from its own on, so it holds lag t of transmitter symbol j when its sampling
    time n + theta(n) lies t - p samples after the first-path arrival of that symbol's first chip. Returns the
    sample numbers, the rounded lags and their residuals.
    """
    cfg = frame.cfg
    trk = outcome.units["trk"]
    low, span_high = accumulated_span(outcome)
    samples = np.arange(low, span_high if high is None else high)
    rows, lanes = np.divmod(samples, LANES)
    tags = np.array([time_difference(int(tag), frame.player_time) for tag in trk.tag], dtype=np.int64)
    sampled = tags[rows] + 64 * lanes + 64 * trk.theta.reshape(-1)[samples] / 2.0 ** 32

    reception = frame.reception
    first = reception.arrival_time(frame.first_chip, antenna)
    first = time_difference(int(np.floor(first)), frame.player_time) + first - np.floor(first)
    symbol_units = 512 * cfg.code_len / reception.channel.ratio
    symbol = np.floor((sampled - first + 64 * (cfg.peak_tap + 0.5)) / symbol_units)
    position = (sampled - first - symbol * symbol_units) / 64 + cfg.peak_tap
    lags = np.rint(position).astype(np.int64)
    return samples, lags % cfg.period, position - lags


def label_failures(frame, outcome) -> list[str]:
    """Labels against the arrivals, and CIR0 against an ideal accumulation that takes, for every lag, the first
    acc_symbols lanes that hold it from the first accumulated symbol on, apart from lags p - 2 and p - 1. Each of
    those takes, for every accumulated symbol, its lane whose chips do not straddle an early slip, or else the
    mean of the nearest such lanes before and after it."""
    cfg = frame.cfg
    acq = outcome.units["acq"]
    accumulation = outcome.units["accumulation"]
    samples, lags, residual = transmitted_lags(frame, outcome, high=owed_end(outcome))
    use = acq.use_lag.reshape(-1)[samples]
    skip = acq.skip.reshape(-1)[samples]
    taps = acq.tap.reshape(-1)[samples]
    failures = []
    worst = float(np.abs(residual).max())
    if worst > LABEL_RESIDUAL:
        failures.append(f"a lane lies {worst:.2f} sample from its lag, so the stimulus does not define it")

    wrong = np.flatnonzero(use & (taps != lags))
    if wrong.size:
        first = int(wrong[0])
        failures.append(f"{wrong.size} lanes mislabelled, first sample {int(samples[first])} labelled "
                        f"{int(taps[first])} holds lag {int(lags[first])}")
    before = (cfg.peak_tap - 1) % cfg.period
    dropped = lags[~use]
    if np.any(dropped != before):
        failures.append(f"a dropped lane holds lag {dropped[dropped != before][:3]}, not the repeated lag {before}")
    if np.any(lags[skip] != cfg.peak_tap):
        failures.append(f"a skip lane holds lag {lags[skip][:3]}, not p")

    # the first acc_symbols lanes of every other lag
    slip_lags = slip_taps(cfg)
    chosen = np.zeros(samples.size, dtype=bool)
    for lag in range(cfg.period):
        if lag not in slip_lags:
            chosen[np.flatnonzero(use & (lags == lag))[:cfg.acc_symbols]] = True
    counts = np.bincount(lags[chosen], minlength=cfg.period)
    short = [tap for tap in range(cfg.period) if tap not in slip_lags and counts[tap] != cfg.acc_symbols]
    if short:
        failures.append(f"lag {short[0]} is held by {counts[short[0]]} lanes up to the last owed lane, expected "
                        f"{cfg.acc_symbols}")

    # a lane straddles an early slip when its last chip lies one lag further than its first
    reach = 8 * (cfg.code_len - 1)
    _, far_lags, _ = transmitted_lags(frame, outcome, high=owed_end(outcome) + reach)
    clean = (far_lags[reach:] - reach - lags) % cfg.period != 1
    _, span_high = accumulated_span(outcome)
    symbols = (acq.sym.reshape(-1)[samples] - accumulation.first_sym) & 0xFFFF
    shift = accumulation_shift(cfg.acc_symbols)
    for name, bank in (("y_i", accumulation.bank_i), ("y_q", accumulation.bank_q)):
        values = getattr(acq, name).reshape(-1)[samples] >> shift
        sums = np.zeros(cfg.period, dtype=np.int64)
        np.add.at(sums, lags[chosen], values[chosen])
        for lag in slip_lags:
            held = use & clean & (lags == lag)
            inside = [values[held & (symbols == number)] for number in range(cfg.acc_symbols)]
            after = values[held & (samples >= span_high)]
            entries = [int(found[0]) if found.size == 1 else None for found in inside]
            entries.append(int(after[0]) if after.size else None)
            earlier = None
            missing = 0
            for position, value in enumerate(entries):
                if value is None:
                    missing += 1
                    continue
                sums[lag] += missing * (value if earlier is None else (earlier + value) >> 1)
                if position < cfg.acc_symbols:
                    sums[lag] += value
                earlier, missing = value, 0
        ideal = wrap24(sums)
        if not np.array_equal(ideal, bank):
            tap = int(np.flatnonzero(ideal != bank)[0])
            failures.append(f"CIR {name} tap {tap} is {int(bank[tap])}, the ideal accumulation of lag {tap} is "
                            f"{int(ideal[tap])}")
    return failures


def framing_failures(cfg, outcome) -> list[str]:
    """Symbol lengths against the slips, and the delay and record ranges."""
    framing = outcome.units["framing"]
    starts = framing.starts_list
    slips = dict(framing.slips)
    failures = []

    # the symbol [A, B) holds the lead sample of its slip; with p = 0 an early slip moves B onto the lead
    # and a late one lengthens the symbol after its lead
    for number in range(len(starts) - 1):
        first, after = starts[number], starts[number + 1]
        if cfg.peak_tap:
            leads = [sample for sample in slips if first <= sample < after]
        else:
            leads = [sample for sample in slips if (sample, slips[sample]) in ((after, 1), (first - 1, -1))]
        slip = slips[leads[0]] if leads else 0
        if len(leads) > 1 or after - first != cfg.period - slip:
            failures.append(f"symbol {number} lasts {after - first} samples with slips {leads}")
            break

    theta = outcome.units["trk"].theta.reshape(-1)[starts[0]:starts[-1]] / 2.0 ** 32
    if theta.min() <= -1 or theta.max() >= 2:
        failures.append(f"delay from {theta.min():+.3f} to {theta.max():+.3f} samples")
    mu = [record.mu for record in framing.records]
    if min(mu) <= -(1 << 14) or max(mu) >= 1 << 15:
        failures.append(f"record mu from {min(mu)} to {max(mu)}")
    return failures


# model

LABEL_CASES = [
    (40.0, 31, 40), (-40.0, 31, 40),
    (40.0, 127, 40), (-40.0, 127, 40),
    (40.0, 127, 0), (-40.0, 127, 0),
    (40.0, 127, 1), (-40.0, 127, 1),
    (40.0, 127, 1015), (-40.0, 127, 1015),
    (40.0, 127, 2), (40.0, 127, 508), (40.0, 127, 1014), (40.0, 31, 124),
]


@pytest.mark.parametrize("ppm,length,peak_tap", LABEL_CASES)
def test_labels_follow_arrivals_model(ppm, length, peak_tap):
    """Noiseless path at 40 ppm with three forced slips in the accumulation: every used lane holds the lag it is
    labelled with, and CIR0 is the sum of the lanes grouped by the lag they hold, with the neighbours' mean where
    an early slip spoils lag p - 2 or p - 1."""
    cfg = slip_config(length, ppm, peak_tap=peak_tap)
    link = position_link(cfg, [LABEL_POSITIONS[(ppm, length)]], clock_offset_ppm=ppm)
    frame = make_frame(cfg, link, BOOT_TIME, lead_symbols=LEAD_SYMBOLS)
    outcome = ReceiveChain().run(cfg, frame.ports[0], frame.start, settle_cycles=SETTLE_CYCLES)
    assert outcome.committed, outcome.events
    kind = 1 if ppm > 0 else -1
    count = slips_inside(outcome, kind)
    assert count >= MIN_SLIPS, f"{count} slips of kind {kind:+d} in the accumulation"
    assert slips_inside(outcome, -kind) == 0, "a slip of the other kind in the accumulation"
    error = arrival_error(frame, outcome.timestamp, 0)
    print(f"\n{ppm:+.0f} ppm, L = {length}, p = {peak_tap}: {count} slips in {cfg.acc_symbols} symbols, "
          f"timestamp {error:+.2f} units from the arrival")
    report(label_failures(frame, outcome) + framing_failures(cfg, outcome))


@pytest.mark.parametrize("ppm", [OFFSET_PPM, -OFFSET_PPM])
def test_offset_invariant_grid_model(ppm):
    """All 64 fractions on all three lanes at 40 ppm and L = 127 with at least three slips in the accumulation,
    within 3 units."""
    cfg = slip_config(127, ppm)
    kind = 1 if ppm > 0 else -1
    positions = [(lane, fraction) for lane in range(LANES) for fraction in range(GRID_FRACTIONS)]
    frames = [make_frame(cfg, position_link(cfg, [position], clock_offset_ppm=ppm), BOOT_TIME,
                         lead_symbols=LEAD_SYMBOLS) for position in positions]
    detections = search_receptions(cfg, [frame.ports[0] for frame in frames], frames[0].start)
    # the offset moves every marker arrival by the same amount, so the positions stay a full set
    covered = {position_of(frame, 0) for frame in frames}
    assert len(covered) == len(positions), f"the stimulus covers {len(covered)} positions"
    failures = []
    errors: dict[int, list[float]] = {}
    for position, frame, detection in zip(positions, frames, detections):
        position = position_of(frame, 0)
        outcome = ReceiveChain().run(cfg, frame.ports[0], frame.start, settle_cycles=SETTLE_CYCLES,
                                     detection=detection)
        if not outcome.committed:
            failures.append(f"{position}: no timestamp {outcome.events}")
            continue
        count = slips_inside(outcome, kind)
        if count < MIN_SLIPS:
            failures.append(f"{position}: {count} slips in the accumulation")
        error = arrival_error(frame, outcome.timestamp, 0)
        errors.setdefault(count, []).append(error)
        if abs(error) > INVARIANT_UNITS:
            failures.append(f"lane {position[0]} fraction {position[1]}: {error:+.2f} units")
    for count, values in sorted(errors.items()):
        print(f"\n{ppm:+.0f} ppm grid, {count} slips: {len(values)} positions, error from {min(values):+.2f} to "
              f"{max(values):+.2f} units, mean {np.mean(values):+.2f}")
    report(failures)


@pytest.mark.parametrize("name", [name for name in RTL_POSITIONS if name.startswith("invariant")])
def test_offset_invariant_instances_model(name):
    """The four-instance stimuli of the simulator runs on the model alone, within 3 units."""
    ppm = OFFSET_PPM if "plus" in name else -OFFSET_PPM
    cfg = slip_config(127, ppm)
    frame = make_frame(cfg, position_link(cfg, RTL_POSITIONS[name], clock_offset_ppm=ppm), BOOT_TIME,
                       lead_symbols=LEAD_SYMBOLS)
    model_receive(frame)
    failures = []
    for index, outcome in enumerate(frame.outcomes):
        assert outcome.committed, f"antenna {index}: {outcome.events}"
        error = arrival_error(frame, outcome.timestamp, index)
        count = slips_inside(outcome, 1 if ppm > 0 else -1)
        print(f"\n{name} antenna {index} at {position_of(frame, index)}: {count} slips, {error:+.2f} units")
        if abs(error) > INVARIANT_UNITS:
            failures.append(f"antenna {index} at {position_of(frame, index)}: {error:+.2f} units with {count} slips")
    report(failures)


def ideal_accumulation(cfg, outcome) -> tuple[np.ndarray, np.ndarray]:
    """CIR0 with every tap of every accumulated symbol correlated on that symbol's own delay line, the delay of
    its record at tap p falling at the record's rate, so that no lag straddles a slip and none is taken from
    another symbol."""
    rxin = outcome.units["rxin"]
    framing = outcome.units["framing"]
    accumulation = outcome.units["accumulation"]
    chips = np.asarray(cfg.code, dtype=np.int64)
    raw = np.zeros((2, LANES * rxin.cycles + 2 * FARROW_PAD), dtype=np.int64)
    for row, values in enumerate((rxin.i, rxin.q)):
        raw[row, FARROW_PAD:-FARROW_PAD] = np.where(rxin.valid[:, None], values, 0).reshape(-1)
    shift = accumulation_shift(cfg.acc_symbols)
    positions = np.arange(cfg.period)[:, None] + 8 * np.arange(cfg.code_len)[None, :]
    sums = np.zeros((2, cfg.period), dtype=np.int64)
    for symbol in range(accumulation.first_sym, accumulation.first_sym + accumulation.count):
        record = framing.records[symbol]
        samples = framing.starts_list[symbol] + positions
        theta = (record.mu << MU_SHIFT) - (positions - cfg.peak_tap) * record.rate
        resampled = farrow(raw, samples.reshape(1, -1), theta.reshape(1, -1)).reshape(2, *positions.shape)
        sums += (resampled @ chips) >> shift
    return wrap24(sums[0]), wrap24(sums[1])


def ideal_timestamp(cfg, outcome) -> int:
    """Timestamp of the model's own marker reference with the first path of the ideal accumulation."""
    fpd = ItcFpd().run(cfg, *ideal_accumulation(cfg, outcome), None)
    start_time = outcome.units["framing"].records[0].start_time
    reference = outcome.units["sfd"].reference
    return (start_time + ((reference + (1 << 7)) >> 8) + 64 * (int(cfg.peak_tap) + fpd.fp_offset)
            + fpd.fp_frac) & TIME_MASK


@pytest.mark.parametrize("ppm", [OFFSET_PPM, -OFFSET_PPM, 0.0])
def test_short_accumulation_invariant_model(ppm):
    """RX_ACC 8 to 27 from the first seeded symbol at L = 127, the arrival moved across the symbol, within 3 units."""
    failures = []
    errors: dict[int, list[float]] = {}
    for acc_symbols in SHORT_COUNTS:
        cfg = short_config(ppm, acc_symbols)
        for index in range(SHORT_SHIFTS):
            position = (index % LANES, (40 + 23 * index) % GRID_FRACTIONS)
            frame = short_frame(cfg, [position], ppm, SHORT_SHIFT_CYCLES * index)
            outcome = ReceiveChain().run(cfg, frame.ports[0], frame.start, settle_cycles=SETTLE_CYCLES)
            if not outcome.committed:
                failures.append(f"RX_ACC {acc_symbols}, shift {index}: no timestamp {outcome.events}")
                continue
            error = arrival_error(frame, outcome.timestamp, 0)
            slips = slips_inside(outcome, 1) + slips_inside(outcome, -1)
            errors.setdefault(slips, []).append(error)
            if abs(error) > INVARIANT_UNITS:
                failures.append(f"RX_ACC {acc_symbols}, shift {index} at {position}: {error:+.2f} units with "
                                f"{slips} slips")
    for slips, values in sorted(errors.items()):
        print(f"\n{ppm:+.0f} ppm, {slips} slips: {len(values)} receives, error from {min(values):+.2f} to "
              f"{max(values):+.2f} units")
    report(failures)


def test_short_accumulation_ideal_model():
    """+40 ppm, RX_ACC 8 with an early slip: the model's records and marker reference with an ideal accumulation
    of the true lags, within 3 units."""
    failures = []
    errors = []
    cfg = short_config(OFFSET_PPM, 8)
    for index in range(SHORT_SHIFTS):
        position = (index % LANES, (40 + 23 * index) % GRID_FRACTIONS)
        frame = short_frame(cfg, [position], OFFSET_PPM, SHORT_SHIFT_CYCLES * index)
        outcome = ReceiveChain().run(cfg, frame.ports[0], frame.start, settle_cycles=SETTLE_CYCLES)
        assert outcome.committed, f"shift {index}: {outcome.events}"
        if not slips_inside(outcome, 1):
            continue
        ideal = arrival_error(frame, ideal_timestamp(cfg, outcome), 0)
        modelled = arrival_error(frame, outcome.timestamp, 0)
        errors.append(ideal)
        print(f"\nshift {index} at {position}: ideal accumulation {ideal:+.2f} units, model {modelled:+.2f} units")
        if abs(ideal) > INVARIANT_UNITS:
            failures.append(f"shift {index} at {position}: ideal accumulation {ideal:+.2f} units")
    assert len(errors) >= SHORT_SHIFTS // 2, f"only {len(errors)} receives with an early slip"
    report(failures)


def wrap_frame(player_time: int, preamble: int):
    cfg = slip_config(127, OFFSET_PPM, peak_tap=0, pattern=WRAP_PATTERN, match_min=len(WRAP_PATTERN),
                      acc_symbols=WRAP_ACC_SYMBOLS)
    link = position_link(cfg, [LABEL_POSITIONS[(OFFSET_PPM, 127)]] * 4, clock_offset_ppm=OFFSET_PPM)
    return cfg, make_frame(cfg, link, player_time, preamble=preamble, lead_symbols=LEAD_SYMBOLS)


@pytest.mark.parametrize("preamble,short", [(WRAP_SHORT_PREAMBLE, True), (WRAP_SHORT_PREAMBLE + 1, False)])
def test_wrap_short_model(preamble, short):
    """p = 0: the owed lane of tap N - 1 in the last preamble symbol holds the first pattern symbol, so the frame
    is CIR short; one preamble symbol more commits."""
    cfg, frame = wrap_frame(BOOT_TIME, preamble)
    outcome = ReceiveChain().run(cfg, frame.ports[0], frame.start, settle_cycles=SETTLE_CYCLES)
    accumulation = outcome.units["accumulation"]
    first_pattern = outcome.units["sfd"].marker_sym - len(cfg.pattern)
    print(f"\npreamble {preamble}: last_sym {accumulation.last_sym}, final_sym {accumulation.final_sym}, "
          f"{accumulation.owed} owed, first pattern symbol {first_pattern}")
    assert accumulation.owed >= 1
    assert accumulation.final_sym == first_pattern - (1 if short else 2), "the stimulus has moved"
    assert accumulation.last_sym < first_pattern - 1, "last_sym alone would make the frame short"
    assert outcome.units["sfd"].cir_short == short
    assert outcome.committed != short, outcome.events


# symbol j carries I = 2 * 5^j up to symbol 5 and Q = 2, so a tap of bank 0 reads back as base-5 digits of twice
# the weight of each symbol
RULE_LENGTH = 8
RULE_FIRST = 1
RULE_DIGIT = 5
RULE_SYMBOLS = 9
RULE_PEAKS = (0, 1, 2, 9, 63)
RULE_CASES = [(acc_symbols, shortened) for acc_symbols in (1, 4)
              for shortened in range(RULE_FIRST, RULE_FIRST + acc_symbols + 1)]


def rule_stream(period: int, peak_tap: int, shortened: int) -> AcqStream:
    """Framed symbols after a few unframed lanes, the symbol `shortened` without a lane of tap (p - 1) mod N as an
    early slip leaves it, seeded from symbol 1."""
    missing = (peak_tap - 1) % period
    taps, symbols, starts = list(range(period - 7, period)), [0xFFFF] * 7, [False] * 7
    framed_from = len(taps) // LANES
    for symbol in range(RULE_SYMBOLS):
        kept = [tap for tap in range(period) if symbol != shortened or tap != missing]
        taps += kept
        symbols += [symbol] * len(kept)
        starts += [True] + [False] * (len(kept) - 1)
    size = len(taps) // LANES * LANES
    tap, sym, start = (np.array(values[:size]).reshape(-1, LANES) for values in (taps, symbols, starts))
    cycles = tap.shape[0]
    framed = np.arange(cycles) >= framed_from
    seeded = np.arange(cycles) > np.flatnonzero(start.any(axis=1))[RULE_FIRST - 1]
    y_i = np.where(sym <= RULE_DIGIT, 2 * RULE_DIGIT ** np.minimum(sym, RULE_DIGIT), 0).astype(np.int64)
    zeros = np.zeros(tap.shape, dtype=np.int64)
    return AcqStream(offset=0, valid=np.ones(cycles, dtype=bool), hold=np.zeros(cycles, dtype=bool), framed=framed,
                     seeded=seeded, tag=np.zeros(cycles, dtype=np.int64), y_i=y_i, y_q=zeros + 2, energy=zeros,
                     eps=zeros, tap=tap, sym=sym, sym_start=start, use_lag=np.ones(tap.shape, dtype=bool))


def rule_clean(period: int, peak_tap: int, shortened: int, tap: int, symbol: int) -> bool:
    """Whether the symbol holds a lane of slip tap `tap` that does not straddle the slip."""
    # at p = 1 lane N - 1 straddles the slip of the next symbol
    if tap == (peak_tap - 2) % period and peak_tap == 1:
        symbol += 1
    return symbol != shortened


def rule_weights(period: int, peak_tap: int, shortened: int, acc_symbols: int) -> dict[int, dict[int, int]]:
    """Twice the weight of every symbol in each slip tap, counted from the rule: a symbol with a clean lane of
    the tap weighs 1, and one without gives 1/2 to each neighbour, or 1 to the next when it is the first."""
    weights = {}
    for tap in ((peak_tap - 2) % period, (peak_tap - 1) % period):
        weight = {symbol: 0 for symbol in range(RULE_SYMBOLS)}
        for symbol in range(RULE_FIRST, RULE_FIRST + acc_symbols):
            if rule_clean(period, peak_tap, shortened, tap, symbol):
                weight[symbol] += 2
            elif symbol == RULE_FIRST:
                weight[symbol + 1] += 2
            else:
                weight[symbol - 1] += 1
                weight[symbol + 1] += 1
        weights[tap] = weight
    return weights


def rule_done_lane(acq: AcqStream, period: int, peak_tap: int, shortened: int, acc_symbols: int):
    """Lane that enters DONE and the owed lanes: the start after the accumulation when nothing is owed, else the
    lane after the visit that takes the last owed lane in the next symbol, which engages no other word."""
    taps, symbols = acq.tap.reshape(-1), acq.sym.reshape(-1)
    after = RULE_FIRST + acc_symbols
    owed = [tap for tap in ((peak_tap - 2) % period, (peak_tap - 1) % period)
            if not rule_clean(period, peak_tap, shortened, tap, after - 1)]
    lanes = sorted(int(np.flatnonzero((taps == tap) & (symbols == after))[0]) for tap in owed)
    if not lanes:
        return int(np.flatnonzero(acq.sym_start.reshape(-1) & (symbols == after))[0]), lanes
    lane = lanes[-1] + 1
    while taps[lane] // TAPS_PER_WORD == taps[lanes[-1]] // TAPS_PER_WORD:
        lane += 1
    return lane, lanes


@pytest.mark.parametrize("peak_tap", RULE_PEAKS)
@pytest.mark.parametrize("acc_symbols,shortened", RULE_CASES)
def test_slip_tap_rule_model(acc_symbols, shortened, peak_tap):
    """N = 64, one early slip in an accumulated symbol or the symbol after: every tap of bank 0 holds exactly
    RX_ACC symbols, the slip taps with the weights of the rule, and acc_done comes 10 cycles after the lane after
    the closing visit."""
    period = 8 * RULE_LENGTH
    cfg = RxConfig(code=(1,) * RULE_LENGTH, acc_symbols=acc_symbols, lock_symbols=acc_symbols, peak_tap=peak_tap)
    acq = rule_stream(period, peak_tap, shortened)
    accumulation = ItcCir().accumulate(cfg, acq)
    weights = rule_weights(period, peak_tap, shortened, acc_symbols)
    plain = sum(2 * RULE_DIGIT ** symbol for symbol in range(RULE_FIRST, RULE_FIRST + acc_symbols))
    failures = []
    for tap in range(period):
        weight = weights.get(tap)
        want_i = plain if weight is None else sum(value * RULE_DIGIT ** symbol for symbol, value in weight.items())
        if int(accumulation.bank_q[tap]) != 2 * acc_symbols:
            failures.append(f"tap {tap} holds {int(accumulation.bank_q[tap]) / 2:g} symbols")
        elif int(accumulation.bank_i[tap]) != want_i:
            failures.append(f"tap {tap} is {int(accumulation.bank_i[tap])}, the rule gives {want_i}")

    done_lane, owed_lanes = rule_done_lane(acq, period, peak_tap, shortened, acc_symbols)
    last_sym = RULE_FIRST + acc_symbols - 1
    if accumulation.done_cycle != done_lane // LANES + DONE_DELAY:
        failures.append(f"acc_done at {accumulation.done_cycle}, the lane entering DONE is {done_lane} "
                        f"(cycle {done_lane // LANES})")
    if accumulation.owed_lanes != owed_lanes:
        failures.append(f"owed lanes {accumulation.owed_lanes}, the rule takes {owed_lanes}")
    if (accumulation.last_sym, accumulation.final_sym) != (last_sym, last_sym + bool(owed_lanes)):
        failures.append(f"last_sym {accumulation.last_sym} and final_sym {accumulation.final_sym}")
    report(failures)


def owed_sequence_config():
    settings = OWED_SEQUENCE
    cfg = sts_rx_config(code=CODE_127, peak_tap=settings["peak_tap"], acc_symbols=settings["acc_symbols"],
                        lock_symbols=4, preamble=settings["preamble"], **TRACKING)
    return cfg, sts.StsConfig(settings["blocks"], **STS_DEFAULT)


def owed_sequence_frame(player_time: int):
    settings = OWED_SEQUENCE
    cfg, sts_cfg = owed_sequence_config()
    config = tx.TxConfig(code=CODE_127, preamble_symbols=settings["preamble"], pattern=STS_PATTERN, sts=sts_cfg,
                         key=KEY, counter=settings["counter"])
    link = dataclasses.replace(link_of(delay=settings["delay"], clock_offset_ppm=OFFSET_PPM),
                               antenna_delays=settings["antenna_delays"])
    return receive_frame_of(cfg, model_air(config, 0), link, player_time)


def owed_sequence_expectations(frame):
    cfg, sts_cfg = owed_sequence_config()
    counter = OWED_SEQUENCE["counter"]
    expectations = expect_sequence(frame, [sts_cfg] * ANTENNAS, [KEY] * ANTENNAS, [counter] * ANTENNAS)
    frame.outcomes = [expected.outcome for expected in expectations]
    return expectations


def first_sequence_cycle(outcome) -> int:
    acq = outcome.units["acq"]
    return acq.offset + int(np.flatnonzero(acq.sts.any(axis=1))[0])


def bank0_written(cfg, outcome) -> int:
    """Cycle by which the engine has written its last word of bank 0, 9 cycles after the completing symbol start,
    the lane after the closing visit or the last lane of the visit of words w_s and w_o that took the last owed
    lane."""
    accumulation = outcome.units["accumulation"]
    acq = outcome.units["acq"]
    last = max(when for when, count in accumulation.count_events if count == cfg.acc_symbols) - COUNT_DELAY
    if accumulation.done_cycle is not None:
        last = max(last, accumulation.done_cycle - DONE_DELAY)
    elif accumulation.owed_lanes:
        taps = acq.tap.reshape(-1)
        lane = accumulation.owed_lanes[-1]
        while taps[lane + 1] // TAPS_PER_WORD in {tap // TAPS_PER_WORD for tap in slip_taps(cfg)}:
            lane += 1
        last = max(last, acq.offset + lane // LANES)
    return last + DONE_DELAY - 1


def require_owed_at_sequence(cfg, frame) -> None:
    """The model preconditions of owed_at_sequence_l127.

    Abort cancels every bank write still in flight, and the model forms bank 0 as if the receive ran on to the
    first sequence cycle, so CIR0 can only be compared where the model's last bank 0 write lies at or before the
    last receive cycle.
    """
    require(frame, lambda outcome: outcome.events == ["CIR_SHORT", "OP_END"], "the model frame is not CIR short")
    require(frame, lambda outcome: outcome.units["accumulation"].cut == "sequence",
            "the model's OWE does not end at the first sequence cycle")
    require(frame, lambda outcome: first_sequence_cycle(outcome) > outcome.end + 1,
            "the first sequence lane comes before the abort")
    require(frame, lambda outcome: bank0_written(cfg, outcome) <= outcome.end,
            "the model's last bank 0 write comes after the last receive cycle")

    # both slip taps lie in the last word, past the switch tap, so no owed lane is taken before the cut
    owed = {(outcome.units["accumulation"].owed, len(outcome.units["accumulation"].owed_lanes))
            for outcome in frame.outcomes}
    assert owed == {(2, 0)}, f"owed and taken lanes {owed}, the case is built for two owed and none taken"


def test_owed_at_sequence_model():
    """The frame of owed_at_sequence_l127 owes both slip taps in every instance until the first sequence cycle,
    which comes after the receive has ended as CIR short with bank 0 written."""
    cfg, _ = owed_sequence_config()
    frame = owed_sequence_frame(BOOT_TIME)
    owed_sequence_expectations(frame)
    for index, outcome in enumerate(frame.outcomes):
        accumulation = outcome.units["accumulation"]
        print(f"\nantenna {index}: symbols {accumulation.first_sym} to {accumulation.last_sym}, marker "
              f"{outcome.units['sfd'].marker_sym}, {accumulation.owed} owed, bank 0 written by "
              f"{bank0_written(cfg, outcome)}, end {outcome.end}, first sequence cycle {first_sequence_cycle(outcome)}")
    require_owed_at_sequence(cfg, frame)


# through itc_top

async def slip_run(dut, name: str, length: int, ppm: float, read_cir_taps: bool):
    tb = await boot(dut)
    cfg = slip_config(length, ppm)
    positions = RTL_POSITIONS[name]
    await each(tb.antennas, configure, cfg)
    frame = make_frame(cfg, position_link(cfg, positions, clock_offset_ppm=ppm), player_start(tb),
                       lead_symbols=LEAD_SYMBOLS)
    model_receive(frame)
    # the offset moves every marker arrival by the same amount
    for index, position in enumerate(positions):
        step = (position_of(frame, index)[1] - position_of(frame, 0)[1]) % GRID_FRACTIONS
        assert step == (position[1] - positions[0][1]) % GRID_FRACTIONS, f"antenna {index} at {position_of(frame, index)}"
    kind = 1 if ppm > 0 else -1
    require(frame, lambda outcome: outcome.committed, "the model frame does not commit")
    require(frame, lambda outcome: slips_inside(outcome, kind) >= MIN_SLIPS,
            f"fewer than {MIN_SLIPS} slips of kind {kind:+d} in the accumulation")
    for index, outcome in enumerate(frame.outcomes):
        dut._log.info(f"antenna {index}: {slips_inside(outcome, kind)} slips of kind {kind:+d} in the accumulation")
    failures = await run_frame(tb, frame, read_cir_taps=read_cir_taps)
    failures += await check_physics(dut, tb, frame)
    report(failures)


@cocotb.test()
async def slip_early_l31(dut):
    """+40 ppm at L = 31, 320 accumulated symbols with three early slips: CIR0 and the group equal the model's."""
    await slip_run(dut, "slip_early_l31", 31, OFFSET_PPM, read_cir_taps=True)


@cocotb.test()
async def slip_late_l31(dut):
    """-40 ppm at L = 31, 400 accumulated symbols with three late slips: CIR0 and the group equal the model's."""
    await slip_run(dut, "slip_late_l31", 31, -OFFSET_PPM, read_cir_taps=True)


@cocotb.test()
async def slip_early_l127(dut):
    """+40 ppm at L = 127, 80 accumulated symbols with three early slips: CIR0 and the group equal the model's."""
    await slip_run(dut, "slip_early_l127", 127, OFFSET_PPM, read_cir_taps=True)


@cocotb.test()
async def slip_late_l127(dut):
    """-40 ppm at L = 127, 100 accumulated symbols with three late slips: CIR0 and the group equal the model's."""
    await slip_run(dut, "slip_late_l127", 127, -OFFSET_PPM, read_cir_taps=True)


@cocotb.test()
async def invariant_plus_40_first(dut):
    """3-unit invariant at +40 ppm and L = 127, fractions 0, 16, 32 and 48."""
    await slip_run(dut, "invariant_plus_40_first", 127, OFFSET_PPM, read_cir_taps=False)


@cocotb.test()
async def invariant_plus_40_second(dut):
    """3-unit invariant at +40 ppm and L = 127, fractions 8, 24, 40 and 56."""
    await slip_run(dut, "invariant_plus_40_second", 127, OFFSET_PPM, read_cir_taps=False)


@cocotb.test()
async def invariant_minus_40_first(dut):
    """3-unit invariant at -40 ppm and L = 127, fractions 4, 20, 36 and 52."""
    await slip_run(dut, "invariant_minus_40_first", 127, -OFFSET_PPM, read_cir_taps=False)


@cocotb.test()
async def invariant_minus_40_second(dut):
    """3-unit invariant at -40 ppm and L = 127, fractions 12, 28, 44 and 60."""
    await slip_run(dut, "invariant_minus_40_second", 127, -OFFSET_PPM, read_cir_taps=False)


async def short_run(dut, acc_symbols: int, shift: int, positions):
    tb = await boot(dut)
    cfg = short_config(OFFSET_PPM, acc_symbols)
    await each(tb.antennas, configure, cfg)
    frame = short_frame(cfg, positions, OFFSET_PPM, shift, player_start(tb))
    model_receive(frame)
    require(frame, lambda outcome: outcome.committed, "the model frame does not commit")
    slips = [slips_inside(outcome, 1) for outcome in frame.outcomes]
    assert any(slips), "no early slip in any accumulation"
    dut._log.info(f"early slips in the accumulation of each instance: {slips}")
    failures = await run_frame(tb, frame, read_cir_taps=True)
    failures += await check_physics(dut, tb, frame)
    report(failures)


@cocotb.test()
async def short_early_acc8(dut):
    """+40 ppm, RX_ACC 8 from the first seeded symbol with one early slip: bit-exact and within 3 units."""
    await short_run(dut, 8, 0, [(0, 40), (1, 8), (2, 56), (0, 24)])


@cocotb.test()
async def short_early_acc8_late(dut):
    """The same with the arrival 252 cycles later, so that the slip falls on another accumulated symbol."""
    await short_run(dut, 8, 6 * SHORT_SHIFT_CYCLES, [(0, 50), (1, 18), (2, 2), (0, 34)])


@cocotb.test()
async def short_early_acc16(dut):
    """+40 ppm, RX_ACC 16: bit-exact and within 3 units."""
    await short_run(dut, 16, 0, [(0, 40), (1, 56), (2, 8), (0, 48)])


@cocotb.test()
async def short_early_acc27(dut):
    """+40 ppm, RX_ACC 27: bit-exact and within 3 units."""
    await short_run(dut, 27, 0, [(0, 40), (1, 56), (2, 8), (0, 48)])


@cocotb.test()
async def wrap_short_l127(dut):
    """The p = 0 frame of test_wrap_short_model with its owed lane in the last preamble symbol ends as CIR short in
    every instance, as in the model."""
    tb = await boot(dut)
    cfg, frame = wrap_frame(player_start(tb), WRAP_SHORT_PREAMBLE)
    await each(tb.antennas, configure, cfg)
    model_receive(frame)
    require(frame, lambda outcome: outcome.units["sfd"].cir_short, "the model frame is not CIR short")
    failures = await run_frame(tb, frame, read_cir_taps=False)
    report(failures)


@cocotb.test()
async def owed_at_sequence_l127(dut):
    """Taps p - 2 and p - 1 are still owed at the match, so the frame is CIR short and its receive ends before the
    first sequence lane reaches the CIR engine. STATUS, the end, CIR0 without the owed lanes and CIR1 with the
    Trigg-Leach state equal the model's, whose OWE ends at the first sequence cycle."""
    tb = await boot(dut)
    cfg, sts_cfg = owed_sequence_config()
    counter = OWED_SEQUENCE["counter"]
    await each(tb.antennas, lambda antenna: configure_sequence(antenna, cfg, sts_cfg, KEY, 0, counter))
    frame = owed_sequence_frame(player_start(tb))
    expectations = owed_sequence_expectations(frame)
    require_owed_at_sequence(cfg, frame)

    await run_sequence_receive(tb, frame, expectations)
    failures = []
    for index in range(ANTENNAS):
        failures += await check_instance(tb, frame, index, expectations[index], cir1=False, end_edge=True)
        outcome = frame.outcomes[index]
        accumulation = outcome.units["accumulation"]
        values_i, values_q = await read_cir(tb[index], cfg.period)
        failures += compare_taps(index, "CIR0", values_i, values_q, accumulation.bank_i, accumulation.bank_q)
        state = ItcCir().trigg_leach(cfg, outcome.units["acq"]).bank
        values_i, values_q = await read_cir(tb[index], cfg.period, base=CIR1)
        failures += compare_taps(index, "CIR1", values_i, values_q, wrap24(state.ef), wrap24(state.ea))
        dut._log.info(f"antenna {index}: {accumulation.owed} owed, {len(accumulation.owed_lanes)} taken, OWE ended "
                      f"by {accumulation.cut or 'acc_done'}, receive end {outcome.end}, first sequence lane "
                      f"{first_sequence_cycle(outcome)}")
    report(failures)


SHORT_TESTS = ["short_early_acc8", "short_early_acc8_late", "short_early_acc16", "short_early_acc27"]
SLIP_TESTS = list(RTL_POSITIONS) + ["wrap_short_l127", "owed_at_sequence_l127"] + SHORT_TESTS
EXPECTED_FAILURES: dict[str, str] = {}


@pytest.mark.parametrize(
    "case",
    [pytest.param(case, marks=pytest.mark.xfail(reason=EXPECTED_FAILURES[case], strict=True))
     if case in EXPECTED_FAILURES else case for case in SLIP_TESTS],
)
def test_rx_slip(case):
    run("test_rx_slip", testcase=case)
