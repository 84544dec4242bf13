Design review
=============

The plan was reviewed before any design work by readers who had no part in it and were given only the requirements and the plan. Each row is a fault they showed with a concrete case, the fix now in the design, and the test or run that covers it. A row whose covering test does not exist yet says so, and the gap is in the known-issues list of the README.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 32 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - L = 127, peak placed at tap 2, first path 3 ns earlier. The searchback returns tap 1015 and the timestamp comes one symbol (65,024 units) late. With L = 31 the sequence code switch at tap 0 correlates tap 246 with the previous block's code.
     - high
     - fpd reports the signed offset d = ((fp − p + N/2) mod N) − N/2, the timestamp uses p + d, and the sequence code switch sits at lag p − N/2.
     - test_rx[searchback_wrap], test_sts.py early_ghost_through_tap0_clears_flag and genuine_path_through_tap0_keeps_flag (make test)
   * - R2
     - M = 4 with pattern (+1, 0, −1, −1). Sign changes read as π in the carrier product, the 0 symbol gives a random angle and the match fails. An accumulation that ends inside the pattern takes in pattern symbols silently.
     - high
     - Every loop update and the sfd reference are weighted by the ternary decision of their symbol and skipped at 0. At the match, an accumulated symbol at or after marker − M symbols ends the frame with CIR_SHORT.
     - test_rx[pattern_zero_minus], test_rx[cir_short], test_rx_track.py loops_follow_weighted_pattern_decisions (make test)
   * - R3
     - 64-symbol preamble at 12 dB per symbol leaves about 1.7 mrad/µs of frequency error, so over 64 sequence blocks and a 127-byte payload the phase walks about 2 rad and polarities invert.
     - high
     - The loops keep running through the sequence, and dem tracks the residual carrier phase decision-directed.
     - test_payload.py payload_after_k64_at_40ppm and sequence_and_payload_across_wrap, test_rx_track.py test_loops_hold_after_sequence_blocks (model) (make test)
   * - R4
     - L = 127, K = 64, 127-byte payload. The timestamp reaches the registers about 22,000 cycles after it is computed. STS failure returned the block to idle and left the old flag. A refused start aborted the running frame.
     - high
     - Results commit in groups (timestamp and first path, sequence, payload), each with its status bit and frame number. Sequence and CRC outcomes and BUSY do not end the frame.
     - test_control[start_while_busy], test_rx[commit_timing], test_sts.py commit_order_and_end, test_payload.py crc_failure_keeps_groups (make test)
   * - R5
     - A code starting (0, +1) sends the first pulse 512 units late. A target 1 µs in the past, read as unsigned, waits about 17 s.
     - high
     - Chip 0 is scheduled at T − 512·k0, an all-zero code is refused, and (S − now) is read as signed so a past target flags TX_LATE.
     - test_leading_zero_chips, test_lead_boundaries, test_targets_half_a_wrap_away, test_refused_configurations in test_tx.py (make test)
   * - R6
     - 40 ppm at L = 127. A per-symbol µ step biases each correlation by about +20 ps, and a slip at tap 0 splits the prompt between two lags.
     - high
     - µ ramps per sample at the tracked rate, the integer part moves into the framing only at the prompt lag's window start, and accumulation starts after the rate is seeded.
     - test_rx_track.py clock_offset_plus_40_slips_at_prompt (make test)
   * - R7
     - Ts 44, Tw 30, tstep 5, dump 2, reset 2, DE delay 8 was accepted, but on downward passes the DE sample and reset land inside the next int_plus.
     - medium
     - A listen start is refused unless Ts − Tw − 2·tstep holds the DE delay, the reset pulse and one capture cycle, and Ts + tstep − Tw holds the dump pulse.
     - test_gap_rule_boundaries in test_listen.py, test_control[config_checks_refuse] (make test)
   * - R8
     - L = 8 with the peak late in the symbol. The first sequence lags enter the adder trees before the match and are correlated with the preamble code.
     - medium
     - The switch sits at lag p − N/2, and the decision path reaches the coefficient select within N/6 cycles.
     - test_sts.py switch_on_time_with_late_peak (make test). The switch path takes 14 cycles against ⌊N/6⌋ = 21 at L = 16, and the sequence check is refused below L = 16 (F4)
   * - R9
     - W = 32, B = 2, 40 ns half-symbol. 32 serial products need 32 cycles against 13.3 available.
     - medium
     - Three complex multiply-accumulates per cycle, and a half-symbol shorter than 8·(B − 1) + W ns plus the dem pipeline is refused.
     - test_payload.py short_half_symbol_refused, dv/unit/dem (make test)

The 24-bit accumulation holds 1,024 symbols only with a 7-bit correlator input (1,024 · 127 · 64 = 8.32M against 8.39M), which the design keeps. The reviewers recomputed and found no fault in the listen decision time, the CIR RAM access rate, the first-path and timestamp cycle budgets and the macro sizes.

Second review
-------------

A second reading of the plan against the requirements found four more cases. Nothing was run for it. The result of each on the design is in the last column.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 32 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - Noiseless path half a sample off the grid, DLL gains 1/8 and 1/256, 30 accumulated symbols and the marker 8 symbols later. The CIR holds the path position averaged over the accumulation (about +36 ps), the true offset at the marker is about −61 ps, so the timestamp is about 6 units late.
     - high
     - The timestamp refers the first path to the mean of symbol start plus µ over the accumulated symbols, extrapolated to the marker at the tracked clock rate, instead of the marker's own start and µ.
     - test_rx_track.py marker_reference_half_sample_off_grid (make test)
   * - S2
     - 30 dB over 54 accumulated symbols. The frequency seed is off by about 0.23 rad per symbol in each instance and the loop settles during accumulation, so the CIR phase is about 12 degrees from the phase reported at the marker.
     - high
     - The block reports the NCO phase averaged over the accumulated symbols, with the centre time of the accumulation and the frequency, so that software refers all four phases to one time.
     - test_rx_track.py first_path_phases_referred_to_one_time (make test)
   * - S3
     - K = 1, p = 4, a ghost 12 ns before the peak in the sequence only. Its lag lies before tap 0 of block 0, is never stored, and the flag stays set.
     - high
     - Sequence accumulation starts with the coefficient switch, at lag p − N/2 of block 0, and runs K·N lags into the same tap addresses. The first N lags write without reading.
     - test_sts.py early_ghost_through_tap0_clears_flag (make test)
   * - S4
     - Frame sent from counter 100 with K = 4, then a turnaround receive with no new start. Either the receiver expects 100 to 103 again (a replay passes) or it runs on to 104 (a missed frame leaves it behind for good).
     - high
     - Every frame takes an explicit starting counter from the KEY window, one for transmit and one for receive, and a start whose counter range overlaps one already used under the same key is refused with CFG_ERR.
     - test_sts.py counter_refusals (make test)

Review of the changed plan
--------------------------

The fixes S1 to S4 changed the plan, so the changed plan went to a reader who had no part in it and was given only the requirements and the plan. Its faults and their fixes are below. Each rule is in the specification of its unit.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 32 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - F1
     - L = 127, 64 accumulated symbols, the timebase wraps after symbol 31. A plain mean of the 40-bit starts is 2^39 units off.
     - high
     - Sum signed differences from the first accumulated start and add it back modulo 2^40.
     - dv/unit/fpd averages_tracked, test_rx_track.py clock_offset_minus_40_wrap_in_accumulation (make test)
   * - F2
     - 260 kHz residual carrier at L = 127. The wrapped phase words wrap eight times in 32 symbols, so their mean is meaningless.
     - high
     - Average an unwrapped phase counter that integrates the frequency word, then reduce to one turn.
     - dv/unit/fpd averages_tracked, test_rx_track.py clock_offset_minus_40_wrap_in_accumulation at 320 kHz and L = 31 (make test)
   * - F3
     - L = 127, p = 0. The sequence start tap 508 lies in the middle of word 63, so word 63 is half write-only and half accumulate in two different blocks.
     - high
     - Start at the word-aligned lag ⌊(p − N/2)/8⌋·8 modulo N.
     - test_sts.py ghost_in_start_word_clears_flag (make test)
   * - F4
     - L = 8. The coefficient switch has 10 cycles after the last pattern prompt, and the tree, decision and match take about 12.
     - medium
     - State the bound ⌊N/6⌋ cycles and refuse the sequence check below L = 16.
     - test_sts.py short_code_with_sequence_refused (make test)
   * - F5
     - 40 ppm, L = 127, K = 64. The framing slips twice during the sequence, and a fixed K·N lag count puts the path at p ± 2 in bank 1 only.
     - medium
     - Bank 1 follows the tracked framing like bank 0.
     - test_payload.py payload_after_k64_at_40ppm (make test)
   * - F6
     - 1,024-symbol packet with the accumulation 990 symbols before the marker. A rate one step of 2^−8 off gives 3.9 units.
     - medium
     - Hold the rate to 2^−12 unit per symbol and test the long packet at 40 ppm.
     - test_rx_track.py long_packet_rate_hold and test_long_packet_rate_hold_model (make test)
   * - F7
     - 100 kHz NCO word, 32 symbols, centre 20.5 symbols before the marker. The marker phase differs from the average by 30 degrees.
     - medium
     - Report the phase at the accumulation centre, computed from the marker phase and the constant frequency until the loop exists.
     - dv/unit/fpd averages_tracked, test_rx_track.py centre_phase_of_fixed_word (make test)
   * - F8
     - A gain step at accumulated symbol 10 of 32 leaves symbols 0 to 9 in the sums, and a mean over 48 symbols needs a divider whose rounding was not stated.
     - low
     - Restart the sums with bank 0 and divide by shift-subtract with round-half-up.
     - dv/unit/fpd averages_tracked, test_rx_track.py centre_sums_restart_after_gain_step (make test)
   * - F9
     - Transmit at counter 1000 and then at 0. Overlap alone must accept this and remember both ranges, which needs unbounded state.
     - medium
     - One monotonic high-water mark per key, shared by transmit and receive.
     - test_sts.py counter_refusals (make test)
   * - F10
     - A reset halfway through a 64-counter transmit leaves the sent counters unmarked if a range counts as used only at the frame end.
     - medium
     - Mark the range at the accepted start. A key write and a reset clear the mark, and firmware owns uniqueness across key loads.
     - test_sts.py counter_refusals (make test)
   * - F11
     - A range starting at 0xFFFF_FFE0 of a 32-bit counter wraps to 0x1F and passes an overlap compare.
     - low
     - Refuse a range that wraps the 128-bit counter.
     - test_sts.py counter_refusals (make test)

Review of the acquisition change
--------------------------------

Acquisition was changed so that the first lag to pass the Trigg-Leach test only opens a scan of the next symbol, and the lag with the largest e_f becomes the candidate. The changed plan went to a reader who had no part in it. Its cases worked by hand and with a short Monte Carlo of its own are below.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 32 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - A1
     - Receiver opened exactly at the first preamble symbol at the target SNR. The scan symbol uses up the one symbol of margin, so 2.3% of preambles at L = 127 and about 36% at L = 8 acquire later than 8 symbols. With the receiver listening at least one symbol before the preamble the worst case was 7.2 symbols.
     - high
     - None yet. The target is measured with the receiver listening before the preamble and counts 8 symbols from the first preamble symbol. Keeping the maximum of the previous block of N lags beside the running maximum would remove the scan symbol.
     - test_acq_opening.py (model, both openings at L = 8 and 127), sidelobe_first and scan_end_dwell in dv/unit/acq (make test); see C3 and G1
   * - A2
     - Receiver started ten symbols before a noiseless packet. With y = 0 every lag has e_f = e_a = 0, and 0 ≥ λ·0 passes, so acquisition locks on silence.
     - high
     - Already handled: a lag passes only with e_f > 0 as well as 16·e_f ≥ λ·e_a, in the first pass and in the dwell, so a silent lag never passes.
     - dv/unit/acq (noise and hold cases), test_acq_handoff.py long_silence_before_packet (make test)
   * - A3
     - First pass at p − 1 at high SNR. The first dwell lags around the candidate are returned in the same or next cycle as the last scan lag, before the candidate is registered.
     - medium
     - The dwell starts in the returned cycle that ends the scan, and a dwell lag returned earlier is not counted. The dwell passes on any of the three lags, so a candidate at the start of the scan still has two.
     - test_noiseless_acquisition_on_peak and test_rx[noiseless_l127_peak] in test_rx.py, scan_end_dwell in dv/unit/acq
   * - A4
     - Listen window of 64 lags at L = 127. Counting only window lags makes the scan last 16 symbols, while scanning all lags can pick a stronger reflection outside the window.
     - medium
     - The scan lasts one symbol of returned lags, and only lags inside the listen window can become the candidate. A scan without such a lag resumes the search.
     - sidelobe_first and scan_dropped in dv/unit/acq, test_listen.py window_against_reflection and handoff_to_acquisition (make test)
   * - A5
     - A 12 dB gain step inside the scan at the target SNR picks a noise lag in 7 of 300 runs.
     - low
     - A held cycle during the scan drops it, and the search waits for the next arm, as in the dwell.
     - scan_dropped in dv/unit/acq, test_acq_handoff.py gain_step_in_scan (make test)

Code review of the receive, listen and transmit paths
-----------------------------------------------------

The RTL of the receive, listen and transmit paths was read as a block to tape out. Its findings and what was done about each are below.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 32 25

   * - Id
     - Finding
     - Severity
     - Fix
     - Covered by
   * - C1
     - The correlator's 1,018-sample delay line and the adder-tree stages load on an enable, and ASAP7 has no enable flop, so every one of about 16,000 line flops carries a multiplexer.
     - medium
     - The delay line, the trees and the output data registers run on a clock gated by itc_clk_gate, which loads them in exactly the cycles the enable did. use_lag and sym_start stay in the line words, because a separate delay of the same depth holds as many flops. itc_acq fell from 132,532 to 96,312 cells.
     - make synth UNIT=itc_acq before and after, and the bit-exact cases of dv/unit/acq (make test)
   * - C2
     - At L = 127 without noise ε saturates and ties the peak with its neighbours, so acquisition hands off one sample early.
     - high
     - ε is scaled down by G = max(0, ⌈log2 L²⌉ − 8) bits instead of saturating, and its bounds stay inside 24 bits for every L and κ.
     - noiseless_l127_peak in dv/unit/acq, test_acq_handoff.py noiseless_l127_peak_tap and noiseless_l127_exact_handoff (make test)
   * - C3
     - A receiver opened on the first preamble symbol loses the scan symbol (review A1).
     - high
     - The detector keeps the maximum of the last complete block of N lags, and a scan winner at that tap that hits counts as the first dwell symbol.
     - test_acq_opening.py (model, both openings), scan_end_dwell in dv/unit/acq (make test). With this change alone, 458 of 500 preambles opened at the first symbol acquired within 8 symbols at L = 127 and none at L = 8. The target is met with G1's fix
   * - C4
     - With odd PG the last int_minus ends after T0 + 2·PG·N·Ts, and a late timed listen start began at once.
     - medium
     - The last pass always runs downward, so every PG takes exactly 2·PG·N·Ts with every pair once, and a timed start at or more than 64 units in the past reports LISTEN_LATE and runs no sweep.
     - test_listen.py odd_and_full_gain_sweeps (PG 1, 2, 7 and 63) and late_timed_starts (make test)
   * - C5
     - make test ran its files one after another, about ten minutes on eight cores.
     - low
     - make test runs one pytest per test file, as many at once as the machine has cores.
     - make test; the CI time is in the README
   * - C6
     - The whole block was to be synthesized once after C1 and C2.
     - low
     - The flattened block kept ABC busy past an hour, so the whole block is now mapped module by module (hierarchical synthesis in syn/config.mk). It has 525,477 cells and meets 3.0 ns at the slow corner before placement with +616 ps on the data paths. The reset recovery paths are not buffered before placement and are not counted.
     - make synth
   * - C7
     - itc_sfd multiplied the outputs of all three lanes by the scaled reference in every cycle and selected the prompt lane afterwards, so six 14 × 29-bit multipliers served one prompt per symbol. Four more multipliers formed the reference power and the scaled reference, which change at most once per symbol, and each of the three mean dividers negated its dividend and its quotient with full-width adders and held the quotient beside the dividend.
     - medium
     - The prompt lane is selected first and only its value is multiplied, in the next cycle, so one multiplier pair remains and the match still comes 3 cycles after the prompt lane, which keeps the switch path at 14 cycles against 19 at L = 16. One multiplier forms the two squares and the two scaled terms of the reference in turn and settles 6 cycles after an update, against at least 20 cycles between prompts. The divider takes a negative dividend as its complement and inverts the quotient, and the quotient bits shift into the dividend register. Every port keeps its values and cycles, and the cases listed compare them with the model. itc_sfd fell from 56,570 to 42,280 cells. Its worst path is still the marker rate product from the configuration input, which was not changed, and its slack moved from +157 ps to +565 ps with the new mapping. The projection path has +1,184 ps.
     - make synth UNIT=itc_sfd before and after, test_sfd.py and test_sfd_avg.py with the new divider cases against floor division, a_reference_settled in the bound checker (it fired on a copy with a wrong square), test_sts.py switch_on_time_with_late_peak, test_rx.py pattern_zero_minus and cir_short, test_rx_track.py centre_sums_restart_after_gain_step
   * - C8
     - The CIR proofs assume that first-path detection reads the banks only while a receive owns them, and no simulation check held it. The itc_cir unit testbench broke it by reading the banks on the word port after abort.
     - low
     - itc_cir_chk asserts it (a_fpd_owned), and the unit case idle_stream reads the words under a start with an empty stream.
     - every test that binds itc_cir_chk. dv/unit/cir (all cases), test_rx.py searchback_wrap and noiseless_l127_peak (make test)
   * - C9
     - With repeated taps in two visits in a row, or a skipped tap label in three visits in a row, the fixed seven-cycle write distance puts an engine write and an engine read of bank 1 in the same cycle, and the write wins. A 24-cycle formal trace reached it. Late slips at least one symbol apart never produce the pattern, but nothing enforced that.
     - medium
     - The write is issued at s7 and moves to s8 when an engine read of its bank or a moved write falls in that cycle. Every visit of 6 or more lanes then keeps the bank ports free, whatever the spacing of slips, and a word buffer still holds its word at s8. The checker also asserts that no buffer is loaded while an earlier write from it waits (a_buffer_written).
     - make formal (cir_engine, k-induction with repeats at any spacing and skipped tap labels at least four lanes apart). With the write fixed at s7 or at s8 the induction fails on a bank collision
   * - C10
     - The engine proof was bounded at 32 cycles from reset. Reads begin only after the first symbol (at least 21 cycles), so it checked about ten cycles of traffic and at most one repeated tap, and it had no first-path reads.
     - low
     - The proof is by k-induction at depth 12, which holds for receives of any length, and first-path detection may read bank 0 from the acc_done cycle on.
     - make formal (cir_engine)
   * - C11
     - The CIR and Viterbi harnesses cut their RAMs by module name, but read_slang flattens the design, so the cut matched nothing and the proofs ran with the RAMs modelled. Yosys warned and the jobs passed.
     - low
     - The jobs cut the read data of the banks (u_dut.bank_rdata) and of the survivor RAM (u_dut.u_survivor.rdata) instead.
     - make formal, with no warning in the model logs
   * - C12
     - Line coverage stood at 90.4%, with 123 missed lines in the generated table itc_trk_table_pkg, and no test reached the rate limit of ±2^20.
     - medium
     - The top-level builds record no point inside a package function, and the unit build that does has no itc_trk_carrier, so the reciprocal table is excluded with that reason and compared row by row with the model. New cases hold the rate at both limits through itc_top and saturate the pending step at both signs on the trk unit testbench. The DLL integrator case failed until the fault of C14 was fixed. Four more cases take single arms that the last run missed: input cycles without valid in the scan and the first dwell symbol of itc_acq_tl, the noise threshold of itc_fpd at its limit and a first path moved below tap 0, and the saturation count of itc_rxin at 65,535.
     - test_rate_limits.py, test_trk_table.py, test_rx_saturation.py, dv/unit/trk/test_trk_limits.py, dv/unit/acq/test_acq_gaps.py, dv/unit/fpd/test_fpd_limits.py
   * - C13
     - The DE player of the testbench held each bit until the next pair, so a capture one or more cycles late went unseen, and the listen tests ran at a DE sample delay of 5 ns or more.
     - medium
     - The player follows each of the three comparator models of the listen specification, shows the bit until the capture edge and its inverse afterwards, and counts the bits that missed their edge. The listen tests run at 2, 3 and 5 ns, the smallest delay of each model, and one nanosecond below, where the previous value must be captured.
     - test_listen.py shortest_de_delay and de_delay_below_comparator_limit (make test)
   * - C14
     - At −300 ppm with dll_rate_shift 8 and carrier_shift 4 (L = 31), the first DLL update has eq = −519. The model takes Rd to +2^20 and the rate to +2^20, but the RTL takes Rd to −2^20, so the symbol record shows a rate of −176,055.
     - high
     - Fixed. The rate step in itc_trk_dll is now an arithmetic shift of the signed error, so a negative error gives a negative step, and the RTL takes Rd to +2^20 as the model does.
     - test_rate_limits.py dll_integrator_at_limit (make test)
   * - C15
     - The upsampling FIR of itc_fpd_interp filtered I and Q of a position in the same cycle on 16 multipliers of 24 x 13 bits, and the two threshold products had a multiplier each, though both run twice per receive.
     - medium
     - I and Q of a position pass one set of eight multipliers and one adder tree in consecutive cycles, and one multiplier forms the peak product after the peak pass and the noise product after the noise pass. Every result stays bit-exact. The first-path result comes 26 cycles later, T = L + n2 + n3 + n4 + 106, which is 397 cycles at worst against the 400 of the specification. itc_fpd fell from 64,206 to 49,081 cells.
     - dv/unit/fpd against fpd_reference.py with the cycle of every result, longest_search for the worst case, test_rx.py searchback_wrap, make synth UNIT=itc_fpd
   * - C16
     - itc_trk_carrier formed the carrier rate F·rate_ratio/2^32 from four 17 x 17 products in one cycle, once per symbol.
     - low
     - Two multipliers take the low half of F in one cycle and the high half in the next, and the last stage adds the three terms. The rate keeps its cycle c_d + 20 and every bit. itc_trk fell from 80,785 to 78,460 cells. The worst path of the unit runs from the start command to the symbol counter of the framing both before and after, and its slack went from +245 ps to +183 ps with no change to that logic.
     - test_rx_track.py clock_offset cases, which compare CLOCK_OFFSET and the stream labels with the model, mutant row 40 on the new line, make synth UNIT=itc_trk
   * - C17
     - itc_dem_soft scaled and rotated both halves of a payload symbol in the same cycle, with eight 12 x 9 multipliers and four saturating shifters, though a symbol lasts at least 16 cycles.
     - low
     - Half 0 passes one scaler and one rotator a cycle ahead of half 1. The magnitudes stay per half, because the amplitude of the first symbol needs both before any half is scaled. The soft pair comes at m + 19 and the add-compare-select at m + 20, one cycle later, and θ is still updated before the next symbol is rotated. itc_dem fell from 58,075 to 54,418 cells.
     - dv/unit/dem (soft pairs bit-exact with the model at the new cycle), test_payload.py loop_back_short_payloads and the noisy cases, make synth UNIT=itc_dem
   * - C18
     - itc_trk_dll formed the in-phase and quadrature products of the early-late error on two 15 x 14 multipliers in the same cycle, once per symbol.
     - low
     - One multiplier forms the in-phase product and then the quadrature product, and the sum follows a cycle later. The DLL result comes one cycle later, and itc_trk_loops holds it one cycle less, so the pending load keeps its cycle c_d + 20 and every bit. The bound checker asserts that no DLL event arrives while the multiplier still serves the previous one (a_dll_event_spacing).
     - dv/unit/trk (all cases), test_rx.py noiseless cases, test_payload.py loop_back_short_payloads, make synth UNIT=itc_trk
   * - C19
     - itc_trk_cordic ran its 14 steps on 7 pipelined stages, though it takes one vector per symbol. It had no clear, so a vector in flight at a start or abort could still deliver its angle to the seed of the new receive.
     - low
     - One round of two steps is iterated 7 times on one set of registers, with the shift and the arctangent selected by the round, and the angle still comes 8 cycles after the vector. start and abort now clear the round counter and the angle valid. The unit cases cordic_random and cordic_accuracy feed vectors 8 to 21 cycles apart, the shortest being the CORDIC latency and the longest the shortest symbol, and check each angle and its cycle against the model. The bound checker asserts that no vector arrives while one is in flight (a_cordic_one_vector). test_rx_b2b.py receive_in_first_accepted_cycle starts a receive while an angle of the earlier one is in flight, and it failed with seeded one symbol early until the clear was added. With C18, itc_trk fell from 79,032 to 73,394 cells. The worst path of the unit runs from the start command to a symbol number of the framing both before (u_frame.sym_count) and after (record_sym), and its slack went from +375 ps to +119 ps with no change to that logic.
     - dv/unit/trk cordic_random and cordic_accuracy, test_rx.py noiseless cases, test_payload.py loop_back_short_payloads, make synth UNIT=itc_trk
   * - C20
     - itc_dem_vit ran all 64 add-compare-select units in one cycle per trellis step, though a step lasts at least 16 cycles.
     - medium
     - 16 units update the states in four rounds, taking the target groups 0 to 15, 32 to 47, 16 to 31 and 48 to 63, so the first two rounds read the lower half of the metrics and the last two the upper half. The results of the first two rounds wait in a 32-metric buffer until their half has been read. Every metric and decision stays bit-exact. The survivor write and the step count move from m + 20 to m + 23, and every traceback and byte follows three cycles later. Soft pairs must be at least 4 cycles apart, which the checker asserts (a_pair_spacing). The formal harness counts a step in flight for its four rounds, and the cover job sends a soft pair every 4 cycles, the shortest spacing the decoder takes, instead of every cycle. At the 16 cycles of the specification the cover trace would need about 610 steps. The cover job checks from step 148 on and reaches both covers at steps 153 and 154 in 9 minutes of process time. itc_dem fell from 54,418 to 49,841 cells, and its slack went from +1,005 ps to +976 ps.
     - dv/unit/dem test_dem_vit.py (path metrics at every step against the model) and test_dem.py (dem_ctl_result at the new cycle), make formal (dem_vit, dem_vit_cover), test_payload.py loop_back_short_payloads, make synth UNIT=itc_dem

Review of the third changed plan
--------------------------------

The changes C1 to C4 and the new loops, interpolation, sequence and payload specifications went to a reader who had no part in them and was given only the requirements and the changed plan. The reader covered the acquisition, listen, key-window and payload-gap changes in depth and read the tracking, interpolation and payload specifications only in part.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 32 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - G1
     - L = 8 with W = 4, V = 2 and the receiver opened at sample 0 of the preamble. The fill takes 1.5 symbols, the first armed peak comes in symbol 5 or 6, and a confirmed scan still closes the dwell in symbol k + 3, so a path in the first half of the symbol needs 9 symbols. This holds at every L up to 11.
     - medium
     - The recommended settings depend on the code length (W = 2 at every L, V = 1 at L = 8 and V = 2 from L = 9), and a scan winner on the look-back tap or a tap next to it counts as confirmed (J1 to J4). Opened at the first symbol, 500 of 500 preambles acquire within 7 symbols at L = 8, 9 and 16 and within 6 at L = 127, with no false alarm in 1e7 noise lags at each setting.
     - test_acq_opening.py and test_rx_acq_target.py (model, L = 8, 9, 16 and 127, both openings), scan_confirm_wrap in dv/unit/acq (make test)
   * - G2
     - The gated clock of the correlator replaces explicit load enables, and its insertion delay on paths from the ungated coefficient registers is not in the pre-placement slack.
     - medium
     - The clock gate is a wrapper like the RAMs and synchronizers, listed with its behaviour in the control unit's wrapper table. The timing after clock-tree synthesis has not been run for itc_acq.
     - make synth UNIT=itc_acq (before placement only)
   * - G3
     - The switch budget at L = 16 is ⌊(N/2 − 7)/3⌋ = 19 cycles, not ⌊N/6⌋ = 21, and the match latency was stated differently in the acq and sfd specifications.
     - low
     - The match now comes 3 cycles after the prompt lane, and the switch path is 14 cycles, inside 19.
     - test_sts.py switch_on_time_with_late_peak (make test)
   * - G4
     - PAY_CFG1 holds a gap of at most 65,535 ns, but the payload rule G ≥ 8·L·K + 1,200 needs 66,224 ns at L = 127 and K = 64, so such a receive with a payload is refused although both fields are legal.
     - low
     - PAY_CFG0[27:24] holds bits 19:16 of the gap, so G reaches 1,048,575 ns.
     - test_control.py config_checks_refuse (66,224, 66,223 and 1,048,575 ns), test_sts.py payload_after_k64_at_l127, gap_above_16_bits in dv/unit/dem (make test)

Review of the reference restart and the payload gap
---------------------------------------------------

Two changes went to a reader who had no part in them and was given only the requirements and the changed plan: the start-of-frame reference restarts at the first prompt taken after the loops are seeded (the reference built before the seed stopped matching the prompts at large clock offsets, so about 13% of ranging packets gave no timestamp), and the payload gap gains four bits in PAY_CFG0 (G4). The reader found no fault in the gap change and worked the restart through a gain step in the seed cycle, a gain step before the match, the loops off, an abort and a restart.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 32 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - H1
     - 16-symbol preamble, L = 127, 0 ppm, M = 8, match_min = 8, pattern starting with −1. The seed comes from prompts 11 to 15, so the first seeded prompt is pattern symbol 0. It is decided +1, the reference comes out inverted and the pattern never matches, so the receive ends by the SFD timeout instead of CIR_SHORT.
     - medium
     - Later fixed in the design. A negated pattern found over windows that start at or after the seeded restart ends the receive as CIR short (reviewed as L1, L2, L4 and L5).
     - test_rx_short_preamble.py (model and itc_top), the negated cases of dv/unit/cir/test_sfd.py (make test)
   * - H2
     - Two receives back to back. If the first seeded prompt were found from a remembered seeded bit, the second receive would never restart its reference.
     - low
     - The restart flag is cleared by start and abort, and the checker allows one restart per receive.
     - seeded_restart in dv/unit/cir/test_sfd.py (four receives on one bench), a_restart_once in itc_sfd_chk
   * - H3
     - The architecture said the reference starts at the first symbol after the seed, doc/sfd.rst at the first seeded prompt, which differ by one symbol when the seed rises between the symbol start and the prompt.
     - low
     - Both say the first prompt taken after the seed.
     - the documents
   * - H4
     - L = 8, K = 0, a 127-byte payload at 1,000 ns per symbol and G = 1,048,575 ns. The last payload symbol lies 32,837 symbols after the marker, so the 16-bit test (k − M) mod 2^16 < 2^15 lets the loops update again on payload decisions.
     - medium
     - The sequence end is sticky until the next start or abort, in itc_trk and the model.
     - test_sequence_end.py (model, the reviewed layout and one with bursts on the prompt lag) and the sequence-end case of dv/unit/trk, which runs itc_trk 2^15 + 64 symbols past the marker (make test), and one receive through itc_top at L = 8 to 3,309 symbol records past marker + 2^15, bit-exact with the model (dv/tests/long_receive.py, make long-receive)

Review of the neighbour-tap confirmation
----------------------------------------

To meet the acquisition target with the receiver opened at the first symbol, the recommended settings became W = 2 at every code length and V = 1 at L = 8, and a scan winner on the look-back tap or a tap next to it modulo N counts as confirmed. Opened at the first symbol the first path falls between taps N − 1 and 0, which lie in different blocks, so an exact tap match failed in 125 of 500 preambles at L = 8 and 88 of 500 at L = 127. The change went to a reader who had no part in it.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 32 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - J1
     - The target is met at L = 8 without the tolerance as well, so no target run would notice a neighbour computed without the wrap (b = 63 giving 64, never tap 0).
     - medium
     - A unit case with a noiseless first path split over the wrap in both directions and a winner two taps away that must not confirm, and cover points for a confirmation across the wrap.
     - scan_confirm_wrap in dv/unit/acq (make test)
   * - J2
     - At L = 9 to 16 with W = 2 and V = 2 an unconfirmed scan lands exactly on symbol 8, and a front-end hold of 17 cycles instead of 13 at L = 9 pushes it to symbol 9.
     - low
     - L = 9 and 16 are measured with both openings, and doc/acq.rst gives the hold for which the settings hold (32 cycles at L = 8, 16 at L = 9, 53 at L = 16 and 645 at L = 127).
     - test_acq_opening.py (model)
   * - J3
     - L = 8 with one ADC cycle without valid between the look-back block and the scan. The taps count lanes, so the split peak reappears on taps 3 and 4 and the scan is not confirmed.
     - low
     - None. doc/acq.rst states the cost, which is one dwell symbol.
     - none
   * - J4
     - The failure rates of the exact match given with the change disagreed with its own figures.
     - low
     - The measured counts are used.
     - the documents

Review of the slip hysteresis
-----------------------------

With the reference restart in place, an early slip on the first seeded prompt or slips that alternated late and early around a delay near a sample boundary made one noiseless invariant position read −4.00 units and cost 9 of 1,000 ranging packets their timestamp (review B1 names the cause). The slip rule first gained a hysteresis of a quarter sample. The reader who had no part in it found two faults, and the rule that was built is the fix of both.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 32 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - K1
     - Hysteresis of 1/4, L = 127, dll_prop_shift = 1, rate −2^21. The update sample leaves θ at 1.24, the next base is 1.736 and a step of 0.293 gives v = 2.029, which wraps the 34-bit θ to −1.97 and turns a late slip into an early one. The record mu overflows.
     - medium
     - The pending DLL step saturates at ±(2^30 − 1) (below a quarter sample) and the rate at ±2^20 (244 ppm), so v stays inside (−1, 2).
     - the bound checker's θ, mu and rate rules in every test with the loops on
   * - K2
     - Noiseless, 0 ppm, L = 31, path 20/64 sample ahead of the acquired peak lag. The DLL pulls in only after the seed, so to reach θ = −0.31 it crosses −1/4 and takes an early slip inside the accumulation, with the mislabel of B1.
     - high
     - The hysteresis is half a sample. A pull-in from 0 to any target in (−1/2, 1/2] then takes no slip, and a steady clock offset slips as often as before.
     - test_rx_track.py test_invariant_grid_model (model) and the invariant positions through the RTL

Review of the skip lane, the start flush and the negated pattern
------------------------------------------------------------------

Three changes went to a reader who had no part in them and was given only the requirements and the changed plan. The early slip moves to the lead sample one sample ahead of tap p and marks it with a skip lane, so the tap count advances by two and every used lag carries its own label (the fix of B1). Every start flushes the receive path like an abort, so a turnaround receive or a receive started in the first accepted cycle takes nothing from the earlier one. A receive whose reference restarts inside the start-of-frame pattern ends as CIR short when the negated pattern is found (the fix of H1). The reader simulated the framing lane by lane at N = 64, 72, 80 and 128 for every p with random slips and found every used lane labelled with the lag it holds, the CIR bank schedule free of collisions and the record times within one rate step of the sampling time.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 32 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - s = (0, +1, 0, −1, +1, 0, 0, −1), M = 8, match_min = 6, L = 127, pre-seed prompts turning by 90° per symbol and the seeded restart on symbol 8. The window of symbols 1 to 8 agrees with the negated pattern in 6 places, so a 64-symbol preamble ends as CIR short at symbol 8.
     - high
     - A window counts for the negated pattern only when its first decision was made at or after the seeded restart and after the last held clear.
     - negated_before_restart in dv/unit/cir/test_sfd.py, test_rx_short_preamble.py (model and itc_top)
   * - L2
     - s = (−1, −1, −1, −1, +1, +1, +1, +1), match_min = 7. Three symbols into the pattern the window agrees with the negated pattern in 7 places, so every noiseless frame ends as CIR short.
     - high
     - T_neg = max(match_min, 1 + the largest negated count over the M + 1 noiseless windows of preamble followed by the first j pattern symbols), formed from the configuration at start. Above M the negated pattern is never found.
     - negated_clean_preamble in dv/unit/cir/test_sfd.py, test_rx_short_preamble.py halves_pattern_long_preamble
   * - L3
     - An early slip samples no lag p − 1 in its symbol, so tap p − 1 holds one symbol fewer per early slip against an exact symbol count. With K = 1 and an early slip in the block, that tap of the sequence CIR is 0.
     - medium
     - None in this change. The specification states the shortfall and the straddle of the lags ahead of p. At +40 ppm and L = 127 the shortfall moves a noiseless timestamp to +3.89 units in one four-instance position, above the 3-unit invariant. The owed lanes (T rows) removed the shortfall from the preamble CIR, and the sequence CIR keeps it, which the known issues list.
     - test_rx_slip.py invariant_plus_40_second, test_offset_invariant_grid_model (make test). The owed lanes of the review below remove the shortfall from the preamble CIR
   * - L4
     - With a zero in a pattern of −1 symbols, s = (−1 ×7, 0) and match_min = 6, T_neg is 8 and a seed on symbol 0 ends as CIR short, where the plan said SFD timeout. A seed on a 0 pattern symbol had no stated outcome.
     - low
     - The limits are restated with the L2 threshold, including zeros and a seed on a 0 symbol.
     - negated_zero_symbol in dv/unit/cir/test_sfd.py
   * - L5
     - An SFD timeout in the cycles around the negated result had no defined outcome, and both STATUS bits could be set.
     - low
     - A timeout up to cycle m + 7 ends the receive as SFD_TIMEOUT, and one in cycle m + 8 loses to the CIR-short result. Exactly one bit is set.
     - test_rx_short_preamble.py timeout cases (model and itc_top), negated_abort_boundary in dv/unit/cir/test_sfd.py
   * - L6
     - The checker rule "starts N − 1 apart exactly when an early slip lies between them" fires falsely at p = 0 and p = 1.
     - low
     - The symbol [A, B) has N − 1 samples exactly when its lead lies in [A, B) for p ≥ 1 or equals B for p = 0.
     - itc_trk_chk in every test, frame_slips_l8 and frame_slips_l31 in dv/unit/trk
   * - L7
     - The acquisition specification required an abort before every start while tracking allowed a turnaround start without one, and the flush lists missed cir_acq_tl and sfd_acq_match at itc_acq and fpd_sfd_result at itc_sfd.
     - low
     - A start without an abort is allowed. Every unit ignores all its receive-path inputs in the cycle of start or abort and clears every valid flag, and the checkers cover the whole flush window.
     - restart_mid_frame in dv/unit/cir/test_sfd.py, the restarts without abort in dv/unit/trk, test_rx_b2b.py (make test)

Code review of state across operations
--------------------------------------

The RTL was read unit by unit for state of one operation that reaches the next: valid flags, counts, sums, loop states and results, in multi-cycle pipelines, shared multipliers, averages, sticky flags, RAM reads in flight, registered outputs and handshakes, at a start after an abort, a start in the first cycle after an abort or after the end of the earlier operation, and a start without an abort. Each unit's specification lists what it keeps and what clears it (State across operations), and each bound checker tags what enters the unit with the operation it belongs to. The control unit pulses a receive abort at every end, so at itc_top every receive start comes at least two cycles after an abort. A start without an abort is still allowed at the units (L7).

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 32 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - X1
     - itc_rxin. A receive aborted while the settle level of its gain update is still low, and the next receive started just as that level rises (in its start cycle or the one after), took the old low as the answer to its own update pulse. Its gain loop left SETTLE_LOW at once, the hold ended after three or four cycles in place of S + 4, and the samples were passed unheld, and measured when the gain loop runs, while the new code still settled.
     - high
     - SETTLE_LOW ignores the settle level in the pulse cycle and the two after it, which still show the port before the pulse. Normal operation keeps its timing, and the model is unchanged. The bound checker asserts that an update pulse holds its own cycle and the four after it.
     - test_rx_restart_settle.py abort_in_start_settle (make test), which failed before the fix on the two instances whose earlier settle level rose in the start cycle and in the cycle after it, and passed on the two others
   * - X2
     - itc_trk. On a start without an abort the stream of itc_rxin in the start cycle still belongs to the earlier receive, and itc_trk passed it on as valid eight cycles later. Control aborts every receive at least two cycles ahead of a start, so itc_top never shows it, and the sample cannot complete a valid correlator span.
     - low
     - The input of the start cycle is taken as invalid. The bound checker counts operations along the eight stream cycles and asserts that no valid cycle or record leaves with the count of an earlier one.
     - restart_without_abort in dv/unit/trk (make test), which failed before the fix on that assertion
   * - X3
     - itc_acq. After a start without an abort the CIR engine still returns Trigg-Leach lanes of the earlier operation for a few cycles, and the detector took them, which moved the block count of its look-back lag. itc_top never shows it, because control aborts first and the CIR engine flushes its return pipeline at abort.
     - low
     - Returns are taken only after the first valid lag of the operation has left. The bound checker asserts this and that a valid lag leaves no earlier than D + 9 cycles after the last start or abort.
     - restart_without_abort in dv/unit/acq (make test), which failed before the fix on that assertion
   * - X4
     - A start without an abort in itc_fpd left the pass reads in flight, the word reductions and the interpolation running, because only abort flushed them. With acc_done of the new receive soon after, the interpolation still busy with the old job ignored the new one, and the new result took a wrong first path (fp_tap 28 for 30 at L = 8). Not reachable at itc_top, where an abort always comes first.
     - low
     - Start drops the reads in flight and flushes the word reductions and the interpolation like abort.
     - start_while_running and abort_every_phase in dv/unit/fpd, a_read_current and a_interp_idle in itc_fpd_chk (make test)
   * - X5
     - A receive start without an abort in the three cycles of the sequence check of itc_sts let the old result out in the new receive. Not reachable at itc_top. The code channels, the core and its owner were read as well and are clean, since a stop of either direction cancels the job of that channel and no job starts in a command cycle.
     - low
     - A receive start cancels the check like an abort.
     - check_start_cancels in dv/unit/sts, a_result_current in itc_sts_chk (make test)
   * - X6
     - itc_sfd, itc_sfd_avg and itc_sfd_div were read in full: the prompt and decision pipeline, the reference and its shared multiplier, the history and the negated threshold, the record store, the phase unwrapping, the sums, the dividers and the result pipeline. Every input is ignored in the cycle of start or abort, and every flag, count and sum is cleared by them or loaded before it is read. No fault.
     - none
     - None needed.
     - The tag assertions of itc_sfd_chk on dv/unit/cir/test_sfd.py and the top-level tests (make test)
   * - X7
     - itc_dem, itc_dem_comb, itc_dem_soft and itc_dem_vit were read in full: arming, positions, half sums, amplitude and phase loop, metrics, traceback queue, survivor reads, bytes and CRC. Every control flag is cleared by start and abort. Window products taken in the cycle of a clear still reach the half sum in the five cycles after it, which the arming clears again before any half opens. No fault.
     - none
     - None needed.
     - restart_in_payload in dv/unit/dem, and the tag assertions of itc_dem_chk, a_half_current among them, on dv/unit/dem and the top-level tests (make test)
   * - X8
     - A start without an abort while itc_cir still runs a receive, which the flush rule of L7 allows, cancelled only the stream input. Stages s1 to s9 kept the earlier receive, so five Trigg-Leach returns with its tags reached acquisition after the start, and a bank write, acc_done or sts_done of the earlier receive could follow it. Through itc_top the control unit always aborts first and starts at least two cycles later, so the pipeline is empty there.
     - medium
     - A start cancels every stage, the write schedule and the done pulses in the same way as an abort.
     - start_without_abort in dv/unit/cir (restarts in the Trigg-Leach pass and just before acc_done), a_tl_current, a_write_current, a_late_write_current and a_done_current in itc_cir_chk
   * - X9
     - After a payload frame the transmit encoder stayed running at its last bit, and after a late payload frame it kept the symbol it had made ahead. A following frame without payload does not restart it, so with 40 bytes left in PAY_CFG0 it held or produced a symbol of the earlier frame. No section consumed it and the next payload start reset the encoder, and the control unit aborts every late transmit, so nothing reached the ports.
     - low
     - The encoder stops after the last tail bit and is cleared by the late decision as by an abort.
     - payload_then_plain_frame in dv/unit/sts (a_encoder_current fails without the fix), a_pulses_current and a_status_current in itc_tx_chk
   * - X10
     - itc_ctl was read for its pending start, turnaround, run flags, frame numbers, progress flags and timeout counters, the held first-path figures, the result groups, RX_BUF, STATUS and irq, and the unit commands after an abort or an error. No missing clear was found. fpd_pending_q and sfd_count_q have no clear and need none, and a transmit with TURN cancelled while it waits for tb_sync leaves turn_q set, which is never read before the next accepted start rewrites it.
     - none
     - None needed. The checker now tags the held first-path figures with their receive and requires every group commit, completion bit and unit start to belong to a running or fired operation.
     - a_first_path_current, a_rx_groups_in_run, a_completion_in_run and the start checks in itc_ctl_chk, on test_smoke.py, test_rx_b2b.py, test_control.py and test_listen.py
   * - X11
     - itc_led was read for its start decision stages, pair generator, strobes, DE capture stages, the ADE read-modify-write, maximum and searchback stages, the result and the hand-off. No missing clear was found. An aborted sweep leaves no strobe, DE write, result or hand-off, and a sweep aborted before its fire keeps the counts of the last complete sweep readable, as specified.
     - none
     - None needed. The checker carries the operation through the capture stages.
     - a_strobes_current, a_de_current and a_result_current in itc_led_chk, on test_listen.py
   * - X12
     - A receive with a payload that ended before its payload group committed, by an abort, an error, a timeout or a timebase jump, left the bytes it had decoded in RX_BUF until the next receive with a payload started. The specification allowed this, but it left a result of the ended operation readable.
     - low
     - The abort pulse of such a receive clears RX_BUF at the end of its cycle, one cycle after the end, when no decoded byte can be written any more. The payload section gives the cycle and what a read around it returns.
     - test_payload.py abort_in_payload_clears_rx_buf (fails without the fix), a_rx_buf_start_clear and a_rx_buf_end_clear in itc_ctl_chk (make test)
   * - X13
     - The synthesized netlists of itc_trk and itc_acq, started from an unknown state, left reset with valid 0 on their output streams but with the hold, framing and lane labels beside it unknown (trk_acq_stream from labels_pipe, acq_unit_stream from the output stages). Every consumer reads them only in valid cycles, so the whole block left reset known, but a unit port carried unknown control bits.
     - low
     - Reset clears labels_pipe in itc_trk and the output stages of itc_acq. The tracking and correlator reset rules say so.
     - make gate-reset UNIT=itc_trk and UNIT=itc_acq on the synthesized netlists (failed before the fix)

Review of the owed symbols of tap p − 1
---------------------------------------

A symbol with an early slip has no lane for tap (p − 1) mod N, so that tap of the preamble CIR held one symbol fewer per early slip (L3). The change makes it up from the symbols after the accumulation: the CIR engine counts the accumulated symbols without that lane, and a new state OWE takes the tap from later symbols in whole visits of its word until every tap holds exactly the programmed count. acc_done follows the last owed lane, and the CIR-short rule tests the new status field final_sym. The changed plan went to a reader who had no part in it and was given only the requirements and the changed plan. The reader worked the engine rules at p = 0, 1, 2, N/2, N − 2 and N − 1 with early and late slips in the first, the last and an owed symbol, acc_symbols of 1 and 1,024, a restart, an abort and a gap in OWE, the bank schedule and the first-path hand-off, and found them sound. The faults found are below.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 32 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T1
     - p = 0, L = 127, +40 ppm, 80 accumulated symbols, s(0) = −1, with the last owed lane on tap N − 1 of the last preamble symbol. That lane correlates the samples of the next symbol at a delay of −1, so tap p − 1 takes pattern symbol 0 with its sign, while the plan committed the frame. The same holds for the taps that the searchback reads below tap 0 when its window wraps.
     - medium
     - The CIR-short rule tests final_sym against one symbol earlier when p < min(sb_window, N − 1) + 4, which covers p = 0, the searchback window and the four taps ahead of the searchback tap. The firmware room rule counts the extra symbol.
     - test_rx_slip.py test_wrap_short_model (short with 97 preamble symbols, commits with 98) and wrap_short_l127 through itc_top, cir_short_owed in dv/unit/cir/test_sfd.py
   * - T2
     - K = 1, +40 ppm, L = 127, peak_frac 64. A block with an early slip leaves tap p − 1 of bank 1 at zero, and a path at p − 0.5 then gives d0 = 0 and d1 = −2, so the plan's statements that a missing block cannot create an earlier path and that a tolerance of 1 absorbs it were wrong. Over a grid of two-path channels the reader found |diff| of 2 or 3 in 367 of 2,208 cases.
     - medium
     - The statements are dropped. The specification states that bank 1 keeps the shortfall and that it can move the sequence first path by 2 taps or more, and it is a listed known issue. No change of the sequence framing was made.
     - make sts-tolerance (test_sts_tolerance.py), which gives the tolerance per K in the sequence specification (Setting the tolerance)
   * - T3
     - The plan's room rule acc_symbols + ⌈acc_symbols·N·ε⌉ + 1 is one symbol short at 40 ppm, L = 127 and 1,024 symbols (1,068 needed), and 83 short at 244 ppm (1,362 needed).
     - low
     - The interface specification gives ⌈acc_symbols / (1 − N·|ε|)⌉ symbols, one more for loop jitter and one more when the first-path taps wrap (T1).
     - Arithmetic in the interface specification, CIR short. The model runs at ±40 ppm in test_rx_slip.py fit the rule
   * - T4
     - The first-path budget of 400 cycles was stated from the end of the last accumulated symbol. With D owed symbols the result comes about D symbols later, 1,098 cycles after it in the plan's case of p = 40 and D = 3.
     - low
     - The interface and architecture specifications count the 400 cycles from acc_done, which follows the last owed lane.
     - first-path latency from acc_done in every dv/unit/cir case, including owed_taps_l8 and owed_taps_l16

Review of the listen result at the sweep end
--------------------------------------------

The listen result used to commit a few cycles after the last DE bit, 31 ns before the end of the sweep for the first listen target, so the target read as a window from 40 µs was missed. The result, the hand-off and the readable ADE memory now wait for the first cycle at or after the sweep end. The changed plan went to a reader who had no part in it and was given only the requirements and the listen and control specifications. The reader recomputed the first listen target (result cycle 13,334, 40,000 to 40,002 ns for a DE sample delay up to 31 ns, at most 40,028 ns at the largest delay the gap rules allow) and the bound of 16 cycles after the sweep end for N ≤ 64, and worked extreme settings, the three kinds of start and an abort, a reset, a window read, a register write, a refused start and a timebase jump in the wait without a fault. The faults found are below.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 32 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - E1
     - First listen target with the hand-off set, abort written with PREADY in cycle r − 2 of the result cycle r. The control unit ends the listen in r − 1 and drops the report, but the abort reaches the listen unit in r, when it is already idle, so the hand-off stays valid and the ADE window returns the counts of a sweep that committed no result. A timebase jump in r − 1 hands a phase on the old timebase to the next receive.
     - medium
     - The result takes effect only at the end of its report cycle, and an abort in that cycle cancels it. The hand-off and the readable memory follow from cycle r + 1. The interface specification gives the outcome of an end seen in r − 1 or earlier, in r and in r + 1 or later.
     - test_listen.py end_near_result cases abort_near_result and tb_jump_near_result (make test), itc_led_chk a_result_cancelled and a_handoff_only_from_result
   * - E2
     - The commit was stated as T0 + 2·PG·N·Ts, which adds nanoseconds to a timebase value in 1/64 ns, and a tb_sync step during the sweep moves that time while the unit counts cycles.
     - low
     - The interface specification gives the commit as a cycle count from the cycle whose tb_time holds T0, and the timebase form only for a sweep without a tb_sync step.
     - test_listen.py result_wait case result_cycle_exact (make test)
   * - E3
     - The outcome of an ADE window read set up next to the commit was not fixed, although the listen runs through the commit cycle.
     - low
     - A read set up in cycle r or later returns the new counts, and one set up earlier completes with PSLVERR.
     - test_listen.py end_near_result case ade_read_at_commit (make test), itc_led_chk a_read_refused_unless_valid

Hand-off at a timebase step and the DE sample delay bound
---------------------------------------------------------

A committed listen hand-off used to stay valid across a timebase jump, so a later receive with the listen window looked for a phase on the old time axis, and a DE sample delay of 0 or 1 ns was accepted although no comparator model of the listen specification shows the bit by then. A step of the timebase (a jump, or a tb_sync that loads another value) now drops the hand-off from the cycle after the step, a sweep that sees a step hands nothing off, and a DE sample delay below 5 ns is refused at start. The changed listen and interface specifications went to a reader who had no part in the change and was given only the requirements and the changed text. The reader worked a jump in cycles r − 2 to r + 40 of the report cycle r, at the start pulse and while a timed start waits, a load with tb_sync at the same places, a tb_sync that continues the count, a step during a receive that took the window, and the DE table of the three comparator models at 4 and 5 ns. No behaviour was left undefined. The faults found are below.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 32 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1
     - A timed listen (WHEN 1) with START_TIME 1,000 cycles ahead and a TB_JUMP 500 cycles after the command. The step table said that a step while a listen waits for its start time ends it without a start pulse, but the start pulse came in c + 1 and the listen waits inside the listen unit.
     - low
     - The row covers only a listen that waits for tb_sync, and a timed listen that waits in the listen unit falls under the rows from c + 1.
     - test_listen.py timebase_step case tb_jump_drops_handoff (make test)
   * - P2
     - A timed listen with a tb_sync load 500 cycles after the command. The text said the strobes stay on the old timebase, but the start is decided on the new one.
     - low
     - The strobes follow the timebase on which the start was decided, and nothing is handed off in either case.
     - test_listen.py timebase_step cases tb_sync_load_drops_handoff and tb_sync_load_at_start (make test)
   * - P3
     - TB_JUMP in r − 2. The text said that a step from s to r leaves the result, the ADE memory and the report unaffected, but the jump ends the listen through the control unit and cancels all three.
     - low
     - They are not affected by the step itself, and a step without tb_sync also ends the listen.
     - test_listen.py end_near_result (make test)

Review of the start-of-frame run
--------------------------------

A seeded restart inside the start-of-frame pattern, after the frame or on noise could commit a marker whole symbols late, because the reference of the decisions was then built from a pattern symbol of the wrong sign or from noise, and the accumulation taken after the restart lay in the same symbols, so the CIR-short rule could not see it. The search now counts only decisions made after the seeded restart and after each held clear, and a match needs a qualified run of decisions before its window: at least 16, with at most one of the first 16 and at most one in every 16 of all of them other than +1. The first window that reaches either threshold ends the search, and every stop that is not a qualified match is a refusal, reported as CIR short. The receive check refuses patterns that a window of the preamble, of silence or of either joined to the pattern matches within one small decision error, and a lock count above the accumulation count less 2. The rule went to a reader who had no part in it and was given only the requirements and the changed specification. The reader worked seeds 1 to 20 symbols ahead of the pattern and on every +1, −1 and 0 pattern symbol, silence, a sequence and a payload after the frame, gain steps early and late and accumulations of 1, 2, 8 and 64 symbols, by hand and with a symbol-level model written from the text (1,464,162 noiseless cases over every pattern up to M = 8 and 3,000 random longer ones). The fixes went to a second reader, who repeated the brute force on the changed text (1,188,566 cases) without a wrong marker and found the faults Q8 to Q12. Their fixes (the one-step rule into silence and the lock check) were not read again by a third reader. The faults of both readings are below.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 32 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - Q1
     - A restart on pattern symbol 1 of +1 +1 0 0 (SFD_MATCH 4) at L = 16, followed by a payload of zero bytes whose bursts are decided +1 in every framing symbol. The ratio of the whole run qualified after 190 payload decisions, and the marker came 204 symbols late.
     - high
     - The first 16 decisions of the run must hold at most one other than +1, so a restart that meets the end of the pattern or silence in them never qualifies. The spacing and silence rules of the payload layout keep a payload from passing for a preamble (interface specification, Configuration checks).
     - run_head in dv/unit/cir (itc_sfd unit bench), test_sfd_screen.py and make sfd-noise (model), test_payload_spacing.py and test_payload_pass_model.py
   * - Q2
     - A correctly seeded frame with +1 +1 0 0 at SFD_MATCH 4 and 12 dB per prompt. One 0 decision of pattern symbol 1 made the window that ends on pattern symbol 2 match, one symbol early (5.4e-3 of frames on the reader's model).
     - high
     - The receive check refuses a pattern when a window of the preamble running into it agrees in SFD_MATCH − 1 symbols and is one step off at some position, so one small decision error cannot reach SFD_MATCH ahead of the true window.
     - the pattern boundary cases of test_control.py config_checks_refuse, boundary_every_length in dv/unit/ctl, sfd_long_preamble.py test_weak_pattern_symbol (make sfd-long-preamble)
   * - Q3
     - L = 127, RX_ACC 40 with a lock count of 40. A gain step decided before lock reached the correlator after the last accumulated symbol, and its held cycle restarted the run about 9 decisions before the pattern, so a frame whose CIR lay in the preamble was refused.
     - medium
     - A lock count above the accumulation count less 2 is refused at start, so every gain step decided before lock reaches the accumulation while it runs and restarts it with the run. The first fix, keeping held cycles after acc_done out of the search, was withdrawn after Q9 to Q11.
     - test_control.py config_checks_refuse (lock counts 14 and 15 at RX_ACC 16), a_rx_lock_rule in itc_ctl_chk
   * - Q4
     - A false detection on noise with both timeouts at 0 ran past 65,536 decisions, where wrapping and saturating counters of the run give different answers.
     - medium
     - R and X stop at 2^16 − 1, and a run is not qualified once either has stopped.
     - test_sfd_restart.py test_run_stop_model (model only, known issue 23 of the README)
   * - Q5
     - A restart in noise followed by two gain steps before lock gives three chances of a wrong marker, not one.
     - low
     - The noise bound is stated per restart and multiplied by the number of restarts.
     - text (start-of-frame specification, Noise)
   * - Q6
     - The preamble budget named two seed symbols, but the carrier seed takes five prompts and the NCO latency (about six symbols), and the 17 symbols of the run count from the last gain step as well. The transmitter still accepts a 16-symbol preamble, which no receive can take.
     - low
     - The budget gives the seed of the loops and the count from the last gain step, and the transmit limit is stated as the format's.
     - text (interface specification, CIR short)
   * - Q7
     - The checks and the state table still named the negated match only, and a seed after the match was described although no match comes without a seed.
     - low
     - Refusal in the checks, the run counters in the state table, the sentence removed.
     - text (start-of-frame specification, State across operations and Checks)
   * - Q8
     - L = 120 with a code of 19 nonzero chips, a payload of 64 ns symbols with one-pulse bursts of constant data, and a restart on the last pattern symbol: each framing symbol holds several bursts whose despread sum is decided +1, so the limit stated for Q1 (more than half of the nonzero chips within the burst) was not the real one.
     - medium
     - The limit is stated as the despread projection of a payload framing symbol and is listed as a known issue.
     - known issue (README)
   * - Q9
     - −1 −1 −1 −1 0 0 0 0 at SFD_MATCH 8, pattern symbol 4 decided −1: the true window misses with 7 and the window one symbol later, the pattern running into silence, reaches 8 (2.0e-3 of frames at 12 dB on the reader's model).
     - high
     - The one-step rule also covers the windows of the pattern running into silence, counting only their pattern positions for the step.
     - boundary_step_into_silence in dv/unit/ctl, test_control.py config_checks_refuse
   * - Q10
     - With held cycles kept out of the search after acc_done, their 0 decisions still counted in H and X, so a step with a settle of two prompts refused the frame however long the preamble.
     - medium
     - Withdrawn with the first fix of Q3, since the lock check keeps held cycles ahead of acc_done.
     - as Q3
   * - Q11
     - With the reference kept across a held cycle after acc_done, a gain step down of 6 dB or more halves the prompts and every later decision is 0. Held cycles between the lane that ends the accumulation and acc_done still restarted the run.
     - low
     - Withdrawn with the first fix of Q3.
     - as Q3
   * - Q12
     - The checks, the state table and the receive steps row were still stale after the first fixes.
     - low
     - Updated.
     - text


Start-of-frame robustness
-------------------------

The items below were worked after the run was built. Each names what was found and what the design does now.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 32 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - V1
     - A restart on pattern symbol 2 of +1 +1 0 0 (SFD_MATCH 4) at L = 8 and 12 dB built the reference from noise, and one of four instances committed a marker 17.94 symbols late (+73,463 units). On the model 96 of 13,443 receives seeded inside the pattern did the same.
     - high
     - The run of the start-of-frame search (Q1 to Q12). The pattern itself is now refused by the pattern check, and +1 −1 0 0, which the check accepts, ends without a group in the same scenario.
     - test_sfd_restart.py zero_tail_timestamp, restart_on_minus_zero_tail, run_boundary and gain_step_restarts_run (make test)
   * - V2
     - No test covered seeds across the pattern and after the frame, with and without noise.
     - high
     - A noiseless screen of every seed from 20 before the pattern to 32 after the frame, and a noisy run of 10,000 receives at each of two SNRs. Ranging, acquisition and CLOCK_OFFSET were measured again with unchanged figures.
     - test_sfd_screen.py (make test), make sfd-noise, test_ranging_target.py, test_acq_opening.py, test_clock_offset.py
   * - V3
     - Noiseless receives with an accumulation of one symbol committed 8 units from the arrival. The cause is the first-path interpolation of a small CIR, which errs by up to 3.2 units for a quantized pulse off tap p, and the rounding of the filter, not the loops or the seed.
     - medium
     - An accumulation of fewer than 8 chips (RX_ACC times the nonzero chips) is refused, the lock check refuses RX_ACC 1, and the receive interface states the input level at which the bound holds. Normalizing the taps ahead of the filter is not built (known issue 21 of the README).
     - test_control.py accumulation_chip_minimum and test_chip_minimum_levels_model (make test)
   * - V4
     - With a 1,024-symbol preamble at the acquisition SNR, 6 of 400 model packets were lost. With the run in place 8 of 400 were, 3 to pattern symbols that noise takes past a threshold and 5 to a reference that turns over after a carrier seed with a frequency error of 6° per symbol or more.
     - medium
     - The noise losses are within the specification. The carrier seed fault is not fixed, and a seed from the sum of 16 products is proposed. A later run of the same setting lost one packet at L = 8 on the head of the run, whose first two decisions after the seed came out 0, which is a fault of the head and is not fixed either (known issue 22 of the README).
     - make sfd-long-preamble (test_lost_only_to_pattern_noise is an expected failure)
   * - V5
     - The model of a whole receive did not end the owed lanes of tap p − 1 at a sequence cycle.
     - low
     - The model ends them as the CIR specification gives, and the specification states what bank 0 keeps. Through itc_top a frame that owes lanes at the match is CIR short and ends before the first sequence lane.
     - owed_cut and sequence_in_run in dv/unit/cir, test_rx_slip.py owed_at_sequence_l127, test_ts_latency.py latency_l127_owed (make test)
   * - V6
     - The specification did not say how a listen phase lines up with a symbol longer than the longest Ts (L = 127).
     - low
     - The window repeats every Ts, so it lines up when Ts divides N, and firmware pairs the listen with the receive accordingly.
     - test_listen.py handoff_longer_symbol (make test)

Findings while building
-----------------------

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 32 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - B1
     - After an early slip, taps p to N − 2 of that one symbol are labelled one lag low, which biases the timestamp early at a positive clock offset (2.5 to 5.5 units at +200 ppm and L = 31).
     - high
     - The early slip acts at the lead sample one sample ahead of tap p and marks it with a skip lane, the correlator advances the tap count by two there, and the symbol makes no DLL update because it has no early lag (reviewed as L3, L6 and L7). Every used lag now carries its own label. Tap p − 1 held one symbol fewer per early slip (L3) until the owed lanes (T rows).
     - test_rx_slip.py (model labels against the arrivals, itc_top at ±40 ppm and L = 31 and 127), skip_lane_taps in dv/unit/acq, frame_slips_l8 and frame_slips_l31 in dv/unit/trk (make test)
   * - B2
     - A carrier seed weighted by the pattern decisions aliases above 31 ppm.
     - high
     - The seed is the mean of the first four unweighted products of consecutive prompts.
     - test_rx_track.py test_clock_offset_accuracy_model (model)
   * - B3
     - The rate integrator of the delay-lock loop added the error, which is positive feedback.
     - high
     - The integrator subtracts.
     - test_rx_track.py marker_reference_half_sample_off_grid
   * - B4
     - A low threshold puts the searchback tap up to 1.5 ns before the lobe peak, out of reach of a fraction of ±1 ns.
     - high
     - The first path is reported as the tap nearest the interpolated peak plus the fraction.
     - interpolation_bias and random_channels in dv/unit/fpd
   * - B5
     - The preamble first-path result was overwritten before the sequence check read it, and sts_done can arrive during the preamble passes at L = 16.
     - high
     - fpd holds both results until the next start and remembers an early sts_done.
     - sequence_bank in dv/unit/fpd
   * - B6
     - An idle tracking stream carries stale sym_start labels, and the payload receiver counted them, so it armed late and every payload failed its CRC.
     - high
     - Only framed cycles count.
     - test_payload.py short_payloads (make test)
   * - B7
     - dem and fpd disagreed by one tap on where the channel window starts.
     - medium
     - CHAN_LEAD in the package fixes the window at fp_tap − 1 for both.
     - dv/unit/dem
   * - B8
     - A late transmit left block 0 in the transmit code channel, which would stall a receive that followed.
     - medium
     - Any start clears the other direction's channel.
     - channel_restart_and_abort in dv/unit/sts
   * - B9
     - On the model, about 13% of the ranging packets at up to ±40 ppm gave no timestamp. The start-of-frame reference was summed over prompts that the clock offset turned from symbol to symbol before the carrier seed, so after the seed the decisions came out 0 or with the wrong sign and the pattern was never found.
     - high
     - The reference restarts at the first prompt taken after the loops are seeded (reviewed as H1 to H4).
     - test_ranging_target.py (model), test_rx_track.py clock_offset_plus_40_slips_at_prompt and clock_offset_minus_40_wrap_in_accumulation, seeded_restart in dv/unit/cir/test_sfd.py (make test)

Carrier gain after the seed and the head of the run
---------------------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 32 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - Y1
     - With a 1,024-symbol preamble at the acquisition-target SNR, 6 of 200 packets at L = 127 (numbers 51, 58, 78, 84, 110 and 174) were refused on the negated pattern. Their four seed products left 6.9° to 15° per symbol of frequency error, the young reference fell behind, its 0 decisions stopped the carrier updates and the loop settled with the reference inverted. Packet 175 at L = 8 was refused on the head of the run after decisions 1 and 2 came out 0 against a reference of one prompt.
     - medium
     - The carrier gain steps down after the seed, with products 5 to 15 taken unweighted at an eighth of the step, and the head of the run counts decisions 5 to 16. A gain of a quarter was tried first and turned a good seed bad at L = 8 (packet 41) through one noisy first product. The RTL has both.
     - make sfd-long-preamble (model, test_lost_only_to_pattern_noise), test_sfd_screen.py and test_clock_offset.py accuracy (model), gain_steps_down and gain_steps_to_six in dv/unit/trk, run_head in dv/unit/cir. No itc_top case with a 1,024-symbol preamble
   * - Y2
     - With carrier_shift = 20 the schedule takes the gain to 2^−20 only from product 2^20 on, so its product count has no fixed width, and the RTL would need a 21-bit count and leading-one to follow it.
     - low
     - The count k stops at 65,535 in the specification and the model, so the gain never falls below 2^−15. The recommended carrier_shift of 4 reaches its final gain at product 16.
     - gain_steps_to_six in dv/unit/trk covers the schedule up to 2^−6. No case reaches product 32,768
   * - Y3
     - A probe of 400 packets with a 1,024-symbol preamble and RX_ACC 64 at the acquisition-target SNR lost 6, 3 as CIR short on the negated pattern and 3 without a match. Y1 accounts for packets refused on the negated pattern or on the head, and its count of 7 in 400 does not match that probe.
     - medium
     - None yet. The packets lost without a match have not been examined under the stepped gain and the shortened head, and the only loss listed with its decision figures is packet 70 of make sfd-long-preamble.
     - Open
   * - Y4
     - The product count k had no width, clear or behaviour at a gain step. Left over from an earlier receive, it would take every product after the seed of a restart without abort at the final gain, and a 4-bit count would wrap at 16 and take gear products again from product 21, inside the run.
     - medium
     - k is the 16-bit register carrier_count, set to 5 by the seed update, stepped by every later update and stopped at 65,535. Start and abort clear it, and a gain step keeps it.
     - gain_steps_down and gain_steps_to_six in dv/unit/trk. No case restarts a receive with k above 15
   * - Y5
     - With M = 8, a restart on the last pattern symbol, three silent symbols and then a payload of constant data that projects above half the reference, decisions 1 to 3 are 0 and every later one +1. H stays 0, the run qualifies from R = 48, and a window in the payload can commit a wrong marker. The old head refused it.
     - low
     - None. The run cannot tell such a payload from a preamble, which the start-of-frame specification already gives as a limit. The limit now names the last five pattern symbols and gaps of up to four symbols.
     - Stated as a limit in the start-of-frame specification (Why the run). No case
   * - Y6
     - A restart 20 symbols before the pattern with decisions 1 and 2 at 0 has R = 19 and X = 2 at the true window, so the frame is refused as CIR short. Leaving decisions 1 to 4 out of H does not help runs below 32 decisions.
     - low
     - None. Leaving decisions 1 to 4 out of X as well would raise the noise bound of the run by about an order of magnitude.
     - Stated as a limit in the start-of-frame specification (Windows). No case
   * - Y7
     - The tracking specification still gave carrier_shift as the gain after the seed and based the clock-offset accuracy on a fixed-gain simulation with a one-product seed.
     - low
     - The carrier_shift row gives the final gain, and the accuracy names the model test that measures it.
     - test_clock_offset.py accuracy (model, make test)
   * - Y8
     - make abort-soak, player start 0x348f3b40, L = 8: a receive restarted while waiting for the pattern acquires on pattern symbol 3 of the frame before. Its accumulation lies in preamble symbols 6 to 21 of the next frame, but the four seed products of the carrier loop pair the last pattern symbol, the gap and the first preamble symbols, so the seed is 43.8° per symbol off. The run refuses the frame as CIR short, where the state before the run committed it 29.3 units from the arrival.
     - low
     - None. The refusal is kept, because a frame is received only when its own preamble holds the acquisition and the seed of the loops (receive interface, CIR short), and the run cannot tell the few such frames that would time correctly from the many that would not. The start-of-frame specification (Why the run) states the case.
     - test_sfd_seed_cases.py seed_across_frame_end, seed_across_gap and the control seed_after_frame_end

Receive faults at the ports
---------------------------

The cases below were found at the ports of the block, each breaking a rule of the requirements or of the interface specification. The changes of V1 to V4 were built before a reader who had no part in them reviewed them. That review came afterwards, and its findings are the W rows below.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 32 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - V1
     - L = 16, RX_PEAK 64, peak fraction 0x50, FPD_CFG1 127 or 1023, noiseless pulse half a nanosecond after a sample. The window clamped to N − 1 begins at tap p + 1, on the falling side of the peak's own pulse, and RX_TS is 21 to 55 units late with d = +1.
     - high
     - The searchback window is limited to N/2 − 1 taps in itc_fpd, in the wrap rule of itc_sfd and in the model. The longest search and the timestamp latency are measured again on the new worst case.
     - window_limit and longest_search in dv/unit/fpd, cir_short_owed in dv/unit/cir, test_receive_faults.py searchback_window_127 and searchback_window_1023, test_ts_latency.py
   * - V2
     - L = 8, CODE 1 0 −1 1 0 0 1 −1, RX_ACC 2, peak fraction 0x40, FPD_CFG1 16. The code's sidelobe one chip early is 0.6 of the peak, above the threshold, and RX_TS is 511 to 513 units early in every receive.
     - high
     - The receive start is refused with CFG_ERR when a nonzero periodic autocorrelation of the code at a chip lag inside the searchback window reaches the peak fraction, with a margin of 264/256 taken from the model (itc_ctl_code_check).
     - test_control.py config_checks_refuse, test_ctl_code in dv/unit/ctl, test_receive_faults.py code_sidelobe_quarter and code_sidelobe_at_limit
   * - V3
     - L = 16 to 24, K = 1, tolerance 3, noiseless single path, random key. The chip-spaced sidelobes of one random block pass the peak fraction of FPD_CFG0 in the sequence CIR, and STS_FAIL is set on a consistent frame.
     - high
     - The sequence pass takes the larger of the peak fraction and a floor by K·L, in steps of 1/16, that keeps a block sidelobe below it with a probability of 1 − 1e-6 per frame. A sequence with 0 < K·L < 28 is refused with CFG_ERR.
     - test_receive_faults.py one_block_at_l16, one_block_at_l24, sequence_chips_at_limit and sequence_blocks_at_limit_l16, test_sts.py short_code_with_sequence_refused, test_sts_short_codes.py
   * - V4
     - L = 127, dll_prop_shift 3, dll_rate_shift 18, RX_ACC 30, 47 to 50 preamble symbols, noiseless at 0 ppm. The accumulation is carried to the marker at a rate that holds the still-settling DLL integrator, and RX_TS is 7 to 10 units off.
     - high
     - The carry takes the rate of the marker record's NCO word through the ratio of symbol time to carrier period, which is the carrier loop's rate while it runs and the register word's when it is off. Only a result with a timestamp waits for the product. The unstable shifts are stated in TRK_CFG0 and the tracking specification.
     - test_rate_shift.py, test_receive_faults.py rate_integrator_settling, the sfd cases of dv/unit/cir
   * - V5
     - L = 127, +40 ppm, RX_ACC 8 to 16 from the first seeded symbol, an early slip in the accumulation. The slipped symbol's tap p − 1 is taken from a later symbol that the loop, still pulling in, samples at another delay, and its lags ahead of the slip point take most chips at the next lag. RX_TS is up to 4.88 units late.
     - medium
     - Bank 0 leaves out the lane of tap p − 2 ahead of the lead sample, which straddles the slip, and gives taps p − 2 and p − 1 of every symbol without a clean lane the mean of the clean lanes in the symbols on either side (itc_cir_slip), so OWE takes at most the symbol after the accumulation. The rule was reviewed before it was built (rows Z1 to Z4). The other straddling lags remain (README known issue 25).
     - test_rx_slip.py test_short_accumulation_invariant_model, test_short_accumulation_ideal_model, test_slip_tap_rule_model, short_early_acc8 and short_early_acc8_late, test_receive_faults.py early_slip_short_accumulation, the owed-tap cases of dv/unit/cir
   * - V6
     - A gain step decided in the last cycle of a receive, or a receive that ends in its start cycle, changes agc_gain with a pulse after rf_rx_on has fallen.
     - medium
     - The abort cancels the pulse of its own cycle, and agc_gain holds the code of the last pulse in a register of its own.
     - test_receive_faults.py timeout_at_gain_step and abort_at_receive_start
   * - V7
     - A unit input was taken as stable for 600 ps after the edge while the driving unit held for 20 ps, so most of every unit-to-unit hold path was checked by neither layout, and no port had a driving cell or a load.
     - medium
     - Every port of the block, a unit or a sub-module has a minimum input delay of 100 ps and a minimum output delay of −100 ps, a BUFx2 driving every input and 4 fF on every output. The interface specification gives the block's port timing.
     - make pnr and make pnr-report of the units in the README's layout table. The other units have no layout on these constraints (README known issue 8)

Review of the receive-fault changes
-----------------------------------

A reader who had no part in V1 to V4 worked cases through their specifications with a floating-point sketch of the first-path rules (raised-cosine pulses, no ADC quantization, Farrow filter, slips or carrier), after the changes were built. The rates below are estimates from that sketch, not runs of the model.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 32 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - W1
     - L = 127, K = 1, noiseless two-path channels of the tolerance target (later path 0 to 10 dB stronger, 0 to 4 ns behind). The sequence floor of 0x90 hides a first path more than 5 dB below the later path in the sequence CIR only, and 27 of 400 frames give a difference of 4, against the tolerance of 3 that the sequence specification gives for K = 1 without noise. 11% at L = 32, K = 1 and at L = 16, K = 2 (floor 0xF0). At a tolerance of 4 an early ghost of 6 ns is flagged in 72.5% of frames.
     - medium
     - The floor now applies only to taps more than five ahead of the sequence peak (row U2).
     - test_first_path_window.py weak_first_path_in_sequence and test_two_path_screen, make sts-tolerance
   * - W2
     - The carry to the marker uses the marker record's NCO word, so with the carrier loop off an NCO_FREQ that differs from the clock offset, or TRK_CFG1 left at 0 with the loop on (104 units at +40 ppm, L = 127, 40 symbols), misses the 3-unit bound although every check accepts the setting.
     - medium
     - The receive interface (Timestamp accuracy) now states that the bound needs TRK_CFG1 and, with the carrier loop off, NCO_FREQ to give the rate. No check refuses such a setting, because the block cannot see the true offset. README known issue 28
     - test_rate_shift.py and test_receive_faults.py rate_integrator_settling cover the loop on. No case with a wrong TRK_CFG1
   * - W3
     - L = 8, CODE 1 0 −1 1 0 0 1 −1, peak fraction 0x9F (accepted by the sidelobe rule), 30 dB accumulated peak-to-noise: 213 of 1,000 receives take the sidelobe one chip early, because the margin of 264/256 is 3.1% of the peak against a noise of about 2.2% per component.
     - medium
     - None. The receive interface (Timestamp accuracy) now states that the rule is set for noiseless input. README known issue 21
     - Noiseless boundary cases only (test_receive_faults.py code_sidelobe_at_limit)
   * - W4
     - L = 127, p = 600, FPD_CFG1 1023, paths at p − 4 (strongest), p and p − 510. The peak tap lies four taps ahead of p, and the window of N/2 − 1 from the peak reaches the path 506 taps ahead of it, which gives d = +506 and a timestamp one symbol late.
     - low
     - d is now formed from the peak tap (row U3).
     - test_first_path_window.py first_path_beyond_half_symbol, dv/unit/fpd offset_range_ends
   * - W5
     - At K·L = 32 the floor times the block chips is exactly 30, which a block sidelobe can equal, so a sidelobe at the threshold gives a bound of 1.9e-6 per frame instead of 1e-6 if it is taken.
     - low
     - None. README known issue 26
     - No case
   * - W6
     - The TRK_CFG0 row and the tracking specification said that the timestamp keeps its accuracy at the unstable DLL shifts. At dll_prop_shift 3 or more the proportional step cannot follow a rate integrator at its limit, and the model gives no timestamp at some such shifts.
     - low
     - The control unit refuses the unstable and underdamped shifts (row U1).
     - test_loop_and_interpolation.py loop_rate_boundary_l127, loop_proportional_boundary_l127 and test_loop_boundary_model

Review of the slip taps
-----------------------

A reader who had no part in the rule that takes taps p − 2 and p − 1 of an early slip from the neighbouring symbols worked it at N = 64 for p = 0 to 11, 62 and 63, RX_ACC 1 to 30 and 200 random slip patterns each, with a count of the rule of its own, before itc_cir was built.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 32 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - Z1
     - N = 64, p = 2, RX_ACC 5, early slip in symbol 2. The straddled lane is the first lane of the slipped symbol, which the symbol-start row handled, and the text updated it, so tap 0 held 6 symbols.
     - medium
     - The accumulation operator never updates a straddled lane, whichever row handles it, and the symbol-start rows update the counts first. The model already followed this reading.
     - test_rx_slip.py test_slip_tap_rule_model (p = 2, a slip in each symbol)
   * - Z2
     - p = 1, the slip in the symbol after the accumulation. After the owed hit at tap N − 1 the next lane, tap 0, opened a new visit of word 0, and acc_done came two cycles late.
     - low
     - OWE ends at the first lane after the closing visit, which is the visit that takes the last owed hit. The model was changed to match.
     - test_rx_slip.py test_slip_tap_rule_model (p = 1, slip after the accumulation)
   * - Z3
     - p = 0. The slip moves the next start onto the lead sample, so the slip taps lie in the symbol before the lead sample, not in the one that holds it, and the text named the wrong symbol.
     - low
     - The placement sentence and the owed-tap paragraph of the CIR specification name the symbol for p = 0 and 1.
     - test_rx_slip.py test_slip_tap_rule_model (p = 0)
   * - Z4
     - The receive interface, the start-of-frame and architecture chapters and the test plan still described the one owed tap.
     - low
     - Each now states the two slip taps.
     - None needed

Receive faults after the repairs
--------------------------------

The cases below were found at the ports of the block after the receive-fault changes. Their changed specifications were reviewed while they were built (rows D, M and N below).

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 32 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - U1
     - L = 127, TRK_CFG0 dll_prop_shift 6, dll_rate_shift 14, RX_ACC 16 to 28, a 64-symbol preamble, noiseless at 0 ppm. The delay-lock loop is unstable, the framing leaves the pulse before the pattern and three of four receives end with SFD_TIMEOUT (24 of 48 on the model), although every check accepts the setting.
     - high
     - The control unit refuses, with CFG_ERR, a loop with a proportional shift below 2 and a rate shift other than 0 below 2·dll_prop_shift + ⌈log2 N⌉ + 3, the bound at which the linearized loop with its delay of two or three symbols is stable and damped over the whole range of the discriminator slope (tracking specification, Loop stability).
     - test_loop_and_interpolation.py loop_rate_boundary_l127, loop_proportional_boundary_l127 and test_loop_boundary_model, test_rate_shift.py rate_shift_17_plus_40, rate_shift_17_minus_40 and rate_shift_15_at_limit
   * - U2
     - L = 127, K = 1, noiseless, a first path of 12 steps and a later path 8 dB stronger 4 ns behind. The floor of 0x90 on the whole sequence window hides the first path in the sequence CIR only, so d0 = −4, d1 = 0 and STS_FAIL is set.
     - medium
     - The floor applies only to taps more than five ahead of the sequence peak, where the chip-spaced block sidelobes lie. The six near taps take the preamble rule.
     - test_first_path_window.py weak_first_path_in_sequence, block_sidelobe_held and test_two_path_screen, dv/unit/fpd sequence_near_first_path and sequence_near_taps
   * - U3
     - L = 8, p = 40, acquisition held on a later path B, the CIR peak A at tap 16 and the first path C at tap 0. The window from A takes C, d = +24 and RX_TS comes one symbol late.
     - high
     - d = D(peak − p) + D(fp − peak) with D(x) = ((x + N/2) mod N) − N/2, so the first path is counted from the peak and lies in [−N, N/2 + 2].
     - test_first_path_window.py first_path_beyond_half_symbol, dv/unit/fpd first_path_beyond_half_symbol and offset_range_ends
   * - U4
     - L = 8, CODE −1 −1 0 0 1 −1 0 0, RX_ACC 3, a noiseless pulse of 30.04 steps 30 units before tap 0. The interpolation gives a fraction of −26 and RX_TS 4 units late. The ADC rounds every chip alike, so the error does not shrink with the accumulation, and the sinc filter missed by up to 5 units at 29 to 31 steps.
     - high
     - The upsampling filter is matched to the transmit pulse, with 12 fraction bits, and the eleven taps are shifted up ahead of it to fill 24 bits. The worst error at 29 to 31 steps is 2.25 units on the model. The latency is unchanged.
     - test_loop_and_interpolation.py interpolation_short_accumulation and test_interpolation_screen_model, dv/unit/fpd short_accumulation, quantized_pulse_levels and window_scaling

Review of the receive repairs
-----------------------------

A reader who had no part in U1 to U4 was given the requirements and their changed specifications while they were built, and worked cases with floating-point sketches of its own, not runs of the model.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 32 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - M1
     - A later path 8m − 5.5 to 8m + 0.5 ns behind the sequence peak puts its own block sidelobe at m chips on the near taps, where the floor would have held it. At K·L = 28 with a later path 6 dB below the peak, 4 to 6 % of noiseless frames move the sequence searchback tap at least 2 taps ahead.
     - medium
     - The sequence specification (Sequence threshold) states the band and the rates, and limits the noiseless tolerance of 3 at K = 1 to L = 127. README known issue 26
     - test_first_path_window.py test_two_path_screen[32] (xfail)
   * - M2
     - The bound on a near tap of a single path was summed as 0.134 + 0.06·f, which reaches 0.190 at f = 0xF0.
     - low
     - The specification gives the joint bound, at most 0.152 of the peak tap for every f up to 0xF0.
     - None needed
   * - M3
     - Later path 10 dB stronger and 4 ns behind at the worst phase: tap peak − 4 holds 0.249 of the peak and the sequence search misses the first path with four near taps.
     - low
     - Six near taps, peak − 5 to the peak.
     - dv/unit/fpd sequence_near_taps (path 5 ahead)
   * - M4
     - N = 1016, p = 40, two near-equal paths at lags −506 and −510. The preamble peak lies on one side of p − N/2 and the sequence peak on the other, so d0 = −510, d1 = 506 and diff = 1016 on a consistent frame.
     - low
     - None. Comparing D(d1 − d0) with the tolerance in itc_sts would remove it. README known issue 27
     - No case
   * - M5
     - p = 40, peak tap 24, W = 32, N = 1016. The searchback window wraps through tap 0, but the CIR-short rule of itc_sfd sets wrap from p < W + 4 only, so an accumulation that ends in the last preamble symbol can leave the first pattern symbol in the wrapped taps.
     - medium
     - None. README known issue 27
     - No case
   * - M6
     - p of 10 bits sign-extended would read p = 600 as −424 and move the timestamp by 1,024 ns.
     - low
     - itc_sfd and itc_dem take p with a zero sign bit.
     - dv/unit/fpd first_path_beyond_half_symbol (p = 600, first-path unit only)
   * - M7
     - The near test q < W − 4 underflows in 10 bits for W below 4.
     - low
     - The near test is written q + 5 ≥ W.
     - dv/unit/fpd sequence_near_whole_window
   * - M8
     - The STS_FP row named the single threshold, while the near taps of the sequence search use a lower one.
     - low
     - STS_CFG and STS_FP name both thresholds.
     - None needed
   * - M9
     - The near-tap residual was quoted at 5 ns, where it is rare. At K·L = 28 with a later path 3 dB below the peak the sketch gives 6 to 7 % at 3 to 4 ns.
     - low
     - The sequence specification quotes the band from 3 to 5 ns.
     - None needed
   * - N1
     - The 3-unit bound is stated for a pulse peak of 29 to 31 ADC steps, and the gain loop is not shown to settle a noiseless input inside that band for every code density.
     - high
     - None. The receive interface (Timestamp accuracy) states the bound at 29 to 31 steps. A sweep of the interpolation alone on the model, not a make target, holds it from about 19 to 35 steps with the matched filter. Where the gain loop settles was not measured. README known issue 21
     - dv/unit/fpd quantized_pulse_levels
   * - N2
     - A peak fraction below 0x30 passed the checks, and on noiseless input the searchback took the rounded leading sidelobe of the pulse about 3 ns early (19 to 43 of 3,000 draws at 0x28).
     - medium
     - The receive checks refuse a peak fraction below 0x30 with CFG_ERR.
     - test_receive_faults.py peak_fraction_floor, test_control.py config_checks_refuse and test_fraction_boundaries_model
   * - N3
     - The sidelobe rule 264·\|R(k)\| ≥ b·R(0) left 1/32 of a sidelobe against ADC rounding of up to 2.1 % of the peak, and 0.25 % of accepted L = 8 settings at b = 0x30 to 0x3F took a code sidelobe 2 to 3 chips early without noise.
     - medium
     - A receive is refused when 256·\|R(k)\| + 8·R(0) > b·R(0).
     - dv/unit/ctl test_ctl_code, test_receive_faults.py code_sidelobe_at_limit (0xA1 and 0xA2), test_control.py config_checks_refuse
   * - N4
     - The matched lobe merges a later path 2.5 to 3 ns behind with the first path (about 24 % of draws at 3 ns and 10 dB), where the text said a later path cannot pull the lobe search away.
     - low
     - The first-path specification limits the claim to later paths at least 3.5 ns behind. README known issue 21
     - dv/unit/fpd sequence_near_whole_window (xfail)
   * - N5
     - The sequence tolerance table was measured with the earlier filter and threshold.
     - low
     - make sts-tolerance was run again on the merged state.
     - make sts-tolerance
   * - D1
     - At L ≤ 13 the loop acts three symbols after the prompt, and the recommended setting (2, 0, 4) is linearly unstable at a discriminator slope above 2.47, where the loop holds a limit cycle of 0.27 to 0.47 sample.
     - medium
     - None. The tracking specification (Loop stability) states the limit cycle and the timestamp bound measured with it, and the recommended setting stays accepted. README known issue 28
     - No case at the highest slope
   * - D2
     - The first rule, a rate shift of at least dll_prop_shift + ⌈log2 N⌉ + 4, bounded stability but not damping. At (8, 22) and L = 127 the loop rings for about 7,900 symbols.
     - low
     - The rate shift must be at least 2·dll_prop_shift + ⌈log2 N⌉ + 3, one step above the damping bound that was suggested, because an accumulation of 32 symbols at (2, 16) and L = 127 still gave one receive 3.26 units off on the model.
     - test_loop_and_interpolation.py test_loop_boundary_model

Layouts of the receive repairs
------------------------------

The layouts of the units that the receive repairs changed found the faults below. The serial sidelobe check went to a reader who had no part in it and was given only the requirements and the changed plan, and its faults are rows L3 to L10.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 32 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - make pnr UNIT=itc_ctl mapped itc_ctl to 180,590 cells. The sidelobe check formed the chip products of all 64 lags every cycle and took about 120,000 cells of the whole block's 766,870, more than the 24 GB of the layout machine can route.
     - high
     - The check runs a pass of eight lags a cycle, starts again on any change of the fields it reads and is current ten cycles after the change. A CMD write waits for it, at most 10 wait states. itc_ctl maps to 62,218 cells.
     - dv/unit/ctl test_ctl_code (pass_end, restart_mid_pass and the rule cases), a_rule and a_pass_length of itc_ctl_code_check_chk, make formal (ctl_apb, ctl_apb_cover), make synth UNIT=itc_ctl
   * - L2
     - The itc_dem layout had −17.1 ps of hold at BC at the write data of a Viterbi survivor macro (wdata_in[44]), because the flow repairs hold at WC only and the macro asks 50 ps.
     - medium
     - itc_dem is laid out with a hold margin of 40 ps (HOLD_SLACK_MARGIN in syn/config.mk).
     - make pnr UNIT=itc_dem, make pnr-report
   * - L3
     - A start of a new pass in the cycle in which the second stage judges the last lags of the pass before could let that judgement set the result of the new pass.
     - medium
     - A start clears the refusal and the done flag with priority over the second stage, and the stage-one figures of the start cycle carry no valid bit.
     - dv/unit/ctl restart_mid_pass at offsets 1 to 9
   * - L4
     - From an unknown state out of reset the done flag could be high with a random result, and a CMD write in the first cycle would be judged on it.
     - medium
     - Every register of the pass is reset, and the first cycle out of reset starts a pass.
     - dv/unit/ctl pass_end, a_pass_length
   * - L5
     - Comparing the raw CODE window with a masked copy would start a pass in every cycle when a chip from L on is nonzero, and hold a CMD write without bound.
     - medium
     - The copy and the compare both take the decoded code with the chips from L on passed as zero, and the interface text says that only a chip below L starts the check again.
     - dv/unit/ctl rule cases, interface specification, Register port
   * - L6
     - The start rules count from the access cycle, which a wait moves away from the first cycle of the access phase.
     - medium
     - The access cycle is named as the cycle in which PREADY is high.
     - interface specification, Register port
   * - L7
     - The wait was first stated as a lower bound only, and after reset it is one cycle shorter.
     - low
     - PREADY of a CMD write is high in the first cycle of its access phase or in cycle w + 12, whichever is later, and the first cycle out of reset takes the place of cycle w + 1.
     - dv/unit/ctl pass_end
   * - L8
     - A check with a reset of its own would hold a CMD write across that reset and past 64 wait states.
     - low
     - Does not apply. The check and the completer share one reset.
     - None needed
   * - L9
     - A formal assumption that the result is current again within 11 cycles at all times would remove traces of back-to-back CODE writes from every APB proof.
     - low
     - The assumption holds only while a CMD write is in its setup phase or held, and a proof asserts that no other transfer is held.
     - make formal (ctl_apb, ctl_apb_cover)
   * - L10
     - Every CMD write waits, an abort included, so an abort right after a change of the code comes up to 10 cycles later.
     - low
     - None. The register port states it.
     - interface specification, Register port
   * - L11
     - The itc_ctl layout of the serial check fails in clock-tree synthesis. Its result and status inputs go straight to flops, so hold repair at WC must delay each by the insertion delay of the unit's tree less the 100 ps of the port hold budget (−355 ps at 30%, −313 ps at 45% before repair). At 30% the repair stops at its buffer limit, and at 45% and 38% 203 and 435 of the 11,619 and 13,770 hold and input buffers cannot be placed beside the ports.
     - high
     - None. A port hold budget that follows the clock latency of the driving side at WC would remove most of the buffers. README known issue 8
     - make pnr UNIT=itc_ctl (fails)

Codes and payloads that pass for a preamble
-------------------------------------------

Rows P1 and P2 are faults found at the ports after the layouts above. Their fixes went to a reader who had no part in them and was given only the requirements and the changed plan, and rows P3 to P6 are that reader's findings. P7 is a finding of the layout that followed.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 32 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1
     - L = 8, code 1 0 0 0 −1 0 0 0 (R(4) = −R(0)), RX_ACC 4, a noiseless single path. Every receive with p from 32 to 63 that committed gave d = −32 and RX_TS about 2,048 units early, and about one receive in five ended by the SFD timeout. The code equals the negation of its shift by four chips, so the CIR holds a copy of the path of equal magnitude 32 taps away, and the peak pass takes the lower tap.
     - high
     - The shift rule of the receive checks refuses a code with |R(k)| = R(0) for some k from 1 to ⌊L/2⌋. The serial sidelobe pass already forms those lags and adds one compare each, so the CMD wait is unchanged.
     - test_code_shift.py, the shift cases of dv/unit/ctl (test_ctl_code.py)
   * - P2
     - L = 16, code 1 1 1 1 1 and eleven zeros, a payload of 128 ns symbols with bursts of five, 60 bytes of zeros but for 0x3C and 0x1F, and a receive without a payload opened after the frame's pattern. The receive took a run in the payload and matched the pattern in the data, committing RX_TS 388.6 payload symbols behind the marker. Every check accepted both sides.
     - high
     - The spacing rule S ≥ 3·N + 32·(B + 1) leaves two of any twelve framing symbols of a payload untouched by a burst, so no restart in a payload passes the head of the run whatever the data, and the silence rule G ≥ 8·L·(K + 2) + 8 ends the head of a restart in the pattern. Both apply to the transmit and to a receive with a payload, and they imply the earlier half-symbol rules, which are dropped.
     - test_payload_spacing.py, test_payload_pass_model.py (model)
   * - P3
     - L = 8, the accepted code 1 0 0 0 −1 0 1 0, W = 16 and b = 16 with a noiseless path. The rounded leading lobe of the pulse, 10 % to 15 % of the peak 2 to 3 ns ahead of it, crosses a threshold of b·peak, and the searchback lands about 3 ns early.
     - high
     - None needed. The peak fraction rule already refuses b below 0x30, which lies above that lobe at every fractional delay.
     - test_receive_faults.py peak_fraction_floor
   * - P4
     - An all −1 pattern of 16 symbols was taken to be refused by the pattern check at every SFD_MATCH, because its window running into silence agrees in 15 and is one step off.
     - low
     - Does not apply. The check counts a one-step difference only at pattern positions of that window, and the one here is silence, so the pattern starts with SFD_MATCH 16, as the argument assumes.
     - dv/unit/ctl boundary_step_into_silence
   * - P5
     - 1 0 0 0 −1 0 1 0 was given as accepted, but at W from 25 to 31 the sidelobe rule tests k = 4 and refuses it below b = 0xB3.
     - low
     - The example now says that only the shift rule passes it.
     - dv/unit/ctl shift_example
   * - P6
     - A restart in the last 15 preamble symbols has a true window with a run below 16, and the argument did not cover its later windows, which slide into the gap and the payload.
     - medium
     - None. The reader searched every pattern up to M = 11 and 40,000 random patterns at each M from 12 to 16, with every payload decision after the first silent symbol free, and found no accepted pattern whose later window matches over a qualified run. The search is not part of the project.
     - test_payload_pass_model.py restarts ahead of the pattern (model)
   * - P7
     - The itc_ctl layout of this state passed clock-tree synthesis at 45 % with 11,168 hold buffers, and global routing at the platform's layer adjustment of 0.25 ended with 546 overflows beside the ports.
     - medium
     - Global routing of itc_ctl takes an adjustment of 0.10 (syn/config.mk), set after placement so that the placement is unchanged.
     - make pnr UNIT=itc_ctl

The reader also found sound the Cauchy-Schwarz argument and the lag range of the shift rule, every inequality of the spacing argument (and a brute force at the least accepted S over ten code lengths and six burst lengths, which touched at most 8 of any 12 framing symbols against the 10 the argument allows), the gap argument, and the costs. The model runs of test_payload_pass_model.py also found that data of zeros, ones and 0x55 pass the head only at S = 128 at L = 16 with B = 5, so the rules are not tight for such data. They are set for the worst data.
