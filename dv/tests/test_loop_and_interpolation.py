from __future__ import annotations

import dataclasses
import itertools

import cocotb
import numpy as np
import pytest

from itc_env import run, status_mask, time_difference
from model.receive import CLOCK_OFFSET, FP_INDEX, ReceiveChain, RxConfig
from model.timebase import LANES, TB_STEP
from test_receive_faults import RATE_RATIO, judge
from test_rx import (
    ANTENNAS,
    BOOT_TIME,
    CODE_8,
    CODE_31,
    CODE_127,
    INVARIANT_UNITS,
    RF_RX_ON,
    SETTLE_CYCLES,
    Frame,
    arrival_error,
    boot,
    check_receive,
    clear_records,
    configure,
    each,
    level_edges,
    make_frame,
    model_receive,
    player_start,
    read_timestamp,
    report,
    rx_config,
    wait_for_cycle,
)
from test_invariant_codes import CODES as INVARIANT_CODES
from test_rx_track import LEAD_SYMBOLS, PPM_UNITS, position_link, position_of, track_config

PULSE_PEAK = 30.0
COMMAND_LEAD_CYCLES = 8


async def immediate_receive(tb, frame: Frame) -> None:
    """Play the frame, start every instance with CMD WHEN 0 and model each from the cycle it started."""
    for index in range(ANTENNAS):
        tb[index].arm_adc(frame.reception.i[index], frame.reception.q[index], frame.player_time,
                          frame.reception.valid)
    await wait_for_cycle(tb, frame, frame.start - COMMAND_LEAD_CYCLES)
    await each(tb.antennas, lambda antenna: antenna.command("RECEIVE"))
    await tb.cycles(COMMAND_LEAD_CYCLES)
    starts = []
    for antenna in tb.antennas:
        times, data = await antenna.event_recorder.read()
        rises = level_edges(times, data, RF_RX_ON, rising=True)
        assert rises, f"antenna {antenna.index}: rf_rx_on did not rise after CMD"
        starts.append(time_difference(rises[0], frame.player_time) // TB_STEP)
    frame.outcomes = [ReceiveChain().run(frame.cfg, frame.ports[index], start, settle_cycles=SETTLE_CYCLES)
                      for index, start in enumerate(starts)]
    ends = [outcome.end for outcome in frame.outcomes]
    assert all(end is not None and end < frame.reception.cycles for end in ends), (
        "the model receive does not end inside the stimulus")
    await wait_for_cycle(tb, frame, max(ends) + 4)


async def log_results(dut, tb, frame: Frame) -> None:
    for index in range(ANTENNAS):
        offset = signed(await tb[index].read_address(CLOCK_OFFSET), 32) / PPM_UNITS
        value = await tb[index].read_address(FP_INDEX)
        dut._log.info(f"antenna {index} at {position_of(frame, index)}: {frame.outcomes[index].events}, "
                      f"CLOCK_OFFSET {offset:+.1f} ppm, FP_INDEX d {signed(value & 0x7FF, 11)}, "
                      f"fraction {signed(value >> 16 & 0x7F, 7)}")


async def check_arrivals(dut, tb, frame: Frame) -> list[str]:
    """A timestamp within 3 units of the arrival in every instance, on the model and through itc_top."""
    failures = []
    for index, outcome in enumerate(frame.outcomes):
        label = f"antenna {index} at {position_of(frame, index)}"
        if outcome.timestamp is None:
            failures.append(f"{label}: no model timestamp ({outcome.events})")
        elif abs(error := arrival_error(frame, outcome.timestamp, index)) > INVARIANT_UNITS:
            failures.append(f"{label}: model timestamp {error:+.2f} units from the arrival")
        if not await tb[index].read("STATUS") & status_mask("RX_TS"):
            failures.append(f"{label}: no timestamp through itc_top")
            continue
        error = arrival_error(frame, await read_timestamp(tb[index]), index)
        dut._log.info(f"{label}: timestamp minus antenna delay {error:+.2f} units from the arrival")
        if abs(error) > INVARIANT_UNITS:
            failures.append(f"{label}: timestamp {error:+.2f} units from the arrival through itc_top")
    return failures


def signed(value: int, width: int) -> int:
    return value - (1 << width) if value >> (width - 1) & 1 else value


# delay-lock loop at the proportional and rate shifts

LOOP_CODES = {8: CODE_8, 31: CODE_31, 64: INVARIANT_CODES[64],
              65: tuple(int(chip) for chip in np.random.default_rng(65).choice([-1, 1], 65)), 127: CODE_127}
LOOP_POSITIONS = [(0, 0), (1, 32), (2, 17), (0, 48)]
DLL_ERROR = "delay-lock loop shifts outside the stable range"


def loop_config(prop_shift: int, rate_shift: int, acc_symbols: int = 24, length: int = 127) -> RxConfig:
    period = 8 * length
    return track_config(code=LOOP_CODES[length], preamble=64, acc_symbols=acc_symbols, lock_symbols=0,
                        peak_tap=min(300, period // 2 + 3), noise_mult=0x40, peak_frac=0x60, noise_log2=6,
                        sb_window=min(16, period // 4), dll_prop_shift=prop_shift, dll_rate_shift=rate_shift,
                        carrier_shift=4, rate_ratio=RATE_RATIO, nco_freq=0, pre_timeout=40_000, sfd_timeout=60_000)


def least_rate_shift(prop_shift: int, length: int) -> int:
    """The smallest accepted nonzero rate shift, with ceil(log2 N) as 3 plus the bit length of L - 1."""
    return 2 * prop_shift + 3 + (length - 1).bit_length() + 3


def refused_by_loop_rule(cfg: RxConfig) -> bool:
    return judge(cfg).errors == (DLL_ERROR,)


async def refused_everywhere(tb, cfg: RxConfig) -> list[str]:
    """CFG_ERR alone in every instance, and the model refuses by the loop rule alone."""
    label = f"({cfg.dll_prop_shift}, {cfg.dll_rate_shift}) at L = {cfg.code_len}"
    failures = [] if refused_by_loop_rule(cfg) else [f"{label}: the model gives {judge(cfg).errors}"]
    await each(tb.antennas, configure, cfg)
    await each(tb.antennas, lambda antenna: antenna.command("RECEIVE"))
    await tb.cycles(12)
    for antenna in tb.antennas:
        value = await antenna.read("STATUS")
        if value != status_mask("CFG_ERR"):
            failures.append(f"antenna {antenna.index}, {label}: STATUS 0x{value:08x}, expected CFG_ERR alone")
            await antenna.command("ABORT")
            await tb.cycles(8)
        await antenna.clear_status()
    return failures


async def accepted_frame(dut, tb, cfg: RxConfig, ppm: float = 0.0) -> list[str]:
    """The first accepted setting commits within 3 units on the model and through itc_top."""
    assert judge(cfg).kind == "accepted", f"the model refuses: {judge(cfg).errors}"
    await each(tb.antennas, configure, cfg)
    await each(tb.antennas, clear_records)
    link = position_link(cfg, LOOP_POSITIONS, adc_gain=PULSE_PEAK, clock_offset_ppm=ppm)
    frame = make_frame(cfg, link, player_start(tb), lead_symbols=LEAD_SYMBOLS)
    await immediate_receive(tb, frame)
    await log_results(dut, tb, frame)
    failures = await check_receive(tb, frame, range(ANTENNAS))
    return failures + await check_arrivals(dut, tb, frame)


@cocotb.test()
async def loop_rate_boundary_l127(dut):
    """The reported (6, 14), the last refused (3, 18) and (6, 24) at L = 127, then (6, 25) commits."""
    tb = await boot(dut)
    failures = await refused_everywhere(tb, loop_config(6, 14))
    failures += await refused_everywhere(tb, loop_config(3, least_rate_shift(3, 127) - 1))
    failures += await refused_everywhere(tb, loop_config(6, least_rate_shift(6, 127) - 1))
    failures += await accepted_frame(dut, tb, loop_config(6, least_rate_shift(6, 127)))
    report(failures)


@cocotb.test()
async def loop_proportional_boundary_l127(dut):
    """dll_prop_shift 1, a rate integrator alone and (2, 16) are refused, and (2, 17) commits at +40 ppm."""
    tb = await boot(dut)
    failures = await refused_everywhere(tb, loop_config(1, 0))
    failures += await refused_everywhere(tb, loop_config(0, 20))
    failures += await refused_everywhere(tb, loop_config(2, least_rate_shift(2, 127) - 1))
    failures += await accepted_frame(dut, tb, loop_config(2, least_rate_shift(2, 127), acc_symbols=16), ppm=40.0)
    report(failures)


@cocotb.test()
async def loop_length_boundary(dut):
    """(2, 16) is refused at L = 65, where ceil(log2 N) reaches 10, and commits at L = 64 and -40 ppm."""
    tb = await boot(dut)
    failures = await refused_everywhere(tb, loop_config(2, 16, length=65))
    failures += await accepted_frame(dut, tb, loop_config(2, 16, acc_symbols=16, length=64), ppm=-40.0)
    report(failures)


LOOP_SCREEN_PPM = (0.0, 40.0, -40.0)
LOOP_SCREEN_ACC = (10, 16, 32)
LOOP_SCREEN_PROPORTIONAL = (2, 4, 6)


@pytest.mark.parametrize("length", [8, 31, 127])
def test_loop_boundary_model(length):
    """Two rate shifts each side of the rule, and the proportional shifts below 2, at three code lengths."""
    failures = []
    for prop_shift in LOOP_SCREEN_PROPORTIONAL:
        least = least_rate_shift(prop_shift, length)
        for rate_shift in (least - 2, least - 1):
            if not refused_by_loop_rule(loop_config(prop_shift, rate_shift, length=length)):
                failures.append(f"({prop_shift}, {rate_shift}) is not refused by the loop rule")
    for prop_shift, rate_shift in ((1, 0), (1, least_rate_shift(1, length)), (0, least_rate_shift(0, length))):
        if not refused_by_loop_rule(loop_config(prop_shift, rate_shift, length=length)):
            failures.append(f"({prop_shift}, {rate_shift}) is not refused by the loop rule")

    errors = []
    for prop_shift in LOOP_SCREEN_PROPORTIONAL:
        least = least_rate_shift(prop_shift, length)
        for rate_shift, acc_symbols, ppm in itertools.product((least, least + 1), LOOP_SCREEN_ACC, LOOP_SCREEN_PPM):
            cfg = loop_config(prop_shift, rate_shift, acc_symbols, length)
            if judge(cfg).kind != "accepted":
                failures.append(f"({prop_shift}, {rate_shift}) is refused: {judge(cfg).errors}")
                continue
            link = position_link(cfg, LOOP_POSITIONS, adc_gain=PULSE_PEAK, clock_offset_ppm=ppm)
            frame = make_frame(cfg, link, BOOT_TIME, lead_symbols=LEAD_SYMBOLS)
            for index, outcome in enumerate(model_receive(frame)):
                label = (f"({prop_shift}, {rate_shift}), RX_ACC {acc_symbols} at {ppm:+.0f} ppm, "
                         f"{LOOP_POSITIONS[index]}")
                if not outcome.committed:
                    failures.append(f"{label}: {outcome.events}")
                    continue
                errors.append(arrival_error(frame, outcome.timestamp, index))
                if abs(errors[-1]) > INVARIANT_UNITS:
                    failures.append(f"{label}: {errors[-1]:+.2f} units")
    print(f"\nL = {length}: {len(errors)} receives at the least accepted rate shifts, "
          f"error from {min(errors, default=0):+.2f} to {max(errors, default=0):+.2f} units")
    report(failures)


# first-path interpolation at a short accumulation

SHORT_CODE = (-1, -1, 0, 0, 1, -1, 0, 0)
SHORT_PEAK = 30.04
# (lane, units after a sample, carrier phase) of each instance: the reported pulse 30 units before tap 0 at
# 4.88 rad, then three pulses 31 and 33 units before it on which a sinc upsampling filter errs by 4 units
SHORT_ARRIVALS = [(0, 34, 4.88), (1, 33, 5.2), (2, 33, 4.225), (0, 31, 5.2)]


def short_config(code=SHORT_CODE, acc_symbols: int = 3, peak_tap: int = 0, **changes) -> RxConfig:
    values = {"noise_mult": 0x12, "peak_frac": 0x6C, "noise_log2": 3, "sb_window": 547, **changes}
    return rx_config(code=code, preamble=48, acc_symbols=acc_symbols, lock_symbols=0, peak_tap=peak_tap, **values)


def phased_link(cfg: RxConfig, arrivals, peak: float):
    """Single path with the arrival of instance a at (lane, units after a sample, carrier phase) arrivals[a]."""
    link = position_link(cfg, [(lane, int(units)) for lane, units, _ in arrivals], adc_gain=peak)
    delays = [extra + units % 1 for (_, units, _), extra in zip(arrivals, link.antenna_delays)]
    phases = []
    for (_, _, phase), extra in zip(arrivals, delays):
        total_ns = (link.delay + extra) / 64.0
        phases.append(phase + 2.0 * np.pi * np.fmod(link.carrier_hz * link.ratio * total_ns * 1e-9, 1.0))
    return dataclasses.replace(link, antenna_delays=tuple(delays), antenna_phases=tuple(phases))


@cocotb.test()
async def interpolation_short_accumulation(dut):
    """RX_ACC 3 of four nonzero chips at 30.04 steps, the pulse peak about half a sample before tap 0."""
    tb = await boot(dut)
    cfg = short_config()
    assert judge(cfg).kind == "accepted", "the model refuses the setting"
    await each(tb.antennas, configure, cfg)
    link = phased_link(cfg, SHORT_ARRIVALS, SHORT_PEAK)
    frame = make_frame(cfg, link, player_start(tb), lead_symbols=LEAD_SYMBOLS)
    await immediate_receive(tb, frame)
    await log_results(dut, tb, frame)
    failures = await check_receive(tb, frame, range(ANTENNAS))
    failures += await check_arrivals(dut, tb, frame)
    report(failures)


# (code, RX_ACC at the chip minimum, peak tap, FPD settings)
CHIP_MINIMUM_SETTINGS = {
    "four chips": (SHORT_CODE, 2, 0, {}),
    "three chips": ((1, 0, 0, 1, 0, 0, -1, 0), 3, 20, {"noise_mult": 0x40, "peak_frac": 0x60, "noise_log2": 6,
                                                       "sb_window": 8}),
    "two chips": ((1, 0, 0, -1, 0, 0, 0, 0), 4, 20, {"noise_mult": 0x40, "peak_frac": 0x60, "noise_log2": 6,
                                                     "sb_window": 8}),
    "one chip": ((1, 0, 0, 0, 0, 0, 0, 0), 8, 20, {"noise_mult": 0x30, "peak_frac": 0x40, "noise_log2": 4,
                                                   "sb_window": 16}),
}
SCREEN_PEAKS = (29.0, 30.0, 31.0)
SCREEN_ARRIVALS = np.arange(0.0, 64.0, 4.25)
SCREEN_PHASES = 8


@pytest.mark.parametrize("setting", list(CHIP_MINIMUM_SETTINGS))
def test_interpolation_screen_model(setting):
    """Sub-sample arrivals and carrier phases at the chip minimum, within 3 units at 29 to 31 steps."""
    code, acc_symbols, peak_tap, changes = CHIP_MINIMUM_SETTINGS[setting]
    cfg = short_config(code, acc_symbols, peak_tap, **changes)
    assert judge(cfg).kind == "accepted", "the model refuses the setting"
    refused = judge(cfg.replace(acc_symbols=acc_symbols - 1))
    assert refused.kind != "accepted", f"RX_ACC {acc_symbols - 1} is accepted, so {acc_symbols} is not the minimum"
    failures = []
    errors = []
    for peak in SCREEN_PEAKS:
        for first in SCREEN_ARRIVALS:
            for turn in range(SCREEN_PHASES):
                arrivals = [(index % LANES, (first + 16.5 * index) % 64,
                             2 * np.pi * (turn + index / 4) / SCREEN_PHASES) for index in range(ANTENNAS)]
                frame = make_frame(cfg, phased_link(cfg, arrivals, peak), BOOT_TIME, lead_symbols=LEAD_SYMBOLS)
                for index, outcome in enumerate(model_receive(frame)):
                    _, units, phase = arrivals[index]
                    label = f"{peak} steps, {units:.2f} units after a sample, {phase:.2f} rad"
                    if not outcome.committed:
                        failures.append(f"{label}: {outcome.events}")
                        continue
                    errors.append(arrival_error(frame, outcome.timestamp, index))
                    if abs(errors[-1]) > INVARIANT_UNITS:
                        failures.append(f"{label}: {errors[-1]:+.2f} units")
    print(f"\n{setting}, RX_ACC {acc_symbols}: {len(errors)} receives, "
          f"error from {min(errors, default=0):+.2f} to {max(errors, default=0):+.2f} units")
    report(failures)


CASES = ["loop_rate_boundary_l127", "loop_proportional_boundary_l127", "loop_length_boundary",
         "interpolation_short_accumulation"]


@pytest.mark.parametrize("case", CASES)
def test_loop_and_interpolation(case):
    run("test_loop_and_interpolation", testcase=case)
