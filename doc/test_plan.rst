Test plan
=========

The block is verified at the top level, with four itc_top instances on one timebase, against a bit-exact transaction model in Python written from this specification. The correlator, the CIR engine, the tracking arithmetic, the first-path search, the start-of-frame unit, the sequence generator and transmitter, and the payload receiver with its Viterbi decoder also have unit testbenches, which take their expected values from the same model. The pattern rule and the code checks (sidelobe and shift rules) of the control unit have unit testbenches that compute the rules from the interface specification. Every test runs with the bound assertion checkers of rtl/chk/ and from random initial state, on fixed seeds. Statistical targets are measured on the model.

Tests in place
--------------

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Feature
     - Cases
     - Test
   * - Registers and APB
     - reset values, read and write with byte strobes, access types, reserved bits, unmapped addresses, KEY window and PPROT, W1C against a hardware set, irq, four independent instances
     - dv/tests/test_regs.py
   * - Wait of a CMD write for the sidelobe check
     - a refused and an accepted code written just before CMD at lags 1, 60 and 63, a chip changed again 2 to 5 cycles into the pass, writes that leave the checked fields unchanged, the peak fraction, the searchback window or L alone flipping the result, a CMD set up 1 to 14 cycles after the change, an abort, and a CMD in the first cycle out of reset. PREADY in the cycle that the register port gives, and the start or CFG_ERR of the model
     - dv/tests/test_code_check_wait.py
   * - Commands and errors
     - starts immediately, at a time and on tb_sync, start while busy, abort in each state, reserved WHEN, timebase jump, tb_sync during an operation, every configuration check, the pattern rule on both sides of each of its bounds (a preamble window agreeing in 7 symbols at SFD_MATCH 8 and 7, also with TURN, +1 +1 0 0 one step off at SFD_MATCH 4 and accepted at 5, eight −1 off only in sign at SFD_MATCH 8, a window into silence agreeing in 5 symbols at SFD_MATCH 6 and 5, +1 −1 +1 0 0 with a window into silence one step off on a pattern symbol at SFD_MATCH 4 and accepted at 5, SFD_MATCH 0), the lock count at 14 and 15 with RX_ACC[10:0] = 16 and an accumulation of 2, timeouts, frame numbers, shadow and active copies, turnaround delay
     - dv/tests/test_control.py
   * - Reset
     - reset in mid-transfer and mid-operation, one instance alone, an access in the first cycle after release, timebase check after reset, a read whose setup phase falls into the reset of its own instance
     - dv/tests/test_control.py, dv/tests/test_smoke.py
   * - Window read across a reset
     - an ADE read and a CIR0 read of one instance reset in each cycle of their access phase, while another instance sweeps. The ADE read completes after the release with PSLVERR and zero data, the CIR0 read without PSLVERR, both within the APB bound and never in reset, and the next sweep is bit-exact
     - dv/tests/test_window_reset.py
   * - Reset while a start waits
     - one instance each with a receive waiting for START_TIME, a timed transmit waiting in the transmitter, a listen waiting for tb_sync and a turnaround receive waiting for its delay, each reset alone with a STATE read in its first cycle out of reset. Nothing starts at the times and the tb_sync that follow, every register reads as after reset, and a transmit on every instance is then exact with frame number 1
     - dv/tests/test_reset_waiting.py
   * - Reset in each receive phase
     - one instance each reset in the acquisition search, between detection and the accumulation, in the first-path search and in the start-of-frame wait, each then reading its groups, STATUS and STATE as after reset, and the next frame bit-exact on all four in STATUS, the group, CIR0 and the rf_rx_on and irq edges. Then one instance reset while bank 1 accumulates, one between the end of the sequence pass and the sequence result, one halfway through the payload, and the fourth left alone and bit-exact. The three read their result groups, STATUS and STATE as after reset, and the next frame with four sequence blocks and a payload is bit-exact on all four in STATUS, every group, CIR0, CIR1 and RX_BUF
     - dv/tests/test_reset_phases.py
   * - Receive
     - noiseless single path on four antennas with antenna delays, bit-exact CIR and result group, first-path phase differences, timebase wrap, searchback through tap 0, gain step mid-accumulation and gain steps up, pattern with 0 and −1 symbols, CIR_SHORT, L = 8 and L = 127, the 1,024-symbol packet, ADC gap, the three timeouts, abort and reset mid-frame, CIR read while owned, commit and timestamp latency, noiseless hand-off over a sweep of delays (model only), the first front-end cycles of a receive against the model
     - dv/tests/test_rx.py
   * - DC tracking
     - a constant offset of 3 to 6 ADC steps on I and Q, different on each antenna, with DC tracking on, once with the gain fixed and once with three gain steps before lock, bit-exact with the model, the 3-unit invariant and the first-path phases, and CIR0, against the same frame without the offset, within a quarter of the shift that the offset gives without tracking
     - dv/tests/test_dc_offset.py
   * - Full-scale accumulation
     - a noiseless L = 127 preamble whose largest sample is 30 ADC steps, accumulated over 1,024 symbols on four instances, CIR0 and the group bit-exact with the model, the CIR0 peak equal to 1,024 times twice the ADC correlation of one symbol within 2%, and a tap component above 2^22
     - dv/tests/test_full_scale.py
   * - Saturation count
     - noise far above the ADC range in a 72-symbol L = 127 receive, so the count in RX_DIAG stops at 65,535, with the group against the model
     - dv/tests/test_rx_saturation.py
   * - Acquisition target
     - on the model at L = 127, 500 preambles at the SNR of Pd 0.8 and Pfa 1e-6, 1e7 noise-only lags
     - dv/tests/test_rx_acq_target.py
   * - Transmit
     - every slot and fine delay, timebase wrap, lead boundary on both sides, targets half a wrap away, far targets that must wait, leading zero chips, refused codes, immediate and tb_sync starts, timebase steps while armed, abort and reset mid-frame, loop-back into four receivers, turnaround, K = 1, 4 and 64 sequence blocks at L = 8 and 127 against AES-128, payloads of 0, 1 and 127 bytes with bursts of 1 and 16 pulses
     - dv/tests/test_tx.py
   * - Listen
     - decision time target, 20 sweeps bit-exact, range ends, both gap rules, abort and reset mid-sweep, timed and tb_sync starts, late timed starts, sweeps at PG 1, 2, 7 and 63, hand-off to acquisition, a hand-off window against a stronger reflection, hand-offs at L = 127 whose 1,016 ns symbol is longer than the longest Ts, with Ts of 508 and 254 ns on the arrivals, 508 ns on a phase 128 ns away and 500 ns, which does not divide the symbol and must acquire later than the aligned windows or not at all, each receive against the model in STATUS, the timestamp group and CIR0 (handoff_longer_symbol), the smallest accepted DE sample delay of 5 ns with each comparator model of the listen specification, int_minus ending in every lane and the downward gap rule met with equality (shortest_de_delay), and DE sample delays of 4, 3, 2, 1 and 0 ns refused with CFG_ERR beside the same shapes run at 5 ns (de_delay_below_comparator_limit)

       The wait between the end of the search and the result is covered by these cases: the exact result cycle at start lanes 0, 1 and 2, set by the sweep end or by the search, and at N = 64 with m = 63 against the 16-cycle limit (result_cycle_exact), aborts in the wait and one in the result cycle (abort_in_result_wait), ADE window reads in the wait (ade_read_in_result_wait), a reset in the wait with an access in the first cycle out of reset (reset_in_result_wait), and receives written in the result cycle of a hand-off sweep, after an abort in the wait and one cycle before the result (receive_right_after_result)

       The end of a listen near its commit cycle r is covered by three cases, each on the four instances: CMD aborts with PREADY in r − 3, r − 2, r − 1 and r, each followed by an ADE read set up in r + 1, a STATUS read, a receive with the listen window, whose outcome shows whether the phase was handed off, and a normal sweep (abort_near_result), one timebase step without tb_sync in r + 1, r, r − 1 and r − 2 of the four sweeps, then a normal sweep (tb_jump_near_result), and ADE reads set up in r − 2, r − 1, r and r + 1 (ade_read_at_commit)

       An abort while a timed start waits is covered on the four instances, each after a completed sweep, in two rounds at start lanes 0, 1 and 2. CMD aborts come with PREADY 400 cycles ahead of the cycle holding T0, after an ADE read while the start waits, and in cycles −7 and −6, whose ends the control unit sees in the last cycle before the fire and in the fire cycle. Each is followed by an ADE read set up four cycles later, a wait past the end the sweep would have had without a strobe or rf_listen_on, STATUS, the listen group, every ADE location and finally a normal sweep (abort_while_start_waits). Up to cycle −7 the counts of the previous sweep stay readable, and from cycle −6 on every read completes with PSLVERR

       The hand-off at a timebase step is covered by four cases on the four instances. Each ends with a timed receive with the listen window on every instance, whose outcome against the model shows whether the phase was handed off. Every sweep finds the position furthest from the arrivals, and every step moves the timebase by twelve symbols, so a hand-off that outlived its step would still keep acquisition off the arrivals and end the receive by PRE_TIMEOUT. The cases are a step without tb_sync in r + 1, r and r + 40 of three sweeps and while a fourth listen waits for START_TIME, followed by a new hand-off on the fourth instance (tb_jump_drops_handoff), a tb_sync that continues the count in r − 2,000, r and r + 1 and while a timed start waits, after which every hand-off stays (tb_sync_keeps_handoff), a tb_sync load in the same places, with the strobes of the running sweep on the old timebase and the waiting start decided on the new one, after which none stays (tb_sync_load_drops_handoff), and a load in the cycle before the start pulse of an immediate listen, in that cycle and in the one after it, beside a listen started by the same tb_sync, where only the two listens that decide their start on the new timebase hand off (tb_sync_load_at_start)
     - dv/tests/test_listen.py
   * - Long listen sweep
     - Ts 1,000 ns, tstep 11 ns, PG 6 (1.09 ms) from a timed start, across the timebase wrap, every strobe mask against the model and every pair on its own nanosecond
     - dv/tests/test_long_sweep.py
   * - Listen statistics
     - ADE histograms against eq. 11 and max-detection rate against eq. 15 of the Crepaldi et al. paper
     - dv/tests/test_listen_stats.py
   * - Correlator
     - L = 8, 31, 127, random flags, slips, timebase wrap, abort, reset, a start without an abort with returns still in flight, Trigg-Leach decision, dwell, listen window, listen phase with a sub-nanosecond fraction at both window edges, sidelobe first, scan ties and drops, input cycles without valid in the scan and the first dwell symbol
     - dv/unit/acq
   * - CIR engine, first path, start of frame
     - partial words, slips, holds, 1,024 symbols at full scale, random RAM, ownership edges, wrapped first paths, CIR-short boundaries, decisions after the match, owed lanes of taps p − 2 and p − 1 at p = 0, 1, 2, N/2, N − 2 and N − 1 for N = 64 and 128 against an ideal accumulation of the generator's lanes that gives those taps the mean of the neighbouring symbols where an early slip leaves no clean lane, with early slips in the first, the last and an owed symbol and a late slip in an owed symbol, a single accumulated symbol, a restart while taps are owed, OWE ended without acc_done by a sequence cycle before an owed lane, after one of two owed lanes, inside the visit of word w_o that took one and after the last owed lane in the closing visit, and by a gap in the visit of the owed lane, with both banks read back, a sequence block inside the accumulation (an expected failure of a_tap_count), the CIR-short boundary on final_sym and one symbol earlier when the first-path taps wrap, two other decisions in the head of the run against one and against two later in it, a held cycle in the cycle of the first acc_done and one in the cycle after it, each restarting the run
     - dv/unit/cir
   * - Tracking and timestamp
     - 3-unit invariant over 64 fractional delays, three lanes and a wrap in every instance, clock offsets of +40, −40 and 0 ppm with CLOCK_OFFSET, phase differences of four instances referred to one time, loops weighted by the pattern decisions with no DLL update from an early-slip symbol, slips at the lead sample ahead of the prompt with the skip lanes against the model, marker reference half a sample off the grid, centre phase and centre sums, long packet rate hold
     - dv/tests/test_rx_track.py
   * - DLL rate shifts
     - on the model, the 3-unit invariant at L = 127 half a sample off the grid with dll_prop_shift 3 and dll_rate_shift 19 at three positions, with dll_prop_shift 2 and dll_rate_shift 0 and 17 to 31 at 0 and ±40 ppm, and with the carrier loop off and NCO_FREQ preset to +12.5 and −40 ppm; through the RTL, the first case, dll_rate_shift 17 at ±40 ppm, dll_rate_shift 15 at L = 31 with the carrier loop off and NCO_FREQ at +300 ppm, so that the integrator reaches its limit, and the preset word at −40 ppm, each in four instances
     - dv/tests/test_rate_shift.py
   * - Delay-lock loop rule and short-accumulation interpolation
     - through the RTL in four instances, the refused (6, 14), the last refused and first accepted shifts at L = 127 for dll_prop_shift 2, 3 and 6, dll_prop_shift 1 and a rate integrator alone, the code-length boundary at L = 64 and 65, and the short accumulation at L = 8 with RX_ACC 3 at four arrivals and carrier phases; on the model, two rate shifts on each side of the rule at L = 8, 31 and 127, and the interpolation at the smallest accepted accumulation of each code over sub-sample positions and carrier phases at 29 to 31 steps
     - dv/tests/test_loop_and_interpolation.py
   * - First path far ahead of p and the sequence near taps
     - through the RTL in four instances, a first path more than N/2 taps ahead of p at L = 8 after a listen hand-off, a weak first path 4 ns ahead of a later path 8 dB stronger at L = 127 and K = 1, and block sidelobes held by the floor; on the model, the same cases and a noiseless two-path screen at L = 127 and L = 32 (the L = 32 screen is a listed failure)
     - dv/tests/test_first_path_window.py
   * - Receive restarted on the frame before
     - through the RTL in four instances, a restart by abort that acquires on the pattern of the frame before, without noise and at 17 dB, refused as CIR short, and the control whose carrier seed lies in the next frame and commits within 3 units; on the model, the same cases and the lattice of the frame before at two offsets, one of them a listed failure
     - dv/tests/test_sfd_seed_cases.py
   * - Invariant at other code lengths
     - on the model, the 3-unit invariant at all 64 fractions on three lanes for L = 8, 16 and 64 with the timebase wrapping inside the accumulation; through the RTL, the four grid positions of largest model error at L = 8 and at L = 64 on four instances across the wrap, bit-exact with the model and within 3 units
     - dv/tests/test_invariant_codes.py
   * - Codes equal to a shift of themselves
     - receive starts refused with CFG_ERR and without rf_rx_on for 1 0 0 0 −1 0 0 0 and 1 0 0 0 1 0 0 0 at L = 8, a block sent twice at L = 16 and 1 0 0 1 0 0 1 0 0 at L = 9, and transmits with TURN at L = 8 and 16 refused alike, while a plain transmit takes the same code; the boundary code 1 0 0 0 −1 0 1 0 accepted for a receive and with TURN, and received through itc_top at peak taps from 0 to 63 on both sides of 32 and pulse peaks of 29, 30 and 31 steps, four instances to a frame, bit-exact with the model and within 3 units
     - dv/tests/test_code_shift.py
   * - Chip minimum of the accumulation
     - the receive check of RX_ACC[10:0] times the nonzero chips against 8 for 1 to 8 chips, with a 10 chip, with chips from L on and with TURN; on the model, L = 8 with four, three and two nonzero chips at RX_ACC[10:0] = 2, 3 and 4 within 3 units at 32 fractions on three lanes, four instances to a frame, at pulse peaks of 25, 27 and 29 ADC steps and at 31; through itc_top, RX_ACC[10:0] = 1 refused with CFG_ERR in all four instances, then RX_ACC[10:0] = 2 bit-exact with the model and within 3 units at the four positions of largest model error at a peak of 31 steps
     - dv/tests/test_control.py
   * - Slips forced by a clock offset
     - on the model, every used lane of the accumulation labelled with the lag it holds by the channel's arrivals and CIR0 equal to an ideal accumulation that sums, for every lag, the first acc_symbols lanes that hold it, except that lags p − 2 and p − 1 take, for every accumulated symbol, its lane that does not straddle an early slip or else the mean of such lanes in the symbols on either side, at ±40 ppm for L = 31 and 127 and p = 0, 1, 40 and N − 1; the 3-unit invariant at ±40 ppm over 64 fractions on three lanes at L = 127 with three slips in the accumulation, and on the four-instance stimuli of the simulator runs; through the RTL, CIR0 and the group bit-exact with three early or three late slips at L = 31 and 127, and the invariant at 16 fractions of each sign spread over four instances; at p = 0 the frame whose last owed lane lies in the last preamble symbol ends as CIR short on the model and in every instance, and one preamble symbol more commits on the model; at L = 127 with two sequence blocks, a frame that still owes slip taps at the match in every instance ends as CIR short before the first sequence lane, with STATUS, the end, CIR0 and the Trigg-Leach state in CIR1 equal to the model in every instance; on lane streams at N = 64 with RX_ACC 1 and 4 and one early slip in each accumulated symbol in turn and in the symbol after, at p = 0, 1, 2, 9 and 63, every tap of bank 0 holding exactly RX_ACC symbols, the slip taps with the weight of each symbol that a count of the rule gives, and acc_done 10 cycles after the lane that follows the closing visit
     - dv/tests/test_rx_slip.py
   * - Preamble too short
     - at a carrier gain of 2^−3, which has no gear products, seed on a first pattern symbol of −1 ending as CIR short 8 cycles after the negated pattern, a pattern starting with +1 whose window agrees in full but has no run ahead of it and ends as CIR short 8 cycles after its last decision, a pattern of four −1 and four +1 that commits, the SFD timeout in the cycle of the negated result; on the model also the timeout one cycle before and after it, the negated threshold and a window reaching back before the seeded restart With gear products (2^−4) the same seed commits no marker on the model
     - dv/tests/test_rx_short_preamble.py
   * - Seeded restarts inside the pattern
     - a pattern of eight −1 symbols seeded on its first symbol, a restart on a 0 pattern symbol at 12 dB in which a window of one instance straddles the seed and agrees in SFD_MATCH symbols without being taken, and a restart on a later −1 symbol whose negated windows stay below the threshold, each at L = 8 on four instances ending by the SFD timeout or as CIR short, with STATUS, the missing group and the end cycle equal to the model
     - dv/tests/test_sfd_restart.py
   * - Seeded restart followed only by 0 pattern symbols
     - the pattern +1 +1 0 0 with SFD_MATCH 4 at L = 8 and 12 dB, seeded on pattern symbol 2 in all four instances, so that the reference starts from a prompt of noise. The pattern rule refuses it with CFG_ERR in every instance (restart_on_zero_tail), so no timestamp commits through itc_top (zero_tail_timestamp). On the model, which runs the receive whatever the checks, every instance ends by the SFD timeout or as CIR short. The accepted pattern +1 −1 0 0 on the same stimulus ends every instance by the SFD timeout or as CIR short with no group, equal to the model (restart_on_minus_zero_tail)
     - dv/tests/test_sfd_restart.py
   * - Start-of-frame run
     - at L = 8 seeds 16 and 17 symbols ahead of the pattern on two instances each, so that a run of 15 decisions ends as CIR short 8 cycles after the decision of the true pattern and a run of 16 commits the true marker within 3 units (run_boundary); at L = 31 a gain step two symbols after the seed that restarts the accumulation and the run, which the accumulation still fits ahead of the pattern, ending as CIR short with a run of 15 where the same frame without the step commits on the model (gain_step_restarts_run); on the model the run lengths 15 and 16, one other decision in the head of 16, two in it and two in a run of 31 refused, two in a run of 32 accepted, and the stop of the run count at 2^16 − 1
     - dv/tests/test_sfd_restart.py
   * - Start-of-frame screen
     - on the model without noise, receives seeded by a forced detection on every symbol from 20 symbols ahead of the pattern to 32 after the end of the frame and 40 and 88 symbols ahead of it, at L = 8, 16 and 127, accumulations of 1, 2, 4, 8, 16 and 64 symbols (each raised to the smallest count the configuration check accepts, so 2 for 1, with the lock count lowered to the count less 2 where needed) and every receive pattern of this plan that the configuration check accepts (all but +1 +1 0 0 with SFD_MATCH 4), each taken from one of three frames whose arrivals lie on the three lanes. No committed timestamp lies more than 3 units from the arrival, no receive seeded less than 17 symbols ahead of the pattern commits, and every receive seeded at least 17 symbols and the accumulation plus 3 symbols ahead of it commits. A detection in the silence after the frame leaves the loops unseeded and ends by the SFD timeout, and one on a 0 pattern symbol seeds on a later symbol, under which the receive is counted. At L = 127 the screen takes the seeds 20 to 17 symbols ahead of the pattern, every seed from 4 ahead of it to the fourth after the frame and every fourth one after that, to keep make test short
     - dv/tests/test_sfd_screen.py
   * - Start-of-frame noise
     - on the model, receives seeded by a forced detection on a pattern symbol or up to 32 symbols after the frame, with the symbol, L = 8, 16 or 127, the pattern, the accumulation, a clock offset up to ±40 ppm and the carrier phase drawn from a fixed seed, at 12 dB per symbol and at the SNR of the acquisition target (14.96 dB). The SNR per symbol is the power of the prompt correlation of one symbol over the noise power of one of its components, as for the acquisition target. The SFD timeout is M + 64 symbols from the detection, and a receive whose seeded restart the clock offset moves onto the last preamble symbol is seeded three symbols later instead. No receive commits a wrong marker, which is a timestamp further from the arrival than the searchback window plus one tap, because the first-path search cannot place the true marker's timestamp there. The committed, refused (CIR short) and timed-out receives are counted. make test runs 6 receives at each SNR, and make sfd-noise 10,000 at each SNR
     - dv/tests/test_sfd_noise.py
   * - Payload taken for a preamble
     - on the model, without noise on a single path, with the code of five +1 chips followed by zeros, RX_ACC 4 with lock 0, p = 5, FPD_CFG1 0, peak fraction 0x40, the loops off, no timeouts and the patterns +1 +1 0 0 −1 0 −1 0 −1 0 +1 −1 0 (SFD_MATCH 13), +1 −1 +1 +1 −1 −1 +1 −1 (SFD_MATCH 8) and sixteen −1 (SFD_MATCH 16). The frame has a 24-symbol preamble and, after the gap, 60 payload bytes with burst code 0: all 0x00, all 0xFF, all 0x55, 0x3C and 0x1F at bytes 45 and 46 among zeros, or random bytes. With 128 ns payload symbols, bursts of five and a gap of 2,000 ns at L = 16, which the spacing rule refuses, a receive opened about 30 payload symbols in commits a marker 388.6 payload symbols behind the frame's own, and restarts seeded on its bursts pass the head of the run with the pair, all-zero and all-one data. At the boundary of the spacing and silence rules, S = 3·N + 32·(B + 1) and G = 16·L + 8, for L = 8, 16 and 31 and B = 1, 5 and 16, no receive opened at payload symbol 30 or halfway through the payload commits a marker, no restart seeded on a burst of nine payload symbols at five prompt positions across the reach of the burst passes the head or commits, and a restart on every pattern symbol commits the true marker within 3 units or none, while a restart 20 symbols ahead of the pattern commits it. A restart is cut 64 symbols after the first window behind its head, and runs to the end of the frame when its head passes. With ITC_PAYLOAD_PASS_FULL=1 the test also opens a receive at every 32nd payload symbol, restarts on each of the first 16 payload symbols and every 37th after them at every second nanosecond of the reach of the burst, repeats every layout with S one above the spacing rule, and runs the opened receives and the restarts on the pattern to the end of the frame
     - dv/tests/test_payload_pass_model.py
   * - Ranging target
     - 1,000 model packets at 30 dB, 64-symbol preamble, up to ±40 ppm, and with a stronger later path 4 ns behind; a few packets through the RTL
     - dv/tests/test_ranging_target.py
   * - Two-path packets without a timestamp
     - the three later-path packets of the ranging target with an early slip in a pattern symbol, their timestamps within half a nanosecond of the first path on the model, every wrongly decided pattern symbol lying on an early slip, the same packets without noise and with another noise draw, and each packet through the RTL against the model
     - dv/tests/test_rx_twopath.py
   * - Timestamp latency
     - the widest first-path window with the first path found through tap 0, at L = 8 with the last accumulated symbol one symbol before the last preamble symbol, the latest that commits with the searchback through tap 0, at L = 127 with the first path almost a symbol ahead of the peak, and the same L = 127 frame at +40 ppm whose accumulation owes taps p − 2 and p − 1 and takes them from that latest symbol, against 600 cycles
     - dv/tests/test_ts_latency.py
   * - Clock offset
     - CLOCK_OFFSET on the model at 0, ±10 and ±40 ppm at 30 dB with L = 127, and packets at +10 and −40 ppm through the RTL
     - dv/tests/test_clock_offset.py
   * - Clock-offset packet without a timestamp
     - the packet of the +40 ppm run that gives none, its pattern prompts split on the model into the noiseless signal, run through the NCO words and delays that the loops took, and the noise, with the one pattern symbol decided 0 taken there by the noise alone and the noise of the preamble against the SNR of the run; the packet through the RTL against the model, ended by the start-of-frame timeout
     - dv/tests/test_offset_lost_packet.py
   * - Long preamble at the acquisition SNR
     - model only: 200 packets at L = 8 and 200 at L = 127 with a 1,024-symbol preamble, an accumulation of 64 symbols, a random delay and clock offset within ±40 ppm, the receive patterns of the test plan that the pattern check accepts in turn, at the single-correlation SNR of the acquisition target; no committed marker other than the true one, every lost packet listed with its last 40 preamble decisions, its pattern decisions and their projections against the thresholds, and every loss expected to come from a pattern symbol that the noise alone takes past a threshold (an expected failure while a carrier seed error can invert the reference); and +1 +1 0 0 with SFD_MATCH 4, which commits a marker one symbol early when its second symbol is decided 0, refused by the pattern check. It runs outside make test, by make sfd-long-preamble
     - dv/tests/sfd_long_preamble.py
   * - Long preamble through itc_top
     - make turnover-packet, outside make test: packet 84 at L = 127 of the long-preamble run, whose carrier seed is 14.97° per symbol off so that the reference turns over before the pattern, into four instances, STATUS, the timestamp group, CIR0, every symbol record and every change of the NCO word and CLOCK_OFFSET against the model. On the model the packet is first checked to commit the true marker after a turn of more than 120°
     - dv/tests/turnover_packet.py
   * - Back-to-back receives
     - a receive command refused in the last cycle of a receive and accepted in the cycle after it, with the next frame already in the pipeline and the next start two cycles after the abort, a turnaround receive after a receive and a transmit without an abort, a tap-p lane ahead of the first symbol start with the present tracking latency
     - dv/tests/test_rx_b2b.py
   * - Abort and restart
     - sequences drawn from a seed, one on each instance: receive after receive, receive then transmit then its turnaround receive, listen with hand-off then receive, and transmit then receive. The first operation is aborted in a cycle drawn from one phase (gain settle, acquisition, accumulation, first-path search, start-of-frame wait, sequence pass, payload, transmit chips, listen sweep), and the next start comes 0 to 64 cycles after the earliest access that the APB allows. Every receive is compared with a fresh receive of the model in STATUS, every result group, CIR0, CIR1 and RX_BUF, the gain pulses and the rf_rx_on edges, and every transmit pulse, strobe and rf_tx_on and rf_listen_on edge with the model. make test runs four cases of four sequences, and make abort-soak runs random sequences until ABORT_OPERATIONS operations have run
     - dv/tests/test_abort_restart.py
   * - Restart in the gain settle
     - a receive aborted while the settle level of its start is low, and the next receive started with that level rising in its start cycle, one cycle after it, two cycles before it and after its own update pulse, the stream flags, gain pulses, group and CIR of the second receive against a fresh receive of the model
     - dv/tests/test_rx_restart_settle.py
   * - Sequence end
     - the loops held past marker + 2^15 on the model with L = 8 and K = 0, in the reviewed layout (127 bytes at 1,000 ns per symbol after a gap of 1,048,575 ns) and in a layout whose payload bursts fall on the prompt lag
     - dv/tests/test_sequence_end.py
   * - Sequence end through itc_top
     - one receive at L = 8 and K = 0 run 53 payload symbols past marker + 2^15, with 35 bytes at 3,968 ns per symbol after a gap of 1,048,512 ns so that every burst lies on the prompt lag and 27 decisions there are other than 0, the NCO word and CLOCK_OFFSET of the loops against the model and held from the last update before the marker, every symbol record, the groups, CIR0 and RX_BUF bit-exact; on the model, the same receive with the sequence end taken from the 16-bit distance alone updates the DLL past the limit and moves CLOCK_OFFSET. It runs outside make test, by make long-receive
     - dv/tests/long_receive.py
   * - Acquisition hand-off and opening
     - noiseless L = 127 hand-off lag exact, a receive opened 400 symbols before a noiseless packet that stays in search until the packet, a gain step whose held samples fall into the peak scan; target 4 on the model with the receiver listening before the preamble and opened at its first symbol, at L = 8, 9, 16 and 127
     - dv/tests/test_acq_handoff.py, dv/tests/test_acq_opening.py
   * - Sequence check
     - loop-back with K = 1, 4 and 64, wrong key and counter, counter refusals, early ghost through tap 0, ghost in the start word, genuine path through tap 0, K = 0, commit order, switch on time with a late peak, short code refused
     - dv/tests/test_sts.py
   * - Sequence-check tolerance
     - model only: the 99.9 % point of \|diff\| on frames without a ghost over random two-path channels at K = 1 and 64, 0 and ±40 ppm, noiseless and at the ranging SNR, and the frames with an early ghost of 2 to 12 ns that the tolerance of each K still flags; make test runs the first 32 frames of three points, make sts-tolerance the full count
     - dv/tests/test_sts_tolerance.py
   * - Payload
     - 0, 1 and 127 bytes with bursts of 1 and 16, a noisy channel, a CRC failure keeping the earlier groups, a symbol 1 ns short of the spacing rule refused, 127 bytes after K = 64 at 40 ppm, a sequence and payload with the timebase wrapping in the sequence, and a receive aborted in mid-payload, once in the cycle in which the combiner hands a soft pair to the decoder, leaving RX_BUF zero and PAY_INFO unchanged
     - dv/tests/test_payload.py
   * - Payload spacing and silence
     - a payload of T_sym 128 ns with B = 5 at L = 16, which repeats the code, refused for transmit and receive; the last accepted and first refused symbol length and gap of the spacing, silence and first-path budget rules at L = 8, 16 and 127 with K = 0, 1 and 2, also with TURN; through itc_top, a frame sent by one instance at L = 16, B = 5, T_sym 576 ns and a gap of 264 ns whose bytes 45 and 46 complete the pattern in the payload, and receives without payload in three instances opened at payload symbols 30, 31.5 and 64 after its pattern. No timestamp group commits, every receive runs until it is aborted, and STATUS and the end equal the model
     - dv/tests/test_payload_spacing.py
   * - Model agreement
     - six frames, each received by the four instances (24 packets), all with a payload and five with a sequence, the 1,024-symbol packet with a 127-chip code; the 20 sweeps are those of test_listen.py twenty_sweeps_bit_exact
     - dv/tests/test_agreement.py
   * - Tracking arithmetic
     - Farrow filter and CORDIC against the model, delay ramp, and itc_trk with a stand-in correlator and start-of-frame unit run 2^15 symbols past the marker with the NCO word and CLOCK_OFFSET held, a start without an abort, and the pending step saturated at both signs
     - dv/unit/trk
   * - Tracking limits
     - the rate held at +2^20 and −2^20 by a carrier rate beyond the limit (±400 ppm with the NCO preset), and the DLL integrator saturated on its first update (−300 ppm), with the symbol records and results against the model
     - dv/tests/test_rate_limits.py
   * - Tracking tables
     - every row of the arctangent and code-length reciprocal tables against the model
     - dv/tests/test_trk_table.py
   * - First path
     - 8x FIR and interpolation at all 64 positions, random multipath, tap-0 wrap, rising lobe at the window end, channel window, bank 1 with a ghost, abort, averaging over a wrap, a restart and slips, the noise threshold at its limit of 2^25 − 1, a first path refined from searchback tap 0 to tap N − 1
     - dv/unit/fpd
   * - Sequence generator and transmitter
     - FIPS-197 Appendix B and C.1 vectors, random blocks against the cryptography package, both code channels, hand-over of the core in mid-job, the consistency check, every transmit pulse against the model
     - dv/unit/sts
   * - Payload receiver
     - combining and soft values, Viterbi decoder with random noisy soft inputs, the longest payload, all-zero and all-one data and metrics at their limits, CRC outcome and output cycles
     - dv/unit/dem
   * - Pattern checks
     - the pattern rule of the receive checks, with the examples of the interface specification, match_min at the highest count of every example pattern and one above it for every length from 4 to 16, pattern bits from M on and symbols with both bits set, 20,000 random configurations, and the result refused in reset and following a change after one clock edge
     - dv/unit/ctl
   * - Code checks
     - the sidelobe rule and the shift rule of the receive checks, with the examples of the interface specification, the peak fraction at the last refused value and one above it and the searchback window on both sides of the lag of the largest sidelobe for codes of 8 to 127 chips, for every L from 8 to 127 a code that repeats with each period k dividing L up to L/2, also negated, beside the same code with one chip changed to |R(k)| = R(0) − 1, at the largest peak fraction with the window short of k, codes with |R(k)| = R(0) − 1 at the lags just below L/2, every code of 8 and 9 chips, 400 random configurations of which a third repeat with a period, and the result current exactly 10 cycles after a change, also after a change in mid-pass, and held while the fields stay
     - dv/unit/ctl
   * - Mutants
     - one-line faults from dv/mutants/mutants.tsv, each against its catching test
     - make mutants

The DE player of the testbench follows one of the three comparator models in the DE table of the listen specification, chosen by the test. It drives the bit of a pair from the edge its model gives until the capture edge and the inverse of that bit afterwards, so a capture one cycle late reads the wrong value. It also counts the pairs whose bit was not shown by their capture edge, and every listen sweep checks that count against the schedule.

Coverage
--------

Code coverage is collected in the test run itself. ``make test COVERAGE=1`` builds every testbench, top level and unit, with Verilator line and branch coverage and the cover properties of the bound checkers (``--coverage-line --coverage-user``), and every simulation writes its own data file into build/coverage/data. ``make coverage`` then merges the files with verilator_coverage and checks them. Both commands must be given the same BUILD, and CI needs the suite to run only once. The pytest plugin dv/coverage/itc_coverage.py adds the options to each Verilator build and names the data file of each simulation.

The figures count Verilator's points. A line point is a statement block, a case item or a process, and a branch point is one arm of an if (including an implied else) or of a conditional operator. Points are summed over instances and over the top-level and unit builds. Only the files of rtl/itc_top.f are counted, so the checkers and the testbenches are not. ``make coverage`` writes build/coverage/report.txt with the figures of every file, the largest uncovered spans and the cover points, lists every uncovered span in build/coverage/uncovered.txt, and places annotated sources in build/coverage/annotated.

``make coverage`` fails in these cases:

* fewer than 90% of the line points or of the branch points of the RTL are hit, in total, after exclusions
* a cover point of the table below is missed or has no data
* a test file has no results from the coverage run, or a simulation wrote no data file (an expected failure excepted)
* a file of the RTL or of the checkers was changed after the run started, because its points would mix two versions
* an exclusion does not mark exactly one line of its file or holds no point

Exclusions are listed in dv/coverage/exclusions.tsv. Each row gives the file, a text found on exactly one line (the first excluded line), the number of lines and the reason.

The planned cover points are these.

.. list-table::
   :header-rows: 1
   :widths: 18 26 56

   * - Checker
     - Cover
     - Reached when
   * - ``itc_acq_chk``
     - ``c_detect``
     - A detection is handed to tracking.
   * - ``itc_acq_chk``
     - ``c_confirm_wrap_up``
     - A scan confirms its peak on the last tap of the symbol while the window is at tap 0.
   * - ``itc_acq_chk``
     - ``c_confirm_wrap_down``
     - A scan confirms its peak on tap 0 while the window is at the last tap of the symbol.
   * - ``itc_acq_chk``
     - ``c_scan_no_candidate``
     - A scan ends without a candidate.
   * - ``itc_acq_chk``
     - ``c_hold_in_stream``
     - The correlator stream carries a held output.
   * - ``itc_rxin_chk``
     - ``c_gain_step``
     - The gain changes during a receive, after its start.
   * - ``itc_rxin_chk``
     - ``c_gap``
     - An ADC gap is flagged.
   * - ``itc_trk_chk``
     - ``c_seeded``
     - The seeded flag of the framing rises.
   * - ``itc_dem_chk``
     - ``c_payload_decoded``
     - A payload result reports a good CRC.
   * - ``itc_dem_chk``
     - ``c_crc_fail``
     - A payload result reports a failed CRC.
   * - ``itc_dem_chk``
     - ``c_half_open``
     - A half-symbol window of the combiner is open.
   * - ``itc_ctl_chk``
     - ``c_rx_restart_shortest``
     - A receive starts two cycles after a receive abort, the shortest spacing that the control unit allows.

A cover property of a checker that the table does not name is reported as not planned and does not fail the run.

The last full run (.ci/run, 347 cases) hit 1,372 of 1,387 line points (98.9%) and 1,488 of 1,510 branch points (98.5%) and reached every planned cover point. The top-level builds record no points inside package functions, so the tables of itc_sincos_pkg and itc_rxin_sin_pkg are measured by the unit testbenches alone. Verilator also leaves an if arm that ends in return at zero, even where it is taken (eps_scale_of in itc_acq returns 6 in every L = 127 case), so the missed saturation arms of the functions in itc_dem, itc_dem_soft, itc_rxin, itc_trk_farrow and itc_trk_delay are not evidence of a gap. The misses outside functions are single arms: a dwell that passes in the closing scan cycle of itc_acq_tl and the live first-path take in itc_ctl_res.

The reciprocal table code_len_recip of itc_trk_table_pkg is excluded, because the top-level builds record no point inside a package function and the trk unit testbench, whose build records its rows, has no itc_trk_carrier. Its rows are compared with the model by test_trk_table.py.

Formal properties
-----------------

``make formal`` runs every SymbiYosys job of syn/formal/ from the repository root and fails when a proof fails or stays undecided, or when a cover statement is not reached. Each harness instantiates one unit, restates the rules of its neighbours as assumptions and asserts the properties with immediate assertions, because the Yosys front end takes no sequences. The same properties are written as concurrent SVA in the bound checkers named below, so they are also checked in every Verilator test. Beside each proof a cover job with the same harness reaches the cases that matter (a window read that times out, a turnaround start, a start while a code waits, a window read during an engine write, an accumulation write under the stream rules, the final traceback of a payload), which shows that the assumptions do not exclude them. The units have no size parameters, so the harnesses keep their full widths and make the neighbours small instead.

.. list-table::
   :header-rows: 1
   :widths: 28 30 12 30

   * - Property
     - Harness and sizes
     - Mode and depth
     - Left out
   * - APB port (checker itc_ctl_apb_chk). PREADY comes at most 65 cycles after the setup cycle, never in reset and only in an access phase. PSLVERR comes only with PREADY and with zero data. Every window read issues exactly one window request, and other transfers issue none. A window read returns the answer's data, or PSLVERR and zero data after an error answer or when no answer comes within 63 cycles. Register read and write strobes come only at the completing edge, with the transfer's address. A CMD write completes only after a cycle in which the sidelobe result is current
     - itc_ctl_apb_fv, itc_ctl_apb alone. The requester follows APB (setup, access held until PREADY, address, direction and decode stable). Each window answers once, 1 to 63 cycles after its request, or never. Reset may come at any time, and an access phase may be pending across its release. The sidelobe result is a free input, which a CMD write finds current again within 10 cycles of its setup phase
     - prove, k-induction depth 8, cover depth 72
     - Address decode and PPROT (itc_ctl_regs), and the latency of the real window responders
   * - Key window (checker itc_ctl_key_chk). At every judged command the three counter results equal the table of the sequence counters, evaluated against a reference mark, and the block's mark equals that reference. No counter value is loaded twice between key writes, counting both ranges of a turnaround, and no range wraps past 2^128. The active key and counters are the staging words of the accepted start
     - itc_ctl_key_fv, itc_ctl_key with a sequencer model that accepts receive, transmit and turnaround starts on the key results and a free result of the other checks. Commands come three or more cycles after the last staging write or reset, and accepted starts are never in adjacent cycles. Full 128-bit counters, K from 0 to 127 and one free watched counter value
     - prove, k-induction depth 4, cover depth 12
     - The checker sees only the range that the key unit loads, so the transmit range of a turnaround is proved but not checked in simulation
   * - Sequence code buffer (checker itc_sts_chan_chk). The counters C0 + b are issued in order for b < K, each once. Codes are offered in block order, each holding the block of its own counter, never beyond K, and each is taken once. Every issued block is in the core, waiting as the code or taken
     - itc_sts_chan_fv, itc_sts_chan alone. The AES core is replaced by the identity with any latency and may be busy for the other channel. K from 0 to 64 and full 128-bit counters, with carries through all four words
     - prove, k-induction depth 6, cover depth 40
     - AES itself (unit tests against FIPS-197 and the cryptography package), the arbitration in itc_sts and the time until the next code. The checker does not compare code contents, which are AES blocks in simulation
   * - CIR ownership (checker itc_cir_chk). A window read reaches a bank only while no receive owns the banks and no start is pulsed. It reads the addressed word and shares its cycle with no engine write, engine read or first-path read of that bank. The engine accesses a bank only while it is owned. Every window request is answered exactly two cycles later, with err and zero data when the banks were owned or start was pulsed, and without err otherwise
     - itc_cir_fv, itc_cir at full size with the bank RAMs cut to free outputs. Stream, configuration and commands are free. First-path reads come only while the banks are owned, which a_fpd_owned asserts in simulation
     - prove, k-induction depth 4, cover depth 14
     - Two accesses of the engine and first-path detection to one bank in one cycle, which the next row covers under the stream rules, and the read data
   * - CIR engine accesses (checker itc_cir_chk, a_one_access). A bank never sees two of engine write in s7, moved engine write in s8, engine read, first-path read and window read in one cycle. After acc_done the accumulation stays done and no access to bank 0 is left in the engine pipeline. OWE holds a completed count and updates only taps p − 2 and p − 1. It engages only lanes of their words, and after the last owed lane only the rest of that lane's visit. acc_done comes with nothing owed
     - itc_cir_fv with STREAM_RULES set and the bank RAMs cut to free outputs. Codes of 8 to 16 chips (N from 64 to 128). Each lane carries the tap after the previous lane's tap modulo N, the same tap after a lane without use_lag that is not itself a repeat, or the tap after next, and two skipped tap labels are at least four lanes apart. sym_start is set exactly where the tap wraps. framed and seeded never fall, configuration is held from the start, no start comes while owned, and there are no sequence lanes. First-path detection reads bank 0 only from the acc_done cycle on and never reads bank 1
     - prove, k-induction depth 12, cover depth 14
     - The sequence pass and the first-path reads of bank 1 after it, a word that loses three or more tap labels in one visit, and the contents of the words. The cover job does not reach OWE, which needs a whole symbol of at least 48 lanes (about 20 steps) and did not finish at depth 24, so OWE is reached only in simulation (dv/unit/cir owed cases). The induction starts from any state, so visits read their word whether or not they are first visits
   * - Payload bytes of the Viterbi decoder (checker itc_dem_vit_chk). The data and CRC bytes leave with indices from 0 to bytes + 3 in order, each once, and the last flag marks exactly the last CRC byte. A traceback request never finds the queue taken
     - itc_dem_vit_fv, itc_dem_vit alone with the survivor RAM cut to free outputs, so decisions and data are free. One soft pair per step at least 16 cycles apart, the step count of the layout from bytes (0 to 127) and a clear before each payload
     - prove, k-induction depth 4, cover depth 42 with one cycle per step
     - The decoded values and the CRC outcome (unit tests against the model), and the time to the last byte. The cover job reaches the final traceback of an empty payload but not the last byte, which lies beyond a depth that finishes in two minutes
