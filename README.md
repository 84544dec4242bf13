# Itchen-UWB

Itchen-UWB is an impulse-radio ultra-wideband ranging baseband for one transmit and receive chain, written in SystemVerilog for a single 333.33 MHz clock. It takes 1 GS/s complex input as three samples per cycle, builds a channel impulse response of up to 1,024 taps, issues 40-bit timestamps in 1/64 ns, offers a 1-bit energy-detection listen mode and transmits frames at an exact time. Four instances share one timebase in the target SoC.

```
             +------------------------------- itc_top --------------------------------+
 adc ------->| rxin --> trk --> acq --+--> cir (bank 0, bank 1) <--> fpd --+            |
             |          ^  ^          +--> trk (detect, framing)           |            |
             |          |  +----------+--> sfd <---------------------------+            |
 led_de ---->| led --> strobes, found phase --> acq                                    |--> led_* strobes
 tb_time --->| ctl: APB4 registers, shadowed config, sequencing, result groups, irq    |<-> APB4, irq
             | tx --> pulse slots, fine delay                                          |--> tx_pulse_*
             +------------------------------------------------------------------------+
```

## Features

- Receive: ADC ingest with gap detection, DC tracking, saturation count, gain loop with a settle handshake, carrier NCO loaded from the timebase, 127-tap ternary correlator at three lags per cycle, Trigg-Leach acquisition with dwell verification, coherent accumulation of an exact symbol count into two 1,024-tap CIR banks, first-path search with a searchback that wraps through tap 0, start-of-frame match and the RX timestamp.
- Transmit: exact-time start of the first pulse to 1/64 ns with a late check that never sends late, immediate start, preamble and start-of-frame chips, fine delay and the TX timestamp, and a turnaround receive at an exact delay.
- Listen: serpentine sweep of the differential energy detector with strobes on a 1 ns grid, ADE counts, maximum and searchback, and a hand-off of the found phase to acquisition.
- Control: APB4 register port with windows for both CIR banks, the ADE counts, the code and the key, shadowed configuration, starts immediately, at a time or on tb_sync, abort, timeouts, grouped results with frame numbers, and a timebase continuity check.

The register map and the port behaviour are in doc/interface.rst, and the units are specified in the other files of doc/.

## Layout

| Folder | Contents |
|---|---|
| rtl/ | the block's SystemVerilog; rtl/itc_top.f is the shipped build and rtl/itc_chk.f adds the bound assertion checkers of rtl/chk/ |
| dv/ | bit-exact reference model and channel generator (dv/model), cocotb testbench with four instances on one timebase (dv/tb, dv/itc_env), top-level tests (dv/tests), unit testbenches of the correlator and the CIR engine (dv/unit), mutant table (dv/mutants) |
| doc/ | specification in reStructuredText, starting from doc/interface.rst and doc/architecture.rst |
| syn/ | Yosys elaboration script and the OpenROAD flow configuration for ASAP7 |
| sw/ | C register header |

## Running

The test command is `make lint test elab mutants`, which `.ci/run` runs after installing the Python packages it needs. Verilator, slang, Yosys and the OpenROAD flow are expected on the machine.

| Target | What it runs |
|---|---|
| make lint | Verilator -Wall and slang on every build list, waivers in dv/lint/waivers.vlt |
| make test | pytest over cocotb 2.1 on Verilator with assertions on: unit testbenches, top-level tests, model-only target tests |
| make elab | Yosys with read_slang, failing on a latch, a combinational loop, an undriven or a multiply driven net |
| make mutants | every row of dv/mutants/mutants.tsv on a copy of rtl/ against its catching test |
| make model | the model-only statistical tests |
| make synth | the whole block through the OpenROAD flow's synthesis and floorplan |
| make pnr UNIT=itc_tx | one unit through the OpenROAD flow to a routed layout; without UNIT the whole block |

## Measured results

Each figure names the target that measured it. Layout figures come from runs of the stock OpenROAD flow on ASAP7 and are not part of CI.

| Item | Requirement | Measured | Target |
|---|---|---|---|
| Listen decision time, PG 10, Ts 100 ns, tstep 5 ns, Tw 30 ns | 40 µs after the sweep start plus at most 64 cycles | 39,969 ns | make test (test_listen.py, target_one_decision_time) |
| Listen statistics, Tw 80 ns, Ts 200 ns, tstep 5 ns, 2,000 sweeps at PG 8 and 12, x from 0.5 to 2.5 | chi-square at 1% against eq. 11, max-detection rate within 0.03 of eq. 15 | all 10 settings pass, p from 0.036 to 0.95, worst rate difference −0.014 | make test (test_listen_stats.py, model) |
| Acquisition at the SNR of Pd 0.8, Pfa 1e-6 (ζ = 15.0 dB), 127-chip code | 99% of 500 within 8 symbols, at most 10 false alarms in 1e7 noise lags | 500 of 500 within 8 symbols (4 to 8 used), 0 false alarms in 1.02e7 lags | make test (test_rx_acq_target.py, model) |
| Timestamp latency | at most 600 cycles after the end of the start-of-frame pattern | 21 cycles | make test (test_rx.py, timestamp_latency) |
| Noiseless single path, four antennas, timestamp minus antenna delay | within 3 units (47 ps) | −24 to +5 units, within the half nanosecond that integer first paths allow | make test (test_rx.py, single_path) |
| Delayed transmit, all 192 slot and fine-delay values and across the wrap | first pulse on T to the unit, never late | on T in every case | make test (test_tx.py) |
| Loop-back from one transmitter into four receivers | RX − TX equals the channel and antenna delays | within 19 units | make test (test_tx.py, loop_back_into_receivers) |
| Model agreement | bit-exact on 24 packets, 20 sweeps and a 1,024-symbol packet with a 127-chip code | 13 receive cases that commit a frame, on four instances each (52 packets): the result group in all of them and the whole CIR in 44; 20 sweeps; the 1,024-symbol packet | make test (test_rx.py, test_listen.py) |
| Whole block after synthesis, before placement | 3.0 ns at the slow corner | +113 ps worst setup slack, 251,392 cells | make synth |
| itc_tx layout | routed, no DRC, no setup or hold violation at both corners | routed, 0 DRC, +1,139 ps setup slack, 0 hold violations, 4,574 cells | make pnr UNIT=itc_tx |
| itc_led layout | as above | routed, 0 DRC, +1,198 ps setup slack, 0 hold violations, 8,458 cells | make pnr UNIT=itc_led |

## Known issues

Features not built yet, targets not met or not measured, and tests that fail. Each line gives the reason.

1. The sequence check (itc_sts) is not built. STS_CFG, the KEY window's consumer, STS_INFO, STS_FP, STS_PEAK and the STATUS bits RX_STS and STS_FAIL have no effect or read zero, CIR bank 1 is used only for the Trigg-Leach state, and the review rows R8, S3, S4, F3 to F5 and F9 to F11 wait for it.
2. The payload (itc_dem, the encoder in itc_tx) is not built. PAY_CFG0, PAY_CFG1, TX_BUF and RX_BUF are stored or read zero but not sent or received, RX_PAYLOAD and CRC_FAIL never set, and the payload layout check of review R9 is not made.
3. The tracking loops (delay-lock loop, carrier loop, Farrow filter) are not built. µ is 0, CLOCK_OFFSET reads 0 and the NCO runs at NCO_FREQ, so a clock offset is not followed. NCO_PHASE reports the phase at the ranging marker, not yet the phase at the centre of the accumulation with its time that the plan asks for (review F7). The review rows R3, R6, S1, S2, F1, F2 and F6 to F8 wait for them.
4. The 8x upsampling FIR and the peak interpolation are not built, so the first-path fraction is 0 and the timestamp is whole nanoseconds. The 3-unit invariant is not met, and the noiseless timestamps lie within half a nanosecond (−24 to +5 units in test_rx.py single_path).
5. The ranging target (RMS 60 ps and mean 20 ps over 1,000 packets at up to 40 ppm, and the 95% first-path rate with a stronger later path) is not measured, because it needs items 3 and 4.
6. The whole block has 251,392 cells after synthesis (make synth), against about 100,000 in the plan. The correlator's delay line and adder trees are the largest part. Layout was run unit by unit for itc_tx and itc_led only, and the other units and the whole block have not been laid out.
7. Coverage and formal proofs are not in CI, because that stage starts once every unit runs at the top level (items 1 and 2).
8. Review A1: with the scan symbol of the acquisition, a receiver opened exactly at the first preamble symbol at the target SNR acquires later than 8 symbols in about 2% of preambles at L = 127 and about 36% at L = 8 (worked by the review, not measured here). The target is met with the receiver listening before the preamble.
9. Review A2: silent input is refused by the e_f > 0 term of the Trigg-Leach test, but no top-level test opens the receiver long before a noiseless packet.
10. Review A4 and A5: the listen window and a gain step inside the acquisition scan are tested in the unit testbench only.
11. test_rx.py first_path_timing (xfail): its stimulus cannot make the first-path result arrive after the start-of-frame match, since the first-path search became faster than the case assumed, so the commit's wait for the first path has no top-level check.
12. A tap-p lane ahead of the first symbol start is now ignored by itc_sfd. The case that found it (L = 31, p = 40, delay 414.1 units) runs on the model only (test_prompt_ahead_of_first_symbol), and no top-level case places tap p there.
13. The saturated statistic ε ties the peak and its neighbours at L = 127 without noise, so acquisition hands off the lag one sample early. fpd corrects this through the offset d.
14. A listen sweep with odd PG ends its last int_minus after T0 + 2·PG·N·Ts, so the decision time bound holds only for even PG. A timed listen start less than eight cycles ahead starts at once and has no late status.
15. After an aborted sweep the ADE window reads PSLVERR until the next complete sweep, because the ADE memory has one copy.
16. The testbench's DE player changes led_de one cycle after int_minus ends, so the listen tests use a DE sample delay of 5 ns or more.
17. A timebase step in the last 16 cycles before chip 0 of a transmit, or during the frame, moves the pulses with it. Such a step comes with tb_sync, which marks the operation TS_INVALID.
18. cir keeps both banks owned until the receive ends, because it has no first-path-done input. A receive ends at its timestamp today, so the CIR windows read normally afterwards.
19. Mutant rows 4 (itc_ctl_regs, an IRQ_EN case item) and 8 (itc_cir, running_next) survive and are waived as equivalent, with their reasons in dv/mutants/waivers.tsv. The rows of itc_sts and itc_dem are not drawn yet, so the table has 26 of its 30 rows.
