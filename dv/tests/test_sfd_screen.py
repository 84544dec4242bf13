from __future__ import annotations

import pytest

from model.acq import Detection
from model.receive import ReceiveChain, config_errors, msequence
from model.timebase import TIME_MASK
from test_rx import BOOT_TIME, CODE_8, CODE_127, INVARIANT_UNITS, SETTLE_CYCLES, arrival_error, make_frame
from test_rx_acq_target import acq_settings
from test_rx_short_preamble import seeded_prompt
from test_rx_track import LEAD_SYMBOLS, position_link, track_config

# code, peak tap and searchback window of each code length
CODES = {
    8: (CODE_8, 20, 8),
    16: (msequence(4) + (0,), 40, 16),
    127: (CODE_127, 300, 32),
}

# the receive patterns of the test plan with the SFD_MATCH they run with
PATTERNS = {
    "alternating": ((1, -1, 1, 1, -1, -1, 1, -1), 8),
    "short": ((1, -1, 1, -1), 4),
    "zero_minus": ((1, 0, -1, -1), 4),
    "negated": ((-1, 1, -1, -1, 1, 1, -1, 1), 8),
    "zero_inside": ((-1, 1, -1, 0, 1, 1, -1, 1), 7),
    "zero_tail": ((1, 1, 0, 0), 4),
    "minus_only": ((-1,) * 8, 8),
    "plus_first": ((1, 1, -1, -1, 1, 1, -1, 1), 8),
    "halves": ((-1, -1, -1, -1, 1, 1, 1, 1), 7),
    "wrap": ((-1, 1, -1, 1, 1, -1, 1, -1), 8),
    "sixteen": ((1, 0, -1, -1, 1, 1, 0, -1, 1, -1, -1, 0, 1, 1, -1, 1), 16),
    "zero_third": ((1, -1, 0, 1), 4),
    "five": ((-1, 1, 0, 1, -1), 5),
}

ACCUMULATIONS = (1, 2, 4, 8, 16, 64)
LOCK_SYMBOLS = 4
# a short preamble serves the seeds from BEFORE symbols ahead of the pattern on, and a long one the early seeds
SHORT_PREAMBLE = 32
PREAMBLE = 96
RUN_MIN = 16
BEFORE = 20
AFTER = 32
# seeds far enough ahead of the pattern for the longest accumulation to commit
EARLY_SEEDS = (-40, -88)
# symbols of SFD timeout after the decisions the rule needs
TIMEOUT_SPARE = 24
ALIGN_TOLERANCE = 0.05
# symbols from a detection past its seeded restart
SEED_SYMBOLS = 10
PIPELINE_CYCLES = 200

# L = 127 takes about three times as long per receive, so it screens the seeds 20 to 17 symbols ahead of the
# pattern, every seed from 4 ahead of it to the fourth after the frame and every fourth seed after that
SPARSE_LENGTHS = {127: 4}


def screen_config(length: int, pattern, match_min: int, acc_symbols: int = 16, **changes):
    code, peak_tap, window = CODES[length]
    values = {"sfd_timeout": 0, **changes}
    return track_config(code=code, peak_tap=peak_tap, preamble=PREAMBLE, pattern=pattern, match_min=match_min,
                        acc_symbols=acc_symbols, noise_mult=0x40, peak_frac=0x60, noise_log2=6, sb_window=window,
                        **acq_settings(length), **values)


def with_accumulation(cfg, count: int):
    """The count with the lock count of the screen, lowered as far as the configuration check needs."""
    return cfg.replace(acc_symbols=count, lock_symbols=max(0, min(LOCK_SYMBOLS, count - 2)))


def accepted_accumulations(cfg) -> list[int]:
    """The screened counts, each raised to the smallest count at or above it that the configuration check takes."""
    counts = []
    for wanted in ACCUMULATIONS:
        count = next((value for value in range(wanted, 1025) if not config_errors(with_accumulation(cfg, value))),
                     None)
        if count is not None and count not in counts:
            counts.append(count)
    return counts


def seed_position(frame, outcome) -> float | None:
    """Pattern symbol of the prompt window of the seeded restart, with the marker at M."""
    cfg = frame.cfg
    try:
        sym = seeded_prompt(outcome)
    except StopIteration:
        return None
    record = next(record for record in outcome.units["framing"].records if record.sym == sym)
    prompt_time = record.start_time + 64 * cfg.peak_tap
    ahead = (frame.arrival(0) - prompt_time + (1 << 39)) % (1 << 40) - (1 << 39)
    return len(cfg.pattern) - ahead / (64 * cfg.period)


def timeout_cycles(cfg, seed: int, spare: int = TIMEOUT_SPARE) -> int:
    """SFD timeout that leaves the rule every decision up to the true marker and spare symbols more."""
    symbols = max(0, -seed) + len(cfg.pattern) + spare
    return -(-symbols * cfg.period // 3)


def moved(detection: Detection, cfg, symbols: int, cycles: int) -> Detection:
    peak_time = (detection.peak_time + 64 * cfg.period * symbols) & TIME_MASK
    return Detection(detection.cycle + cycles, peak_time, peak_time, detection.first_hits, detection.first_hit_time)


def run_seeded(frame, cfg, detection: Detection, seed: int, spare: int = TIMEOUT_SPARE):
    timeout = timeout_cycles(cfg, seed, spare)
    return ReceiveChain().run(cfg.replace(sfd_timeout=timeout), frame.ports[0], frame.start,
                              settle_cycles=SETTLE_CYCLES, detection=detection,
                              end_limit=detection.cycle + timeout + PIPELINE_CYCLES)


class Seeder:
    """Forced detections that put the seeded restart of a frame on a chosen pattern symbol.

    Three symbols span exactly N cycles, so moving a detection by N cycles moves its seeded restart by three
    symbols. Within those N cycles a detection reaches only some of the three symbols, because the seed
    waits for prompts on the cycle grid, so the frames hold the same arrival on the three lanes and each
    residue of the seed modulo 3 is taken from a frame that reaches it, at the middle of its cycles.
    """

    def __init__(self, cfg, frames):
        self.cfg = cfg
        self.choices: dict[int, tuple] = {}
        for frame in frames:
            outcome = ReceiveChain().run(cfg, frame.ports[0], frame.start, settle_cycles=SETTLE_CYCLES)
            natural = outcome.units.get("detection")
            assert natural is not None, f"the noiseless preamble is not acquired {outcome.events}"
            landed: dict[int, int] = {}
            high = 2 * cfg.period
            for value, first, last in self.steps(frame, natural, landed, 0, high):
                if first == 0 or last == high:
                    continue
                best = self.choices.get(value % 3)
                if best is None or last - first > best[3]:
                    shift = (first + last) // 2
                    self.choices[value % 3] = (frame, moved(natural, cfg, 0, shift), value, last - first)
            if len(self.choices) == 3:
                break
        assert len(self.choices) == 3, f"the frames seed only on residues {sorted(self.choices)} modulo 3"

    def landing(self, frame, natural: Detection, landed: dict, cycles: int) -> int:
        if cycles not in landed:
            detection = moved(natural, self.cfg, round(3 * cycles / self.cfg.period), cycles)
            limit = detection.cycle + SEED_SYMBOLS * self.cfg.period // 3 + PIPELINE_CYCLES
            outcome = ReceiveChain().run(self.cfg, frame.ports[0], frame.start, settle_cycles=SETTLE_CYCLES,
                                         detection=detection, end_limit=limit)
            position = seed_position(frame, outcome)
            assert position is not None, f"no seeded restart {outcome.events}"
            assert abs(position - round(position)) <= ALIGN_TOLERANCE, \
                f"seeded prompt at pattern symbol {position:.3f}"
            landed[cycles] = round(position)
        return landed[cycles]

    def steps(self, frame, natural, landed, low: int, high: int) -> list[tuple[int, int, int]]:
        """(seed, first cycle, last cycle) of every seed that the shifts low to high reach, by bisection."""
        first = self.landing(frame, natural, landed, low)
        last = self.landing(frame, natural, landed, high)
        if first == last:
            return [(first, low, high)]
        if high - low == 1:
            return [(first, low, low), (last, high, high)]
        middle = (low + high) // 2
        found = self.steps(frame, natural, landed, low, middle) + self.steps(frame, natural, landed, middle, high)
        merged = [found[0]]
        for value, start, stop in found[1:]:
            if value == merged[-1][0]:
                merged[-1] = (value, merged[-1][1], stop)
            else:
                merged.append((value, start, stop))
        return merged

    def detection(self, seed: int):
        """(frame, detection) for a seeded restart on pattern symbol seed."""
        frame, detection, value, _ = self.choices[seed % 3]
        return frame, moved(detection, self.cfg, seed - value, (seed - value) // 3 * self.cfg.period)


def ending(outcome) -> str:
    if outcome.committed:
        return "committed"
    if "CIR_SHORT" in outcome.events:
        return "refused"
    if "SFD_TIMEOUT" in outcome.events:
        return "timeout"
    return "open" if outcome.end is None else "+".join(outcome.events)


def screen_seeds(length: int, size: int) -> list[int]:
    every = SPARSE_LENGTHS.get(length)
    if every is None:
        return list(EARLY_SEEDS) + list(range(-BEFORE, size + AFTER + 1))
    return (list(EARLY_SEEDS) + list(range(-BEFORE, -BEFORE + 4)) + list(range(-4, size + 4))
            + list(range(size + 4, size + AFTER + 1, every)))


def frame_tail(cfg, spare: int = TIMEOUT_SPARE) -> int:
    return (AFTER + len(cfg.pattern) + spare + 8) * cfg.period // 3


def screen_frames(cfg, index: int, preamble: int, spare: int = TIMEOUT_SPARE):
    """The frame of a case with its arrival on each of the three lanes, at a fraction set by the case."""
    tail = frame_tail(cfg, spare)
    return [make_frame(cfg, position_link(cfg, [(lane, (17 * index + 5) % 64)]), BOOT_TIME, preamble=preamble,
                       lead_symbols=LEAD_SYMBOLS, tail_cycles=tail) for lane in range(3)]


def screen_cases():
    for length in CODES:
        for index, name in enumerate(PATTERNS):
            yield pytest.param(length, name, index, id=f"L{length}-{name}")


@pytest.mark.parametrize("length, name, index", list(screen_cases()))
def test_noiseless_screen(length, name, index):
    pattern, match_min = PATTERNS[name]
    errors = config_errors(screen_config(length, pattern, match_min))
    if errors:
        print(f"\nL {length} {name}: refused by the configuration check ({'; '.join(errors)})")
        return

    cfg = screen_config(length, pattern, match_min)
    seeders = {preamble: Seeder(cfg, screen_frames(cfg, index, preamble)) for preamble in (SHORT_PREAMBLE, PREAMBLE)}
    size = len(pattern)
    seeds = sorted(screen_seeds(length, size))
    failures = []
    lines = []
    for acc_symbols in accepted_accumulations(cfg):
        acc_cfg = with_accumulation(cfg, acc_symbols)
        counts = {"committed": 0, "refused": 0, "timeout": 0}
        unseeded = 0
        later = 0
        committed_errors = {}
        for seed in seeds:
            frame, detection = seeders[PREAMBLE if seed < -BEFORE else SHORT_PREAMBLE].detection(seed)
            outcome = run_seeded(frame, acc_cfg, detection, seed)
            landed = seed_position(frame, outcome)
            if landed is None and seed >= size and ending(outcome) == "timeout":
                # the carrier seed takes nonzero prompts, so a detection in noiseless silence never seeds
                counts["timeout"] += 1
                unseeded += 1
                continue
            if landed is None or abs(landed - round(landed)) > ALIGN_TOLERANCE:
                failures.append(f"acc {acc_symbols} seed {seed}: seeded restart at {landed}, {ending(outcome)}")
                continue
            # a 0 pattern symbol or silence also holds the carrier seed back, which then lands later
            symbol = round(landed)
            if symbol != seed:
                if seed < 0 or symbol < seed:
                    failures.append(f"acc {acc_symbols} seed {seed}: the forced detection seeds on {landed:.2f}")
                    continue
                later += 1

            kind = ending(outcome)
            counts[kind] = counts.get(kind, 0) + 1
            if kind not in ("committed", "refused", "timeout"):
                failures.append(f"acc {acc_symbols} seed {symbol}: the receive ends with {kind}")
            if kind == "committed":
                error = arrival_error(frame, outcome.timestamp, 0)
                committed_errors[symbol] = error
                if abs(error) > INVARIANT_UNITS:
                    failures.append(f"acc {acc_symbols} seed {symbol}: timestamp {error:+.2f} units "
                                    f"({error / (64 * cfg.period):+.2f} symbols) from the arrival")
                if symbol > -RUN_MIN - 1:
                    failures.append(f"acc {acc_symbols} seed {symbol}: commits after a run of {-symbol - 1} decisions")
            elif symbol <= min(-RUN_MIN - 1, -acc_symbols - 3):
                failures.append(f"acc {acc_symbols} seed {symbol}: a preamble seed with room for the run and the "
                                f"accumulation ends {kind}")

        spread = ""
        if committed_errors:
            values = list(committed_errors.values())
            spread = f", error {min(values):+.2f} to {max(values):+.2f} units at seeds {sorted(committed_errors)}"
        lines.append(f"  acc {acc_symbols}: committed {counts['committed']}, refused {counts['refused']}, "
                     f"timeout {counts['timeout']} ({unseeded} without a seeded restart), {later} seeded on a later "
                     f"symbol{spread}")
    print(f"\nL {length} {name} (M {size}, SFD_MATCH {match_min}): seeds {seeds[0]} to {seeds[-1]}, "
          f"{len(seeds)} per accumulation")
    print("\n".join(lines))
    assert not failures, "\n".join(failures)
