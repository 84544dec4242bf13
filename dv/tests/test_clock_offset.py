from __future__ import annotations

import os

import cocotb
import numpy as np
import pytest

from itc_env import run
from model import channel
from model.receive import CLOCK_OFFSET, ReceiveChain, search_receptions
from test_rx import (
    ANTENNAS,
    BOOT_TIME,
    CODE_127,
    SETTLE_CYCLES,
    boot,
    check_receive,
    configure,
    each,
    make_frame,
    model_receive,
    player_start,
    receive_frame,
    report,
    require,
    signed32,
)
from test_rx_track import BASE_DELAY, LEAD_SYMBOLS, OFFSET_ACCURACY_PPM, PPM_UNITS, peak_snr, track_config

OFFSETS_PPM = (0.0, 10.0, -10.0, 40.0, -40.0)
PACKETS = int(os.environ.get("ITC_OFFSET_PACKETS", "40"))
BATCH = 20
SEED = 5050
ANTENNA_DELAYS = (0.0, 23.0, 58.0, 83.0)
ANTENNA_PHASES = (0.0, 0.4, -1.1, 2.0)
COMMITTED_SHARE = 0.9

CONFIG = track_config(code=CODE_127, peak_tap=300, noise_mult=0x40, peak_frac=0x60, noise_log2=6, sb_window=32)


def offset_link(rng, ppm: float, antennas: int = 1) -> channel.Channel:
    return channel.Channel(delay=BASE_DELAY + float(rng.uniform(0.0, 64.0 * CONFIG.period)),
                           antenna_delays=ANTENNA_DELAYS[:antennas], antenna_phases=ANTENNA_PHASES[:antennas],
                           clock_offset_ppm=ppm, snr_db=peak_snr(CONFIG), snr_mode="peak",
                           carrier_phase=float(rng.uniform(0.0, 2.0 * np.pi)), seed=int(rng.integers(1 << 31)))


def estimates(ppm: float, packets: int, seed: int) -> list[float | None]:
    """CLOCK_OFFSET of the timestamp group of every packet in ppm, None for a packet without one."""
    rng = np.random.default_rng(seed)
    values = []
    for first in range(0, packets, BATCH):
        frames = [make_frame(CONFIG, offset_link(rng, ppm), BOOT_TIME, lead_symbols=LEAD_SYMBOLS)
                  for _ in range(min(BATCH, packets - first))]
        detections = search_receptions(CONFIG, [frame.ports[0] for frame in frames], frames[0].start)
        for frame, detection in zip(frames, detections):
            outcome = ReceiveChain().run(CONFIG, frame.ports[0], frame.start, settle_cycles=SETTLE_CYCLES,
                                         detection=detection)
            values.append(signed32(outcome.group[CLOCK_OFFSET]) / PPM_UNITS if outcome.committed else None)
    return values


@pytest.mark.parametrize("ppm", OFFSETS_PPM)
def test_clock_offset_accuracy(ppm):
    """Model only: the worst CLOCK_OFFSET error over the packets that commit is within the specified 2 ppm."""
    values = estimates(ppm, PACKETS, SEED + int(ppm))
    errors = np.array([value - ppm for value in values if value is not None])
    missing = len(values) - errors.size
    worst = float(errors[np.argmax(np.abs(errors))]) if errors.size else float("nan")
    print(f"\nclock offset {ppm:+.0f} ppm, L = 127, {errors.size} of {len(values)} packets with a timestamp: "
          f"mean error {np.mean(errors):+.3f} ppm, RMS {np.sqrt(np.mean(errors ** 2)):.3f} ppm, worst {worst:+.3f} ppm")
    assert errors.size >= COMMITTED_SHARE * len(values), f"{missing} of {len(values)} packets without a timestamp"
    assert abs(worst) <= OFFSET_ACCURACY_PPM, f"worst CLOCK_OFFSET error {worst:+.3f} ppm"


# a few packets through itc_top

async def offset_packet(dut, ppm: float, seed: int):
    """One packet on four instances: the group with CLOCK_OFFSET bit-exact, and the error against the offset."""
    tb = await boot(dut)
    await each(tb.antennas, configure, CONFIG)
    rng = np.random.default_rng(seed)
    for _ in range(8):
        frame = make_frame(CONFIG, offset_link(rng, ppm, ANTENNAS), player_start(tb), lead_symbols=LEAD_SYMBOLS)
        model_receive(frame)
        if all(outcome.committed for outcome in frame.outcomes):
            break
    require(frame, lambda outcome: outcome.committed, "no draw of eight commits on every instance")
    await receive_frame(tb, frame, configure_first=False)
    failures = await check_receive(tb, frame, range(ANTENNAS), read_cir_taps=False)
    for index in range(ANTENNAS):
        seen = signed32(await tb[index].read("CLOCK_OFFSET")) / PPM_UNITS
        dut._log.info(f"antenna {index}: CLOCK_OFFSET {seen:+.3f} ppm at {ppm:+.1f} ppm")
        if abs(seen - ppm) > OFFSET_ACCURACY_PPM:
            failures.append(f"antenna {index}: CLOCK_OFFSET {seen:+.3f} ppm at {ppm:+.1f} ppm")
    report(failures)


@cocotb.test()
async def offset_plus_10(dut):
    await offset_packet(dut, 10.0, SEED + 100)


@cocotb.test()
async def offset_minus_40(dut):
    await offset_packet(dut, -40.0, SEED + 200)


@pytest.mark.parametrize("case", ["offset_plus_10", "offset_minus_40"])
def test_clock_offset_rtl(case):
    run("test_clock_offset", testcase=case)
