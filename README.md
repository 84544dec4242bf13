# Itchen-UWB

Itchen-UWB is an impulse-radio ultra-wideband ranging baseband for one transmit and receive chain, written in SystemVerilog for a single 333.33 MHz clock. It takes 1 GS/s complex input as three samples per cycle, builds a channel impulse response of up to 1,024 taps, issues 40-bit timestamps in 1/64 ns, offers a 1-bit energy-detection listen mode and transmits frames at an exact time. Four instances share one timebase in the target SoC.

```
             +------------------------------------- itc_top -------------------------------------+
 adc ------->| rxin --> trk (Farrow) --> acq --+--> cir (bank 0, bank 1) <--> fpd --+--> sts        |
             |  ^ NCO    ^  ^ loops           +--> trk (framing, DLL, carrier)      |               |
             |  +--------+  +-----------------+--> sfd (decisions, timestamp) <-----+               |
             |              trk (Farrow) ----------------------> dem <-- fpd (channel window)        |
 led_de ---->| led --> strobes, found phase --> acq                                                 |--> led_* strobes
 tb_time --->| ctl: APB4 registers, key window, shadowed config, sequencing, result groups, irq      |<-> APB4, irq
             | sts (AES-128) --> acq (block codes), tx (block chips)                                 |
             | tx --> preamble, pattern, sequence, coded payload, fine delay                        |--> tx_pulse_*
             +-------------------------------------------------------------------------------------+
```

## Features

- Receive: ADC ingest with gap detection, DC tracking, saturation count, gain loop with a settle handshake, carrier NCO loaded from the timebase and steered by the carrier loop, Farrow fractional-delay filter with a delay-lock loop and slips at the prompt window, clock-offset estimate, 127-tap ternary correlator at three lags per cycle on a gated clock, Trigg-Leach acquisition with a confirmed scan and dwell verification, coherent accumulation of an exact symbol count into two 1,024-tap CIR banks, first-path search with a searchback that wraps through tap 0, 8x upsampling and peak interpolation to 1/64 ns, start-of-frame match, and the RX timestamp and NCO phase referred to the centre of the accumulation.
- Sequence check: AES-128 counter mode from the key window with explicit transmit and receive starting counters and a high-water mark, block codes switched into the correlator at lag p − N/2, the sequence CIR in bank 1, and the consistency flag from the two first paths, for codes of 16 chips or more.
- Payload: CRC-32, rate-1/2 convolutional code (133, 171) and burst-position BPSK in the transmitter; channel combining, decision-directed carrier phase, soft values, 64-state soft Viterbi decoding and the CRC check in the receiver.
- Transmit: exact-time start of the first pulse to 1/64 ns with a late check that never sends late, immediate start, preamble, start-of-frame, sequence and payload chips, fine delay and the TX timestamp, and a turnaround receive at an exact delay.
- Listen: serpentine sweep of the differential energy detector with strobes on a 1 ns grid that takes exactly 2·PG·N·Ts at every PG, ADE counts, maximum and searchback, a late check for a timed start, and a hand-off of the found phase to acquisition.
- Control: APB4 register port with windows for both CIR banks, the ADE counts, the code, the key and the payload buffers, shadowed configuration, starts immediately, at a time or on tb_sync, abort, timeouts, result groups for the timestamp, the sequence and the payload with frame numbers, and a timebase continuity check.

The register map and the port behaviour are in doc/interface.rst, and the units are specified in the other files of doc/.

## Layout

| Folder | Contents |
|---|---|
| rtl/ | the block's SystemVerilog; rtl/itc_top.f is the shipped build and rtl/itc_chk.f adds the bound assertion checkers of rtl/chk/ |
| dv/ | bit-exact reference model and channel generator (dv/model), cocotb testbench with four instances on one timebase (dv/tb, dv/itc_env), top-level tests (dv/tests), unit testbenches of the correlator, the CIR engine, the tracking arithmetic, the first-path search, the sequence generator and transmitter, and the payload receiver with its Viterbi decoder (dv/unit), mutant table (dv/mutants), generators of the constant tables in rtl/ (dv/gen) |
| doc/ | specification in reStructuredText, starting from doc/interface.rst and doc/architecture.rst |
| syn/ | Yosys elaboration script and the OpenROAD flow configuration for ASAP7 |
| sw/ | C register header |

## Running

The test command is `make lint test elab mutants`, which `.ci/run` runs after installing the Python packages it needs. Verilator, slang, Yosys and the OpenROAD flow are expected on the machine.

| Target | What it runs |
|---|---|
| make lint | Verilator -Wall and slang on every build list, waivers in dv/lint/waivers.vlt |
| make test | pytest over cocotb 2.1 on Verilator with assertions on, one process per test file and as many at once as the machine has cores: unit testbenches, top-level tests, model-only target tests |
| make elab | Yosys with read_slang, failing on a latch, a combinational loop, an undriven or a multiply driven net |
| make mutants | every row of dv/mutants/mutants.tsv on a copy of rtl/ against its catching test |
| make model | the model-only statistical tests |
| make synth | the whole block through the OpenROAD flow's synthesis and floorplan; UNIT=itc_acq and so on for one unit |
| make pnr UNIT=itc_tx | one unit through the OpenROAD flow to a routed layout; without UNIT the whole block |

## Measured results

Each figure names the target that measured it. Synthesis and layout figures come from runs of the stock OpenROAD flow on ASAP7 and are not part of CI.

| Item | Requirement | Measured | Target |
|---|---|---|---|
| Listen decision time, PG 10, Ts 100 ns, tstep 5 ns, Tw 30 ns | 40 µs after the sweep start plus at most 64 cycles | 39,969 ns | make test (test_listen.py, target_one_decision_time) |
| Listen sweep length at PG 1, 2, 7 and 63 | every pair exactly once, every edge inside 2·PG·N·Ts | met at every PG | make test (test_listen.py, odd_and_full_gain_sweeps) |
| Listen statistics, Tw 80 ns, Ts 200 ns, tstep 5 ns, 2,000 sweeps at PG 8 and 12, x from 0.5 to 2.5 | chi-square at 1% against eq. 11, max-detection rate within 0.03 of eq. 15 | all 10 settings pass | make test (test_listen_stats.py, model) |
| Acquisition at the SNR of Pd 0.8, Pfa 1e-6, receiver listening before the preamble | 99% of 500 within 8 symbols, at most 10 false alarms in 1e7 noise lags | L = 127: 500 of 500; L = 8: 500 of 500; 0 false alarms in 1.02e7 lags at L = 127 and in 1.00e7 at L = 8 | make test (test_acq_opening.py, model) |
| The same, receiver opened exactly at the first preamble symbol | as above | L = 127: 458 of 500 (91.6%), missed; L = 8: 0 of 500, needs 9 to 11 symbols, missed | make test (test_acq_opening.py, model, xfail) |
| Noiseless L = 127 acquisition hand-off | the peak lag handed off exactly | exact in all four instances | make test (test_acq_handoff.py) |
| 3-unit invariant, 64 fractional delays, three lanes, across a wrap | within 3 units (47 ps) | model: −3.00 to +2.00 units over 192 positions; RTL: the positions spread over four instances and three runs bit-exact with the model and within 3 units | make test (test_rx_track.py) |
| Ranging, 1,000 model packets at 30 dB accumulated peak-to-noise, 64-symbol preamble, up to ±40 ppm | RMS at most 60 ps, mean within 20 ps | 868 of 1,000 packets give a timestamp; on those RMS 38.1 ps, mean −13.3 ps, worst −140.3 ps. Missed, because 132 packets give none | make test (test_ranging_target.py, model, xfail) |
| Ranging with a later path up to 10 dB stronger, 4 ns behind | first path chosen in at least 95% of packets | 860 of 1,000 (86.0%); RMS 180.5 ps, mean +27.5 ps, worst +674.5 ps. Missed | make test (test_ranging_target.py, model, xfail) |
| Delayed transmit, all 192 slot and fine-delay values and across the wrap | first pulse on T to the unit, never late | on T in every case | make test (test_tx.py) |
| Sequence loop-back into four receivers, K = 1 and 4 with a 127-chip code, K = 64 with a 16-chip code | flag set, CIR bank 1 bit-exact | met in every instance | make test (test_sts.py) |
| Payload loop-back, 0, 1 and 127 bytes, bursts of 1 and 16 pulses, a noisy channel and a CRC failure | bytes and groups bit-exact with the model | met | make test (test_payload.py) |
| Model agreement | bit-exact on 24 packets, 20 sweeps and a 1,024-symbol packet with a 127-chip code | 24 of 24 packets (20 with a sequence, all with a payload) bit-exact in STATUS, the timestamp group and CIR0, the sequence group and CIR1, and the payload group and RX_BUF; the 1,024-symbol packet with a 127-chip code on 4 of 4 instances; the 20 sweeps of test_listen.py twenty_sweeps_bit_exact | make test (test_agreement.py, test_listen.py) |
| Whole block after synthesis, before placement | 3.0 ns at the slow corner | not measured in this state: the run after the changes did not finish (ABC mapping of the flattened block ran past an hour); the last finished run, before the loops, the sequence and the payload, gave +113 ps and 251,392 cells | make synth |
| itc_tx layout | routed, no DRC, no setup or hold violation at both corners | routed, 0 DRC, +656 ps setup slack, 0 hold violations, 6,838 cells | make pnr UNIT=itc_tx |
| CI time of `.ci/run` on eight cores | lint, test and elab aim at ten minutes | lint, test and elab 16 minutes, with other runs sharing the machine; the mutants of that run had not finished when this was written | .ci/run |

Cells and worst setup slack of each unit after synthesis at the slow corner, before placement, each from `make synth UNIT=<unit>` (itc_rxin was not synthesized alone):

| Unit | Cells | Worst slack |
|---|---|---|
| itc_acq | 96,312 (132,532 before the correlator's clock gate) | +195 ps |
| itc_trk | 79,819 | +248 ps |
| itc_fpd | 64,206 | +498 ps |
| itc_dem | 58,075 | +975 ps |
| itc_sfd | 56,382 | +269 ps |
| itc_cir | 39,694 | +1,002 ps |
| itc_ctl | 38,419 | +734 ps |
| itc_sts | 19,508 | worst path 2.01 ns |
| itc_led | 8,611 | +1,084 ps |
| itc_tx | 6,838 | +656 ps (after layout) |

## Known issues

Features not built yet, targets not met, and tests that fail. Each line gives the reason.

1. With the loops on, the top level follows the model bit for bit at 0 ppm (the invariant positions, the marker reference, the phase differences of the four instances and the centre phase pass), but five cases of test_rx_track.py are xfail: at ±40 ppm (and in the pattern-weighting and long-packet cases, which run at 40 ppm) the model's start-of-frame reference, built before the carrier seed, stops matching the prompts, and after a gain step inside the accumulation the RTL and the model part.
2. After an early slip, taps p to N − 2 of that one symbol are labelled one lag low (review B1), which biases the timestamp early at a positive clock offset (2.5 to 5.5 units at +200 ppm and L = 31). The correlator needs a lane flag that advances the tap count by two.
3. The ranging target is not met on the model (figures above). At 35 ppm and more the start-of-frame reference is built before the carrier seed and stops matching the prompts, so about 13% of packets give no timestamp.
4. The CLOCK_OFFSET accuracy of 2 ppm in doc/trk.rst comes from a floating-point symbol-level simulation, not from the bit-exact model.
5. The sequence check is refused below L = 16 (review F4), because the path from the last pattern prompt to the coefficient select cannot meet ⌊N/6⌋ cycles at L = 8. The loop-back at 8 chips therefore runs at 16.
6. test_payload.py payload_after_k64_at_40ppm is xfail: with the loops on, the model does not yet feed the loops the block-code lags during the sequence, so CIR1 differs.
7. Acquisition with the receiver opened exactly at the first preamble symbol misses the 99% target at both code lengths (review G1, figures above).
8. PAY_CFG1 holds a gap of at most 65,535 ns, so a receive with a payload after K = 64 blocks of L ≥ 126 is refused although both fields are legal (review G4).
9. The payload phase loop cannot recover a carrier phase error of more than a quarter turn at the first payload symbol and relies on the carrier loop through the sequence. The soft values are not visible at the ports, so the top-level payload tests compare bytes and groups, and the payload result cycle is only bounded there.
10. dv/unit/cir/test_sfd.py: nine of its twelve cases are xfail, because the testbench still drives the interface of the framing-only receiver. itc_sfd is exercised at the top level and its averaging by dv/unit/fpd/test_sfd_avg.py.
11. The units add up to far more cells than the plan's 100,000 for the whole block (table above), and the whole-block synthesis after the changes did not finish. Layout was run for itc_tx only in this state of the design, and the timing after clock-tree synthesis of the gated correlator (review G2) has not been run.
12. Coverage and formal proofs are not in CI, although every unit now runs at the top level.
13. The mutant table has 28 of its 30 rows. The two replacement rows of itc_trk are drawn once its top-level loop tests pass, because no passing test exercises the loops yet. Rows 4 and 8 are waived as equivalent, with their reasons in dv/mutants/waivers.tsv.
14. The CI time is over the ten-minute aim (figure above). test_agreement.py, test_rx.py, test_payload.py and test_listen.py take 9 to 14 minutes each on a loaded machine.
15. Review A2: silent input is refused by the e_f > 0 term of the Trigg-Leach test, but no top-level test opens the receiver long before a noiseless packet.
16. Review A4 and A5: the listen window and a gain step inside the acquisition scan are tested in the unit testbench only.
17. A tap-p lane ahead of the first symbol start is ignored by itc_sfd. The case that found it runs on the model only, and with the tracking latency its stimulus no longer reaches that condition (test_rx.py test_prompt_ahead_of_first_symbol, xfail).
18. After an aborted sweep the ADE window reads PSLVERR until the next complete sweep, because the ADE memory has one copy.
19. The testbench's DE player changes led_de one cycle after int_minus ends, so the listen tests use a DE sample delay of 5 ns or more.
20. A timebase step in the last 16 cycles before chip 0 of a transmit, or during the frame, moves the pulses with it. Such a step comes with tb_sync, which marks the operation TS_INVALID.
21. A receive whose expected sequence or payload group never comes ends only by the frame timeout or an abort.
22. The quarter-wave sine and cosine functions of itc_rxin_nco are repeated in itc_dem_soft. They belong in one hand-written package beside the generated table.
