from __future__ import annotations

from dataclasses import dataclass

import cocotb
import numpy as np
import pytest

from itc_env import Testbench, run, time_add
from model import channel, sts, tx
from model.receive import ReceiveChain, RxConfig, port_stream_from_reception
from model.timebase import TB_STEP
from test_abort_restart import (
    BOOT_TIME,
    CHANNEL_WINDOW,
    CODE_8,
    FIRST_COMMAND_ROW,
    PATTERN,
    PLAYER_LEAD_CYCLES,
    RF_RX_ON,
    SETTLE_CYCLES,
    START_CYCLES,
    STS_SETTINGS,
    TAIL_CYCLES,
    TRACKING,
    Lane,
    Plan,
    finish_receive,
    receive_outcome,
)
from test_rx import INVARIANT_UNITS
from test_rx_short_preamble import seeded_prompt

CFG = RxConfig(code=CODE_8, preamble=52, pattern=PATTERN, match_min=len(PATTERN), acc_symbols=16, lock_symbols=4,
               peak_tap=51, noise_mult=0x30, peak_frac=0x80, noise_log2=4, sb_window=8, chan_window=CHANNEL_WINDOW,
               agc_enable=False, gain_init=12, window_log2=6, dc_shift=0, nco_freq=0, **TRACKING)
SYMBOL_UNITS = 64 * CFG.period
FRAME_SYMBOLS = CFG.preamble + len(CFG.pattern)
COUNTER = 0x100
LEAD_SYMBOLS = 1.3
CLOCK_OFFSET_PPM = -7.5
DELAY_UNITS = 1000.0
ANTENNA_DELAYS = (0.0, 17.0, 51.0, 100.0)
ADC_GAIN = 9.0


@dataclass(frozen=True)
class SeedCase:
    """Two frames from one transmitter, frame 2 sent gap symbols after the end of frame 1 and offset units
    later still. Receive 1 takes frame 1 and is aborted while it waits for the pattern. Receive 2 is commanded in
    the cycle after the abort and starts restart symbols after the arrival of frame 1."""

    restart: float
    gap: int = 1
    offset: int = 0
    antenna_delays: tuple = ANTENNA_DELAYS
    snr_db: float | None = None
    noise_seed: int = 0


CASES = {
    # the first carrier seed product pairs pattern symbols 6 and 7 of frame 1
    "seed_across_frame_end": SeedCase(restart=46.0),
    # acquired one symbol later, the first product meets the gap, whose prompt is noise
    "seed_across_gap": SeedCase(restart=47.15, snr_db=17.0, noise_seed=16),
    # the same without noise, where a product with the silent gap is skipped
    "seed_after_frame_end": SeedCase(restart=47.15),
}
# symbols of frame 1 (pattern symbols 6 and 7, then the gap) that may hold the first framed prompt
FIRST_PROMPT = {"seed_across_frame_end": (58,), "seed_across_gap": (59, 60), "seed_after_frame_end": (59,)}

# frame 2 arrives 1.9 samples after the prompt of the lattice taken from frame 1
LATTICE_CASE = SeedCase(restart=47.15, offset=96, antenna_delays=(34.0,))
# frame 2 arrives 1.75 samples ahead of it
LATTICE_AHEAD_CASE = SeedCase(restart=47.15, offset=-112, antenna_delays=(0.0,))


@dataclass
class Scenario:
    case: SeedCase
    player_time: int
    reception: object
    first_chips: tuple
    abort: int
    plans: list
    first: list
    second: list

    def arrival(self, frame: int, antenna: int, symbols: float = 0.0) -> float:
        """Receiver time of the first path of a symbol of frame 1 or 2."""
        chip = self.first_chips[frame - 1] + int(round(symbols * SYMBOL_UNITS))
        return self.reception.arrival_time(chip, antenna)

    def position(self, outcome, sym: int, frame: int, antenna: int) -> float:
        """Symbol of the frame whose arrival starts the prompt window of a framed symbol."""
        record = next(record for record in outcome.units["framing"].records if record.sym == sym)
        prompt = record.start_time + 64 * CFG.peak_tap
        period = SYMBOL_UNITS / self.reception.channel.ratio
        return (prompt - self.arrival(frame, antenna)) / period

    def error(self, outcome, antenna: int) -> float:
        """Timestamp against the arrival of the marker of frame 2 at the same antenna, in units."""
        truth = self.arrival(2, antenna, FRAME_SYMBOLS)
        whole = int(np.floor(truth))
        step = (outcome.timestamp - whole + (1 << 39)) % (1 << 40) - (1 << 39)
        return step - (truth - whole)


def frame_chips() -> np.ndarray:
    code = np.asarray(CFG.code, dtype=np.int64)
    return np.concatenate([np.tile(code, CFG.preamble), *[code * symbol for symbol in CFG.pattern]])


def lay_scenario(case: SeedCase, player_time: int) -> Scenario:
    """Stimulus, commands and the model of both receives on every instance."""
    chips = frame_chips()
    start1 = FIRST_COMMAND_ROW + START_CYCLES
    first1 = player_time + TB_STEP * start1 + int(LEAD_SYMBOLS * SYMBOL_UNITS)
    first2 = first1 + (FRAME_SYMBOLS + case.gap) * SYMBOL_UNITS + case.offset
    times = np.concatenate([first1 + 512 * np.arange(chips.size), first2 + 512 * np.arange(chips.size)])
    rows = (first2 - player_time + FRAME_SYMBOLS * SYMBOL_UNITS) // TB_STEP + TAIL_CYCLES
    delays = tuple(case.antenna_delays)
    link = channel.Channel(delay=DELAY_UNITS, antenna_delays=delays, antenna_phases=(0.0,) * len(delays),
                           clock_offset_ppm=CLOCK_OFFSET_PPM, snr_db=case.snr_db, snr_mode="peak",
                           adc_gain=None if case.snr_db is None else ADC_GAIN, seed=case.noise_seed)
    reception = link.generate(np.concatenate([chips, chips]), times, player_time, int(rows))

    # receive 2 opens restart symbols after frame 1 reaches antenna 0
    arrival = reception.arrival_time(first1, 0)
    start2 = int((arrival - player_time + case.restart * SYMBOL_UNITS / link.ratio) // TB_STEP)
    abort = start2 - START_CYCLES - 1
    scenario = Scenario(case, player_time, reception, (first1, first2), abort, [], [], [])
    for antenna in range(len(delays)):
        plan = Plan("receive_receive", "sfd_wait", CFG, sts.StsConfig(0, **STS_SETTINGS), tx.PayConfig(),
                    [COUNTER, COUNTER], player_time=player_time)
        plan.rows = int(rows)
        plan.i, plan.q, plan.valid = reception.i[antenna], reception.q[antenna], reception.valid
        plan.ports = port_stream_from_reception(reception, antenna)
        plan.abort = abort
        plan.commands = [(FIRST_COMMAND_ROW, "RECEIVE"), (abort - 1, "ABORT"), (abort + 1, "RECEIVE")]

        chain = ReceiveChain()
        scenario.first.append(chain.run(CFG, plan.ports, start1, frame=1, settle_cycles=SETTLE_CYCLES))
        scenario.second.append(ReceiveChain().run(CFG, plan.ports, start2, frame=2, settle_cycles=SETTLE_CYCLES))

        first = receive_outcome(plan, start1, 1, COUNTER, abort=abort)
        plan.receives.append(first)
        plan.status |= first.events
        plan.status_at_abort = set(plan.status)
        plan.groups.update(first.groups)
        finish_receive(plan, receive_outcome(plan, start2, 2, COUNTER), 2, COUNTER)
        plan.frames = 2
        plan.edges[RF_RX_ON] = ([plan.time_of(item.start) for item in plan.receives],
                                [plan.time_of(item.end + 1) for item in plan.receives])
        scenario.plans.append(plan)
    return scenario


# what the stimulus must give before a case means anything

def check_restart(scenario: Scenario) -> list[str]:
    """Receive 1 is aborted after its first-path result and before its match, and receive 2 acquires on the
    pattern of frame 1, seeds and accumulates in the preamble of frame 2."""
    failures = []
    preamble = CFG.preamble
    for antenna, (first, second) in enumerate(zip(scenario.first, scenario.second)):
        label = f"antenna {antenna}"
        fpd = first.units.get("fpd")
        if fpd is None or first.match_cycle is None or not fpd.cycle < scenario.abort < first.match_cycle:
            failures.append(f"{label}: receive 1 is not waiting for its pattern at the abort")
            continue
        detection = second.units.get("detection")
        accumulation = second.units.get("accumulation")
        if detection is None or accumulation is None or accumulation.done_cycle is None:
            failures.append(f"{label}: receive 2 does not accumulate {second.events}")
            continue
        period = SYMBOL_UNITS / scenario.reception.channel.ratio
        found = (detection.peak_time - scenario.arrival(1, antenna)) / period
        if not preamble - 0.5 <= found < FRAME_SYMBOLS - 0.5:
            failures.append(f"{label}: receive 2 acquires at symbol {found:.2f} of frame 1, not on its pattern")
        seeded = scenario.position(second, seeded_prompt(second), 2, antenna)
        first_sym = scenario.position(second, accumulation.first_sym, 2, antenna)
        final_sym = scenario.position(second, accumulation.final_sym, 2, antenna)
        # every tap that first-path detection reads lies within one symbol of the prompt
        if not (1.0 <= seeded <= first_sym and final_sym <= preamble - 2.0):
            failures.append(f"{label}: seeded on {seeded:.2f}, accumulation {first_sym:.2f} to {final_sym:.2f} "
                            f"of frame 2")
    return failures


def check_first_prompt(scenario: Scenario, name: str) -> list[str]:
    """The four carrier seed products pair the prompts of the first five framed symbols."""
    failures = []
    for antenna, outcome in enumerate(scenario.second):
        if outcome.units.get("framing") is None:
            continue
        position = scenario.position(outcome, 0, 1, antenna)
        if round(position) not in FIRST_PROMPT[name]:
            failures.append(f"antenna {antenna}: first framed prompt on symbol {position:.2f} of frame 1")
    return failures


def check_refused(scenario: Scenario) -> list[str]:
    """The run refuses the window of the true pattern of frame 2."""
    failures = check_restart(scenario)
    for antenna, outcome in enumerate(scenario.second):
        sfd = outcome.units["sfd"]
        marker = next(record.sym for record in outcome.units["framing"].records
                      if abs(scenario.position(outcome, record.sym, 2, antenna) - FRAME_SYMBOLS) < 0.5)
        if (outcome.events != ["CIR_SHORT", "OP_END"] or sfd.refusal != "run" or sfd.refused_sym != marker - 1
                or outcome.committed):
            failures.append(f"antenna {antenna}: {outcome.events}, refused {sfd.refusal} on {sfd.refused_sym}, "
                            f"pattern ends on {marker - 1}")
    return failures


def check_committed(scenario: Scenario) -> list[str]:
    """The true marker of frame 2 commits within the invariant."""
    failures = check_restart(scenario)
    for antenna, outcome in enumerate(scenario.second):
        if not outcome.committed:
            failures.append(f"antenna {antenna}: {outcome.events}")
            continue
        error = scenario.error(outcome, antenna)
        if abs(error) > INVARIANT_UNITS:
            failures.append(f"antenna {antenna}: timestamp {error:+.2f} units from the arrival")
    return failures


CHECKS = {"seed_across_frame_end": check_refused, "seed_across_gap": check_refused,
          "seed_after_frame_end": check_committed}


def check_case(name: str, scenario: Scenario) -> list[str]:
    return check_first_prompt(scenario, name) + CHECKS[name](scenario)


# model

@pytest.mark.parametrize("name", list(CASES))
def test_seed_case_model(name):
    scenario = lay_scenario(CASES[name], BOOT_TIME)
    failures = check_case(name, scenario)
    assert not failures, "; ".join(failures)


def test_lattice_of_frame_before_model():
    scenario = lay_scenario(LATTICE_CASE, BOOT_TIME)
    failures = check_committed(scenario)
    assert not failures, "; ".join(failures)


@pytest.mark.xfail(strict=True, reason="the DLL pulls the lattice of frame 1 onto frame 2 during the accumulation, "
                                       "and the timestamp lies 6.7 units before the arrival (README known issues)")
def test_lattice_ahead_of_frame_before_model():
    scenario = lay_scenario(LATTICE_AHEAD_CASE, BOOT_TIME)
    failures = check_committed(scenario)
    assert not failures, "; ".join(failures)


# through itc_top

async def seed_run(dut, name: str):
    tb = Testbench(dut)
    await tb.start(start_time=BOOT_TIME)
    lanes = [Lane(tb, antenna, 0) for antenna in tb.antennas]
    probe = lay_scenario(CASES[name], BOOT_TIME)
    for lane, plan in zip(lanes, probe.plans):
        await lane.configure(plan)

    scenario = lay_scenario(CASES[name], time_add(tb.time, TB_STEP * PLAYER_LEAD_CYCLES))
    failures = check_case(name, scenario)
    assert not failures, "; ".join(failures)

    async def one(lane, plan):
        seen = await lane.execute(plan)
        return await lane.check(plan, seen)

    tasks = [cocotb.start_soon(one(lane, plan)) for lane, plan in zip(lanes, scenario.plans)]
    for task in tasks:
        failures += await task
    assert not failures, "\n".join(failures)


@cocotb.test()
async def seed_across_frame_end(dut):
    """Receive 2 opens 46 symbols into frame 1 and acquires on its pattern, and its first carrier seed product
    pairs pattern symbols 6 and 7. Its accumulation lies in the preamble of frame 2, and every instance refuses
    frame 2 as CIR short on its true pattern, as the model does."""
    await seed_run(dut, "seed_across_frame_end")


@cocotb.test()
async def seed_across_gap(dut):
    """Receive 2 opens 47.15 symbols into frame 1 at 17 dB, acquires on its pattern, and its first seed product
    meets the gap. Every instance refuses frame 2 as CIR short on its true pattern, as the model does."""
    await seed_run(dut, "seed_across_gap")


@cocotb.test()
async def seed_after_frame_end(dut):
    """Receive 2 opens 47.15 symbols into frame 1 without noise and acquires on the same pattern, but its first
    seed product meets the silent gap and is skipped. Every instance commits the marker of frame 2 within 3 units,
    as the model does."""
    await seed_run(dut, "seed_after_frame_end")


SEED_TESTS = list(CASES)


@pytest.mark.parametrize("case", SEED_TESTS)
def test_sfd_seed_cases(case):
    run("test_sfd_seed_cases", testcase=case)
