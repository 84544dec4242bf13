from __future__ import annotations

import cocotb
import pytest

from itc_env import run
from model import channel
from test_rx import boot, configure, each, make_frame, model_receive, player_start, report, signed32
from test_rx_track import BASE_DELAY, LEAD_SYMBOLS, peak_snr, run_frame, track_config

RATE_LIMIT = 1 << 20
PRESET_PPM = 400.0
INTEGRATOR_PPM = 300.0
PRESET_TIMEOUT_CYCLES = 6500
INTEGRATOR_TIMEOUT_CYCLES = 6000

KNOWN: dict[str, str] = {}


def preset_word(cfg, ppm: float) -> int:
    """NCO_FREQ_RX for a carrier offset of ppm, so that the seed only sees the residual."""
    return round(ppm * 1e-6 * (1 << 32) * (1 << 32) / cfg.rate_ratio) & 0xFFFFFFFF


def limit_frame(tb, ppm: float, **changes):
    cfg = track_config(peak_frac=0x60, noise_mult=0x40, **changes)
    link = channel.Channel(delay=BASE_DELAY, antenna_delays=(0.0, 23.0, 58.0, 83.0),
                           antenna_phases=(0.0, 0.4, -1.1, 2.0), clock_offset_ppm=ppm, snr_db=peak_snr(cfg),
                           snr_mode="peak", seed=7)
    frame = make_frame(cfg, link, player_start(tb), lead_symbols=LEAD_SYMBOLS)
    model_receive(frame)
    return cfg, frame


def limited_records(outcome, sign: int) -> int:
    return sum(1 for record in outcome.units["framing"].records
               if record.cycle <= outcome.end and signed32(record.rate) == sign * RATE_LIMIT)


async def rate_at_limit(dut, ppm: float, sign: int, **changes):
    tb = await boot(dut)
    cfg, frame = limit_frame(tb, ppm, **changes)
    for index, outcome in enumerate(frame.outcomes):
        # past the end of the player data the RTL sees an ADC gap that the model cannot
        assert outcome.end is not None and outcome.end < len(frame.ports[index].adc_valid), (
            f"antenna {index}: the model receive does not end inside the stimulus")
        assert limited_records(outcome, sign), f"antenna {index}: the model rate never reaches {sign * RATE_LIMIT}"

    await each(tb.antennas, configure, cfg)
    report(await run_frame(tb, frame, read_cir_taps=False))


@cocotb.test()
async def carrier_rate_above_upper_limit(dut):
    """+400 ppm with the NCO preset: the carrier rate alone passes +2^20, and R holds at the limit."""
    probe = track_config()
    await rate_at_limit(dut, PRESET_PPM, 1, nco_freq=preset_word(probe, PRESET_PPM),
                        frame_timeout=PRESET_TIMEOUT_CYCLES)


@cocotb.test()
async def carrier_rate_below_lower_limit(dut):
    probe = track_config()
    await rate_at_limit(dut, -PRESET_PPM, -1, nco_freq=preset_word(probe, -PRESET_PPM),
                        frame_timeout=PRESET_TIMEOUT_CYCLES)


@cocotb.test()
async def dll_integrator_at_limit(dut):
    """+300 ppm with the carrier loop off and no preset, at the least rate shift that the checks accept for
    L = 31: Rd alone carries the rate and saturates at +2^20.

    The frame never commits, so the frame timeout ends it.
    """
    await rate_at_limit(dut, INTEGRATOR_PPM, 1, carrier_shift=0, dll_rate_shift=15,
                        frame_timeout=INTEGRATOR_TIMEOUT_CYCLES)


CASES = ["carrier_rate_above_upper_limit", "carrier_rate_below_lower_limit", "dll_integrator_at_limit"]


@pytest.mark.parametrize("case", [pytest.param(name, marks=pytest.mark.xfail(strict=True, reason=KNOWN[name]))
                                  if name in KNOWN else name for name in CASES])
def test_rate_limits(case):
    run("test_rate_limits", testcase=case)
