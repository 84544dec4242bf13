# Itchen-UWB

Version 0.9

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

- Receive: ADC ingest with gap detection, DC tracking, saturation count, gain loop with a settle handshake, carrier NCO loaded from the timebase and steered by the carrier loop, Farrow fractional-delay filter with a delay-lock loop whose slips are taken at the sample ahead of the prompt with a skip lane that keeps every tap label exact, clock-offset estimate, 127-tap ternary correlator at three lags per cycle on a gated clock, Trigg-Leach acquisition with a confirmed scan and dwell verification, coherent accumulation of an exact symbol count into two 1,024-tap CIR banks, first-path search with a searchback that wraps through tap 0 and an offset counted from the peak, 8x upsampling by a filter matched to the pulse and peak interpolation to 1/64 ns, start-of-frame match that commits only after a run of preamble decisions since the seed and refuses a restart inside the pattern or after the frame, and the RX timestamp and NCO phase referred to the centre of the accumulation.
- Sequence check: AES-128 counter mode from the key window with explicit transmit and receive starting counters and a high-water mark, block codes switched into the correlator at lag p − N/2, the sequence CIR in bank 1, and the consistency flag from the two first paths with a sequence threshold of its own beyond the six taps ahead of the sequence peak, for codes of 16 chips or more and at least 28 block chips.
- Payload: CRC-32, rate-1/2 convolutional code (133, 171) and burst-position BPSK in the transmitter, and channel combining, decision-directed carrier phase, soft values, 64-state soft Viterbi decoding and the CRC check in the receiver.
- Transmit: start of the first pulse at an exact time to 1/64 ns with a late check that never sends late, immediate start, preamble, start-of-frame, sequence and payload chips, fine delay, the TX timestamp, and a turnaround receive at an exact delay.
- Listen: serpentine sweep of the differential energy detector with strobes on a 1 ns grid, taking exactly 2·PG·N·Ts at every PG, ADE counts, maximum and searchback, a late check for a timed start, and a hand-off of the found phase to acquisition that a timebase step drops.
- Control: APB4 register port with windows for both CIR banks, the ADE counts, the code, the key and the payload buffers, shadowed configuration, configuration checks that refuse a start-of-frame pattern close to the preamble or to silence, a late lock, an accumulation of fewer than 8 chips, a peak fraction below 0x30 or within 8/256 of a code sidelobe, a code equal to a cyclic shift of itself or of its negation, a payload whose bursts lie closer than three code symbols and four burst reaches or begin less than two code symbols after the sequence, and delay-lock loop shifts at which the loop is unstable or underdamped, starts immediately, at a time or on tb_sync, abort, timeouts, result groups for the timestamp, the sequence and the payload with frame numbers, and a timebase continuity check.

The register map and the port behaviour are given in the [Interface](doc/interface.rst) specification, and each unit has a specification of its own in doc/. Synthesis, layout and gate-level simulation are described in [Synthesis, layout and gate-level sign-off](doc/signoff.rst).

## Folders

| Folder | Contents |
|---|---|
| rtl/ | SystemVerilog of the block. rtl/itc_top.f is the shipped build, and rtl/itc_chk.f adds the bound checkers of rtl/chk/ |
| dv/ | bit-exact reference model and channel generator (dv/model), cocotb testbench of four instances on one timebase (dv/tb, dv/itc_env), top-level tests (dv/tests), unit testbenches (dv/unit), gate-level harness and RAM models (dv/gate), mutant table (dv/mutants), generators of the constant tables (dv/gen) |
| doc/ | specification in reStructuredText |
| syn/ | Yosys elaboration script, formal jobs, and the OpenROAD flow configuration and constraints for ASAP7 |
| sw/ | C register header |

## Running

The test command is `make lint`, `make test COVERAGE=1`, `make elab`, `make coverage`, `make formal` and `make mutants`, which `.ci/run` runs in that order after installing any missing tool it can from apt and the Python packages from pip. slang with the read_slang frontend of Yosys, SymbiYosys, Yices and Bitwuzla must already be on the machine, and the OpenROAD flow (FLOW_HOME) is needed only for the synthesis and layout targets.

make test runs as many pytest processes at once as the machine has cores. Every case of the long files (SLOW_TESTS in the Makefile) runs in a process of its own and starts first, and the cases of the other files run in groups of up to six per process. A case missing from the results of its group is run again on its own, and a test file that collects no case fails. Each Verilator model is built once per run, through ccache when it is installed, so a mutant copy recompiles only the files that its row changes.

| Target | What it runs |
|---|---|
| make lint | Verilator -Wall and slang on every build list, with the waivers of dv/lint/waivers.vlt |
| make test | unit testbenches, top-level tests and model-only target tests in cocotb 2.1 on Verilator, with assertions on |
| make elab | Yosys with read_slang, failing on a latch, a combinational loop, or an undriven or multiply driven net |
| make coverage | line, branch and cover-point coverage from the last `make test COVERAGE=1`, failing below 90%, on a missed cover point or on missing data (exclusions in dv/coverage/exclusions.tsv) |
| make formal | the SymbiYosys jobs of syn/formal/ in parallel, failing on a failed or undecided proof |
| make mutants | each row of dv/mutants/mutants.tsv on a copy of rtl/, against its catching case, which must have passed in the last `make test` of the same BUILD |
| make model | the model-only statistical tests |
| make long-receive | one receive through itc_top past marker + 2^15 symbols at L = 8, in its own testbench build with an ADC player of 2^20 cycles |
| make turnover-packet | L = 127 packet 84 of make sfd-long-preamble through itc_top on four instances, a 1,024-symbol preamble whose start-of-frame reference turns over after the carrier seed, against the model |
| make abort-soak | random abort-and-restart sequences of test_abort_restart.py, ABORT_OPERATIONS operations (default 200) from ABORT_SEED (default 1700) |
| make sfd-noise | the start-of-frame noise run on the model, SFD_NOISE_RECEIVES receives (default 10,000) at each of two SNRs, of which make test runs 6 |
| make sfd-long-preamble | 200 model packets at each of L = 8 and 127 with a 1,024-symbol preamble at the acquisition-target SNR, with the decisions of every lost packet |
| make sts-tolerance | the sequence tolerance measurement at its full count on the model (about 95 CPU-minutes), of which make test runs the first 32 frames of three points |
| make synth | synthesis and floorplan of the whole block, or of one unit or sub-module with UNIT=itc_acq |
| make pnr UNIT=itc_tx | one unit or sub-module to a routed layout, the whole block without UNIT |
| make pnr-report PNR_UNITS="itc_led itc_tx" | one layout results row per unit, failing on a missing report, an unparsed figure or a missed target |
| make pnr-clock-gate UNIT=itc_acq_stat_gated | insertion delay and worst slack of the gated registers and the gate's enable at both corners |
| make gate | the itc_tx netlist through reset in Icarus, then the itc_tx unit cases on it |
| make gate-reset UNIT=itc_led | one netlist from an unknown state through reset in Icarus, failing on an unknown control output |
| make gate-top UNIT=itc_led | the unit's top-level cases with the unit replaced by its netlist in every instance |

Only the first six targets run in CI.

## Measured results

Each figure names the target that measured it. Synthesis and layout figures come from runs of the stock OpenROAD flow on ASAP7 and are not part of CI. The sign-off chapter gives their full figures.

| Item | Requirement | Measured | Target |
|---|---|---|---|
| Listen decision time, PG 10, Ts 100 ns, tstep 5 ns, Tw 30 ns | 40 µs after the sweep start plus at most 64 cycles | 40,002 ns, in the first cycle after the sweep end | make test (test_listen.py target_one_decision_time) |
| Listen sweep length, PG 1, 2, 7 and 63 | every pair exactly once, every edge inside 2·PG·N·Ts | met at every PG | make test (test_listen.py odd_and_full_gain_sweeps) |
| Listen statistics, Tw 80 ns, Ts 200 ns, tstep 5 ns, 2,000 sweeps at PG 8 and 12, x from 0.5 to 2.5 | chi-square at 1% against eq. 11, max-detection rate within 0.03 of eq. 15 | all 10 settings pass | make test (test_listen_stats.py, model) |
| Acquisition at the SNR of Pd 0.8 and Pfa 1e-6, receiver listening before the preamble, settings per code length (Correlator and acquisition, Settings per code length) | 99% of 500 within 8 symbols, at most 10 false alarms in 1e7 noise lags | 500 of 500 at L = 127, 16, 9 and 8, within 7 symbols. No false alarm in 1.02e7 lags at L = 127 or in 1.00e7 at L = 16, 9 and 8 | make test (test_acq_opening.py, model) |
| The same, receiver opened exactly at the first preamble symbol | as above | 500 of 500 at L = 127 (within 6 symbols), 16, 9 and 8 (within 7 symbols) | make test (test_acq_opening.py, model) |
| Noiseless L = 127 acquisition hand-off | peak lag handed off exactly | exact in all four instances | make test (test_acq_handoff.py) |
| Listen hand-off into a receive at L = 127 (1,016 ns symbol), Ts of 508 and 254 ns on the arrivals, 508 ns with the phase 128 ns away, and 500 ns | the found phase lines up as the listen interface specifies (Listen then receive) | equal to the model in STATUS, the timestamp group and CIR0 in all four instances. The two aligned periods commit, the phase 128 ns away ends by the preamble timeout, and 500 ns acquires about 22 symbols later | make test (test_listen.py handoff_longer_symbol) |
| 3-unit invariant, 64 fractional delays, three lanes, across a wrap | within 3 units (47 ps) | model −2.00 to +2.00 units over 192 positions. RTL bit-exact with the model and within 3 units, over four instances and three runs | make test (test_rx_track.py) |
| 3-unit invariant at ±40 ppm, L = 127, three or four forced slips in the accumulation | within 3 units (47 ps), every tap holding exactly the programmed symbol count | model −0.11 to +0.89 units at +40 ppm and +0.06 to +1.06 at −40 ppm over 192 positions, every tap equal to an ideal accumulation. RTL bit-exact with the model for 16 fractions of each sign, four instances, two runs. Accumulations of RX_ACC 8 to 27 from the first seeded symbol, the arrival moved across the symbol (40 receives at each offset): −1.12 to +0.88 units at +40 ppm, with taps p − 2 and p − 1 of a slipped symbol taken from its neighbours (CIR specification, Accumulation operator), −0.89 to +1.11 at −40 ppm and −2.00 to +1.00 at 0 ppm. RTL bit-exact with the model at RX_ACC 8, 16 and 27, four instances, −1.12 to +1.88 units on the two RX_ACC 8 runs | make test (test_rx_slip.py) |
| Ranging, 1,000 model packets, 30 dB accumulated peak-to-noise, 64-symbol preamble, up to ±40 ppm | RMS at most 60 ps, mean within 20 ps | 1,000 of 1,000 with a timestamp. RMS 25.3 ps, mean +1.1 ps, worst −72.9 ps | make test (test_ranging_target.py, model) |
| Ranging with a later path up to 10 dB stronger, 4 ns behind | first path chosen in at least 95% of packets | 1,000 of 1,000 (100.0%), all with a timestamp. RMS 163.2 ps, mean +11.6 ps, worst +474.7 ps | make test (test_ranging_target.py, model) |
| Start-of-frame screen without noise, seeds on every symbol from 20 before the pattern to 32 after the frame and 40 and 88 before it, L = 8, 16 and 127 (every fourth seed after the pattern at L = 127), accumulations of 2, 4, 8, 16 and 64 symbols, every receive pattern of the test plan that the pattern check accepts | no timestamp more than 3 units from the arrival | 9,255 receives, every timestamp within −2 to +2 units. Only seeds 17 or more symbols before the pattern commit, and every seed 17 symbols and the accumulation plus 3 before it commits. The others are refused as CIR short or end by the SFD timeout | make test (test_sfd_screen.py, model) |
| Codes equal to a cyclic shift of themselves, L = 8, 9 and 16, and the boundary code 1 0 0 0 −1 0 1 0 at L = 8 with peak taps from 0 to 63, noiseless, 29 to 31 steps | a refused code never starts, an accepted one keeps the 3-unit invariant | every shifted code refused with CFG_ERR as a receive and as a turnaround transmit. The boundary code commits in three frames on four instances, RX_TS and CIR0 bit-exact with the model and within −1 to +1 units | make test (test_code_shift.py) |
| Payloads at the spacing and silence boundary, receives opened in the payload and restarts on payload bursts and pattern symbols, L = 8, 16 and 31, B = 1, 5 and 16, five data sets, three patterns, noiseless | no marker other than the frame's own | through itc_top, three receives opened inside a payload at S = 576 (L = 16, B = 5) end by the abort with no timestamp group, equal to the model, and every layout boundary of the transmit and the receive refuses one step past it. On the model, 270 opened receives, 5,670 restarts on payload bursts and 1,665 restarts on pattern symbols commit no marker, and 135 restarts ahead of the pattern commit the true one within 3 units. The 128 ns layout that the rules refuse commits a marker 388.6 payload symbols late on the model | make test (test_payload_spacing.py, test_payload_pass_model.py) |
| Start-of-frame noise run, receives seeded on a pattern symbol or up to 32 symbols after the frame, L = 8, 16 and 127, clock offsets up to ±40 ppm, at 12 dB per symbol and at the acquisition-target SNR (14.96 dB) | no wrong marker | 0 wrong markers in 10,000 receives at each SNR (1,418 and 1,450 refused as CIR short, the rest ended by the SFD timeout). make test runs 6 receives at each SNR | make sfd-noise (test_sfd_noise.py, model) |
| Start-of-frame with a 1,024-symbol preamble at the acquisition-target SNR, RX_ACC 64, 200 model packets at each of L = 8 and 127, random delay and offset up to ±40 ppm, the receive patterns of the test plan in turn | no wrong marker, and no packet lost to a fault | 0 wrong markers on the model. 199 of 200 at L = 8 (packet 70 lost to pattern symbol 2, a 0 decided −1 at a projection of −0.59 against a noise of 0.160, 3.7 sigma, where 0.49 such losses are expected) and 200 of 200 at L = 127. Measured on the model. Through itc_top one packet of it runs (next row, known issue 22) | make sfd-long-preamble (sfd_long_preamble.py, model) |
| Start-of-frame through itc_top with a 1,024-symbol preamble at the acquisition-target SNR, L = 127, RX_ACC 64, packet 84 of make sfd-long-preamble (pattern 'alternating', +27.45 ppm, carrier seed 14.97° per symbol off, reference turned by 173.8° between the seed and the pattern), the same samples into four instances | a right timestamp, bit-exact with the model | the true marker on 4 of 4 instances, +17.7 units (277 ps) from the arrival, bit-exact with the model in STATUS, the timestamp group, CIR0, the rf_rx_on and irq edges, the gain pulses, 1,029 symbol records and 1,018 changes each of the NCO word and CLOCK_OFFSET. On the model the same packet without the stepped carrier gain is refused on the negated pattern. 2.3 minutes and 2.3 CPU-minutes with the testbench built | make turnover-packet |
| Timestamp latency from the end of the start-of-frame pattern, widest first-path window (N/2 − 1 taps), first path found through tap 0 | at most 600 cycles | 88.6 cycles at L = 8 (last accumulated symbol one symbol ahead of the last preamble symbol, the latest that commits with a searchback through tap 0), 202.9 cycles at L = 127 (first path 506 taps, just under half a symbol, ahead of the peak), and 202.2 cycles at L = 127 and +40 ppm with the owed slip taps taken from the latest symbol that still commits, equal to the model on every instance | make test (test_ts_latency.py) |
| CLOCK_OFFSET, 30 dB accumulated peak-to-noise, L = 127, 64-symbol preamble, 200 model packets at each of 0, ±10 and ±40 ppm | within 2 ppm of the true offset (tracking specification, Accuracy) | worst 0.450 ppm. Worst per offset +0.400 ppm at 0, +0.335 at +10, +0.419 at −10, −0.450 at +40 and −0.385 at −40 ppm, RMS 0.138 to 0.147 ppm, mean within 0.012 ppm. 999 of 1,000 packets with a timestamp (199 at +40 ppm, known issue 2) | make test (test_clock_offset.py, model, ITC_OFFSET_PACKETS=200) |
| CLOCK_OFFSET through the RTL, +10 and −40 ppm, four instances each | bit-exact with the model | +9.81 to +10.17 ppm and −40.25 to −39.78 ppm, timestamp group bit-exact on all eight | make test (test_clock_offset.py) |
| Loops past marker + 2^15 symbols, L = 8, K = 0 | NCO word and CLOCK_OFFSET held from the end of the sequence | held on itc_trk for 64 symbols past the limit, after 92 word changes before the marker. Held on the model in the frame of the design review (no payload decision other than 0 past the limit) and in one with 156 such decisions | make test (dv/unit/trk, test_sequence_end.py) |
| Loops past marker + 2^15 symbols through itc_top, L = 8, K = 0, 35 payload bytes at 3,968 ns per symbol after a gap of 1,048,512 ns, every burst on the prompt lag, instance 0 | as above, payload bit-exact with the model | Not met when last run (known issue 30): the model's own receive of this frame now ends with CRC_FAIL, so the case stops before the RTL is compared, on this state and on the state before the shift and payload rules. An earlier run gave: held from the last loop update (symbol 63, marker at symbol 64) to the end at symbol 36,140, through 3,309 symbol records and 27 decisions other than 0 past the limit. The 56 changes of the NCO word and the 56 of CLOCK_OFFSET (last −360, −0.084 ppm) match the model in value and cycle, and every symbol record, the groups, CIR0 and RX_BUF are bit-exact. With the sequence end taken from the 16-bit distance alone, the model makes 27 DLL updates past the limit and moves CLOCK_OFFSET from −360 to −309 (DLL rate shift 24). 6.3 minutes and 6.1 CPU-minutes on the shared machine, 5.8 minutes of it simulating 772,000 cycles | make long-receive |
| Delayed transmit, all 192 slot and fine-delay values, across the wrap | first pulse on T to the unit, never late | on T in every case | make test (test_tx.py) |
| Sequence loop-back into four receivers, K = 1 and 4 with a 127-chip code, K = 64 with a 16-chip code, K = 64 with a 127-chip code and a payload at a gap of 66,224 ns | flag set, CIR bank 1 bit-exact | met in every instance | make test (test_sts.py) |
| Sequence check over two-path channels (later path up to 10 dB stronger, 0 to 4 ns behind), L = 127, K = 1 and 64, 0 and ±40 ppm, noiseless and at 30 dB accumulated peak-to-noise, 1,000 model frames per point, and early ghosts on the sequence alone at +40 ppm, 100 frames per advance | a consistent frame keeps the flag, an early ghost clears it | 99.9% point of \|diff\| 3 to 4 at K = 64 and 21 to 24 at K = 1 with noise, 2 to 3 without. With a tolerance of 4 at K = 64 a ghost is flagged in 0 of 100 frames at 2 and 3 ns, 15 of 100 at 4 ns and every frame from 6 ns on. At K = 1 with noise a tolerance of 4 fails 4 to 9 of 1,000 consistent frames, and 32 flags none of the ghost frames from 2 to 12 ns (known issue 1) | make sts-tolerance (test_sts_tolerance.py, model) |
| Payload loop-back, 0, 1 and 127 bytes, bursts of 1 and 16 pulses, a noisy channel and a CRC failure | bytes and groups bit-exact with the model | met | make test (test_payload.py) |
| Model agreement | bit-exact on 24 packets, 20 sweeps and a 1,024-symbol packet with a 127-chip code | 24 of 24 packets (20 with a sequence, all with a payload) bit-exact in STATUS, the timestamp group and CIR0, the sequence group and CIR1, and the payload group and RX_BUF. The 1,024-symbol packet on 4 of 4 instances. The 20 sweeps of twenty_sweeps_bit_exact | make test (test_agreement.py, test_listen.py) |
| Abort and restart, random sequences on four instances (receive after receive, receive then transmit and its turnaround receive, listen with hand-off then receive, listen aborted then receive, transmit then receive), L = 8 and 16 | every operation after an abort gives the model's fresh operation, and an abort leaves no interrupt, strobe, chip or result | 200 operations in 84 sequences, all bit-exact with the model in STATUS, the result groups, CIR0, CIR1, RX_BUF, the gain pulses, the front-end enables, the pulses and the strobes, on this state. In the state before the receive repairs the same run had 68 of the 84 last receives commit a timestamp, 7 end as CIR short and 9 ended by the abort at the end of the stimulus, and these counts were not taken again. One of the CIR-short receives acquires on the frame before and was committed by the state before the start-of-frame run (known issue 22). In an earlier state, with ABORT_OPERATIONS=300 and ABORT_SEED=1701, which restart receives inside the gain settle of an aborted one, 300 of 300 (294 of 300 before the settle fix, design review X1) | make abort-soak (ABORT_OPERATIONS=200, ABORT_SEED=1700) |
| The same, one sequence per phase named in the test plan | as above | 12 of 12 sequences bit-exact, and the four sequences of the gain-settle case, one of which failed before the settle fix | make test (test_abort_restart.py) |
| Whole block after synthesis, before placement | 3.0 ns at the slow corner | +794 ps setup on the data paths at the slow corner, 677,327 instances in the floorplan (87,129 µm²), mapped with the area script because ABC's speed script fails on itc_ctl_check in the hierarchical flow. Not counted: the reset recovery paths (−1,964 ps) with the reset net unbuffered before placement, and −71 ps of hold at the output led_dump[0] before hold repair. The fast corner was not read | make synth |
| Every unit's synthesized netlist at gate level | every control output known after reset from an unknown state | 11 of 11 units with every control output known in reset, after it and after 16 idle cycles in Icarus: itc_rxin, itc_trk, itc_cir, itc_fpd, itc_sfd, itc_dem and itc_ctl of this state, and itc_tx, itc_led, itc_sts and itc_acq of an earlier state with the same RTL. The whole block's netlist only of the state before the serial sidelobe check (known issue 24), with the inputs at zero and with them unknown in reset, and the routed netlists of itc_sfd of this state and of itc_tx and itc_led on the present constraints | `make synth UNIT=<unit>`, `make gate-reset UNIT=<unit>` (GATE_FROM=pnr for a routed netlist) |
| Every unit's synthesized netlist in one top-level case, in all four instances | the netlist passes one top-level test | 9 of 11 pass and 2 were not run. Of this state, test_rx.py single_path passes for itc_cir, itc_fpd (with first_path_beyond_half_symbol) and itc_sfd, and itc_ctl passes read_write_strobes, single_path and the 5 cases of test_code_shift.py and test_payload_spacing.py. Of an earlier state with the same RTL, single_path for itc_acq, frame_across_timebase_wrap for itc_tx, target_one_decision_time for itc_led, commit_order_and_end for itc_sts and loop_back_short_payloads for itc_dem. itc_trk and itc_rxin of this state were not run (known issue 24). No case on the whole block's netlist | `make gate-top UNIT=<unit>` |
| itc_tx synthesized netlist at gate level | every control output known after reset, the unit cases pass | known in reset, after it and after 16 idle cycles in Icarus, and 7 of 7 itc_tx unit cases pass on Verilator | make synth UNIT=itc_tx, make gate |
| Unit layouts at 333.33 MHz | every net routed, no router DRC violation, no negative setup or hold slack at the slow (WC) and fast (BC) corners, with separate minimum and maximum delays on all ports | On the present constraints (one hold figure of 100 ps at every port, a driving cell and a load), met by itc_rxin, itc_sts, itc_led, itc_tx, itc_cir, itc_sfd, itc_fpd and itc_dem whole and by the sub-modules itc_acq_stat_gated, itc_acq_tree, itc_acq_tl, itc_acq_seq, itc_trk_farrow, itc_trk_delay, itc_trk_frame and itc_trk_loops with their port budget. Not met by itc_ctl, whose detailed routing of this state was stopped with 2,310 violations after clock-tree synthesis and global routing had passed, and itc_acq_line missed on the earlier constraints (known issue 8) | make pnr, make pnr-report |
| Gated correlator clock after clock-tree synthesis (design review, G2) | no negative setup or hold slack on the gated registers and the gate's enable at both corners | met on itc_acq_stat_gated after clock-tree synthesis and after routing, the least margin +0.9 ps hold of the gated registers at WC after clock-tree synthesis | make pnr UNIT=itc_acq_stat_gated, make pnr-clock-gate UNIT=itc_acq_stat_gated (GATE_STAGE=4_cts for the clock-tree stage) |
| Line and branch coverage of the RTL, planned cover points | 90% of lines and branches, every cover point | 99.0% of lines (1,503 of 1,518), 98.6% of branches (1,667 of 1,690), 12 of 12 cover points, the reciprocal table excluded with its reason | make test COVERAGE=1, make coverage (.ci/run) |
| Formal properties of the APB port, the key window, the sequence code buffer, the Viterbi decoder, the CIR ownership and the CIR bank accesses | proved at small sizes | 12 of 12 jobs pass (six proofs by induction, six cover jobs) in 1.5 minutes on eight idle cores, most of it the Viterbi cover job, which reaches its covers at step 154 with Bitwuzla. The CIR engine proof is by k-induction at depth 12 | make formal (.ci/run) |
| CI time of `.ci/run` | lint, test and elab within ten minutes, all six targets within half an hour, and CI stops a run at two hours | All six within half an hour, lint, test and elab not within ten minutes: 20.9 minutes and 119 CPU-minutes on eight otherwise idle cores, of which make test COVERAGE=1 12.2 minutes for 763 cases, make formal 1.5 minutes and make mutants 6.9 minutes. The run was of a clean clone of this state before its last documentation commits. Not timed on two cores in this state | .ci/run |

The layouts below were made with `make pnr UNIT=<unit>` on the present constraints (one hold figure of 100 ps at every port) and read with `make pnr-report PNR_UNITS=<unit>`. The slacks are the worst over every path group with the parasitics extracted from the routing, the cells exclude the fill cells, and the area includes the RAM macros. Every layout is placed at 45% core utilization, and itc_dem has a hold margin of 40 ps. Units and sub-modules without a row have no layout on these constraints (known issue 8).

| Unit | Routed nets | DRC | WC setup | WC hold | BC setup | BC hold | Cells | Area | Target |
|---|---|---|---|---|---|---|---|---|---|
| itc_rxin | 21,012 of 21,012 | 0 | +538 ps | +45 ps | +1,008 ps | +11 ps | 21,900 | 2,725 µm² | make pnr UNIT=itc_rxin |
| itc_sts | 20,673 of 20,673 | 0 | +705 ps | +14 ps | +1,403 ps | +19 ps | 21,041 | 2,456 µm² | make pnr UNIT=itc_sts |
| itc_led | 9,847 of 9,847 | 0 | +1,075 ps | +25 ps | +1,625 ps | +3 ps | 10,269 | 1,708 µm² | make pnr UNIT=itc_led |
| itc_tx | 8,431 of 8,431 | 0 | +565 ps | +14 ps | +1,379 ps | +5 ps | 8,258 | 955 µm² | make pnr UNIT=itc_tx |
| itc_cir | 47,193 of 47,193 | 0 | +497 ps | +38 ps | +1,386 ps | +5 ps | 48,338 | 10,094 µm² | make pnr UNIT=itc_cir |
| itc_sfd | 53,299 of 53,299 | 0 | +255 ps | +52 ps | +1,245 ps | +12 ps | 54,836 | 6,926 µm² | make pnr UNIT=itc_sfd |
| itc_fpd | 54,634 of 54,634 | 0 | +338 ps | +64 ps | +782 ps | +18 ps | 56,178 | 6,796 µm² | make pnr UNIT=itc_fpd |
| itc_dem (hold margin of 40 ps) | 64,825 of 64,825 | 0 | +677 ps | +87 ps | +1,458 ps | +16 ps | 67,013 | 8,635 µm² | make pnr UNIT=itc_dem |
| itc_acq_stat_gated (sub-module with the clock gate) | 16,172 of 16,172 | 0 | +16 ps | +21 ps | +204 ps | +15 ps | 16,783 | 1,992 µm² | make pnr UNIT=itc_acq_stat_gated |
| itc_acq_tree (sub-module, one of three) | 18,846 of 18,846 | 0 | +122 ps | +19 ps | +260 ps | +8 ps | 17,524 | 1,901 µm² | make pnr UNIT=itc_acq_tree |
| itc_acq_tl (sub-module) | 11,947 of 11,947 | 0 | +252 ps | +14 ps | +1,234 ps | +13 ps | 12,247 | 1,455 µm² | make pnr UNIT=itc_acq_tl |
| itc_acq_seq (sub-module) | 5,834 of 5,834 | 0 | +80 ps | +10 ps | +250 ps | +8 ps | 6,062 | 807 µm² | make pnr UNIT=itc_acq_seq |
| itc_trk_loops (sub-module with itc_trk_lags, itc_trk_dll and itc_trk_carrier) | 25,502 of 25,502 | 0 | +56 ps | +39 ps | +220 ps | +3 ps | 26,397 | 3,189 µm² | make pnr UNIT=itc_trk_loops |
| itc_trk_farrow (sub-module, one of three) | 13,601 of 13,601 | 0 | +369 ps | +20 ps | +862 ps | +12 ps | 14,225 | 1,660 µm² | make pnr UNIT=itc_trk_farrow |
| itc_trk_delay (sub-module) | 4,654 of 4,654 | 0 | +36 ps | +10 ps | +374 ps | +14 ps | 4,911 | 559 µm² | make pnr UNIT=itc_trk_delay |
| itc_trk_frame (sub-module) | 2,012 of 2,012 | 0 | +95 ps | +14 ps | +262 ps | +0 ps | 2,083 | 243 µm² | make pnr UNIT=itc_trk_frame |

## Known issues

Features not built yet, targets not met, checks skipped or waived, and weaknesses, each with its reason. This is version 0.9 and not 1.0, because a receive that acquires on the frame before can miss the 3-unit invariant (known issue 29), and itc_ctl and itc_acq_line have no layout that meets the targets (known issue 8).

1. At K = 1 and the SNR of the ranging target no tolerance tells a consistent frame from one with an early ghost, because the sequence CIR lies 15 dB below the preamble CIR, so noise crosses the sequence threshold inside the searchback window, and an early slip leaves tap p − 1 of the sequence CIR one block short (sequence specification, Setting the tolerance). The SNR at which one block separates the two was not measured, and the up to 4 of 1,000 frames at 30 dB that end without a timestamp or a sequence result (CIR short or no pattern match) were not examined. The tolerance table comes from make sts-tolerance on this state, with the sequence floor away from the six near taps and the matched first-path filter, and make test runs its quick subset.
2. One packet of the 200 at +40 ppm in the CLOCK_OFFSET run (number 170) gives no timestamp, because noise of 3.7 and 4.1 times its standard deviation decides its sixth pattern symbol 0 (the prompt at −0.479 of the mean prompt amplitude against a threshold of ±0.5), as the start-of-frame specification allows, and only the timeout ends the receive (test_offset_lost_packet.py). Three packets of the two-path ranging target keep an early slip in a pattern symbol and commit 6.1 to 9.9 units (95 to 154 ps) ahead of the first path, bit-exact with the model through the RTL (test_rx_twopath.py).
3. The hold of the loops past marker + 2^15 symbols (design review, H4) runs through itc_top only in make long-receive, which stays out of make test because it takes about 6 CPU-minutes and its own testbench build. In that run the NCO word cannot show a fault, because a carrier update needs two consecutive symbols decided other than 0 and the payload bursts lie 31 symbols apart, so the fault is seen through the symbol records and CLOCK_OFFSET.
4. CLOCK_OFFSET is measured on the model at L = 127 only, where the tracking specification gives its 2 ppm, and packets without a timestamp are not counted (known issue 2). make test takes 40 packets per offset, and the 200 of the results need ITC_OFFSET_PACKETS=200.
5. The sequence check is refused below L = 16 (design review, F4), because the path from the last pattern prompt to the coefficient select cannot meet ⌊N/6⌋ cycles at L = 8, so the loop-back at 8 chips runs at 16. A sequence of fewer than 28 block chips (K·L) is refused as well, because no sequence threshold up to 0xF0 keeps the sidelobes of a random block off the first path with a probability of 1e-6 (sequence specification, Sequence threshold), so at L = 16 to 27 a sequence needs K ≥ 2.
6. The payload phase loop cannot recover a carrier phase error of more than a quarter turn at the first payload symbol and relies on the carrier loop through the sequence. The soft values are not visible at the ports, so the top-level payload tests compare bytes and groups and only bound the payload result cycle.
7. An ADC cycle without valid between the look-back block and the scan shifts the taps, so the scan is not confirmed and acquisition takes one more symbol (design review, J3). The acquisition settings per code length were measured at L = 8, 9, 16 and 127 only.
8. The layout sign-off is not complete. On the present constraints, which give every port one hold figure of 100 ps on both sides, itc_rxin, itc_sts, itc_led, itc_tx, itc_cir, itc_sfd, itc_fpd, itc_dem, itc_acq_stat_gated, itc_acq_tree, itc_acq_tl, itc_acq_seq, itc_trk_farrow, itc_trk_delay, itc_trk_frame and itc_trk_loops are laid out, and all of them meet every target. itc_ctl has no layout. Its 62,079 cells of this state passed clock-tree synthesis at 45% utilization, where hold repair at WC met hold with 11,168 buffers, because every result and status input that goes straight to a flop must be delayed by the insertion delay of the unit's tree less the 100 ps of the port hold budget. Global routing then left 546 overflows beside the ports at the platform's layer adjustment of 0.25, and passed at 0.10 (syn/config.mk) with +185 ps of setup and +0.8 ps of hold at WC. Detailed routing was stopped after 8 passes and 76 minutes at a peak of 22.5 GB, with its violations down from 32,411 to 2,310 and falling by about 2% a pass, because the machine had no memory for anything beside it and the session's time was short. That is the best figure, the second attempt of this state. The fix that remains is a port hold budget that follows the clock latency of the driving side at WC, which would remove most of the hold buffers (sign-off chapter, Layouts). itc_acq_line is not laid out again as it stands. On the earlier constraints it missed its target in both attempts: at 45% utilization its 5,768 ports did not fit the die edge, and at 35% global routing left −207 ps of setup at WC on 5,364 tap outputs, because its flops drive pins spread along the die edge where in the correlator they feed the adjacent trees. itc_acq and itc_trk are laid out only as sub-modules, whose setup is split at each crossing and whose gated-clock crossings leave out the delay of the clock gate. No timing of the assembled block after clock-tree synthesis exists, so a skew of more than 40 ps between the clock pins of two units and the part of the block's tree in front of each unit's clock pin are checked by no layout (sign-off chapter, Port hold budget). No top-level case has run on the whole block's netlist, and every gate-level run uses the RAM models of dv/gate, because the platform has no usable simulation model of its RAM macros.
9. The lines still missed by the instrumented run include the saturation arms of functions, which Verilator 5.052 counts as missed when an if arm ends in return, the live first-path take in itc_ctl_res, which needs the first-path result in the cycle of the timestamp commit, and a dwell that passes in the closing scan cycle of itc_acq_tl.
10. The formal harnesses read internal signals, replace AES by the identity and cut the RAMs to free outputs, and the CIR engine proof leaves out the sequence pass and the first-path reads of bank 1 after it and assumes that a word loses at most two tap labels in one visit (at least four lanes apart). Its cover job at depth 14 does not reach the OWE state of the owed lanes, a run to depth 24 was stopped when each step took twice as long as the one before, and the CIR proofs assume first-path reads only while a receive owns the banks, which a_fpd_owned checks in simulation.
11. The mutant table holds 38 rows, and row 4 is waived as equivalent, with its reason in dv/mutants/waivers.tsv. make mutants on this state killed the other 37 rows and left no survivor. Rows 11, 12, 13 and 28 follow their lines of itc_fpd and itc_fpd_word to the line numbers of this state. Row 26 is caught by the unique case assertion of its line when the start lane is 2, not by the zero phase offset that it gives lane 1.
12. .ci/run of this state took 20.9 minutes and 119 CPU-minutes on eight idle cores, inside the half hour that the six targets aim at, but lint, test and elab took 12.3 minutes of it, over their ten minutes. On two cores it is expected near 60 to 90 minutes, inside the two-hour limit, and was not timed there. An earlier state took 79.3 minutes on two cores (sign-off chapter, CI run time).
13. The model-only case test_rx.py test_prompt_ahead_of_first_symbol no longer reaches a tap-p lane ahead of the first symbol start with the present tracking latency and stays xfail. That condition is run through the RTL by test_rx_b2b.py tap_p_ahead_of_first_symbol.
14. After an aborted sweep the ADE window reads PSLVERR until the next complete sweep, because the ADE memory has one copy.
15. A timebase step in the last 16 cycles before chip 0 of a transmit, or during the frame, moves the pulses with it. Such a step comes with tb_sync, which marks the operation TS_INVALID.
16. A start at tb_sync, a receive with RX_FRAME_TIMEOUT 0 and RX_PRE_TIMEOUT 0 (waiting for a preamble) or RX_SFD_TIMEOUT 0 (waiting for the pattern after any detection, a false one included), and a receive with RX_FRAME_TIMEOUT 0 whose sequence or payload group never comes wait without a bound in the block, until an abort, a reset, a timebase jump or, for a running receive, another error (interface specification, Operations and Receive sequencing). The specification leaves these bounds to firmware, which sets RX_FRAME_TIMEOUT for every receive with a sequence or a payload.
17. The control unit pulses a receive abort at every end of a receive and starts no unit in the cycle of an abort or the one after it (control specification, Ends and restarts), which itc_ctl_chk asserts in every test. The faults of a start without an abort in itc_trk, itc_acq, itc_cir, itc_fpd and itc_sts (design review, X2 to X5 and X8) therefore cannot be reached through itc_top and are tested on the unit testbenches only.
18. The abort-and-restart test checks the fall of rf_rx_on after a committed payload only against the specification's bound, compares no result group of a receive that locks onto the rest of an aborted frame, and would miss a lost ABORTED when a restart follows the abort by fewer than 12 cycles and the last receive also ends by an abort. Its random sequences use L = 8 and 16, two sequence blocks and at most two payload bytes.
19. make test runs the cases of its short files in groups of up to six per pytest process, so state that one case leaves in Python could reach the next case of its group. A new long file has to be added to SLOW_TESTS in the Makefile to run one case per process.
20. A synchronized reset that is low at time 0 never falls, so the flops it resets, the enables of the checkers among them, hold random start values until the first clock edge, and the testbench therefore turns the assertions on at the falling clock edge after the first rising edge, inside the reset. Start-up with other Verilator seeds was run on the RTL (test_startup_seeds.py with the seeds 1 to 4, test_smoke.py with 1 to 8 and 20261220) and on the itc_ctl netlist only, and the other netlist builds were not run with other seeds.
21. The 3-unit invariant is stated for a pulse whose peak lies between 29 and 31 ADC steps (interface specification, Timestamp accuracy), and a sweep of the interpolation alone on the model, which is not a make target, holds it from about 19 to 35 steps. Without noise the ADC rounds every accumulated chip alike, so the interpolation error does not shrink with the accumulation. The upsampling filter is matched to the pulse, and at 29 to 31 steps the worst error over the sub-sample positions and carrier phases of the model is 2.25 units at every accumulation down to one chip (dv/unit/fpd quantized_pulse_levels). Whether the gain loop settles a noiseless input inside 19 to 35 steps for every code density was not measured (design review, N1). The chip rule (8 accumulated chips) is kept although the interpolation no longer needs it. The matched lobe merges a later path 2.5 to 3 ns behind a weaker first path (about a quarter of the draws at 3 ns and 10 dB), so the first path of such a channel is refined up to 1.4 taps late, and dv/unit/fpd sequence_near_whole_window (a path three taps ahead of one twice as strong) is a listed failure (xfail). The sidelobe rule is set for noiseless input: with the code 1 0 −1 1 0 0 1 −1 at a peak fraction just above the rule, a sketch of the first-path rules at 30 dB accumulated peak-to-noise took the sidelobe one chip early in about a fifth of the receives (design review, W3), and no noisy case runs on the model or the RTL.
22. The carrier loop steps its gain down after the seed (products 5 to 15 update with an eighth of the step, taken unweighted), and the head of the start-of-frame run leaves out decisions 1 to 4, in the model and the RTL. The long-preamble figures (make sfd-long-preamble: 199 of 200 packets at L = 8 and 200 of 200 at L = 127 with a right timestamp) come from the model of the state before the matched first-path filter. Through itc_top only packet 84 at L = 127, whose reference turns over, runs at the acquisition-target SNR (make turnover-packet), and it does not exercise the head of the run. The six packets that an earlier 400-packet probe lost cannot be named, because its script and seeds were not kept. The three packets of the first 400-packet version of make sfd-long-preamble that are still lost (packet 70 at L = 8, packets 115 and 179 at L = 127) are each lost to one pattern symbol that noise takes past a threshold at 3.2 to 3.7 sigma, as the start-of-frame specification allows. One receive of make abort-soak (player start 0x348f3b40) is restarted by an abort while waiting for the pattern and acquires on the pattern of the frame before. Its accumulation lies in preamble symbols 6 to 21 of the next frame, but its carrier seed takes a product across the gap and is 43.8° per symbol off, so the run refuses it as CIR short, where the state before the run committed it 29.3 units from the arrival (design review, Y8). test_sfd_seed_cases.py runs such receives through itc_top. On the model at 17 dB, 38 of 126 such refusals would have committed within 3 units, and of 1,680 restarts across the end of a frame 32 committed 8.3 to 27.3 units from the arrival because their seed was 14° to 27° per symbol off and the run still qualified.
23. The counters of the start-of-frame run stop at 2^16 − 1, which refuses a run that long. The stop is tested on the model only (test_sfd_restart.py test_run_stop_model), because a run through the RTL would need about 1.4 million cycles of stimulus.
24. The whole block maps only with ABC's area script (ABC_AREA=1, set for itc_top in syn/config.mk), because the speed script fails an internal assertion (Aig_ManDupDfs) while it maps the module itc_ctl_check in the hierarchical flow. Every unit maps with the speed script, itc_ctl flat and hierarchically, and the ABC fault was not reduced to a smaller case. The whole block's netlist of this state was not run through reset at gate level, because its Icarus run needs about 8.3 GB beside the layouts, and only that of the state before the serial sidelobe check was (sign-off chapter, Reset from an unknown state). The top-level cases on the netlists of itc_trk and itc_rxin of this state were not run, because their builds were stopped for memory beside a layout.
25. A symbol with an early slip still leaves straddling lags in the preamble CIR. Its lags from tap 0 to p − 3 and the late lags of the symbol before it take some chips at the next lag (tracking specification, Framing). Only taps p − 2 and p − 1, next to the peak, are taken from the neighbouring symbols, which brought the short accumulations at +40 ppm from up to 4.88 units late to within −1.12 to +1.88 units, the worst case of the same symbols accumulated at their true lags. A first path further ahead of the peak in a short accumulation with an early slip was not measured. When lane 2 of a cycle carries tap p − 2 and the next cycle has no valid, itc_cir decides whether that lane straddled from the register of the earlier cycle while the model reads the lane of the gap, and no case runs it, because such a gap ends the receive. The sequence CIR still has no lane for tap p − 1 of a block with an early slip (known issue 1).
26. The sequence floor applies to the searchback taps more than five ahead of the sequence peak and keeps the flag on a noiseless consistent single-path frame with a probability of 1 − 1e-6 per frame for a peak fraction of 0x30 or more, a union bound over the lags, so a rare key can still raise a block sidelobe above it. A later path 3 to 5 ns (and 8m − 5.5 to 8m + 0.5 ns) behind the sequence peak puts its own block sidelobe on the near taps. A sketch of the rules gives \|diff\| > 3 in 6 to 7% of noiseless frames at K·L = 28 with such a path 3 dB below the peak, and test_first_path_window.py test_two_path_screen[32] (L = 32, K = 1, a later path 3 ns behind an equal first path, d0 0 and d1 −5) is a listed failure (xfail). The noiseless tolerance of 3 at K = 1 is therefore stated for L = 127 only (design review, M1). At K·L = 32 the floor times the block chips is exactly 30, so a block sidelobe at the threshold gives 1.9e-6 per frame if it is taken (W5). The refusal below 28 block chips is tested on the model and through itc_top only.
27. The offset d is counted from the peak (first-path specification, Result), so two CIRs whose peaks lie on either side of p ± N/2 give a sequence difference near N on a consistent frame (N = 1016, p = 40, near-equal paths at lags −506 and −510, design review M4), and no case runs it. The CIR-short rule of the start-of-frame unit moves its boundary by one symbol when p < W + 4, but a peak far ahead of p can also wrap the searchback window through tap 0 (p = 40, peak tap 24, W = 32), so an accumulation that ends in the last preamble symbol can leave the first pattern symbol in the wrapped taps (M5). No case runs it.
28. The timestamp carries the accumulation to the marker at the rate of the marker record's NCO word (tracking specification, Marker references). With the carrier loop off that is the rate of NCO_FREQ, so the 3-unit invariant holds only when NCO_FREQ matches the clock offset, about 2.6 units per ppm of mismatch at L = 127 with 40 symbols between the centre of the accumulation and the marker (model, L = 31, carrier loop off, NCO_FREQ 0, −2 ppm: −2.3 to −3.3 units), and no configuration check refuses such a setting. TRK_CFG1 left at 0 with the carrier loop on carries at the nominal period (about 104 units at +40 ppm, L = 127, 40 symbols, design review W2), and the receive interface (Timestamp accuracy) states both conditions. The delay-lock loop rule refuses the unstable and underdamped shifts, but at L ≤ 13 the recommended dll_prop_shift of 2 holds a limit cycle of up to ±0.5 sample at the strongest prompts, where the model keeps the timestamps within 2.2 units, and no case runs the highest discriminator slope (design review, D1). The rate product of itc_sfd multiplies 17 by 32 bits in one stage, beyond the budget of one 16x16 multiply, and is the worst path of itc_sfd before placement (+144 ps at WC), which its layout meets.
29. A receive that acquires on the pattern of the frame before keeps that frame's lattice, and the next frame can lie up to two samples away from it. The delay-lock loop then pulls the lattice in during the accumulation. Without noise the timestamp of such a frame 112 units ahead of the lattice of frame 1 lies 6.7 units before the arrival (L = 8), and test_sfd_seed_cases.py test_lattice_ahead_of_frame_before_model is a listed failure (xfail). Of 18 such offsets and antenna delays from −112 to +112 units on the model, that is the only one that misses the 3-unit invariant with the matched filter. No case runs it through itc_top.
30. make long-receive fails. In test_payload_past_sequence_limit the model's own receive of its frame (L = 8, 35 bytes at 3,968 ns per symbol, B = 8, burst code 0x10, a gap of 1,048,512 ns, noiseless) ends with CRC_FAIL, every one of the 318 coded symbols wrong with soft values of 3 to 9, so the case stops before it compares the RTL. It fails the same way on the state before the shift and payload rules, whose layout is unchanged and accepted, and its cause was not looked for. The case is outside make test.
