from __future__ import annotations

import dataclasses
from types import SimpleNamespace

import cocotb
import numpy as np
import pytest
from cocotb.triggers import ClockCycles, FallingEdge

from itc_env import run, status_mask, time_add
from model import regs, sts, tx
from model.receive import FP_INDEX, ReceiveChain, RxConfig
from model.regs import RegisterFile
from model.rxin import PortStream
from model.timebase import TB_STEP
from test_regs import Instance, keep_adc_valid, rx_values, tx_config, until_cycle
from test_rx import (
    ANTENNAS,
    BOOT_TIME,
    CODE_127,
    Frame,
    boot,
    check_edges,
    check_receive,
    clear_records,
    configure,
    each,
    make_frame,
    model_receive,
    player_start,
    receive_frame,
    report,
    require,
    rx_config,
    wait_for_cycle,
)
from test_rx_slip import slip_config, slips_inside
from test_rx_track import INVARIANT_UNITS, LEAD_SYMBOLS, check_physics, position_link, position_of, track_config
import test_sts

# low periodic sidelobes (14 at lag 0, at most 1 elsewhere)
CODE_16 = (-1, -1, 1, 0, 1, -1, 1, -1, -1, 1, 1, -1, -1, -1, -1, 0)
CODE_24 = tuple(int(chip) for chip in np.random.default_rng(24).choice([-1, 1], size=24))
# periodic sidelobes at most 4 of 28
CODE_28 = tuple(int(chip) for chip in np.random.default_rng(10).choice([-1, 1], size=28))
# periodic autocorrelation 5 at lag 0 and -3 one chip away
CODE_SIDELOBE = (1, 0, -1, 1, 0, 0, 1, -1)
PULSE_PEAK = 30.0
NEAR_HALF = ([(0, 20), (1, 28), (2, 36), (0, 44)], [(1, 24), (2, 32), (0, 40), (1, 52)])
SEQUENCE_KEYS = {16: 0x20E9_FA10_2240_CC4C_1FF4_2B22_B303_5E99, 24: 0xA9B0_1363_7198_8AD4_119E_A8DD_FFA6_8BC4,
                 28: 0x5C1D_3E77_0A92_64B8_F0E3_1B5A_9D26_C841}
SEQUENCE_COUNTER = 5
CONSISTENT = 1 << 17
GAIN_SETTLE_CYCLES = 3
NOISE_RMS = 5.0
NOISE_CYCLES = 4000
RATE_RATIO = 537_731_282
SLIP_PPM = 40.0


def judge(cfg: RxConfig, sts_cfg: sts.StsConfig | None = None, key_words=()) -> regs.Outcome:
    model = RegisterFile()
    for address, value in cfg.registers().items():
        model.write(address, value)
    if sts_cfg is not None:
        model.write(regs.BY_NAME["STS_CFG"].address, sts_cfg.register())
    base = regs.WINDOW_BY_NAME["KEY"].first
    for index, word in enumerate(key_words):
        model.write(base + 4 * index, word)
    return model.judge(regs.Command(regs.OP_RECEIVE, regs.WHEN_NOW, False))


async def refused_everywhere(tb, cfg: RxConfig) -> list[str]:
    await each(tb.antennas, configure, cfg)
    await each(tb.antennas, lambda antenna: antenna.command("RECEIVE"))
    await ClockCycles(tb.clk, 12)
    failures = []
    for antenna in tb.antennas:
        value = await antenna.read("STATUS")
        if value != status_mask("CFG_ERR"):
            failures.append(f"antenna {antenna.index}: STATUS 0x{value:08x}, the specification refuses with CFG_ERR")
    return failures


async def first_path_case(dut, cfg: RxConfig, positions, tb=None) -> None:
    """Accepted by the model and within the invariant, bit-exact with the model."""
    tb = tb or await boot(dut)
    outcome = judge(cfg)
    assert outcome.kind == "accepted", f"the model refuses the setting: {', '.join(outcome.errors)}"
    await each(tb.antennas, configure, cfg)
    for antenna in tb.antennas:
        await clear_records(antenna)
    link = position_link(cfg, positions, adc_gain=PULSE_PEAK)
    frame = make_frame(cfg, link, player_start(tb), lead_symbols=LEAD_SYMBOLS)
    model_receive(frame)
    require(frame, lambda outcome: outcome.committed, "the model frame does not commit")
    await receive_frame(tb, frame, configure_first=False)
    failures = await check_receive(tb, frame, range(ANTENNAS))
    failures += await check_physics(dut, tb, frame)
    for index in range(ANTENNAS):
        value = await tb[index].read_address(FP_INDEX)
        offset = value & 0x7FF
        offset -= (offset >> 10) << 11
        fraction = (value >> 16) & 0x7F
        fraction -= (fraction >> 6) << 7
        dut._log.info(f"antenna {index} at {position_of(frame, index)}: FP_INDEX d {offset}, fraction {fraction}")
    report(failures)


# searchback window of N - 1 taps

def searchback_config(window: int) -> RxConfig:
    return rx_config(code=CODE_16, peak_tap=64, acc_symbols=8, lock_symbols=0, peak_frac=0x50, sb_window=window)


@cocotb.test()
async def searchback_window_127(dut):
    await first_path_case(dut, searchback_config(127), NEAR_HALF[0])


@cocotb.test()
async def searchback_window_1023(dut):
    await first_path_case(dut, searchback_config(1023), NEAR_HALF[1])


# code sidelobe above the threshold

def sidelobe_config(peak_frac: int) -> RxConfig:
    return rx_config(code=CODE_SIDELOBE, peak_tap=32, acc_symbols=2, lock_symbols=0, noise_mult=0x10,
                     peak_frac=peak_frac, noise_log2=4, sb_window=16)


@cocotb.test()
async def code_sidelobe_quarter(dut):
    """R(1) = -3 of R(0) = 5 reaches the threshold of b = 0x40 inside a 16-tap window, so CFG_ERR."""
    tb = await boot(dut)
    cfg = sidelobe_config(0x40)
    failures = [] if judge(cfg).kind != "accepted" else ["the model accepts b = 0x40"]
    report(failures + await refused_everywhere(tb, cfg))


@cocotb.test()
async def code_sidelobe_at_limit(dut):
    """b = 0xA1 is refused (256·3 + 8·5 > 5b), and b = 0xA2, the least accepted, holds the invariant."""
    tb = await boot(dut)
    refused = sidelobe_config(0xA1)
    failures = [] if judge(refused).kind != "accepted" else ["the model accepts b = 0xA1"]
    failures += await refused_everywhere(tb, refused)
    report(failures)
    await first_path_case(dut, sidelobe_config(0xA2), NEAR_HALF[1], tb)


# peak fraction against the leading sidelobe of the pulse

def fraction_floor_config(peak_frac: int) -> RxConfig:
    return rx_config(code=CODE_16, peak_tap=64, acc_symbols=8, lock_symbols=0, noise_mult=0, peak_frac=peak_frac,
                     sb_window=16)


@cocotb.test()
async def peak_fraction_floor(dut):
    """b = 0x28 and 0x2F are refused without noise weight, and b = 0x30, the least accepted, holds the invariant."""
    tb = await boot(dut)
    failures = []
    for fraction in (0x28, 0x2F):
        refused = fraction_floor_config(fraction)
        if judge(refused).kind == "accepted":
            failures.append(f"the model accepts b = {fraction:#04x}")
        failures += await refused_everywhere(tb, refused)
    report(failures)
    await first_path_case(dut, fraction_floor_config(0x30), NEAR_HALF[0], tb)


# one sequence block of a short code

async def sequence_refused(tb, cfg: RxConfig, sts_cfg: sts.StsConfig, key: int) -> list[str]:
    chips = sts_cfg.blocks * cfg.code_len
    failures = []
    outcome = judge(cfg, sts_cfg, test_sts.key_words(key, 0, SEQUENCE_COUNTER))
    if outcome.kind == "accepted":
        failures.append(f"K·L = {chips}: the model accepts the start")
    await each(tb.antennas, lambda antenna: test_sts.configure(antenna, cfg, sts_cfg, key, 0, SEQUENCE_COUNTER))
    await each(tb.antennas, lambda antenna: antenna.command("RECEIVE"))
    await ClockCycles(tb.clk, 12)
    for antenna in tb.antennas:
        value = await antenna.read("STATUS")
        if value != status_mask("CFG_ERR"):
            failures.append(f"antenna {antenna.index}, K·L = {chips}: STATUS 0x{value:08x}, expected CFG_ERR alone")
            await antenna.command("ABORT")
    await ClockCycles(tb.clk, 8)
    return failures


async def sequence_accepted(dut, tb, cfg: RxConfig, sts_cfg: sts.StsConfig, key: int) -> list[str]:
    chips = sts_cfg.blocks * cfg.code_len
    outcome = judge(cfg, sts_cfg, test_sts.key_words(key, 0, SEQUENCE_COUNTER))
    assert outcome.kind == "accepted", f"K·L = {chips}: the model refuses {outcome.errors}"
    config = tx.TxConfig(code=cfg.code, preamble_symbols=40, pattern=test_sts.PATTERN, sts=sts_cfg, key=key,
                         counter=SEQUENCE_COUNTER)
    await each(tb.antennas, lambda antenna: test_sts.configure(antenna, cfg, sts_cfg, key, 0, SEQUENCE_COUNTER))
    frame = test_sts.receive_frame_of(cfg, test_sts.model_air(config, 0), test_sts.link_of(),
                                      test_sts.player_start(tb))
    expectations = test_sts.expect(frame, [sts_cfg] * ANTENNAS, [key] * ANTENNAS, [SEQUENCE_COUNTER] * ANTENNAS)
    frame.outcomes = [item.outcome for item in expectations]
    failures = [f"antenna {index}, K·L = {chips}: the model flags the noiseless consistent frame"
                for index, consistent in enumerate(test_sts.flags(expectations)) if not consistent]
    await test_sts.run_receive(tb, frame, expectations)
    failures += await test_sts.check_all(tb, frame, expectations, full=True)
    failures += await check_physics(dut, tb, frame)
    for antenna in tb.antennas:
        info = await antenna.read("STS_INFO")
        dut._log.info(f"antenna {antenna.index}, K·L = {chips}: STS_INFO 0x{info:08x}, "
                      f"STS_FP 0x{await antenna.read('STS_FP'):08x}")
        if not info & CONSISTENT:
            failures.append(f"antenna {antenna.index}, K·L = {chips}: STS_INFO[17] clear on a noiseless consistent "
                            f"frame")
    return failures


def sequence_config(code) -> RxConfig:
    return test_sts.rx_config(code=code, peak_tap=40, noise_mult=0x30, peak_frac=0x40, noise_log2=6, sb_window=32)


SEQUENCE_STS = {"tolerance": 3, "pn_floor": 0x100}


async def one_block_case(dut, code) -> None:
    """K = 1 with fewer block chips than the specification's minimum of 28 is refused with CFG_ERR."""
    tb = await test_sts.boot(dut)
    key = SEQUENCE_KEYS[len(code)]
    report(await sequence_refused(tb, sequence_config(code), sts.StsConfig(1, **SEQUENCE_STS), key))


@cocotb.test()
async def one_block_at_l16(dut):
    await one_block_case(dut, CODE_16)


@cocotb.test()
async def one_block_at_l24(dut):
    await one_block_case(dut, CODE_24)


@cocotb.test()
async def sequence_chips_at_limit(dut):
    """At L = 28 a noiseless consistent frame of one block keeps its flag within 3 units, and L = 27 is refused."""
    tb = await test_sts.boot(dut)
    key = SEQUENCE_KEYS[28]
    failures = await sequence_accepted(dut, tb, sequence_config(CODE_28), sts.StsConfig(1, **SEQUENCE_STS), key)
    failures += await sequence_refused(tb, sequence_config(CODE_28[:27]), sts.StsConfig(1, **SEQUENCE_STS), key)
    report(failures)


@cocotb.test()
async def sequence_blocks_at_limit_l16(dut):
    """At L = 16 a noiseless consistent frame of two blocks keeps its flag within 3 units."""
    tb = await test_sts.boot(dut)
    key = SEQUENCE_KEYS[16]
    report(await sequence_accepted(dut, tb, sequence_config(CODE_16), sts.StsConfig(2, **SEQUENCE_STS), key))


# tracked receives against the true arrival

async def tracked_receives(dut, receives, condition=None, reason: str = "") -> None:
    """Receives one after the other, each bit-exact with the model and within 3 units in all four instances."""
    tb = await boot(dut)
    failures = []
    for number, (cfg, positions, options) in enumerate(receives, start=1):
        await each(tb.antennas, configure, cfg)
        for antenna in tb.antennas:
            await clear_records(antenna)
        shift = options.pop("shift_cycles", 0)
        link = position_link(cfg, positions, adc_gain=PULSE_PEAK, **options)
        link = dataclasses.replace(link, delay=link.delay + TB_STEP * shift)
        frame = make_frame(cfg, link, player_start(tb), lead_symbols=LEAD_SYMBOLS)
        model_receive(frame, frame_number=number)
        require(frame, lambda outcome: outcome.committed, f"receive {number} does not commit on the model")
        if condition is not None:
            require(frame, condition, f"receive {number}: {reason}")
        await receive_frame(tb, frame, frame_number=number, configure_first=False)
        seen = await check_receive(tb, frame, range(ANTENNAS), frame_number=number)
        seen += await check_physics(dut, tb, frame)
        failures += [f"receive {number}: {text}" for text in seen]
    report(failures)


# delay-lock loop rate integrator

def integrator_config(preamble: int) -> RxConfig:
    return track_config(code=CODE_127, preamble=preamble, acc_symbols=30, lock_symbols=0, peak_tap=700,
                        noise_mult=0x40, peak_frac=0x60, noise_log2=6, sb_window=16, dll_prop_shift=3,
                        dll_rate_shift=19, carrier_shift=4, rate_ratio=RATE_RATIO)


# arrivals half a sample off the grid
INTEGRATOR_RECEIVES = (
    (47, [(0, 32), (1, 32), (2, 32), (0, 32)]),
    (48, [(1, 32), (2, 32), (0, 32), (1, 32)]),
    (50, [(2, 32), (0, 32), (1, 32), (2, 32)]),
)


def integrator_receives():
    return [(integrator_config(preamble), positions, {}) for preamble, positions in INTEGRATOR_RECEIVES]


@cocotb.test()
async def rate_integrator_settling(dut):
    """dll_rate_shift 19 at 0 ppm, three receives of 47 to 50 preamble symbols."""
    await tracked_receives(dut, integrator_receives())


# early slip in a short accumulation

def short_accumulation_config(acc_symbols: int) -> RxConfig:
    return slip_config(127, SLIP_PPM, acc_symbols=acc_symbols, preamble=80, lock_symbols=0, sb_window=16,
                       rate_ratio=RATE_RATIO)


def early_slip(outcome) -> bool:
    return slips_inside(outcome, 1) >= 1


SLIP_REASON = "no early slip among the accumulated symbols"

# (RX_ACC, arrival moved by cycles, positions) with the early slip on different accumulated symbols
SHORT_RECEIVES = (
    (8, 6 * 42, [(0, 40), (0, 42), (0, 44), (0, 46)]),
    (8, 15 * 42, [(0, 36), (0, 38), (0, 40), (0, 42)]),
    (12, 0, [(0, 40), (0, 42), (0, 44), (0, 46)]),
    (12, 6 * 42, [(0, 42), (0, 44), (0, 46), (0, 48)]),
)


def short_receives():
    return [(short_accumulation_config(acc_symbols), positions,
             {"clock_offset_ppm": SLIP_PPM, "shift_cycles": shift})
            for acc_symbols, shift, positions in SHORT_RECEIVES]


@cocotb.test()
async def early_slip_short_accumulation(dut):
    """+40 ppm with RX_ACC 8 and 12 from the first seeded symbol and an early slip among the accumulated symbols."""
    await tracked_receives(dut, short_receives(), early_slip, SLIP_REASON)


# gain port after the end of a receive

class GainWatch:
    """rf_rx_on, agc_gain_update and agc_gain of one instance in every cycle."""

    def __init__(self, tb, antenna):
        self.tb = tb
        self.handle = antenna.handle
        self.rows: dict[int, tuple[int, int, int]] = {}
        self.task = cocotb.start_soon(self._watch())

    async def _watch(self):
        while True:
            await FallingEdge(self.tb.clk)
            handle = self.handle
            self.rows[self.tb.cycle_count] = (int(handle.rf_rx_on.value), int(handle.agc_gain_update.value),
                                              int(handle.agc_gain.value))

    def stop(self):
        self.task.cancel()

    def on_cycles(self) -> list[int]:
        return [cycle for cycle, row in sorted(self.rows.items()) if row[0]]

    def failures(self, label: str) -> list[str]:
        failures = []
        cycles = sorted(self.rows)
        for previous, cycle in zip(cycles, cycles[1:]):
            if self.rows[cycle][2] != self.rows[previous][2] and not self.rows[cycle][1]:
                failures.append(f"{label}: agc_gain {self.rows[previous][2]} to {self.rows[cycle][2]} in cycle "
                                f"{cycle} without agc_gain_update")
        on = self.on_cycles()
        if not on:
            return failures + [f"{label}: rf_rx_on never rose"]
        last = on[-1]
        for cycle in cycles:
            if cycle <= last:
                continue
            update, gain = self.rows[cycle][1:]
            if update or gain != self.rows[last][2]:
                failures.append(f"{label}: receive ended in cycle {last}, then in cycle {cycle} agc_gain_update "
                                f"{update} and agc_gain {gain} (was {self.rows[last][2]})")
                break
        return failures


def noise_frame(cfg: RxConfig, player_time: int, seed: int) -> Frame:
    rng = np.random.default_rng(seed)
    i_samples, q_samples = (np.clip(np.round(rng.normal(0.0, NOISE_RMS, (NOISE_CYCLES, 3))), -32, 31)
                            .astype(np.int64) for _ in range(2))
    ports = PortStream.uniform(player_time, i_samples, q_samples)
    reception = SimpleNamespace(i=[i_samples] * ANTENNAS, q=[q_samples] * ANTENNAS,
                                valid=np.ones(NOISE_CYCLES, dtype=bool))
    start = 17
    return Frame(cfg, player_time, time_add(player_time, TB_STEP * (start - 1)), 0, 0, reception,
                 [ports] * ANTENNAS, start)


def gain_loop_config(pre_timeout: int = 0) -> RxConfig:
    return rx_config(agc_enable=True, gain_init=10, window_log2=2, power_low=400, power_high=500,
                     pre_timeout=pre_timeout)


@cocotb.test()
async def timeout_at_gain_step(dut):
    """PRE_TIMEOUT swept over the cycles around the second and third step decisions."""
    tb = await boot(dut)
    for antenna in tb.antennas:
        antenna.set_settle_cycles(GAIN_SETTLE_CYCLES)
    pilot = noise_frame(gain_loop_config(), BOOT_TIME, seed=61)
    chain = ReceiveChain().run(pilot.cfg, pilot.ports[0], pilot.start, settle_cycles=GAIN_SETTLE_CYCLES,
                               end_limit=pilot.start + 200)
    decisions = [event.cycle - 1 - pilot.start for event in chain.gain_events[1:]]
    assert len(decisions) >= 3 and all(event.code > 10 for event in chain.gain_events[1:]), (
        f"the noise does not step the gain up in every window: {chain.gain_events}")
    dut._log.info(f"step decisions at s + {decisions[:4]}")
    second, third = decisions[1], decisions[2]
    rounds = [[second - 2, second - 1, second, second + 1], [second + 2, third - 1, third, third + 1]]
    failures = []
    for timeouts in rounds:
        for index, timeout in enumerate(timeouts):
            await configure(tb[index], gain_loop_config(timeout))
            await clear_records(tb[index])
        frame = noise_frame(gain_loop_config(), player_start(tb), seed=61)
        watches = [GainWatch(tb, antenna) for antenna in tb.antennas]
        frame.outcomes = [ReceiveChain().run(gain_loop_config(timeout), frame.ports[index], frame.start,
                                             settle_cycles=GAIN_SETTLE_CYCLES)
                          for index, timeout in enumerate(timeouts)]
        await receive_frame(tb, frame, configure_first=False)
        await ClockCycles(tb.clk, 40)
        for index, timeout in enumerate(timeouts):
            watches[index].stop()
            label = f"antenna {index}, PRE_TIMEOUT s + {timeout}"
            failures += watches[index].failures(label)
            failures += [f"{label}: {text}" for text in await check_edges(tb[index], frame, frame.outcomes[index])]
            value = await tb[index].read("STATUS")
            if value != status_mask(*frame.outcomes[index].events):
                failures.append(f"{label}: STATUS 0x{value:08x}, model {frame.outcomes[index].events}")
    report(failures)


@cocotb.test()
async def abort_at_receive_start(dut):
    """An abort written 2 to 9 cycles after an immediate receive, with a new gain_init."""
    tb = await boot(dut)
    instances = [Instance(tb, antenna) for antenna in tb.antennas]
    values = {**rx_values(), "AGC_CFG": 5 << 8}
    failures = []
    for spacings in ([2, 3, 4, 5], [6, 7, 8, 9]):
        for instance in instances:
            keep_adc_valid(tb, instance, cycles=2000)
            await instance.load(values, tx_config().code_words())
            await instance.command(regs.OP_RECEIVE)
            await ClockCycles(tb.clk, 20)
            await instance.abort()
            await ClockCycles(tb.clk, 8)
            await instance.clear_status()
            await instance.write("AGC_CFG", 20 << 8)
            instance.model.busy = False
        watches = [GainWatch(tb, antenna) for antenna in tb.antennas]
        await FallingEdge(tb.clk)
        access = tb.cycle_count + 40

        async def pair(instance, spacing):
            await until_cycle(tb, access - 2)
            response = await instance.command(regs.OP_RECEIVE)
            assert response.cycle == access, f"CMD in cycle {response.cycle}, planned {access}"
            # an abort two cycles on must follow back to back, so it skips the wait
            if spacing > 2:
                await until_cycle(tb, access + spacing - 2)
            response = await instance.abort()
            assert response.cycle == access + spacing, f"abort in cycle {response.cycle}"

        await each(instances, lambda instance: pair(instance, spacings[instance.index]))
        await ClockCycles(tb.clk, 30)
        for index, spacing in enumerate(spacings):
            watch = watches[index]
            watch.stop()
            label = f"antenna {index}, abort at a + {spacing}"
            before = watch.rows[access][2]
            if before != 5:
                failures.append(f"{label}: agc_gain {before} before the start, expected 5")
            on = watch.on_cycles()
            dut._log.info(f"{label}: rf_rx_on high in {[cycle - access for cycle in on]} after a")
            failures += watch.failures(label)
            value = await instances[index].status()
            if value != status_mask("ABORTED", "OP_END"):
                failures.append(f"{label}: STATUS {regs.status_names(value)}")
            await instances[index].clear_status()
    report(failures)


CASES = [
    "searchback_window_127",
    "searchback_window_1023",
    "code_sidelobe_quarter",
    "code_sidelobe_at_limit",
    "peak_fraction_floor",
    "one_block_at_l16",
    "one_block_at_l24",
    "sequence_chips_at_limit",
    "sequence_blocks_at_limit_l16",
    "rate_integrator_settling",
    "early_slip_short_accumulation",
    "timeout_at_gain_step",
    "abort_at_receive_start",
]


def test_searchback_window_127():
    run("test_receive_faults", testcase="searchback_window_127")


def test_searchback_window_1023():
    run("test_receive_faults", testcase="searchback_window_1023")


def test_code_sidelobe_quarter():
    run("test_receive_faults", testcase="code_sidelobe_quarter")


def test_code_sidelobe_at_limit():
    run("test_receive_faults", testcase="code_sidelobe_at_limit")


def test_peak_fraction_floor():
    run("test_receive_faults", testcase="peak_fraction_floor")


def test_one_block_at_l16():
    run("test_receive_faults", testcase="one_block_at_l16")


def test_one_block_at_l24():
    run("test_receive_faults", testcase="one_block_at_l24")


def test_sequence_chips_at_limit():
    run("test_receive_faults", testcase="sequence_chips_at_limit")


def test_sequence_blocks_at_limit_l16():
    run("test_receive_faults", testcase="sequence_blocks_at_limit_l16")


def test_rate_integrator_settling():
    run("test_receive_faults", testcase="rate_integrator_settling")


def test_early_slip_short_accumulation():
    run("test_receive_faults", testcase="early_slip_short_accumulation")


def test_timeout_at_gain_step():
    run("test_receive_faults", testcase="timeout_at_gain_step")


def test_abort_at_receive_start():
    run("test_receive_faults", testcase="abort_at_receive_start")
