from __future__ import annotations

import cocotb
import numpy as np
import pytest

from itc_env import run
from model import channel
from model.receive import ReceiveChain, RxConfig, msequence, search_receptions
from test_rx import (
    ANTENNAS,
    SETTLE_CYCLES,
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
    report,
)

PACKETS = 1000
BATCH = 50
SEED = 3030
PEAK_TO_NOISE_DB = 30.0
OFFSET_PPM = 40.0
LATER_DELAY_NS = 4.0
LATER_POWER_DB = 10.0
RMS_LIMIT_PS = 60.0
MEAN_LIMIT_PS = 20.0
FIRST_PATH_RATE = 0.95
UNIT_PS = 1000.0 / 64.0
LEAD_SYMBOLS = 1.3
BASE_DELAY = 1000.0

CODE = msequence(5)
PATTERN = (1, -1, 1, 1, -1, -1, 1, -1)
CONFIG = RxConfig(code=CODE, preamble=64, pattern=PATTERN, match_min=len(PATTERN), acc_symbols=32, lock_symbols=4,
                  peak_tap=40, noise_mult=0x30, peak_frac=0x40, noise_log2=4, sb_window=16, gain_init=12,
                  dll_prop_shift=2, dll_rate_shift=0, carrier_shift=4)
SNR_DB = PEAK_TO_NOISE_DB - 10.0 * np.log10(CONFIG.acc_symbols * sum(abs(chip) for chip in CODE))


def packet_link(rng, paths: channel.PathSet, antennas: int = 1) -> channel.Channel:
    """Random offset, delay and carrier phase at the target peak-to-noise."""
    delays = tuple(float(value) for value in (0.0, 23.0, 58.0, 83.0)[:antennas])
    return channel.Channel(paths=paths, delay=BASE_DELAY + float(rng.uniform(0.0, 64.0 * CONFIG.period)),
                           antenna_delays=delays, antenna_phases=(0.0,) * antennas,
                           clock_offset_ppm=float(rng.uniform(-OFFSET_PPM, OFFSET_PPM)),
                           carrier_phase=float(rng.uniform(0.0, 2.0 * np.pi)), snr_db=SNR_DB, snr_mode="peak",
                           seed=int(rng.integers(1 << 31)))


def later_path(rng) -> channel.PathSet:
    return channel.two_path(LATER_DELAY_NS, float(rng.uniform(0.0, LATER_POWER_DB)),
                            float(rng.uniform(0.0, 2.0 * np.pi)))


def run_packets(seed: int, paths_of) -> list:
    """Timestamp error in units of every packet, or None for a packet without a timestamp."""
    rng = np.random.default_rng(seed)
    errors = []
    for first in range(0, PACKETS, BATCH):
        frames = []
        for _ in range(min(BATCH, PACKETS - first)):
            link = packet_link(rng, paths_of(rng))
            frames.append(make_frame(CONFIG, link, int(rng.integers(1 << 40)) & ~63, lead_symbols=LEAD_SYMBOLS))
        detections = search_receptions(CONFIG, [frame.ports[0] for frame in frames], frames[0].start)
        for frame, detection in zip(frames, detections):
            outcome = ReceiveChain().run(CONFIG, frame.ports[0], frame.start, settle_cycles=SETTLE_CYCLES,
                                         detection=detection)
            errors.append(arrival_error(frame, outcome.timestamp, 0) if outcome.committed else None)
    return errors


def summary(errors) -> str:
    values = np.array([error for error in errors if error is not None]) * UNIT_PS
    worst = values[np.argmax(np.abs(values))] if values.size else float("nan")
    return (f"{values.size}/{len(errors)} packets with a timestamp, RMS {np.sqrt(np.mean(values ** 2)):.1f} ps, "
            f"mean {np.mean(values):+.1f} ps, worst {worst:+.1f} ps")


def test_ranging_rms_and_mean():
    errors = run_packets(SEED, lambda rng: channel.single_path())
    print(f"\nranging target, single path: {summary(errors)}")
    missing = sum(1 for error in errors if error is None)
    assert not missing, f"{missing} packets without a timestamp"
    values = np.array(errors) * UNIT_PS
    rms = float(np.sqrt(np.mean(values ** 2)))
    mean = float(np.mean(values))
    assert rms <= RMS_LIMIT_PS, f"RMS error {rms:.1f} ps"
    assert abs(mean) <= MEAN_LIMIT_PS, f"mean error {mean:+.1f} ps"


def test_first_path_with_stronger_later_path():
    errors = run_packets(SEED + 1, later_path)
    chosen = [error is not None and abs(error) < 32 * LATER_DELAY_NS for error in errors]
    rate = sum(chosen) / len(chosen)
    print(f"\nranging target, later path up to {LATER_POWER_DB:.0f} dB stronger {LATER_DELAY_NS:.0f} ns behind: "
          f"first path chosen in {sum(chosen)}/{len(chosen)} packets ({100 * rate:.1f}%), {summary(errors)}")
    assert rate >= FIRST_PATH_RATE, f"first path chosen in {100 * rate:.1f}% of packets"


# the same conditions through itc_top

@cocotb.test()
async def ranging_packets_bit_exact(dut):
    """Two packets of the target, one of each channel, on four instances against the model."""
    tb = await boot(dut)
    rng = np.random.default_rng(SEED + 2)
    await each(tb.antennas, configure, CONFIG)
    failures = []
    for number, draw in enumerate((lambda: channel.single_path(), lambda: later_path(rng))):
        # the first draw whose model packet gives a timestamp on every instance
        for _ in range(8):
            link = packet_link(rng, draw(), antennas=ANTENNAS)
            frame = make_frame(CONFIG, link, player_start(tb), lead_symbols=LEAD_SYMBOLS)
            model_receive(frame, frame_number=number + 1)
            if all(outcome.committed for outcome in frame.outcomes):
                break
        for index, outcome in enumerate(frame.outcomes):
            assert outcome.committed, f"packet {number} antenna {index}: the model has no timestamp"
        await receive_frame(tb, frame, frame_number=number + 1, configure_first=False)
        failures += await check_receive(tb, frame, range(ANTENNAS), frame_number=number + 1, read_cir_taps=False)
        for index in range(ANTENNAS):
            error = arrival_error(frame, await read_timestamp(tb[index]), index) * UNIT_PS
            dut._log.info(f"packet {number} antenna {index}: {link.clock_offset_ppm:+.1f} ppm, "
                          f"timestamp error {error:+.1f} ps")
        for antenna in tb.antennas:
            await antenna.clear_status()
            for recorder in antenna.recorders:
                await recorder.clear()
    report(failures)


@pytest.mark.parametrize("case", ["ranging_packets_bit_exact"])
def test_ranging_rtl(case):
    run("test_ranging_target", testcase=case)
