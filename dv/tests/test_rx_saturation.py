from __future__ import annotations

import cocotb

from itc_env import run
from model.receive import RX_DIAG
from test_rx import (ANTENNAS, CODE_127, boot, check_receive, configure, each, make_frame, model_receive,
                     player_start, receive_frame, report, require, rx_config, single_link)

SAT_COUNT_MAX = (1 << 16) - 1


@cocotb.test()
async def saturation_count_limit(dut):
    """Noise far above the ADC range clips most samples, so the count of a 72-symbol L = 127 receive stops at 65,535."""
    tb = await boot(dut)
    cfg = rx_config(code=CODE_127, preamble=72)
    await each(tb.antennas, configure, cfg)
    frame = make_frame(cfg, single_link(adc_rms=200.0, snr_db=20.0, seed=5), player_start(tb))
    model_receive(frame)
    require(frame, lambda outcome: outcome.committed and outcome.group[RX_DIAG] >> 16 == SAT_COUNT_MAX,
            "the saturation count does not reach its limit")
    await receive_frame(tb, frame, configure_first=False)
    report(await check_receive(tb, frame, range(ANTENNAS), read_cir_taps=False))


def test_rx_saturation():
    run("test_rx_saturation", testcase="saturation_count_limit")
