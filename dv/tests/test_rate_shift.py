from __future__ import annotations

import cocotb
import pytest

from itc_env import run
from model.receive import ReceiveChain
from test_rx import (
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
    report,
    require,
)
from test_rx_track import (
    INVARIANT_UNITS,
    LEAD_SYMBOLS,
    PPM_UNITS,
    check_physics,
    position_link,
    position_of,
    run_frame,
    track_config,
)

PULSE_STEPS = 30.0
LONG_CODE = {"code": CODE_127, "peak_tap": 300, "noise_mult": 0x40, "peak_frac": 0x60, "noise_log2": 6,
             "sb_window": 16, "lock_symbols": 0}
CASE_A = {"dll_prop_shift": 3, "dll_rate_shift": 19, "carrier_shift": 4, "acc_symbols": 30, "preamble": 48}
CASE_B = {"dll_prop_shift": 2, "carrier_shift": 4, "acc_symbols": 24, "preamble": 64}
WORD_ONLY = {"dll_prop_shift": 2, "dll_rate_shift": 17, "carrier_shift": 0, "acc_symbols": 32, "preamble": 64}
# the least rate shift that the checks accept at L = 31, with the word preset beyond the rate limit
AT_LIMIT = {"code": CODE_31, "peak_tap": 40, "dll_prop_shift": 2, "dll_rate_shift": 15, "carrier_shift": 0,
            "acc_symbols": 32, "preamble": 64}
AT_LIMIT_PPM = 300.0
RATE_LIMIT = 1 << 20

# arrivals half a sample off the grid, one per instance
HALF_SAMPLE = [(0, 32), (1, 32), (2, 32), (0, 32)]
RTL_CASES = {
    "rate_shift_19_settling": (CASE_A, 0.0),
    "rate_shift_17_plus_40": ({**CASE_B, "dll_rate_shift": 17}, 40.0),
    "rate_shift_17_minus_40": ({**CASE_B, "dll_rate_shift": 17}, -40.0),
    "rate_shift_15_at_limit": (AT_LIMIT, AT_LIMIT_PPM),
    "register_word_minus_40": (WORD_ONLY, -40.0),
}


def preset_word(cfg, ppm: float) -> int:
    """NCO_FREQ whose rate is the clock offset."""
    return round(ppm * 1e-6 * (1 << 64) / cfg.rate_ratio) & 0xFFFFFFFF


def rate_config(settings, ppm: float = 0.0):
    cfg = track_config(**{**LONG_CODE, **settings})
    if not settings["carrier_shift"]:
        cfg = cfg.replace(nco_freq=preset_word(cfg, ppm))
    return cfg


def model_case(settings, ppm: float, position):
    cfg = rate_config(settings, ppm)
    link = position_link(cfg, [position], clock_offset_ppm=ppm, adc_gain=PULSE_STEPS)
    frame = make_frame(cfg, link, BOOT_TIME, lead_symbols=LEAD_SYMBOLS)
    outcome = ReceiveChain().run(cfg, frame.ports[0], frame.start, settle_cycles=SETTLE_CYCLES)
    assert outcome.committed, f"no timestamp {outcome.events}"
    marker = outcome.units["framing"].records[outcome.units["sfd"].marker_sym]
    return arrival_error(frame, outcome.timestamp, 0), marker.rate / PPM_UNITS


@pytest.mark.parametrize("position", [(0, 32), (1, 32), (2, 32)])
def test_settling_integrator_model(position):
    """dll_prop_shift 3 and dll_rate_shift 19 at 0 ppm: the rate is still settling at the marker."""
    error, rate = model_case(CASE_A, 0.0, position)
    print(f"\nposition {position}: timestamp {error:+.2f} units, marker rate {rate:+.2f} ppm")
    assert abs(error) <= INVARIANT_UNITS, f"timestamp {error:+.2f} units from the arrival"


@pytest.mark.parametrize("shift", [0, 17, 18, 20, 24, 31])
@pytest.mark.parametrize("ppm", [0.0, 40.0, -40.0])
def test_rate_shift_sweep_model(shift, ppm):
    """Rate shifts from the least that the checks accept at L = 127 up, at 0 and ±40 ppm, at three positions."""
    failures = []
    for position in [(0, 32), (1, 0), (2, 48)]:
        error, rate = model_case({**CASE_B, "dll_rate_shift": shift}, ppm, position)
        if abs(error) > INVARIANT_UNITS:
            failures.append(f"{position}: timestamp {error:+.2f} units, marker rate {rate:+.2f} ppm")
    assert not failures, failures


@pytest.mark.parametrize("shift", [0, 17, 20])
@pytest.mark.parametrize("ppm", [12.5, -40.0])
def test_register_word_model(shift, ppm):
    """Carrier loop off with NCO_FREQ preset to the clock offset: the register word gives the rate."""
    error, rate = model_case({**WORD_ONLY, "dll_rate_shift": shift}, ppm, (1, 32))
    print(f"\ntimestamp {error:+.2f} units, marker rate {rate:+.2f} ppm")
    assert abs(error) <= INVARIANT_UNITS, f"timestamp {error:+.2f} units from the arrival"


async def rate_run(dut, name: str, condition=None, reason: str = ""):
    settings, ppm = RTL_CASES[name]
    tb = await boot(dut)
    cfg = rate_config(settings, ppm)
    link = position_link(cfg, HALF_SAMPLE, clock_offset_ppm=ppm, adc_gain=PULSE_STEPS)
    await each(tb.antennas, configure, cfg)
    frame = make_frame(cfg, link, player_start(tb), lead_symbols=LEAD_SYMBOLS)
    model_receive(frame)
    # a clock offset moves the marker arrival away from the placed position
    for index, position in enumerate(HALF_SAMPLE):
        dut._log.info(f"antenna {index}: marker arrival at {position_of(frame, index)}")
        if not ppm:
            assert position_of(frame, index) == position, f"antenna {index} at {position_of(frame, index)}"
    require(frame, lambda outcome: outcome.committed, "the model frame does not commit")
    if condition is not None:
        require(frame, condition, reason)
    failures = await run_frame(tb, frame)
    failures += await check_physics(dut, tb, frame)
    report(failures)


@cocotb.test()
async def rate_shift_19_settling(dut):
    """Case A through itc_top: the integrator still settles at the marker, timestamp within 3 units."""
    await rate_run(dut, "rate_shift_19_settling")


@cocotb.test()
async def rate_shift_17_plus_40(dut):
    """dll_rate_shift 17, the least accepted at L = 127, at +40 ppm through itc_top."""
    await rate_run(dut, "rate_shift_17_plus_40")


@cocotb.test()
async def rate_shift_17_minus_40(dut):
    """dll_rate_shift 17, the least accepted at L = 127, at -40 ppm through itc_top."""
    await rate_run(dut, "rate_shift_17_minus_40")


def marker_at_limit(outcome) -> bool:
    marker = outcome.units["framing"].records[outcome.units["sfd"].marker_sym]
    return marker.rate == RATE_LIMIT


@cocotb.test()
async def rate_shift_15_at_limit(dut):
    """L = 31 with the carrier loop off and NCO_FREQ preset to +300 ppm through itc_top: the integrator
    runs to its limit at the least accepted rate shift, and the timestamp holds."""
    await rate_run(dut, "rate_shift_15_at_limit", marker_at_limit, "the model rate is not at its limit at the marker")


@cocotb.test()
async def register_word_minus_40(dut):
    """Carrier loop off at -40 ppm with NCO_FREQ preset to the offset through itc_top."""
    await rate_run(dut, "register_word_minus_40")


@pytest.mark.parametrize("case", list(RTL_CASES))
def test_rate_shift(case):
    run("test_rate_shift", testcase=case)
