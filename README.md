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

- Receive: ADC ingest with gap detection, DC tracking, saturation count, gain loop with a settle handshake, carrier NCO loaded from the timebase and steered by the carrier loop, Farrow fractional-delay filter with a delay-lock loop and slips taken at the sample ahead of the prompt with a skip lane that keeps every tap label exact, clock-offset estimate, 127-tap ternary correlator at three lags per cycle on a gated clock, Trigg-Leach acquisition with a confirmed scan and dwell verification, coherent accumulation of an exact symbol count into two 1,024-tap CIR banks, first-path search with a searchback that wraps through tap 0, 8x upsampling and peak interpolation to 1/64 ns, start-of-frame match, and the RX timestamp and NCO phase referred to the centre of the accumulation.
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

The test command is `make lint`, `make test COVERAGE=1`, `make elab`, `make coverage`, `make formal` and `make mutants`, which `.ci/run` runs in that order after installing ccache from apt and the Python packages from pip. Verilator, slang, Yosys, SymbiYosys with Yices and Bitwuzla, and the OpenROAD flow are expected on the machine.

make test runs as many pytest processes at once as the machine has cores. Every case of the long top-level files (SLOW_TESTS in the Makefile) runs in a process of its own and is started first, and the cases of the other files run in groups of up to six per process. A case missing from the results of its group is run again on its own, so a failure is always reported against its case. Each Verilator model is built once per run with every core, and the cases that use it wait for that build. Verilator's makefiles compile through ccache when it is installed, and the models name their sources relative to the build folder, so a mutant copy recompiles only the files that its row changes. A test file that collects no case fails like a failing case.

| Target | What it runs |
|---|---|
| make lint | Verilator -Wall and slang on every build list, waivers in dv/lint/waivers.vlt |
| make test | pytest over cocotb 2.1 on Verilator with assertions on, one process per case of the long files and per group of up to six cases of the others: unit testbenches, top-level tests, model-only target tests |
| make elab | Yosys with read_slang, failing on a latch, a combinational loop, an undriven or a multiply driven net |
| make coverage | line and branch coverage of the RTL and the planned cover points from the data of the last `make test COVERAGE=1`, failing below 90%, on a missed cover point or on missing data; exclusions with their reasons in dv/coverage/exclusions.tsv |
| make formal | the SymbiYosys jobs of syn/formal/ side by side, failing on a failed or undecided proof |
| make mutants | every row of dv/mutants/mutants.tsv on a copy of rtl/ against its catching case, which must have passed in the junit results of the last `make test` with the same BUILD (a case that failed or did not run there makes the row invalid) |
| make model | the model-only statistical tests |
| make long-receive | one receive through itc_top past marker + 2^15 symbols at L = 8, outside make test because of its length, in its own testbench build with an ADC player of 2^20 cycles |
| make abort-soak | the abort-and-restart sequences of test_abort_restart.py for ABORT_OPERATIONS operations (default 200) from ABORT_SEED (default 1700), outside make test because of its length |
| make synth | the whole block through the OpenROAD flow's synthesis and floorplan; UNIT=itc_acq and so on for one unit, UNIT=itc_acq_tree and so on for one sub-module |
| make pnr UNIT=itc_tx | one unit or sub-module through the OpenROAD flow to a routed layout; without UNIT the whole block |
| make pnr-report PNR_UNITS="itc_led itc_tx" | worst setup and hold slack of each laid-out unit at both corners from the extracted parasitics, its routed nets, then one results row per unit; fails on a missing report, an unparsed figure or a missed target |
| make pnr-clock-gate UNIT=itc_acq_stat_gated | the clock of a layout with one clock gate: insertion delay of the gated and the ungated registers, worst setup and hold of the gated registers and of the gate's enable, at both corners; with GATE_STAGE=4_cts in the environment it reads the clock-tree stage with parasitics estimated from the placement |
| make gate | the itc_tx netlist (GATE_NETLIST, by default the synthesized one, or the routed one with GATE_FROM=pnr) from an unknown state through reset in Icarus, then the itc_tx unit cases on it in Verilator, its cells simulated from their Liberty functions |
| make gate-reset UNIT=itc_led | the synthesized netlist of one unit (the routed one with GATE_FROM=pnr) from an unknown state through reset in Icarus, failing on an unknown control output; it prints the fields it leaves out with their reasons, and the compile and run times and peak memory; GATE_INPUTS=unknown leaves the inputs unknown until the reset release |
| make gate-top UNIT=itc_led | the unit's top-level cases of dv/gate/gate_top.py (or GATE_CASES) with the unit replaced by its netlist in every instance, the synthesized one by default and the routed one with GATE_FROM=pnr, read from the build folder NETLIST_BUILD (by default BUILD), its cells simulated from their Liberty functions |

## Measured results

Each figure names the target that measured it. Synthesis and layout figures come from runs of the stock OpenROAD flow on ASAP7 and are not part of CI.

| Item | Requirement | Measured | Target |
|---|---|---|---|
| Listen decision time, PG 10, Ts 100 ns, tstep 5 ns, Tw 30 ns | 40 µs after the sweep start plus at most 64 cycles | 40,002 ns, in the first cycle after the sweep end | make test (test_listen.py, target_one_decision_time) |
| Listen sweep length at PG 1, 2, 7 and 63 | every pair exactly once, every edge inside 2·PG·N·Ts | met at every PG | make test (test_listen.py, odd_and_full_gain_sweeps) |
| Listen statistics, Tw 80 ns, Ts 200 ns, tstep 5 ns, 2,000 sweeps at PG 8 and 12, x from 0.5 to 2.5 | chi-square at 1% against eq. 11, max-detection rate within 0.03 of eq. 15 | all 10 settings pass | make test (test_listen_stats.py, model) |
| Acquisition at the SNR of Pd 0.8, Pfa 1e-6, receiver listening before the preamble, settings of doc/acq.rst per code length | 99% of 500 within 8 symbols, at most 10 false alarms in 1e7 noise lags | 500 of 500 at L = 127, 16, 9 and 8 (at most 7 symbols); 0 false alarms in 1.02e7 lags at L = 127 and in 1.00e7 at L = 16, 9 and 8 | make test (test_acq_opening.py, model) |
| The same, receiver opened exactly at the first preamble symbol | as above | 500 of 500 at L = 127 (at most 6 symbols), 16, 9 and 8 (at most 7 symbols) | make test (test_acq_opening.py, model) |
| Noiseless L = 127 acquisition hand-off | the peak lag handed off exactly | exact in all four instances | make test (test_acq_handoff.py) |
| 3-unit invariant, 64 fractional delays, three lanes, across a wrap | within 3 units (47 ps) | model: −2.00 to +2.00 units over 192 positions; RTL: the positions spread over four instances and three runs bit-exact with the model and within 3 units | make test (test_rx_track.py) |
| 3-unit invariant at ±40 ppm, L = 127, three or four forced slips in the accumulation | within 3 units (47 ps), every tap holding exactly the programmed symbol count | model: −0.11 to +1.89 units over 192 positions at +40 ppm and +0.06 to +1.06 units at −40 ppm, every tap equal to an ideal accumulation of the arrivals; RTL: 16 fractions of each sign over four instances and two runs, bit-exact with the model, −0.11 to +1.89 and +0.06 to +1.06 units | make test (test_rx_slip.py) |
| Ranging, 1,000 model packets at 30 dB accumulated peak-to-noise, 64-symbol preamble, up to ±40 ppm | RMS at most 60 ps, mean within 20 ps | 1,000 of 1,000 packets give a timestamp. RMS 31.2 ps, mean +2.0 ps, worst +89.4 ps | make test (test_ranging_target.py, model) |
| Ranging with a later path up to 10 dB stronger, 4 ns behind | first path chosen in at least 95% of packets | 1,000 of 1,000 (100.0%), every one with a timestamp. RMS 183.2 ps, mean +34.9 ps, worst +630.9 ps | make test (test_ranging_target.py, model) |
| Timestamp latency from the end of the start-of-frame pattern, widest first-path window, first path found through tap 0 | at most 600 cycles | 102.4 cycles at L = 8 with the last accumulated symbol one symbol ahead of the last preamble symbol, the latest that commits when the searchback runs through tap 0, 368.5 cycles at L = 127 with the first path almost a symbol ahead of the peak, equal to the model on every instance | make test (test_ts_latency.py) |
| CLOCK_OFFSET at 30 dB accumulated peak-to-noise, L = 127, 64-symbol preamble, 200 model packets at each of 0, ±10 and ±40 ppm | within 2 ppm of the true offset (tracking specification, Accuracy) | worst error 0.452 ppm. Worst per offset +0.402 ppm at 0, +0.348 at +10, +0.429 at −10, −0.452 at +40 and −0.397 at −40 ppm, RMS 0.139 to 0.149 ppm, mean within 0.013 ppm. 999 of the 1,000 packets give a timestamp (199 at +40 ppm) | make test (test_clock_offset.py, model, with ITC_OFFSET_PACKETS=200) |
| CLOCK_OFFSET through the RTL, +10 and −40 ppm, four instances each | bit-exact with the model | +9.81 to +10.17 ppm and −40.25 to −39.78 ppm, the timestamp group bit-exact with the model on all eight | make test (test_clock_offset.py) |
| Loops past marker + 2^15 symbols, L = 8, K = 0 | NCO word and CLOCK_OFFSET held from the end of the sequence | held on itc_trk for 64 symbols past marker + 2^15 with 92 word changes before the marker, and on the model in the reviewed layout (no payload decision past the limit is other than 0 there) and in a layout with 156 decisions other than 0 past the limit | make test (dv/unit/trk, test_sequence_end.py) |
| Loops past marker + 2^15 symbols through itc_top, L = 8, K = 0, 35 payload bytes at 3,968 ns per symbol after a gap of 1,048,512 ns with every burst on the prompt lag, instance 0 | NCO word and CLOCK_OFFSET held from the end of the sequence, payload bit-exact with the model | held from the last loop update (symbol 63, marker at symbol 64) to the end of the receive at symbol 36,140, through 3,309 symbol records past marker + 2^15 and 27 decisions other than 0 there. The 56 changes of the NCO word and the 56 of CLOCK_OFFSET (last −360, −0.084 ppm) match the model in value and cycle, and every symbol record, the groups, CIR0 and RX_BUF are bit-exact. The run takes 6.3 minutes and 6.1 CPU-minutes on the shared eight-core machine, of which the simulation of 772,000 cycles takes 5.8 minutes | make long-receive |
| Delayed transmit, all 192 slot and fine-delay values and across the wrap | first pulse on T to the unit, never late | on T in every case | make test (test_tx.py) |
| Sequence loop-back into four receivers, K = 1 and 4 with a 127-chip code, K = 64 with a 16-chip code, K = 64 with a 127-chip code and a payload at a gap of 66,224 ns | flag set, CIR bank 1 bit-exact | met in every instance | make test (test_sts.py) |
| Sequence check over two-path channels (later path up to 10 dB stronger, 0 to 4 ns behind), L = 127, K = 1 and 64, 0 and ±40 ppm, noiseless and at 30 dB accumulated peak-to-noise, 1,000 model frames per point, and early ghosts on the sequence alone at +40 ppm, 100 frames per advance | a consistent frame keeps the flag, an injected early ghost clears it | 99.9 % point of \|diff\| 4 at K = 64 and 32 at K = 1 with noise, 2 to 3 without. At the tolerance of 4 for K = 64 a ghost is flagged in 0 of 100 frames at 2 and 3 ns, 8 of 100 at 4 ns and every frame with a timestamp from 6 ns on. At K = 1 no tolerance separates them (known issue 1) | make sts-tolerance (test_sts_tolerance.py, model) |
| Payload loop-back, 0, 1 and 127 bytes, bursts of 1 and 16 pulses, a noisy channel and a CRC failure | bytes and groups bit-exact with the model | met | make test (test_payload.py) |
| Model agreement | bit-exact on 24 packets, 20 sweeps and a 1,024-symbol packet with a 127-chip code | 24 of 24 packets (20 with a sequence, all with a payload) bit-exact in STATUS, the timestamp group and CIR0, the sequence group and CIR1, and the payload group and RX_BUF; the 1,024-symbol packet with a 127-chip code on 4 of 4 instances; the 20 sweeps of test_listen.py twenty_sweeps_bit_exact | make test (test_agreement.py, test_listen.py) |
| Abort and restart, random sequences on four instances (receive after receive, receive then transmit and its turnaround receive, listen with hand-off then receive, listen aborted then receive, transmit then receive), L = 8 and 16 | every operation after an abort gives the model's fresh operation, and an abort leaves no interrupt, strobe, chip or result | 200 operations in 84 sequences, every one bit-exact with the model in STATUS, the result groups, CIR0, CIR1 and RX_BUF, the gain pulses, the front-end enables, the pulses and the strobes. 71 of the 84 last receives committed a timestamp. With ABORT_OPERATIONS=300 and ABORT_SEED=1701, whose draws restart receives inside the gain settle of an aborted one, 300 of 300 operations are bit-exact since the settle fix (design review, X1), against 294 of 300 before it | make abort-soak (ABORT_OPERATIONS=200, ABORT_SEED=1700) |
| The same, one sequence per phase named in the test plan | as above | 12 of 12 sequences bit-exact, and the four sequences of the gain-settle case, one of which failed before the settle fix | make test (test_abort_restart.py) |
| Whole block after synthesis, before placement | 3.0 ns at the slow corner | +872 ps setup on the data paths (clk path group) at the slow corner, worst at record_sym[15] of itc_trk from the receive command of itc_ctl through the early-slip decision (37 cell levels), and +1,644 ps at the fast corner. 485,923 cells (69,889 µm²) from Yosys, mapped module by module, of which the floorplan keeps 478,181. Not counted: the reset recovery paths (−1,682 ps, asynchronous path group), whose reset net drives 13,039 endpoints from one unbuffered inverter before placement, and a −22 ps hold (the macro's 50 ps hold time) at the write data of a Viterbi survivor macro before clock-tree synthesis and hold repair. The hold at flop data pins is +11 ps. Run on the RTL before the listen result waited for the sweep end, which adds about 480 cells to itc_led | make synth |
| Synthesized netlist of every unit at gate level | every control output known after reset from an unknown state | 11 of 11 units pass, with every control output known in reset, after it and after 16 idle cycles in Icarus. itc_trk and itc_acq passed once the output labels of itc_trk and the output stages of itc_acq were reset, and failed before with labels unknown beside a valid of 0. The whole block's netlist passes as well, with the inputs at zero and with them unknown in reset (gate-level table below) | make synth UNIT=<unit>, make gate-reset UNIT=<unit> |
| Unit layouts at 333.33 MHz | every net routed, no router DRC violation, no negative setup or hold slack at the slow (WC) and fast (BC) corners | itc_ctl, itc_led, itc_rxin, itc_sts and itc_tx met whole. The sub-modules itc_acq_stat_gated, itc_acq_tree, itc_acq_tl, itc_acq_seq, itc_trk_farrow, itc_trk_loops, itc_trk_delay and itc_trk_frame met with the port budget of the sub-modules. The other sub-modules and the units itc_cir, itc_sfd, itc_fpd and itc_dem have no finished layout in this state of the design (layout table below, known issue 10) | make pnr, make pnr-report |
| Gated correlator clock after clock-tree synthesis (review G2) | no negative setup or hold slack on the gated registers and the gate's enable at both corners | met on the itc_acq_stat_gated layout. After routing: gated registers +671 ps setup and +25 ps hold at WC, +1,422 ps and +15 ps at BC; the gate's enable +2,131 ps and +151 ps at WC, +2,204 ps and +106 ps at BC. After clock-tree synthesis, with parasitics estimated from the placement: gated registers +686 ps and +0.4 ps at WC, +1,423 ps and +8.7 ps at BC; the enable +2,142 ps and +140 ps at WC, +2,215 ps and +94 ps at BC. After routing the 437 gated registers sit at an insertion delay of 198 to 228 ps (WC) and 106 to 123 ps (BC), against 202 to 225 ps and 109 to 127 ps for the 234 ungated ones | make pnr UNIT=itc_acq_stat_gated, make pnr-clock-gate UNIT=itc_acq_stat_gated (GATE_STAGE=4_cts for the clock-tree stage) |
| itc_tx synthesized netlist at gate level | every control output known after reset from an unknown state, the unit cases pass | every control output known in reset, after it and after 16 idle cycles in Icarus, and 7 of 7 cases of the itc_tx unit testbench pass on Verilator with the netlist in place of the RTL and its cells built from the Liberty functions | make synth UNIT=itc_tx, make gate |
| Line and branch coverage of the RTL, planned cover points | 90% of lines and branches, every cover point | 98.9% of lines (1,390 of 1,405), 98.6% of branches (1,510 of 1,532), 12 of 12 cover points, the reciprocal table excluded with its reason | make test COVERAGE=1, make coverage (.ci/run) |
| Formal properties of the APB port, the key window, the sequence code buffer, the Viterbi decoder, the CIR ownership and the CIR bank accesses | proved at small sizes | 12 of 12 jobs pass (six proofs by induction, six cover jobs) side by side in 4.0 minutes, of which the Viterbi cover job, which reaches its covers at step 154 with Bitwuzla, takes 3.9 minutes. The CIR engine proof is by k-induction at depth 12 | make formal (.ci/run) |
| CI time of `.ci/run` | lint, test and elab aim at ten minutes, all six targets at half an hour, and CI stops a run at two hours | Eight cores with nothing else running: passed in 30.2 minutes, using 155 CPU-minutes (lint 17 s, the instrumented test run of 376 cases 15.1 minutes, elab 15 s, coverage 9 s, formal 4.0 minutes, the 30 mutant rows 10.4 minutes). Two cores (taskset -c 0,1, the other six cores busy with other work): passed in 79.3 minutes, using 150 CPU-minutes (lint 16 s, test 53.5 minutes, elab 15 s, coverage 11 s, formal 4.9 minutes, mutants 20.2 minutes). Both runs are of the same commit on clean clones with an empty HOME. This state of the design, 413 cases in make test, passed in 32.8 minutes on eight cores shared with two layouts in detailed routing (lint 10 s, test 22.2 minutes, elab 9 s, coverage 7 s, formal 3.2 minutes, mutants 6.9 minutes), and was not timed on an idle machine. Lint, test and elab together took 15.5 minutes on eight cores | .ci/run |

The synthesized netlist of each unit below, from `make synth UNIT=<unit>` of this state of the design, was run in place of the unit's RTL in all four instances of the top-level testbench. The cells are simulated from the functions in the platform's Liberty files, because Verilator mis-evaluates the sequential primitives of the platform's Verilog cell models (known issue 10). The RAM macros and the clock-gate cell use the models in dv/gate, the latter because its Liberty entry is a state table that Yosys does not turn into a function. The checkers of the swapped unit and of its sub-modules are left out, because they bind to internal signals of the RTL, and the checkers of every other unit stay in. The case's own comparison with the model decides the result. CPU time covers the Verilator build and the run, with ITC_BUILD_JOBS=2 on the shared machine.

| Unit | Netlist | Top-level case | Result | CPU time | Target |
|---|---|---|---|---|---|
| itc_tx | synthesized (make synth UNIT=itc_tx) | test_tx.py frame_across_timebase_wrap | passed | 383 s | make gate-top UNIT=itc_tx |
| itc_led | synthesized (make synth UNIT=itc_led) | test_listen.py target_one_decision_time | passed | 227 s | make gate-top UNIT=itc_led |
| itc_rxin | synthesized (make synth UNIT=itc_rxin) | test_rx.py single_path | passed | 721 s | make gate-top UNIT=itc_rxin |
| itc_sts | synthesized (make synth UNIT=itc_sts) | test_sts.py commit_order_and_end | passed | 633 s | make gate-top UNIT=itc_sts |
| itc_ctl | synthesized (make synth UNIT=itc_ctl) | test_regs.py read_write_strobes, test_rx.py single_path | passed, after the start-up fix of the checkers (known issue 24); it failed at power-on before | 424 s wall-clock | make gate-top UNIT=itc_ctl |
| itc_cir | synthesized (make synth UNIT=itc_cir) | test_rx.py single_path | passed | 995 s | make gate-top UNIT=itc_cir |
| itc_dem | synthesized (make synth UNIT=itc_dem) | test_payload.py loop_back_short_payloads | passed | 1,293 s | make gate-top UNIT=itc_dem |
| itc_sfd | synthesized (make synth UNIT=itc_sfd) | test_rx.py single_path | passed | 1,076 s | make gate-top UNIT=itc_sfd |
| itc_fpd | synthesized (make synth UNIT=itc_fpd) | test_rx.py single_path | passed | 1,131 s | make gate-top UNIT=itc_fpd |
| itc_trk | synthesized (make synth UNIT=itc_trk) | test_rx.py single_path | passed | 1,247 s | make gate-top UNIT=itc_trk |
| itc_acq | synthesized (make synth UNIT=itc_acq) | test_rx.py single_path | passed | 1,686 s | make gate-top UNIT=itc_acq |

Cells and worst setup slack of each unit after synthesis at the slow corner, before placement, each from `make synth UNIT=<unit>`. The figures in parentheses are earlier states of the design:

| Unit | Cells | Worst slack |
|---|---|---|
| itc_acq | 99,100 (96,621 before the skip flag of the early slip, 132,532 before the correlator's clock gate) | +274 ps |
| itc_trk | 74,152 (79,032 before the shared DLL multiplier and the iterated CORDIC) | +267 ps |
| itc_dem | 49,841 (54,418 before the add-compare-select was shared over four cycles) | +976 ps |
| itc_fpd | 47,559 (64,206 before the shared upsampling and threshold multipliers) | +622 ps |
| itc_sfd | 43,161 (56,570 before its multipliers were shared and its dividers trimmed) | +224 ps |
| itc_cir | 41,087 (39,694 before the owed lanes of tap p − 1 and the start flush) | +653 ps |
| itc_ctl | 37,943 | +765 ps |
| itc_rxin | 20,622 | +661 ps |
| itc_sts | 19,653 | +997 ps |
| itc_led | 8,894 (8,611 before the result waited for the sweep end) | +1,167 ps |
| itc_tx | 6,994 | +689 ps |

Cells and worst setup slack of the sub-modules of itc_acq and itc_trk at the slow corner, before placement, each from `make synth UNIT=<sub-module>` with its own port budget (below the layout table). A sub-module takes the file set of its unit, and every parameter keeps the value of its instance. Before placement the clock of a sub-module is ideal while the virtual clock of its ports already has its full latency, so a path from an input port is pessimistic there by up to 200 ps:

| Sub-module | Cells | Worst slack |
|---|---|---|
| itc_acq_corr | 69,314 (itc_acq_line and three itc_acq_tree). Before itc_acq_line was split out, the same logic mapped to 67,556 cells. The elaborated netlists have the same cells of every type, so only the technology mapping differs | +181 ps |
| itc_acq_line | 26,579 (delay line, span flags and window flags) | +156 ps |
| itc_acq_tree | 15,165 (one of three) | +182 ps |
| itc_acq_stat | 15,535 (15,826 with the clock gate as itc_acq_stat_gated) | +176 ps (+165 ps) |
| itc_acq_tl | 11,331 | +304 ps |
| itc_acq_seq | 5,150 | +176 ps |
| itc_trk_loops | 24,293 (with itc_trk_lags, itc_trk_dll and itc_trk_carrier) | +65 ps |
| itc_trk_carrier | 17,167 (with itc_trk_cordic) | +18 ps |
| itc_trk_farrow | 14,125 (one of three) | +293 ps |
| itc_trk_delay | 4,367 | +7 ps |
| itc_trk_dll | 3,893 | +123 ps |
| itc_trk_lags | 2,378 | +147 ps |
| itc_trk_cordic | 2,326 | +173 ps |
| itc_trk_frame | 1,785 | +106 ps |

Each laid-out unit or sub-module, from `make pnr UNIT=<unit>` and then `make pnr-report PNR_UNITS=<unit>`. The slacks are the worst over every path group, reset recovery and removal included, with the parasitics extracted from the routed layout and the clock propagated. The input delays of a unit are 900 ps for setup and 600 ps for hold, and the output delays 900 ps and 0 ps, at both corners. The port budgets of a sub-module are given below the table. Cells count every standard cell in the layout except the fill cells, so tap cells and inserted buffers are included, and the area includes the RAM macros.

| Unit | Routed nets | DRC | WC setup | WC hold | BC setup | BC hold | Cells | Area | Target |
|---|---|---|---|---|---|---|---|---|---|
| itc_led | 9,228 of 9,228 | 0 | +1,271 ps | +48 ps | +1,716 ps | +5 ps | 9,693 | 1,673 µm² | make pnr UNIT=itc_led |
| itc_rxin | 20,295 of 20,295 | 0 | +367 ps | +48 ps | +1,279 ps | +11 ps | 21,169 | 2,650 µm² | make pnr UNIT=itc_rxin |
| itc_sts | 19,481 of 19,481 | 0 | +712 ps | +64 ps | +1,418 ps | +19 ps | 19,848 | 2,368 µm² | make pnr UNIT=itc_sts |
| itc_tx | 8,156 of 8,156 | 0 | +576 ps | +64 ps | +1,382 ps | +18 ps | 7,984 | 934 µm² | make pnr UNIT=itc_tx |
| itc_ctl | 46,372 of 46,372 | 0 | +468 ps | +44 ps | +1,233 ps | +9 ps | 47,477 | 6,007 µm² | make pnr UNIT=itc_ctl |
| itc_acq_stat_gated (sub-module with the clock gate) | 16,149 of 16,149 | 0 | +27 ps | +18 ps | +210 ps | +15 ps | 16,759 | 1,988 µm² | make pnr UNIT=itc_acq_stat_gated |
| itc_acq_tree (sub-module, one of three) | 18,846 of 18,846 | 0 | +137 ps | +13 ps | +266 ps | +8 ps | 17,525 | 1,900 µm² | make pnr UNIT=itc_acq_tree |
| itc_acq_tl (sub-module) | 11,873 of 11,873 | 0 | +261 ps | +16 ps | +1,232 ps | +17 ps | 12,175 | 1,450 µm² | make pnr UNIT=itc_acq_tl |
| itc_acq_seq (sub-module) | 5,834 of 5,834 | 0 | +96 ps | +15 ps | +256 ps | +8 ps | 6,065 | 806 µm² | make pnr UNIT=itc_acq_seq |
| itc_trk_farrow (sub-module, one of three) | 13,599 of 13,599 | 0 | +346 ps | +28 ps | +850 ps | +31 ps | 14,221 | 1,660 µm² | make pnr UNIT=itc_trk_farrow |
| itc_trk_loops (sub-module, with itc_trk_lags, itc_trk_dll, itc_trk_carrier and itc_trk_cordic) | 24,263 of 24,263 | 0 | +80 ps | +40 ps | +235 ps | +5 ps | 25,142 | 3,088 µm² | make pnr UNIT=itc_trk_loops |
| itc_trk_delay (sub-module) | 4,646 of 4,646 | 0 | +40 ps | +12 ps | +392 ps | +12 ps | 4,903 | 558 µm² | make pnr UNIT=itc_trk_delay |
| itc_trk_frame (sub-module) | 2,009 of 2,009 | 0 | +108 ps | +8 ps | +267 ps | +27 ps | 2,080 | 243 µm² | make pnr UNIT=itc_trk_frame |

The layouts of each unit in this state of the design:

- itc_acq (99,100 cells) is laid out by its sub-modules. The statistic is laid out together with the correlator clock gate, as itc_acq_stat_gated, for the timing of the gated clock. itc_acq_corr (69,314 cells) is over the limit. It contains only itc_acq_line, three itc_acq_tree and the wires that join the tree sums to the stream flags, so it is laid out as those sub-modules. itc_acq_stat_gated, itc_acq_tree, itc_acq_tl and itc_acq_seq are laid out and meet every target. itc_acq_line has no finished layout. Its first attempt stopped at pin placement, because its 5,768 ports need a longer die edge than 45% utilization gives, so syn/config.mk lays it out at 35%, and that run was still in detailed routing when these results were taken.
- itc_trk (74,152 cells) is covered, apart from its glue, by itc_trk_farrow (one per lane), itc_trk_loops (with itc_trk_lags, itc_trk_dll, itc_trk_carrier and itc_trk_cordic), itc_trk_delay and itc_trk_frame. itc_trk_farrow, itc_trk_loops, itc_trk_delay and itc_trk_frame are laid out and meet every target, so every sub-module of itc_trk is.
- itc_sts was laid out whole again after a receive start cancelled its consistency check (design review, X5) and met every target, as it did before that change.
- itc_ctl, itc_led, itc_rxin and itc_tx were laid out whole in this state of the design and met every target, itc_ctl after a first attempt that the machine stopped for lack of memory in detailed routing. itc_cir (41,087 cells), itc_sfd (43,161), itc_fpd (47,559) and itc_dem (49,841) fit the machine whole but were not started. itc_ctl took its 13 GB of memory and about an hour in detailed routing on four cores of the shared machine.

A sub-module is laid out from the same syn/config.mk and syn/constraint.sdc as a unit. Each port carries the time at which its signal crosses the boundary, counted from the clock edge at the end of the tree that the neighbours' flops share with the sub-module's own, from the logic on either side that `python3 syn/port_sides.py <unit>` lists for every port. The ports are timed against the real clock, whose edge is ideal at a port, so an input delay adds the insertion delay of a unit's tree (200 ps for setup, 80 ps for hold), an output delay for setup gives up 200 ps, and the hold delay of an output is 0, as at a unit port. A port driven straight from a flop crosses at 250 ps (clock-to-q at the slow corner and the wire), a port that goes straight to a flop at the period less 250 ps, and start and abort leave the flops of itc_ctl at 400 ps with 100 ps for every level of glue after them. The unit's own ports keep the unit budget. Where both sides have logic, the period is split in proportion to the logic depth of each side. The following paths have logic on both sides of a sub-module port, so the layouts time each only in part, and only the synthesis of the unit and of the whole block (make synth) times it whole:

- itc_acq: the coefficient select of the preamble, active or staged block into the term select and first adder stage of each itc_acq_tree, start and abort through the operation state into the enables of itc_acq_line, itc_acq_seq and itc_acq_stat, and the lane flags of each window, gated by valid in itc_acq_line, into the tap and symbol numbers of itc_acq.
- itc_trk: the sample window into the first stage of each itc_trk_farrow, the lead of a frame from itc_trk_frame through the early-slip decision of itc_trk_delay and back into the framing, the framing flags into itc_trk_delay and the stream registers of itc_trk, the rate, seed flag and lane phases of itc_trk_delay into the registers of itc_trk, the event valid into itc_trk_dll and itc_trk_carrier, the prompt product into itc_trk_cordic, and start and abort through the framing run into every sub-module.

Each unit's netlist from an unknown state through reset in Icarus, from `make synth UNIT=<unit>` and then `make gate-reset UNIT=<unit>`, or from `make pnr` and `make gate-reset GATE_FROM=pnr` for a routed netlist. The whole block's netlist comes from `make synth` and `make gate-reset UNIT=itc_top`, and it leaves out nothing. Every flop and RAM output starts unknown and every input is held at zero, or with GATE_INPUTS=unknown is unknown until the release of rst_n and zero after it, as the interface specification lets the inputs float during reset. rst_n falls 0.5 ns before the first clock edge and the outputs are checked 0.5 ns later, before any edge, because the reset is asynchronous and clears the control state at once. They are checked again one cycle after the release and after 16 further cycles. Any unknown output bit fails the check, except in the fields it leaves out. Those are the data fields that travel under a valid or request bit of the same port, are read only while that bit is asserted and are not cleared by the unit's reset rule: the samples and tags of the streams, the result figures under their valid bit, the addresses of the read requests and the data of the read answers. The check prints each of them with the section of the specification that allows it, and prints those that are unknown. A copy of the itc_tx netlist with the reset of the rf_tx_on flop tied off fails it, with rf_tx_on unknown in reset, although that flop is known again after one clock edge. The RAM macros run on the models in dv/gate (known issue 10). Times are wall-clock on the shared machine at a load average of about 20, and the memory is the peak of the compile.

| Unit | Netlist | Cells | Compile | Run | Memory | Result |
|---|---|---|---|---|---|---|
| itc_tx | synthesized | 6,994 | 1 s | 1 s | 93 MB | every control output known |
| itc_led | synthesized | 8,894 | 1 s | 1 s | 115 MB | every control output known |
| itc_rxin | synthesized | 20,622 | 10 s | 8 s | 230 MB | every control output known |
| itc_sts | synthesized | 19,653 | 9 s | 8 s | 215 MB | every control output known |
| itc_ctl | synthesized | 37,943 | 24 s | 24 s | 546 MB | every control output known |
| itc_cir | synthesized | 41,087 | 8 s | 7 s | 440 MB | every control output known |
| itc_sfd | synthesized | 43,161 | 6 s | 8 s | 472 MB | every control output known |
| itc_fpd | synthesized | 47,559 | 5 s | 7 s | 492 MB | every control output known |
| itc_dem | synthesized | 49,841 | 7 s | 8 s | 589 MB | every control output known |
| itc_trk | synthesized | 74,152 | 13 s | 9 s | 790 MB | every control output known |
| itc_acq | synthesized | 99,100 | 11 s | 10 s | 1.2 GB | every control output known |
| itc_top (whole block) | synthesized, mapped module by module | 485,923 | 40 s | 33 s | 5.3 GB | every control output known |
| itc_top, inputs unknown in reset | synthesized | 485,923 | 38 s | 32 s | 5.3 GB | every control output known |
| itc_tx | routed | — | 2 s | 1 s | 94 MB | every control output known |
| itc_sts | routed | — | 2 s | 1 s | 207 MB | every control output known |
| itc_rxin | routed | — | 2 s | 2 s | 223 MB | every control output known |
| itc_ctl | routed | — | 6 s | 8 s | 578 MB | every control output known |
| itc_led | routed | — | 1 s | 1 s | 112 MB | every control output known |

## Known issues

Features not built yet, targets not met, and tests that fail. Each line gives the reason.

1. At K = 1 and the SNR of the ranging target the sequence check cannot tell a consistent frame from one with an injected early ghost. On a consistent frame diff departs from 0 because noise moves either first path, the random block codes add sidelobes around a weak first path, and a block with an early slip leaves tap p − 1 of the sequence CIR one block short (CIR specification, Sequence accumulation). Over two-path channels with a later path up to 10 dB stronger and 0 to 4 ns behind, at L = 127 and 1,000 model frames per point, the 99.9 % point of |diff| is 4 at K = 64 and 32 at K = 1 with 30 dB accumulated peak-to-noise in the preamble CIR, and 2 to 3 at both K without noise (sequence specification, Setting the tolerance). At K = 64 firmware therefore sets a tolerance of 4, which still flags a ghost 6 ns ahead of the first path in every frame with a timestamp but a ghost 4 ns ahead in only 8 of 100. At K = 1 the sequence CIR lies 15 dB below the preamble CIR, so noise above the threshold in the 32-tap searchback window moves d1 by up to the window. A tolerance of 4 then fails 67 to 81 of 1,000 consistent frames, and the tolerance of 32 that passes them flags at most 1 of 100 ghost frames at any advance from 2 to 12 ns. The SNR at which one block separates the two was not measured. Both first-path passes take their threshold from FPD_CFG0, so the threshold of the sequence pass cannot be raised alone, and the design has no separate one. In the same runs up to 7 of 1,000 frames at 30 dB end without a timestamp or a sequence result (CIR short or no pattern match), which the ranging target at L = 31 does not show and which has not been examined. make sts-tolerance runs the full count (about 95 CPU-minutes), and make test runs the first 32 frames of three points (test_sts_tolerance.py).
2. With a later path up to 10 dB stronger, 3 of 1,000 model packets gave no timestamp in the ranging target before the early slip moved to the lead sample, each because an early slip in a pattern symbol put that symbol's prompt on the transmitter's lag p + 1, so the noise took it below half the reference and the 8-of-8 match was lost. With the early slip at the lead sample the three packets keep an early slip in a pattern symbol but decide the pattern as sent. They commit on the model 6.1 to 9.9 units (95 to 154 ps) ahead of the first path, each runs through the RTL bit-exact with the model (test_rx_twopath.py), and all 1,000 packets now give a timestamp (figures above). The CLOCK_OFFSET run at +40 ppm and L = 127 lost 10 of 200 packets before the fix, 9 of them in the same way, and now loses 1 of 200 (figures above). That packet, number 170 of the run, is lost to noise as the start-of-frame specification allows. Its sixth pattern symbol (−1) is decided 0, so the 8-of-8 match is never reached and only a timeout ends the receive. Along the reference, in units of the mean prompt amplitude, that prompt lies at −0.497 against the decision threshold of ±0.5. Run through the same NCO words and delays, its noiseless part lies at −1.006 and its noise at +0.510. The noise along the reference has a standard deviation of 0.145 over the 42 preamble symbols before the pattern, and 0.126 follows from the 14.9 dB per prompt of the run, so the noise of that symbol is 3.5 to 4.0 times it. At that spread a pattern symbol is lost with a probability of 3.9e-5 to 2.7e-4. No slip falls in the pattern, and the other seven pattern symbols are decided as sent, at 0.92 to 1.19 on their side. The packet runs through the RTL with the start-of-frame timeout set and ends as in the model (test_offset_lost_packet.py).
3. A seed that falls inside the start-of-frame pattern (a preamble too short for the acquisition, the seed and the accumulation) inverts the reference (review H1). Start-of-frame detection now counts the negated pattern from the seeded restart on, so a restart on a first pattern symbol of −1 ends as CIR short 8 cycles after the negated match. test_rx_short_preamble.py runs this case through the RTL, with the 16-symbol preamble at L = 127 of the review, and it passes. A restart that the negated threshold cannot catch (a pattern of −1 symbols only, a restart on a 0 pattern symbol, or on a later symbol whose windows stay below the threshold) still ends by the SFD timeout or with a wrong marker, as the start-of-frame specification states. test_sfd_restart.py runs one case of each through the RTL at L = 8 (a pattern of −1 symbols only, a restart on the 0 symbol at 12 dB, a restart on a later −1 symbol), and each ends as the model gives in every instance, by the SFD timeout or, in one instance of the 0-symbol case, as CIR short 8 cycles after a match across the seed. None of them commits a timestamp. A wrong marker was not reached in these runs.
4. The sticky end of the sequence for the loops (review H4) is tested on itc_trk alone, with a stand-in correlator and start-of-frame unit that run 2^15 + 64 symbols past the marker (dv/unit/trk), and on the model in the reviewed layout and in one whose payload bursts fall on the prompt lag (test_sequence_end.py). The loops hold in all three. In the reviewed layout every payload burst lies at least a sample off the prompt lag and only the last five payload symbols lie past the limit, so no decision there is other than 0 and that case could not show a fault. make long-receive runs one receive through itc_top past the limit, with 27 decisions other than 0 there, and the loops hold (figures above). It stays out of make test because it takes about 6 CPU-minutes and its own testbench build, whose ADC player holds 2^20 cycles. In that run the NCO word could not show the fault, because a carrier update needs two consecutive symbols decided other than 0 and the payload bursts lie 31 symbols apart. The symbol records and CLOCK_OFFSET can, so the run sets the DLL rate shift to 24, at which the preamble leaves the rate within 0.1 ppm. The same receive on the model with the sequence end taken from the 16-bit distance alone makes 27 DLL updates past the limit and moves CLOCK_OFFSET from −360 to −309 at the first. Only 27 of the 53 payload bursts past the limit are decided other than 0, because the NCO word that the loops reach at L = 8 (−4,544, with no carrier offset on the channel) turns the prompt by about 1.3 turns over the payload, and a burst whose phase lies too far from the reference is decided 0.
5. CLOCK_OFFSET is measured on the bit-exact model with L = 127 only, where the tracking specification gives its 2 ppm (figures above). Packets without a timestamp have no CLOCK_OFFSET and are not counted (known issue 2). The default run of test_clock_offset.py takes 40 packets per offset, and the figure of 200 needs ITC_OFFSET_PACKETS=200. test_rate_limits.py holds the rate at both limits of ±2^20 through itc_top, and dv/unit/trk saturates the pending step at both signs on itc_trk_delay.
6. The sequence check is refused below L = 16 (review F4), because the path from the last pattern prompt to the coefficient select cannot meet ⌊N/6⌋ cycles at L = 8. The loop-back at 8 chips therefore runs at 16.
7. The payload phase loop cannot recover a carrier phase error of more than a quarter turn at the first payload symbol and relies on the carrier loop through the sequence. The soft values are not visible at the ports, so the top-level payload tests compare bytes and groups, and the payload result cycle is only bounded there.
8. An ADC cycle without valid between the look-back block and the scan shifts the taps, so the scan is not confirmed and acquisition takes one more symbol (review J3). The acquisition settings per code length were measured at L = 8, 9, 16 and 127 only.
9. The listen hand-off window is tested at L = 31. A listen Ts is at most 1,000 ns, shorter than the 1,016 ns symbol of L = 127, so the specification does not say how a hand-off at L = 127 lines up.
10. The layout sign-off of the requirements is not complete. The units add up to about 486,000 cells (whole-block synthesis above), and each unit or sub-module is laid out alone (layout table). Met every target: itc_ctl, itc_led, itc_rxin, itc_sts and itc_tx whole, and the sub-modules itc_acq_stat_gated, itc_acq_tree, itc_acq_tl, itc_acq_seq, itc_trk_farrow, itc_trk_loops, itc_trk_delay and itc_trk_frame. Not laid out in this state of the design: itc_acq_line and the whole units itc_cir, itc_sfd, itc_fpd and itc_dem. The first layouts of itc_acq_stat_gated, itc_trk_delay and itc_trk_frame missed setup or hold at flop-driven output ports by up to 108 ps, because their ports were timed against a virtual clock whose latency did not follow the sub-module's own clock tree. The ports are now timed from the end of the tree (layout section above), and the three met on this second attempt. A sub-module layout still times each crossing only in part. Both sides of a crossing charge the setup uncertainty, so 50 ps is left for the skew between the trees of two layouts, of which the measured trees (101 to 165 ps at WC) use up to 47 ps between itc_trk_frame and itc_trk_delay. Hold is not split between the two sides: an input assumes no change before 100 ps after the ideal edge while an output only has to change after 20 ps, so about 80 ps of each crossing's hold is checked by neither layout. The gated clock of itc_acq is taken as ideal, so the crossings between itc_acq_seq on the clock and itc_acq_line on the gated clock leave out the delay of the gate, and a calculation from the itc_acq_seq layout puts the hold of sts_e0 into itc_acq_line near −6 ps at BC in the assembled unit. The ports that take the unit budget get no allowance for the glue in front of them. Only a timing of the assembled units, or port delays referenced to a clock pin of the sub-module's own tree at each corner, would close these points, and neither was run. At gate level the synthesized netlists of the units and of the whole block have been run through reset (gate-level table), and the itc_tx netlist also through its unit cases. The platform has no usable simulation model of the RAM macros (fakeram7_128x64 is a black box and the fakeregfile_128x64 model ORs each write into the stored word), so the gate-level runs use models in dv/gate that follow the flop versions of the wrappers. No top-level test has run on the whole block's netlist. Instead the synthesized netlist of every unit passes one top-level case with make gate-top in all four instances (table above), itc_ctl since the start-up fix of the checkers (known issue 24). The build and run of the largest, itc_acq with 99,100 cells, took 21 minutes and 8.9 GB on the shared machine. Verilator 5.052 mis-evaluates the sequential primitives of the platform's Verilog cell models. With them, the itc_led netlist in place of the RTL gave LED_RESULT 0x28090009 in test_listen.py target_one_decision_time against 0x28030003 from the model, and in a unit-level comparison of the netlist with the RTL under the same listen sweep the netlist wrote other ADE counts from the first integration pair on and committed its result two cycles late. Icarus on the same cell models and Verilator on cells built from the Liberty functions both matched the RTL in every written ADE word and in the result, so make gate-top builds the cells from the Liberty files. make gate builds its cells the same way for the itc_tx unit cases, and an inverted flop-driven output of the netlist (tx_pulse_pos[1] or tx_fine_delay[0], on a copy outside the repository) fails all 7 of them.
11. Lines still missed by the full instrumented run include the saturation arms of functions, which Verilator 5.052 counts as missed when an if arm ends in return, the live first-path take in itc_ctl_res, which needs the first-path result in the cycle of the timestamp commit, and a dwell that passes in the closing scan cycle of itc_acq_tl.
12. The formal harnesses read internal signals to make the proofs inductive, replace AES by the identity and cut the RAMs to free outputs. The CIR engine proof leaves out the sequence pass and the first-path reads of bank 1 after it, its cover job at depth 14 does not reach the OWE state of the owed lanes (a run to depth 24 was stopped when each step took twice as long as the one before), and it assumes that a word loses at most two tap labels in one visit (skipped labels at least four lanes apart). The CIR proofs assume that first-path reads come only while a receive owns the banks, which a_fpd_owned checks in simulation.
13. Rows 4 and 8 of the mutant table are waived as equivalent, with their reasons in dv/mutants/waivers.tsv. Rows 39 and 40 were drawn after the tracking cases passed. Row 14 left the table when its line in itc_sfd changed with the start flush, and row 41 was drawn from the start-of-frame unit in its place. It survived the existing sfd cases, because the averages see acc_done at least 9 cycles after the last count, and done_right_after_count in dv/unit/fpd catches it.
14. .ci/run needs about 150 CPU-minutes, so on two cores it takes 79 minutes, 41 minutes inside CI's two-hour limit, and on eight cores 30.2 minutes, just over the half-hour aim of the requirements. Those runs predate the top-level cases for the DC offset, resets in every phase, the full-scale accumulation, the long sweep, the invariant at L = 8, 16 and 64 and the sequence tolerance, which add about 12 CPU-minutes to make test, and have not been repeated on an idle machine since. This state of the design, with the listen and seeded-restart cases added since, passed .ci/run in 32.8 minutes on eight cores shared with two layouts in detailed routing. Lint, test and elab take 15.5 minutes on eight cores against the ten-minute aim. The instrumented itc_tb build (about 15 CPU-minutes) is the longest step that cannot be split, the two 1,000-packet ranging cases of the model take about 10 CPU-minutes each, and a mutant row of a unit without a unit testbench recompiles most of the top-level model. Verilator's --inline-mult 1, which shares one class among the four instances, cut the C++ compile by only 4%, saved no mutant recompile and changed a checker outcome, so it was left out.
15. The older model-only case test_rx.py test_prompt_ahead_of_first_symbol no longer reaches a tap-p lane ahead of the first symbol start with the present tracking latency and stays xfail. test_rx_b2b.py tap_p_ahead_of_first_symbol reaches that condition through the RTL and agrees with the model, and so do a turnaround receive after a receive and a transmit without an abort and a receive accepted in the first cycle after the earlier receive ends (turnaround_after_receive, receive_in_first_accepted_cycle). The last one failed until the CORDIC of the carrier loop was cleared at every start, because an angle still in flight from the earlier receive counted toward the new carrier seed and raised seeded one symbol early.
16. After an aborted sweep the ADE window reads PSLVERR until the next complete sweep, because the ADE memory has one copy.
17. A DE sample delay of 0 or 1 ns is accepted, although at that delay none of the comparator models of the listen specification shows the bit by its capture edge in every lane. The block then captures the value that led_de held before, as test_listen.py de_delay_below_comparator_limit shows.
18. A timebase step in the last 16 cycles before chip 0 of a transmit, or during the frame, moves the pulses with it. Such a step comes with tb_sync, which marks the operation TS_INVALID.
19. Some waits have no bound in the block and end only by an abort, a reset, a timebase jump or, for a running receive, another error (interface specification, Operations and Receive sequencing). A receive, transmit or listen started at tb_sync waits for tb_sync. A receive with RX_PRE_TIMEOUT and RX_FRAME_TIMEOUT both 0 waits for a preamble, and one with RX_SFD_TIMEOUT and RX_FRAME_TIMEOUT both 0 waits for the start-of-frame pattern after a detection, a false one on noise included. A receive with RX_FRAME_TIMEOUT 0 whose expected sequence or payload group never comes waits for it. The specification leaves these bounds to firmware, which sets RX_FRAME_TIMEOUT for every receive with a sequence or a payload.
20. The control unit pulses a receive abort at every end of a receive and starts no unit in the cycle of an abort or the cycle after it (control specification, Ends and restarts), and itc_ctl_chk asserts this at the command outputs in every test. The faults of a start without an abort found in itc_trk, itc_acq, itc_cir, itc_fpd and itc_sts (design review, X2 to X5 and X8) therefore cannot be reached through itc_top and are tested on the unit testbenches only.
21. The abort-and-restart test checks the fall of rf_rx_on after a committed payload only against the bound that the specification gives. After an abort late in a frame the next receive often locks onto the rest of the aborted frame and is closed by an abort of its own, so no result group of it is compared. When the restart follows the abort by fewer than 12 cycles and the last receive also ends by an abort, a missing ABORTED of the first abort would not be seen. The random sequences use L = 8 and 16, two sequence blocks and at most two payload bytes.
22. make test runs the cases of its short files in groups of up to six in one pytest process, so state that one case leaves in Python could reach the next case of its group. The long files, the model statistics and every top-level file with long cases run one case per process. A new long file has to be added to SLOW_TESTS in the Makefile to run that way.
23. The model of the CIR engine does not end the owed lanes of tap p − 1 at a sequence cycle in a whole receive, because the model accumulates before the sequence is known. This differs from the RTL only in a frame that is already CIR short. No top-level latency case has owed symbols.
24. The bound checkers could fire on the random start-up state. A synchronized reset that is already low at time 0 never falls, so the flops it resets, the enables of the checkers among them, keep their random start values until the first clock edge, and the assertions of that edge were evaluated on them (a_peak_range of itc_trk with the Verilator seed 1 on the RTL alone, and then a_ready_low_in_reset of itc_ctl, which checks the reset itself). The testbench now turns the assertions on at the falling clock edge after the first rising edge, which the harness places inside the reset, and the itc_trk, itc_sts, itc_tx and itc_led checkers also hold their checks while their reset is low. On the RTL, test_smoke.py passes with the seeds 1 to 8 and 20261220, and test_rx.py single_path with the seeds 1 and 2. test_startup_seeds.py runs the start-up with the seeds 1 to 4 in make test, in about 10 s of process time on the shared testbench build. With the netlist of make synth UNIT=itc_ctl in place, make gate-top UNIT=itc_ctl passes its two cases with the default seed, and test_startup_seeds.py and test_smoke.py pass in the same build. The other netlist builds were not run again with other seeds.
25. A timebase jump without tb_sync after a listen result has committed leaves the hand-off of that result valid, with its phase on the old timebase, until the next listen start. A receive started with the listen window then ignores detections outside a window around a phase that no longer lines up, as the acquisition specification states for the window, so it is expected to end by a timeout. The listen specification does not say what a jump does to a committed hand-off, and the control unit does not tell the idle listen unit of the jump. This was found by reading the RTL, and no test runs it. Firmware that sees TB_JUMP has to listen again before a receive with the window.
