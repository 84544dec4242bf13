from __future__ import annotations

import numpy as np

import cocotb

from trk_cases import LANES, STEP_LIMIT, DelayStimulus, delay_run, reset, seed


@cocotb.test()
async def delay_step_limit_both_signs(dut):
    """DLL steps of up to half a sample saturate the pending step at +(2^30 - 1) and at -(2^30 - 1)."""
    await reset(dut)
    rng = np.random.default_rng(seed() + 6)
    largest = (1 << 31) - 1
    steps = [largest, -largest, STEP_LIMIT + 1, -STEP_LIMIT - 1, STEP_LIMIT, -STEP_LIMIT] * 3
    over = [step for step in steps if abs(step) > STEP_LIMIT]
    assert any(step > 0 for step in over) and any(step < 0 for step in over)

    failures, counts = await delay_run(dut, DelayStimulus(rng, steps, length=64), 64 * (len(steps) + 2) // LANES)
    assert not failures, "; ".join(failures[:5])
    assert counts["saturated"] == len(over), f"{counts['saturated']} saturated steps, expected {len(over)}"
