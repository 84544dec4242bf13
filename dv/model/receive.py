"""Receive chain of the model: itc_rxin -> itc_trk -> itc_acq -> itc_cir -> itc_fpd -> itc_sfd, with the
receive sequencing of itc_ctl (errors, timeouts, group commit)."""

from __future__ import annotations

from dataclasses import dataclass, field, fields

import numpy as np

from . import acq as acq_unit
from . import sts
from .acq import ItcAcq
from .cir import DONE_DELAY, ItcCir
from .fpd import ItcFpd
from .rxin import ItcRxin, PortStream
from .sfd import ItcSfd, pattern_errors
from .timebase import LANES, TB_STEP, TIME_MASK
from .trk import ItcTrk, loops_on

TRK_DELAY = 14
PROMPTS_FOR_SEED = 2
SEARCH_CHUNK = 4096
LOCK_ITERATIONS = 4

# register offsets of the receive configuration and results
CODE_CFG = 0x0100
SFD_PATTERN = 0x0104
SFD_MATCH = 0x0108
RX_ACC = 0x010C
RX_PEAK = 0x0110
ACQ_CFG0 = 0x0114
ACQ_CFG1 = 0x0118
FPD_CFG0 = 0x011C
FPD_CFG1 = 0x0120
AGC_CFG = 0x0124
AGC_POWER = 0x0128
NCO_FREQ = 0x012C
RX_PRE_TIMEOUT = 0x0130
RX_SFD_TIMEOUT = 0x0134
RX_FRAME_TIMEOUT = 0x0138
TRK_CFG0 = 0x0160
TRK_CFG1 = 0x0164
CODE_WINDOW = 0x0400

RX_INFO = 0x0200
RX_TS_LO = 0x0204
RX_TS_HI = 0x0208
FP_INDEX = 0x020C
FP_TAP = 0x0210
FP_VALUE = 0x0214
PEAK_MAG = 0x022C
NOISE = 0x0230
THRESHOLD = 0x0234
CLOCK_OFFSET = 0x0238
NCO_PHASE = 0x023C
NCO_FREQ_RX = 0x0240
RX_DIAG = 0x0244
RX_ACC_COUNT = 0x0248
NCO_TIME_LO = 0x0290
NCO_TIME_HI = 0x0294

# defaults chosen on the model against the acquisition target (dv/tests/test_rx_acq_target.py)
DEFAULT_KAPPA = 0xC0
DEFAULT_RHO_SHIFT = 2
DEFAULT_LAMBDA = 0x0C
DEFAULT_WARMUP = 4
DEFAULT_DWELL = 2

# sample rate over the default carrier of the channel generator, u0.32
DEFAULT_RATE_RATIO = round((1 << 32) * 1e9 / 7.9872e9)


@dataclass
class RxConfig:
    """Active receive configuration, field by field as in rx_cfg_t."""

    code: tuple = (1, 1, 1, -1, 1, -1, -1, 1)
    preamble: int = 64
    pattern: tuple = (1, -1, 1, -1)
    match_min: int = 4
    acc_symbols: int = 16
    lock_symbols: int = 4
    peak_tap: int = 16
    kappa: int = DEFAULT_KAPPA
    rho_shift: int = DEFAULT_RHO_SHIFT
    lambda_: int = DEFAULT_LAMBDA
    warmup: int = DEFAULT_WARMUP
    dwell: int = DEFAULT_DWELL
    window_ns: int = 4
    window_enable: bool = False
    noise_mult: int = 0x30
    peak_frac: int = 0x40
    noise_log2: int = 5
    chan_window: int = 0
    sb_window: int = 32
    agc_enable: bool = False
    gain_init: int = 16
    window_log2: int = 6
    power_high: int = 0xFFFF
    power_low: int = 0
    dc_shift: int = 0
    nco_freq: int = 0
    dll_prop_shift: int = 0
    dll_rate_shift: int = 0
    carrier_shift: int = 0
    rate_ratio: int = DEFAULT_RATE_RATIO
    pre_timeout: int = 0
    sfd_timeout: int = 0
    frame_timeout: int = 0

    # derived fields in the form the units read

    @property
    def code_len(self) -> int:
        return len(self.code)

    @property
    def period(self) -> int:
        return 8 * self.code_len

    @property
    def code_pos(self) -> int:
        return sum(1 << k for k, chip in enumerate(self.code) if chip > 0)

    @property
    def code_neg(self) -> int:
        return sum(1 << k for k, chip in enumerate(self.code) if chip < 0)

    @property
    def sfd_len(self) -> int:
        return len(self.pattern)

    @property
    def sfd_pos(self) -> int:
        return sum(1 << m for m, value in enumerate(self.pattern) if value > 0)

    @property
    def sfd_neg(self) -> int:
        return sum(1 << m for m, value in enumerate(self.pattern) if value < 0)

    def replace(self, **changes) -> "RxConfig":
        values = {item.name: getattr(self, item.name) for item in fields(self)}
        values.update(changes)
        return RxConfig(**values)

    # register images

    def registers(self) -> dict[int, int]:
        words = {
            CODE_CFG: self.code_len | (self.preamble & 0xFFF) << 8 | (self.sfd_len & 0x1F) << 24,
            SFD_PATTERN: self.sfd_pos | self.sfd_neg << 16,
            SFD_MATCH: self.match_min & 0x1F,
            RX_ACC: (self.acc_symbols & 0x7FF) | (self.lock_symbols & 0x7FF) << 16,
            RX_PEAK: self.peak_tap & 0x3FF,
            ACQ_CFG0: (self.kappa & 0xFF) | (self.rho_shift & 0xF) << 8 | (self.lambda_ & 0xFF) << 16,
            ACQ_CFG1: ((self.warmup & 0xFF) | (self.dwell & 0xF) << 8 | (self.window_ns & 0x3FF) << 16
                       | int(self.window_enable) << 31),
            FPD_CFG0: ((self.noise_mult & 0xFF) | (self.peak_frac & 0xFF) << 8 | (self.noise_log2 & 0xF) << 16
                       | (self.chan_window & 0x3F) << 24),
            FPD_CFG1: self.sb_window & 0x3FF,
            AGC_CFG: (int(self.agc_enable) | (self.gain_init & 0x1F) << 8 | (self.window_log2 & 0xF) << 16
                      | (self.dc_shift & 0xF) << 24),
            AGC_POWER: (self.power_high & 0xFFFF) | (self.power_low & 0xFFFF) << 16,
            NCO_FREQ: self.nco_freq & 0xFFFFFFFF,
            TRK_CFG0: ((self.dll_prop_shift & 0x1F) | (self.dll_rate_shift & 0x1F) << 8
                       | (self.carrier_shift & 0x1F) << 16),
            TRK_CFG1: self.rate_ratio & 0xFFFFFFFF,
            RX_PRE_TIMEOUT: self.pre_timeout & 0xFFFFFF,
            RX_SFD_TIMEOUT: self.sfd_timeout & 0xFFFFFF,
            RX_FRAME_TIMEOUT: self.frame_timeout & 0xFFFFFF,
        }
        for index, word in enumerate(self.code_words()):
            words[CODE_WINDOW + 4 * index] = word
        return words

    def code_words(self) -> list[int]:
        words = [0] * 8
        for k, chip in enumerate(self.code):
            words[k // 16] |= {0: 0b00, 1: 0b01, -1: 0b11}[int(chip)] << (2 * (k % 16))
        return words

    @classmethod
    def from_registers(cls, registers: dict[int, int], code_words) -> "RxConfig":
        def field_of(address, low, width):
            return (registers.get(address, 0) >> low) & ((1 << width) - 1)

        length = field_of(CODE_CFG, 0, 7)
        chips = []
        for k in range(length):
            value = (code_words[k // 16] >> (2 * (k % 16))) & 0b11
            chips.append(1 if value == 0b01 else -1 if value == 0b11 else 0)
        pattern_length = field_of(CODE_CFG, 24, 5)
        plus = field_of(SFD_PATTERN, 0, 16)
        minus = field_of(SFD_PATTERN, 16, 16)
        pattern = []
        for m in range(min(pattern_length, 16)):
            p_bit, n_bit = (plus >> m) & 1, (minus >> m) & 1
            pattern.append(1 if p_bit and not n_bit else -1 if n_bit and not p_bit else 0)
        return cls(
            code=tuple(chips),
            preamble=field_of(CODE_CFG, 8, 12),
            pattern=tuple(pattern),
            match_min=field_of(SFD_MATCH, 0, 5),
            acc_symbols=field_of(RX_ACC, 0, 11),
            lock_symbols=field_of(RX_ACC, 16, 11),
            peak_tap=field_of(RX_PEAK, 0, 10),
            kappa=field_of(ACQ_CFG0, 0, 8),
            rho_shift=field_of(ACQ_CFG0, 8, 4),
            lambda_=field_of(ACQ_CFG0, 16, 8),
            warmup=field_of(ACQ_CFG1, 0, 8),
            dwell=field_of(ACQ_CFG1, 8, 4),
            window_ns=field_of(ACQ_CFG1, 16, 10),
            window_enable=bool(field_of(ACQ_CFG1, 31, 1)),
            noise_mult=field_of(FPD_CFG0, 0, 8),
            peak_frac=field_of(FPD_CFG0, 8, 8),
            noise_log2=field_of(FPD_CFG0, 16, 4),
            chan_window=field_of(FPD_CFG0, 24, 6),
            sb_window=field_of(FPD_CFG1, 0, 10),
            agc_enable=bool(field_of(AGC_CFG, 0, 1)),
            gain_init=field_of(AGC_CFG, 8, 5),
            window_log2=field_of(AGC_CFG, 16, 4),
            dc_shift=field_of(AGC_CFG, 24, 4),
            power_high=field_of(AGC_POWER, 0, 16),
            power_low=field_of(AGC_POWER, 16, 16),
            nco_freq=field_of(NCO_FREQ, 0, 32),
            dll_prop_shift=field_of(TRK_CFG0, 0, 5),
            dll_rate_shift=field_of(TRK_CFG0, 8, 5),
            carrier_shift=field_of(TRK_CFG0, 16, 5),
            rate_ratio=field_of(TRK_CFG1, 0, 32),
            pre_timeout=field_of(RX_PRE_TIMEOUT, 0, 24),
            sfd_timeout=field_of(RX_SFD_TIMEOUT, 0, 24),
            frame_timeout=field_of(RX_FRAME_TIMEOUT, 0, 24),
        )


def msequence(degree: int) -> tuple[int, ...]:
    """Maximal-length ±1 code of 2^degree - 1 chips from a Fibonacci LFSR with a primitive trinomial."""
    taps = {3: 2, 4: 3, 5: 3, 6: 5, 7: 6}[degree]
    state = [1] * degree
    chips = []
    for _ in range((1 << degree) - 1):
        chips.append(1 if state[-1] else -1)
        feedback = state[degree - 1] ^ state[taps - 1]
        state = [feedback] + state[:-1]
    return tuple(chips)


def config_errors(cfg: RxConfig) -> list[str]:
    """Reasons the control unit refuses a receive start."""
    errors = []
    if cfg.code_len < 8:
        errors.append(f"code length {cfg.code_len} below 8")
    if not any(cfg.code):
        errors.append("all-zero code")
    if not 4 <= cfg.sfd_len <= 16:
        errors.append(f"pattern length {cfg.sfd_len} outside 4 to 16")
    else:
        errors += pattern_errors(cfg.pattern, cfg.match_min)
    if not 1 <= cfg.acc_symbols <= 1024:
        errors.append(f"accumulation count {cfg.acc_symbols} outside 1 to 1,024")
    if cfg.lock_symbols > cfg.acc_symbols - 2:
        errors.append(f"lock count {cfg.lock_symbols} above the accumulation count less 2")
    if cfg.peak_tap >= cfg.period:
        errors.append(f"peak tap {cfg.peak_tap} not below N = {cfg.period}")
    return errors


@dataclass
class ListenPhase:
    valid: bool
    phase_time: int
    period_ns: int


@dataclass
class ReceiveOutcome:
    """What one receive leaves at the ports and registers; cycles are clock cycles of the port stream."""

    start: int
    end: int | None
    events: list[str]
    group: dict[int, int] | None
    cir_i: np.ndarray | None
    cir_q: np.ndarray | None
    ready_cycle: int | None
    detect_cycle: int | None = None
    match_cycle: int | None = None
    gain_events: list = field(default_factory=list)
    units: dict = field(default_factory=dict, repr=False)

    @property
    def committed(self) -> bool:
        return self.group is not None

    @property
    def timestamp(self) -> int | None:
        if self.group is None:
            return None
        return self.group[RX_TS_LO] | self.group[RX_TS_HI] << 32


class ReceiveChain:
    """The receive units chained as in the architecture, run over one receive."""

    def __init__(self):
        self.rxin = ItcRxin()
        self.trk = ItcTrk()
        self.acq = ItcAcq()
        self.cir = ItcCir()
        self.fpd = ItcFpd()
        self.sfd = ItcSfd()

    def reset(self) -> None:
        for unit in (self.rxin, self.trk, self.acq, self.cir, self.fpd, self.sfd):
            unit.reset()

    @staticmethod
    def acq_offset(cfg: RxConfig, start: int) -> int:
        return start + TRK_DELAY + acq_unit.latency(cfg.code_len)

    def run(self, cfg: RxConfig, ports: PortStream, start: int, frame: int = 1, settle_cycles: int = 8,
            abort_cycle: int | None = None, listen: ListenPhase | None = None,
            end_limit: int | None = None, detection=None, sts_blocks: int = 0, sts_cfg=None, pay_cfg=None,
            key: int = 0, counter: int = 0, sts_codes=None) -> ReceiveOutcome:
        """One receive whose start pulse is in clock cycle `start` (samples of port row start - 1 first).

        abort_cycle is the cycle in which an abort command is judged (the receive ends there). detection,
        when given, replaces the search (search_receptions gives it for a batch without the gain loop).
        sts_blocks is K of STS_CFG, which ends the loop updates K symbols after the marker. The loops
        despread the blocks with the codes of key and counter, or with sts_codes when given. With sts_cfg
        (sts.StsConfig) or pay_cfg (tx.PayConfig) the sequence and payload models run on the chain's units
        and leave their outcomes in units["sts"] and units["payload"].
        """
        if sts_cfg is not None:
            sts_blocks = int(sts_cfg.blocks)
        if sts_codes is None and sts_blocks and cfg.code_len >= sts.MIN_LENGTH:
            sts_codes = sts.frame_codes(key, counter, sts_blocks, cfg.code_len)
        limit = ports.cycles + 1 if end_limit is None else min(end_limit, ports.cycles + 1)
        lock_cycle = None
        for _ in range(LOCK_ITERATIONS):
            units = self._chain(cfg, ports, start, limit, lock_cycle, settle_cycles, listen, detection,
                                sts_blocks, sts_codes)
            new_lock = units["accumulation"].lock_cycle if units.get("accumulation") else None
            # lock freezes only the gain and the DC estimate
            if new_lock == lock_cycle or not (cfg.agc_enable or cfg.dc_shift):
                break
            lock_cycle = new_lock
        units["start"] = start
        if sts_cfg is not None and sts_blocks:
            units["sts"] = sts.receive_sequence(cfg, sts_cfg, units, key, counter)
        if pay_cfg is not None:
            from . import dem

            units["payload"] = dem.receive_payload(cfg, pay_cfg, units)
        return self._sequence(cfg, ports, start, frame, abort_cycle, units)

    def _chain(self, cfg, ports, start, limit, lock_cycle, settle_cycles, listen, detection=None,
               sts_blocks: int = 0, sts_codes=None) -> dict:
        units: dict = {}
        rxin = self.rxin.run(cfg, ports, start, limit, lock_cycle, settle_cycles)
        units["rxin"] = rxin
        trk = self.trk.stream(rxin)
        units["trk"] = trk
        offset = self.acq_offset(cfg, start)
        correlation = self.acq.correlation(cfg, trk)
        acq = self.acq.stream(cfg, trk, offset, correlation)
        units["acq"] = acq

        if detection is None:
            detection = self._search(cfg, acq, listen)
        units["detection"] = detection
        if detection is None:
            return units

        if loops_on(cfg):
            trk, framing = self.trk.track(cfg, rxin, start, detection.cycle, detection.peak_time, offset,
                                          sts_blocks, sts_codes)
            units["trk"] = trk
            correlation = None
            units["seeded_cycle"] = framing.seeded_cycle
        else:
            framing = self.trk.frame(cfg, trk, rxin, start, detection.cycle, detection.peak_time)
            acq = self.acq.stream(cfg, trk, offset, correlation)
            prompts = self._prompt_cycles(cfg, acq)
            units["seeded_cycle"] = self.trk.seed(cfg, trk, prompts, start)
        units["framing"] = framing
        eps = units["acq"].eps
        acq = self.acq.stream(cfg, trk, offset, correlation)
        acq.eps = eps
        units["acq"] = acq

        accumulation = self.cir.accumulate(cfg, acq)
        units["accumulation"] = accumulation
        fpd = None
        if accumulation.done_cycle is not None:
            fpd = self.fpd.run(cfg, accumulation.bank_i, accumulation.bank_q, accumulation.done_cycle)
        units["fpd"] = fpd
        units["sfd"] = self.sfd.run(cfg, acq, framing.records, fpd, accumulation)
        marker = units["sfd"].marker_sym
        if sts_codes and marker is not None:
            lanes = sts.sequence_lanes(cfg, acq, trk, marker, list(sts_codes)[:sts_blocks])
            acq.sts = lanes.sts
            again = loops_on(cfg)
            if again:
                # the prompts of the blocks are despread with the block codes
                acq.y_i = np.where(lanes.sts, lanes.y_i, acq.y_i)
                acq.y_q = np.where(lanes.sts, lanes.y_q, acq.y_q)

            # a sequence cycle ends OWE and is skipped by RUN, so an accumulation that reaches the first one is
            # taken again
            rows = np.flatnonzero(lanes.sts.any(axis=1))
            done = accumulation.done_cycle
            if rows.size and (done is None or done - acq.offset - DONE_DELAY >= rows[0]):
                again = True
                accumulation = self.cir.accumulate(cfg, acq)
                units["accumulation"] = accumulation
                fpd = None
                if accumulation.done_cycle is not None:
                    fpd = self.fpd.run(cfg, accumulation.bank_i, accumulation.bank_q, accumulation.done_cycle)
                units["fpd"] = fpd
            if again:
                units["sfd"] = self.sfd.run(cfg, acq, framing.records, fpd, accumulation)
                if units["sfd"].marker_sym != marker:
                    raise AssertionError("the sequence lanes moved the marker that placed them")
        if loops_on(cfg):
            check_decisions(framing, units["sfd"], rxin.gap_cycle)
        return units

    def _search(self, cfg, acq, listen):
        """Statistic, Trigg-Leach pass and decision over growing prefixes of the stream."""
        stop = SEARCH_CHUNK
        while True:
            stop = min(stop, acq.cycles)
            arms = self.acq.statistic(cfg, acq, stop)
            returned = self.cir.trigg_leach(cfg, acq, stop)
            detection = self.acq.decide(cfg, returned, arms, acq.offset, listen)
            if detection is not None or stop >= acq.cycles:
                return detection
            stop *= 2

    @staticmethod
    def _prompt_cycles(cfg, acq) -> list[int]:
        starts = np.flatnonzero(acq.sym_start.reshape(-1))
        if not starts.size:
            return []
        prompt = ((acq.tap == cfg.peak_tap) & acq.use_lag & (acq.valid & acq.framed)[:, None]).reshape(-1)
        prompt[:starts[0]] = False
        lanes = np.flatnonzero(prompt)[:PROMPTS_FOR_SEED]
        return [acq.offset + int(lane) // LANES for lane in lanes]

    def _sequence(self, cfg, ports, start, frame, abort_cycle, units) -> ReceiveOutcome:
        """Errors, timeouts and the group commit of itc_ctl."""
        rxin = units["rxin"]
        detection = units.get("detection")
        sfd = units.get("sfd")
        detect_cycle = detection.cycle if detection else None
        match_cycle = sfd.match_cycle if sfd else None
        result_cycle = sfd.cycle if sfd else None

        candidates: list[tuple[int, str]] = []
        if result_cycle is not None:
            candidates.append((result_cycle, "CIR_SHORT" if sfd.cir_short else "RX_TS"))
        if cfg.pre_timeout:
            when = start + cfg.pre_timeout
            if detect_cycle is None or detect_cycle > when:
                candidates.append((when, "PRE_TIMEOUT"))
        if cfg.sfd_timeout and detect_cycle is not None:
            when = detect_cycle + cfg.sfd_timeout
            if match_cycle is None or match_cycle > when:
                candidates.append((when, "SFD_TIMEOUT"))
        if cfg.frame_timeout:
            when = start + cfg.frame_timeout
            if result_cycle is None or result_cycle > when:
                candidates.append((when, "FRAME_TIMEOUT"))
        if rxin.gap_cycle is not None:
            candidates.append((rxin.gap_cycle, "ADC_GAP"))
        if abort_cycle is not None:
            candidates.append((abort_cycle, "ABORTED"))
        jumps = self._timebase_jumps(ports, start)
        if jumps:
            candidates.append((jumps[0], "TB_JUMP"))

        if not candidates:
            return ReceiveOutcome(start, None, [], None, None, None, None, detect_cycle, match_cycle,
                                  rxin.gain_events, units)
        end = min(when for when, _ in candidates)
        events = {name for when, name in candidates if when == end}
        if sfd is not None and sfd.refused_cycle is not None and "CIR_SHORT" in events:
            # a refusal beats a timeout raised in its own cycle, so exactly one of them is set
            events.discard("SFD_TIMEOUT")
        events = sorted(events)
        events.append("OP_END")
        group = None
        cir_i = cir_q = None
        ready = result_cycle if "RX_TS" in events else None
        if ready is not None:
            group = self._group(cfg, ports, start, frame, end, units)
            accumulation = units["accumulation"]
            cir_i, cir_q = accumulation.bank_i, accumulation.bank_q
        if np.any(ports.tb_sync[start:end + 1]):
            events.append("TS_INVALID")
        return ReceiveOutcome(start, end, events, group, cir_i, cir_q, ready, detect_cycle, match_cycle,
                              [event for event in rxin.gain_events if event.cycle <= end], units)

    @staticmethod
    def _timebase_jumps(ports, start) -> list[int]:
        tb = ports.tb
        if tb.size < 2:
            return []
        steps = (tb[1:] - tb[:-1]) & TIME_MASK
        bad = np.flatnonzero((steps != TB_STEP) & ~ports.tb_sync[1:]) + 1
        return [int(cycle) for cycle in bad if cycle >= start]

    @staticmethod
    def _group(cfg, ports, start, frame, end, units) -> dict[int, int]:
        rxin = units["rxin"]
        fpd = units["fpd"]
        sfd = units["sfd"]
        accumulation = units["accumulation"]
        ts_invalid = bool(np.any(ports.tb_sync[start:end + 1]))
        group = {
            RX_INFO: (frame & 0xFFFF) | 1 << 16 | int(ts_invalid) << 17,
            RX_TS_LO: sfd.timestamp & 0xFFFFFFFF,
            RX_TS_HI: (sfd.timestamp >> 32) & 0xFF,
            FP_INDEX: (fpd.fp_offset & 0x7FF) | (fpd.fp_frac & 0x7F) << 16,
            FP_TAP: fpd.fp_tap | fpd.peak_tap << 16,
            PEAK_MAG: fpd.peak_mag,
            NOISE: fpd.noise,
            THRESHOLD: fpd.threshold,
            CLOCK_OFFSET: units["framing"].clock_offset(sfd.cycle) & 0xFFFFFFFF,
            NCO_PHASE: sfd.centre.phase,
            NCO_FREQ_RX: sfd.centre.freq,
            NCO_TIME_LO: sfd.centre.time & 0xFFFFFFFF,
            NCO_TIME_HI: (sfd.centre.time >> 32) & 0xFF,
            RX_DIAG: rxin.gain_at(end) | rxin.sat_count(end) << 16,
            RX_ACC_COUNT: accumulation.count_at(end),
        }
        for index in range(3):
            group[FP_VALUE + 8 * index] = fpd.fp_i[index] & 0xFFFFFFFF
            group[FP_VALUE + 8 * index + 4] = fpd.fp_q[index] & 0xFFFFFFFF
        return group


def check_decisions(framing, sfd, gap_cycle) -> None:
    """The loops' own decisions must be those of the start-of-frame model on the final stream."""
    limit = gap_cycle if gap_cycle is not None else None
    tracked = [(d.sym, d.value, d.cycle) for d in framing.decisions if limit is None or d.cycle < limit]
    final = [(d.sym, d.value, d.cycle) for d in sfd.decisions + sfd.after_match
             if limit is None or d.cycle < limit]
    count = min(len(tracked), len(final))
    if tracked[:count] != final[:count]:
        first = next(index for index in range(count) if tracked[index] != final[index])
        raise AssertionError(f"loop decision {tracked[first]} differs from the final stream's {final[first]}")


def port_stream_from_reception(reception, antenna: int, lead_cycles: int = 0) -> PortStream:
    """Port rows of one antenna of a channel generator output, with lead_cycles of idle ADC before it."""
    i_samples = np.concatenate([np.zeros((lead_cycles, LANES), dtype=np.int64), reception.i[antenna]])
    q_samples = np.concatenate([np.zeros((lead_cycles, LANES), dtype=np.int64), reception.q[antenna]])
    valid = np.concatenate([np.zeros(lead_cycles, dtype=bool), reception.valid])
    first_time = (reception.start_time - TB_STEP * lead_cycles) & TIME_MASK
    return PortStream.uniform(first_time, i_samples, q_samples, valid)


def search_batch(cfg: RxConfig, streams) -> list:
    """Acquisition on a batch of acq streams of equal length without framing, as the chain runs it.

    Returns one Detection or None per stream.
    """
    from .acq import running_statistic, statistic_scale, warmup_events
    from .cir import RETURN_DELAY, Returned, tl_pass

    energy = np.stack([stream.energy for stream in streams])
    valid = np.stack([stream.valid for stream in streams])
    hold = np.stack([stream.hold for stream in streams])
    framed = np.stack([stream.framed for stream in streams])
    eps, measured, _ = running_statistic(energy, valid, hold, framed, cfg.kappa,
                                         scale=statistic_scale(cfg.code_len))
    detections = []
    decider = ItcAcq()
    for index, stream in enumerate(streams):
        cycles = stream.cycles
        first = np.flatnonzero(stream.valid)
        if not first.size:
            detections.append(None)
            continue
        origin = LANES * int(first[0])
        engaged = np.repeat((stream.valid & ~stream.framed)[:, None], LANES, axis=1) & (stream.tap < cfg.period)
        updated = engaged & ~stream.hold[:, None] & stream.use_lag
        ef = np.zeros(LANES * cycles, dtype=np.int64)
        ea = np.zeros(LANES * cycles, dtype=np.int64)
        flat_ef, flat_ea, _ = tl_pass(eps[index].reshape(1, -1)[:, origin:], engaged.reshape(1, -1)[:, origin:],
                                      updated.reshape(1, -1)[:, origin:], cfg.period, cfg.rho_shift)
        ef[origin:] = flat_ef[0]
        ea[origin:] = flat_ea[0]
        arms = warmup_events(measured[index], stream.valid & stream.hold, stream.tag, cfg.warmup, cfg.period)
        returned = Returned(stream.offset + RETURN_DELAY, stream.valid, stream.tag, stream.tap,
                            ef.reshape(cycles, LANES), ea.reshape(cycles, LANES))
        detections.append(decider.decide(cfg, returned, arms, stream.offset))
    return detections


def search_receptions(cfg: RxConfig, port_streams, start: int, settle_cycles: int = 8) -> list:
    """Detections of ReceiveChain.run for port streams of equal length, searched as one batch.

    The gain loop must be off, because a gain step would make the search depend on the lock.
    """
    if cfg.agc_enable:
        raise ValueError("the batched search needs the gain loop off")
    streams = []
    offset = ReceiveChain.acq_offset(cfg, start)
    for ports in port_streams:
        chain = ReceiveChain()
        rxin = chain.rxin.run(cfg, ports, start, ports.cycles + 1, None, settle_cycles)
        trk = chain.trk.stream(rxin)
        streams.append(chain.acq.stream(cfg, trk, offset, chain.acq.correlation(cfg, trk)))
    return search_batch(cfg, streams)
