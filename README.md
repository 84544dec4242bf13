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

The test command is `make lint`, `make test COVERAGE=1`, `make elab`, `make coverage`, `make formal` and `make mutants`, which `.ci/run` runs in that order after installing ccache from apt and the Python packages from pip. Verilator, slang, Yosys, SymbiYosys with Yices and the OpenROAD flow are expected on the machine.

Every test case runs in a pytest process of its own, as many at once as the machine has cores, and the cases of the long top-level files are started first. Each Verilator model is built once per run with every core, and the cases that use it wait for that build. Verilator's makefiles compile through ccache when it is installed, and the models name their sources relative to the build folder, so a mutant copy recompiles only the files that its row changes. A test file that collects no case fails like a failing case.

| Target | What it runs |
|---|---|
| make lint | Verilator -Wall and slang on every build list, waivers in dv/lint/waivers.vlt |
| make test | pytest over cocotb 2.1 on Verilator with assertions on, one process per case: unit testbenches, top-level tests, model-only target tests |
| make elab | Yosys with read_slang, failing on a latch, a combinational loop, an undriven or a multiply driven net |
| make coverage | line and branch coverage of the RTL and the planned cover points from the data of the last `make test COVERAGE=1`, failing below 90%, on a missed cover point or on missing data; exclusions with their reasons in dv/coverage/exclusions.tsv |
| make formal | the SymbiYosys jobs of syn/formal/ side by side, failing on a failed or undecided proof |
| make mutants | every row of dv/mutants/mutants.tsv on a copy of rtl/ against its catching case, which must have passed in the junit results of the last `make test` with the same BUILD (a case that failed or did not run there makes the row invalid) |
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
| Acquisition at the SNR of Pd 0.8, Pfa 1e-6, receiver listening before the preamble, settings of doc/acq.rst per code length | 99% of 500 within 8 symbols, at most 10 false alarms in 1e7 noise lags | 500 of 500 at L = 127, 16, 9 and 8 (at most 7 symbols); 0 false alarms in 1.02e7 lags at L = 127 and in 1.00e7 at L = 16, 9 and 8 | make test (test_acq_opening.py, model) |
| The same, receiver opened exactly at the first preamble symbol | as above | 500 of 500 at L = 127 (at most 6 symbols), 16, 9 and 8 (at most 7 symbols) | make test (test_acq_opening.py, model) |
| Noiseless L = 127 acquisition hand-off | the peak lag handed off exactly | exact in all four instances | make test (test_acq_handoff.py) |
| 3-unit invariant, 64 fractional delays, three lanes, across a wrap | within 3 units (47 ps) | model: −2.00 to +2.00 units over 192 positions; RTL: the positions spread over four instances and three runs bit-exact with the model and within 3 units | make test (test_rx_track.py) |
| Ranging, 1,000 model packets at 30 dB accumulated peak-to-noise, 64-symbol preamble, up to ±40 ppm | RMS at most 60 ps, mean within 20 ps | 1,000 of 1,000 packets give a timestamp; RMS 31.9 ps, mean −1.3 ps, worst −100.3 ps | make test (test_ranging_target.py, model) |
| Ranging with a later path up to 10 dB stronger, 4 ns behind | first path chosen in at least 95% of packets | 997 of 1,000 (99.7%); 3 packets give no timestamp; RMS 182.0 ps, mean +34.6 ps, worst +630.9 ps | make test (test_ranging_target.py, model) |
| Delayed transmit, all 192 slot and fine-delay values and across the wrap | first pulse on T to the unit, never late | on T in every case | make test (test_tx.py) |
| Sequence loop-back into four receivers, K = 1 and 4 with a 127-chip code, K = 64 with a 16-chip code, K = 64 with a 127-chip code and a payload at a gap of 66,224 ns | flag set, CIR bank 1 bit-exact | met in every instance | make test (test_sts.py) |
| Payload loop-back, 0, 1 and 127 bytes, bursts of 1 and 16 pulses, a noisy channel and a CRC failure | bytes and groups bit-exact with the model | met | make test (test_payload.py) |
| Model agreement | bit-exact on 24 packets, 20 sweeps and a 1,024-symbol packet with a 127-chip code | 24 of 24 packets (20 with a sequence, all with a payload) bit-exact in STATUS, the timestamp group and CIR0, the sequence group and CIR1, and the payload group and RX_BUF; the 1,024-symbol packet with a 127-chip code on 4 of 4 instances; the 20 sweeps of test_listen.py twenty_sweeps_bit_exact | make test (test_agreement.py, test_listen.py) |
| Whole block after synthesis, before placement | 3.0 ns at the slow corner | +616 ps setup on the data paths, 525,477 cells (74,493 µm²), mapped module by module. Not counted: the reset recovery paths (−1,266 ps), whose reset net is not buffered before placement, and a −12 ps hold at the read enable of a register-file macro at the fast corner before clock-tree synthesis and hold repair | make synth |
| itc_tx layout | routed, no DRC, no setup or hold violation at both corners | routed, 0 DRC, +656 ps setup slack, 0 hold violations, 6,838 cells | make pnr UNIT=itc_tx |
| Line and branch coverage of the RTL, planned cover points | 90% of lines and branches, every cover point | 90.4% of lines (1,323 of 1,464), 98.1% of branches (1,418 of 1,446), 11 of 11 cover points | make test COVERAGE=1, make coverage (.ci/run) |
| Formal properties of the APB port, the key window, the sequence code buffer, the Viterbi byte output and the CIR ownership | proved at small sizes | 12 of 12 jobs pass (five proofs by induction, one bounded at depth 32, six cover jobs) in 2.4 minutes | make formal |
| CI time of `.ci/run` on eight cores | lint, test and elab aim at ten minutes, all six targets at half an hour | Not measured in full on the final tree. One run from a clean clone with an empty HOME shared the development machine with other jobs (load average about 22, so it had about 1.5 cores on average): lint 49 s, the instrumented test run 57 minutes for 260 of 260 cases, 15 minutes of which went to the instrumented itc_tb build, elab 15 s, coverage 11 s and formal 2 minutes, using 90 CPU-minutes up to that point. make mutants built the unmutated models in 4 minutes and had settled 17 of the 30 rows (15 killed, the waived rows 4 and 8 survived) 11 minutes after it started, when the run was stopped at 112 CPU-minutes in all. A second run restricted to two cores with taskset was stopped after 26 minutes, still in the instrumented itc_tb build | .ci/run |

Cells and worst setup slack of each unit after synthesis at the slow corner, before placement, each from `make synth UNIT=<unit>` (itc_rxin was not synthesized alone):

| Unit | Cells | Worst slack |
|---|---|---|
| itc_acq | 96,621 (132,532 before the correlator's clock gate) | +262 ps |
| itc_trk | 80,785 | +245 ps |
| itc_fpd | 64,206 | +498 ps |
| itc_dem | 58,075 | +975 ps |
| itc_sfd | 56,570 | +157 ps |
| itc_cir | 39,694 | +1,002 ps |
| itc_ctl | 38,313 | +729 ps |
| itc_sts | 19,508 | worst path 2.01 ns |
| itc_led | 8,611 | +1,084 ps |
| itc_tx | 6,838 | +656 ps (after layout) |

## Known issues

Features not built yet, targets not met, and tests that fail. Each line gives the reason.

1. After an early slip that a clock offset forces, the prompt of that symbol is the transmitter's lag p + 1 and taps p to N − 2 are labelled one lag low (review B1). The half-sample hysteresis keeps a converged loop from slipping, so this touches one symbol in about 25 at 40 ppm and L = 127, but it still biases the timestamp early at large positive offsets (2.5 to 5.5 units at +200 ppm and L = 31, measured before the hysteresis). A fix is drafted and not built: the early slip moves one sample ahead, the correlator gets a lane flag that advances the tap count by two, tap p − 1 misses that symbol and the DLL skips its update.
2. With a later path up to 10 dB stronger, 3 of 1,000 model packets give no timestamp (figures above). Their cause has not been analysed.
3. A seed that falls inside the start-of-frame pattern (a preamble too short for the acquisition, the seed and the accumulation) inverts the reference, so the receive ends by the SFD timeout instead of CIR_SHORT (review H1). No test runs this case.
4. The sticky end of the sequence for the loops (review H4) is not reached by any test, because none runs 2^15 symbols past the marker.
5. The CLOCK_OFFSET accuracy of 2 ppm in doc/trk.rst comes from a floating-point symbol-level simulation, not from the bit-exact model. No test drives the loops to the new ±2^20 rate limit or the step saturation at the top level; dv/unit/trk checks them on itc_trk_delay.
6. The sequence check is refused below L = 16 (review F4), because the path from the last pattern prompt to the coefficient select cannot meet ⌊N/6⌋ cycles at L = 8. The loop-back at 8 chips therefore runs at 16.
7. The payload phase loop cannot recover a carrier phase error of more than a quarter turn at the first payload symbol and relies on the carrier loop through the sequence. The soft values are not visible at the ports, so the top-level payload tests compare bytes and groups, and the payload result cycle is only bounded there.
8. An ADC cycle without valid between the look-back block and the scan shifts the taps, so the scan is not confirmed and acquisition takes one more symbol (review J3). The acquisition settings per code length were measured at L = 8, 9, 16 and 127 only.
9. The listen hand-off window is tested at L = 31. A listen Ts is at most 1,000 ns, shorter than the 1,016 ns symbol of L = 127, so the specification does not say how a hand-off at L = 127 lines up.
10. The units add up to over five times the plan's 100,000 cells for the whole block (table above). Layout was run for itc_tx only in this state of the design, and the timing after clock-tree synthesis of the gated correlator (review G2) has not been run.
11. Coverage reaches 90.4% of lines, close to the 90% floor, and Verilator records no points inside package functions at the top level, so the generated table of itc_trk_table_pkg counts as 123 missed lines. Verilator 5.052 also reports an if arm that ends in return as missed when it runs. The saturation arms of the tracking loops at the ±2^20 rate limit are not reached by any test.
12. The formal harnesses read internal signals to make the proofs inductive, replace AES by the identity and cut the RAMs, the CIR engine proof is bounded at 32 cycles with at most one repeated tap per receive, and the harness assumes that first-path reads come only while a receive owns the banks, which no simulation assertion checks. A 24-cycle trace with several repeated taps a few cycles apart gives an engine write and read of bank 1 in one cycle. Repeats come only from late slips, which are at least one symbol apart, so it is not reachable, but no proof shows that.
13. Rows 4 and 8 of the mutant table are waived as equivalent, with their reasons in dv/mutants/waivers.tsv. Rows 39 and 40 were drawn after the tracking cases passed.
14. The CI time of the final tree on a dedicated machine of eight or two cores is not known (figure above). The instrumented itc_tb build is the longest step that cannot be split, and every top-level case waits for it.
15. A tap-p lane ahead of the first symbol start is ignored by itc_sfd. The case that found it runs on the model only, and with the tracking latency its stimulus no longer reaches that condition (test_rx.py test_prompt_ahead_of_first_symbol, xfail). A turnaround start without an abort could carry a prompt already in the pipeline into the next receive, and no test covers it.
16. After an aborted sweep the ADE window reads PSLVERR until the next complete sweep, because the ADE memory has one copy.
17. The testbench's DE player changes led_de one cycle after int_minus ends, so the listen tests use a DE sample delay of 5 ns or more.
18. A timebase step in the last 16 cycles before chip 0 of a transmit, or during the frame, moves the pulses with it. Such a step comes with tb_sync, which marks the operation TS_INVALID.
19. A receive whose expected sequence or payload group never comes ends only by the frame timeout or an abort.
