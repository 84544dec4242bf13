from __future__ import annotations

import numpy as np
import pytest

from model import channel, sts, tx
from model.receive import ReceiveChain
from test_rx import BOOT_TIME, CODE_8, SETTLE_CYCLES, rx_config
from test_sts import PATTERN, model_air, receive_frame_of

SEQUENCE_LIMIT = 1 << 15
SYM_MASK = (1 << 16) - 1
TAIL_CYCLES = 5000
ADC_GAIN = 8.0
UPDATE_SYMBOLS = 4

# (symbol ns, bytes, gap ns, SNR dB or None, clock offset ppm, decisions other than 0 past the limit required)
LAYOUTS = {
    # the odd gap puts every burst at least a sample off the prompt lag, and only the last five payload
    # symbols lie past the limit, so no payload decision there is other than 0
    "reviewed": (1000, 127, 1_048_575, 12.0, 20.0, False),
    # a gap and symbol of whole symbol periods put every burst on the prompt lag. The rate estimate at L = 8
    # is coarse, and with noise the held rate moves the lattice by several samples over two milliseconds, so
    # this layout has no noise and no clock offset.
    "on_prompt_lag": (3968, 60, 1_048_512, None, 0.0, True),
}


@pytest.mark.parametrize("layout", list(LAYOUTS))
def test_loops_hold_past_two_to_the_fifteen(layout):
    symbol_ns, count, gap_ns, snr_db, ppm, weighted_needed = LAYOUTS[layout]
    cfg = rx_config(code=CODE_8, peak_tap=20, preamble=64, pattern=PATTERN, match_min=len(PATTERN), sb_window=8,
                    chan_window=8, dll_prop_shift=2, dll_rate_shift=0, carrier_shift=4)
    rng = np.random.default_rng(4)

    # bursts of eight pulses that repeat the code, so that a burst on the prompt lag is decided like a symbol
    pay = tx.PayConfig(sym_ns=symbol_ns, burst=8, bytes=count, burst_code=0x10, gap_ns=gap_ns)
    data = bytes(rng.integers(0, 256, count, dtype=np.uint8).tolist())
    config = tx.TxConfig(code=CODE_8, preamble_symbols=cfg.preamble, pattern=PATTERN, sts=sts.StsConfig(0),
                         pay=pay, payload=data)

    # a fixed ADC scale, because the scale of the generator follows the power over the whole frame, which the
    # gap of a millisecond would make clip the preamble
    link = channel.Channel(delay=1000.0, antenna_delays=(0.0,), antenna_phases=(0.0,), snr_db=snr_db, snr_mode="peak",
                           adc_gain=ADC_GAIN, seed=4, clock_offset_ppm=ppm)
    frame = receive_frame_of(cfg, model_air(config, 0), link, BOOT_TIME, tail_cycles=TAIL_CYCLES)
    outcome = ReceiveChain().run(cfg, frame.ports[0], frame.start, settle_cycles=SETTLE_CYCLES, pay_cfg=pay)
    assert outcome.committed, outcome.events

    sfd = outcome.units["sfd"]
    framing = outcome.units["framing"]
    marker = sfd.marker_sym
    late = [decision for decision in sfd.after_match if (decision.sym - marker) & SYM_MASK >= SEQUENCE_LIMIT]
    weighted = sum(1 for decision in late if decision.value)
    print(f"\n{layout}: marker symbol {marker}, {len(framing.updates)} loop updates, the last for symbol "
          f"{framing.updates[-1].sym}; {len(late)} decisions past marker + 2^15, {weighted} of them not 0")

    # the 16-bit distance alone would let these decisions update the loops again
    assert late, "the frame does not reach marker + 2^15"
    assert weighted or not weighted_needed, "no decision other than 0 past marker + 2^15"
    assert all(update.sym < marker for update in framing.updates), \
        [update.sym for update in framing.updates if update.sym >= marker]

    held_from = framing.updates[-1].cycle - frame.start + 1
    words = outcome.units["rxin"].nco_words[held_from:]
    assert np.all(words == words[0]), "the NCO word changes after the last loop update"

    # the last updates reach the records of the first symbols after the marker
    rates = {record.rate for record in framing.records if record.sym >= marker + UPDATE_SYMBOLS}
    assert rates == {framing.updates[-1].rate}, f"rates {sorted(rates)[:4]} after the marker, last update " \
                                                f"{framing.updates[-1].rate}"
