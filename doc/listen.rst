Listen sequencer (itc_led)
==========================

The listen sequencer drives the differential energy detector of the front end through a sweep of integration pairs, counts the comparator bits per phase position into the ADE memory and reduces the counts to a found phase. The method is the one of "A 1-bit Synchronization Algorithm for a Reduced Complexity Energy Detection UWB Receiver", section II: the integrations of eqs. 2 and 3, the accumulation of eq. 10, the maximum of eq. 13 and the searchback with a window and a threshold of max − 1.

The unit counts time in whole nanoseconds from the sweep start with a phase accumulator that advances by three every cycle. Every strobe edge is a sum of configuration values and that count, so no edge drifts over a sweep. Each cycle the four strobes are compared against the current window of three nanoseconds and the result leaves as four 3-bit masks. The DE bit of each pair passes through a two-flop synchronizer and updates its count with one read-modify-write of the ADE RAM. The maximum is tracked while the last pass finalizes the counts, and a single streaming pass over the counts then finds the start of the cluster that ends at the maximum. The result is held until the full span of the sweep has elapsed.

Times in nanoseconds are counted from the sweep start. Times on the timebase are 40-bit values in 1/64 ns, and every sum or difference of them is taken modulo 2^40.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 18 6 16 60

   * - Port
     - Dir
     - Type
     - Function
   * - clk, rst_n
     - in
     - 1 each
     - Clock and asynchronous active-low reset
   * - led_de
     - in
     - 1
     - Comparator output, asynchronous, synchronized by itc_sync
   * - tb_time
     - in
     - tb_t
     - Timebase of the current cycle, for the step check of the hand-off
   * - ctl_unit_tb
     - in
     - tb_t
     - Registered timebase, tb_time of the previous cycle
   * - ctl_led_cfg
     - in
     - led_cfg_t
     - Active configuration, stable from one cycle before start until the operation ends
   * - ctl_led_cmd
     - in
     - cmd_t
     - start, abort, when and time_at
   * - ctl_led_rd
     - in
     - led_rd_req_t
     - ADE read request for the register window
   * - led_ctl_rd
     - out
     - led_rd_rsp_t
     - ADE read response, exactly three cycles after the request
   * - led_int_plus, led_int_minus, led_dump, led_reset
     - out
     - 3 each
     - Strobe masks, bit k is nanosecond k of the cycle
   * - rf_listen_on
     - out
     - 1
     - Listen front-end enable
   * - led_acq_phase
     - out
     - led_phase_t
     - Found phase and period for the acquisition window
   * - led_ctl_result
     - out
     - led_result_t
     - Sweep result, valid for one cycle, or a one-cycle late pulse for a start that came too late

Every output is driven from a flop.

Configuration
-------------

The fields of led_cfg_t are used as follows. Every duration is in nanoseconds.

.. list-table::
   :header-rows: 1
   :widths: 16 10 74

   * - Field
     - Symbol
     - Use
   * - ts_ns
     - Ts
     - Pulse repetition interval, 20 to 1,000
   * - tstep_ns
     - tstep
     - Phase step between positions, 1 to 20 and below Ts
   * - tw_ns
     - Tw
     - Integration window, 4 to 100
   * - pg
     - PG
     - Passes per sweep (processing gain), 1 to 63
   * - de_delay_ns
     - Dde
     - DE sample delay after the end of int_minus, 5 or more
   * - dump_ns
     - Ddump
     - Length of the dump pulse
   * - reset_ns
     - Drst
     - Length of the reset pulse
   * - sb_window
     - Wsb
     - Searchback window in positions
   * - handoff
     -
     - Drive led_acq_phase with the found phase
   * - last_index
     - N − 1
     - Highest position, ⌈Ts/tstep⌉ − 1, computed by the control unit
   * - last_phase
     - φ_{N−1}
     - Phase of the highest position, (N − 1)·tstep, computed by the control unit

The control unit refuses a start with a configuration outside these ranges or one that breaks either gap rule, so the sequencer never runs with one. The lower bound of Dde is given under DE sample and synchronizer. Both rules are in nanoseconds.

- Ts − Tw − 2·tstep ≥ Dde + Drst + 3
- Ts + tstep − Tw ≥ Ddump

The first rule covers the shortest gap between the end of one pair's int_minus and the next pair's int_plus, which occurs on a downward pass. That gap must hold the DE sample delay, up to 3 ns until the end of the sample cycle, and the reset pulse. The second rule covers the gap between int_plus and int_minus of one pair, which must hold the dump pulse. With the edge times below, every configuration that passes both rules gives pulses of one strobe that never overlap, a reset that ends at or before the next int_plus, and a dump that ends at or before its int_minus.

Sweep
-----

A sweep has N = ⌈Ts/tstep⌉ positions with phases φ_i = i·tstep, so φ_i < Ts for every position. The unit never divides. It takes N − 1 and φ_{N−1} from the configuration and detects the last position of an upward pass from φ_i + tstep ≥ Ts.

The sweep consists of PG passes of N pairs, numbered j = 0 to PG·N − 1 in time order. Pair j belongs to pass p = ⌊j/N⌋, and with r = j mod N it measures position i = N − 1 − r when PG − 1 − p is even and i = r when it is odd. The last pass therefore always runs downward and ends at position 0, and the passes before it alternate. With an even PG the sweep begins with an upward pass from position 0, and with an odd PG it begins with a downward pass from position N − 1. Consecutive pairs start 2·Ts + tstep, 2·Ts − tstep or, at a turn, 2·Ts apart, and every pair of positions and passes is measured exactly once.

Pair j has the following edges, in nanoseconds from the sweep start. A pulse from a to b is high in nanoseconds a to b − 1 and is empty when a = b.

.. list-table::
   :header-rows: 1
   :widths: 18 40 42

   * - Item
     - From
     - To
   * - int_plus
     - A = 2·j·Ts + φ_i
     - A + Tw
   * - dump
     - A + Tw
     - A + Tw + Ddump
   * - int_minus
     - B = A + Ts + tstep
     - B + Tw
   * - DE sample
     - S = B + Tw + Dde
     -
   * - reset
     - R = first nanosecond of the cycle after the one holding S
     - R + Drst

The reset starts with the first cycle after the cycle in which the DE bit is captured. With λ0 the lane of the sweep start (below), nanosecond n sits in lane (n + λ0) mod 3 of its cycle, so R = S + 3 − ((S + λ0) mod 3) and R − S is 1, 2 or 3.

The pair schedule spans 2·PG·N pulse periods, so a sweep lasts exactly 2·PG·N·Ts at every PG. The last pair measures position 0, and its int_minus ends at (2·PG·N − 1)·Ts + tstep + Tw, which the first gap rule keeps below 2·PG·N·Ts − tstep − 3. Every strobe edge and every DE sample therefore lies between T0 and T0 + 2·PG·N·Ts.

DE sample and synchronizer
--------------------------

The DE bit of pair j is the value of led_de captured by the clock edge that ends the output cycle holding nanosecond S. It passes the two flops of itc_sync and updates the ADE count two cycles later. The comparator must therefore present the bit of pair j on led_de at that edge, and hold it until then. The table gives the smallest Dde for which common comparator models meet this whatever the lane of the int_minus end.

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - led_de changes at the clock edge that ends
     - Smallest Dde
   * - the cycle holding the last int_minus nanosecond
     - 2
   * - that cycle, or the next one when int_minus ends in lane 2 (the end is seen from the masks)
     - 3
   * - the first cycle in which the int_minus mask is zero
     - 5

The unit cannot tell which comparator is fitted, so the control unit refuses a start with Dde below 5 ns, the largest value in the table. At Dde = 5 every model shows the bit by its capture edge in every lane, and at Dde = 4 the last model misses it when the last int_minus nanosecond lies in lane 0.

A DE bit of 1 (the energy of int_minus above that of int_plus) adds one to the count of its position.

Start
-----

The sweep start T0 is a time on the port's nanosecond grid, and nanosecond n of the sweep is at T0 + 64·n on the timebase. λ0 is the lane of T0 in its output cycle (0, 1 or 2). The lead is 8 cycles. With b(c) = ctl_unit_tb + 8·192 in cycle c, b(c) is the time of lane 0 of the output cycle c + 7.

Immediate start (when = WHEN_NOW) in cycle s gives T0 = b(s) and λ0 = 0. WHEN_SYNC is treated like WHEN_NOW, because the control unit turns a start on tb_sync into an immediate start in the cycle after tb_sync. With that control unit, T0 is the tb_time value presented with tb_sync plus 8·192.

Start at a time (when = WHEN_TIME) in cycle s evaluates d(c) = time_at − b(c), read as a signed 40-bit value, for c = s, s + 1 and so on. The decision is taken in the first cycle e with d(e) ≤ 128.

- d(e) ≤ −64 is late. No strobe is driven, no ADE location is written, and led_ctl_result.late pulses in cycle e + 3. The unit is idle from that cycle.
- −64 < d(e) ≤ 0 starts the sweep with T0 = b(e) and λ0 = 0.
- 0 < d(e) ≤ 128 starts the sweep with T0 = b(e) + 64·λ0, where λ0 = ⌈d(e)/64⌉ (1 or 2).

T0 is thus time_at rounded up to the next nanosecond of the port grid, and a start is late exactly when that nanosecond lies before b(e). While the timebase advances by 192 every cycle, d falls by 192 per cycle, so a start that is not late in cycle s is never late later. A time that has passed, or lies less than 8·192 − 63 units ahead of ctl_unit_tb in cycle s, gives d(s) ≤ −64 and is late. So is a time that a forward timebase step jumps over during the wait. A time_at 2^39 units or more ahead of b(s) reads as passed and is late. led_ctl_result.sweep_start reports T0 of every sweep that runs.

The sweep fires two cycles after the decision (in cycle s + 2 or e + 2), five cycles before the output cycle holding T0. An abort in the fire cycle or earlier stops the sweep before it fires.

The lead is counted in cycles, so a timebase step during the wait or the sweep moves the strobes off the new timebase. The control unit flags the operation for it.

ADE memory
----------

ADE_i is the number of pairs at position i whose DE bit was 1, so 0 ≤ ADE_i ≤ PG (eq. 10). Counts are 6 bits wide (LED_ADE_W) and never saturate. The memory is a 128x64 itc_ram_sp with eight counts per word, position i in word ⌊i/8⌋, bits 6·(i mod 8) + 5 to 6·(i mod 8). Bits 63 to 48 are written as zero.

Pass 0 writes each word without reading it. A word register collects the counts of the word being filled and is written whole at every pair. It starts from zero at the first pair of the pass and whenever the pass enters a new word, which is at i mod 8 = 0 on an upward pass and at i mod 8 = 7 on a downward one. Positions at and above N in the last word therefore read as zero. Every later pass reads the word, adds the DE bit to the position's count and writes it back. Pairs start at least 34 ns (11 cycles) apart, so one read-modify-write never meets the next.

Maximum and searchback
----------------------

The maximum M and its index m are taken over the final counts as the last pass writes them. Among equal counts the lowest index wins.

The searchback then streams the counts of positions 0 to m, one word per cycle. A position is above when ADE_i ≥ M − 1 (every position is above when M = 0). The found index f is the lowest index of the cluster of above positions that ends at m, where two above positions a < b belong to one cluster when b − a ≤ Wsb, that is when fewer than Wsb positions below the threshold lie between them. Equivalently, f is the highest above position at or below m whose Wsb predecessors f − Wsb to f − 1 are all below, with predecessors before position 0 counting as below. The window is clamped at position 0 and never wraps. The search therefore returns 0 when the cluster reaches position 0, f = m when Wsb = 0, and f = m when no above position lies within Wsb before m.

This is the search of the reference paper: start at the maximum, move back while the window behind the candidate holds a position at or above max − 1, stop when the whole window is below, and shrink the window at the start of the memory.

Result
------

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Field
     - Value
   * - found_index
     - f
   * - max_index
     - m
   * - max_value
     - M
   * - sweep_start
     - T0
   * - phase_time (led_acq_phase)
     - T0 + 64·f·tstep, modulo 2^40
   * - period_ns (led_acq_phase)
     - Ts

led_ctl_result.valid is high for one cycle when the result is ready, and its fields hold until the next result. led_ctl_result.late is high for one cycle for a late start and is never high together with valid. A late start leaves the other fields, the ADE memory and its readout as they were.

Let r be the cycle in which led_ctl_result.valid is high. The result takes effect at the end of cycle r, unless ctl_led_cmd.abort is high in cycle r. From cycle r + 1 the ADE memory is readable and, with handoff set, led_acq_phase.valid is high. An abort in cycle r cancels the result. The memory stays unreadable and led_acq_phase.valid stays low, and only the report pulse and the result fields remain. The control unit sends an abort in cycle r exactly when it ended the listen in cycle r − 1, and it then drops the report, so every result that it does not take is cancelled here. An abort in cycle r − 1 or earlier suppresses the report itself, and an abort in cycle r + 1 or later has no effect. A start must come while the unit is idle and not in cycle r, because a start in cycle r would clear the hand-off that the result sets at the end of that cycle.

The result never comes before the end of the sweep at T0 + 2·PG·N·Ts. Output cycles are counted from the one holding T0. Let cD be the output cycle whose ending edge captures the last DE bit, and cE = ⌈(2·PG·N·Ts + λ0)/3⌉ the first output cycle that begins at or after the end of the sweep. The result is valid in cycle max(cE, cD + 10 + ⌊m/8⌋), where the second term is the end of the search over words 0 to ⌊m/8⌋. The first gap rule puts the last DE sample at least tstep + Drst + 3 ns, and the end of the last reset pulse at least tstep, before the end of the sweep. So cD < cE, the result comes at most 9 + ⌊(N − 1)/8⌋ cycles after cE (16 cycles with N ≤ 64), and rf_listen_on is low by cE.

The end of the sweep is 2·Ts after the start of the last pair, which measures position 0. The unit takes that nanosecond from the pair generator when the last pair leaves it and compares its nanosecond count with it in a register one cycle ahead, so it needs no multiplication. The bound checker asserts that a start comes only while the unit is idle and not in cycle r (a_start_when_idle). It asserts that the result comes no earlier than the end of the sweep (a_result_after_sweep), that only the search holds it past cE (a_result_not_held) and that with N ≤ 64 it comes within 64 cycles of the end (a_result_near_sweep_end). From the fire until the result or an abort, every cycle must lie no later than cE + 9 + ⌊(N − 1)/8⌋, so a result that never comes fails as well (a_result_within_bound). A result takes effect in the cycle after its report exactly when no abort came in the report cycle, and the memory and the hand-off become valid in no other way (a_result_cancelled, a_result_taken, a_memory_only_from_result, a_handoff_only_from_result). Outside a reset, the memory flag falls only at the fire (a_memory_cleared_at_fire, a_memory_held). The hand-off falls only at an accepted start or a timebase step, and it falls at every one of them (a_handoff_cleared_at_start, a_handoff_cleared_at_step, a_handoff_held). A result never sets the hand-off after a step in its own sweep (a_handoff_not_after_step).

The first listen target (PG 10, Ts 100 ns, tstep 5 ns, Tw 30 ns) sweeps for 40,000 ns and has N = 20 and S = 39,935 + Dde ns for its last pair. With Dde up to 31 ns its result comes 40,000 to 40,002 ns after T0, depending on λ0. At the largest Dde that the gap rule allows (57 ns, with no reset pulse) the search sets the result cycle, which then comes at most 40,028 ns after T0.

When handoff is set, led_acq_phase.valid rises in the cycle after the result and stays high until the next listen start, a timebase step or a reset. phase_time is the start of the integration window of position f. The energy step that position f detects comes from arrivals between φ_f + Tw and φ_f + Tw + tstep after a pulse period boundary. A listen start clears led_acq_phase.valid, and with handoff clear it stays low.

Timebase steps
--------------

phase_time is a time on the timebase, so the hand-off is only valid while the timebase counts on from the cycle in which the sweep started. A timebase step is a cycle j in which tb_time differs from ctl_unit_tb + 192, modulo 2^40, whether tb_sync is high or not. The unit checks every cycle from the second cycle after the reset release, as the control unit does for TB_JUMP, and does not read tb_sync. A tb_sync that continues the count is therefore no step.

A step in cycle j clears led_acq_phase.valid at the end of cycle j, so it is low from cycle j + 1. Let s be the cycle of an accepted start and r the report cycle of its result. A step in any cycle from s to r, both inclusive, keeps the hand-off of that sweep low. The step itself does not affect the result, the ADE memory or the report. A step in cycle s counts because the start decision reads ctl_unit_tb of cycle s, which is still on the old timebase, while a step in cycle s − 1 or earlier does not affect the sweep. A step in cycle r blocks the hand-off that the result would set at the end of that cycle, so led_acq_phase.valid never rises.

A step without tb_sync while the listen runs also ends it through the control unit, which then aborts the sweep, and the hand-off stays low as for every abort. A step with tb_sync does not end the listen. Its strobes stay on the timebase on which the start was decided, which is the new one only when the step comes before a timed start is decided, and the sweep hands nothing off in either case because the unit does not track which one applies.

A tb_sync that loads another value moves the time axis of every instance on the shared timebase at once, so every instance drops its hand-off, and a sync that continues the count leaves each found phase in line with the pulses it was measured on and keeps it.

Strobe enable
-------------

rf_listen_on is high in every output cycle from the one holding T0 to the one holding nanosecond R + max(Drst, 1) − 1 of the last pair, and low otherwise.

ADE readout
-----------

A request on ctl_led_rd (req high with a position index) is judged in its own cycle and answered on led_ctl_rd exactly three cycles later with valid high. The answer has err set and data zero in these cases:

- the request came while the unit was not idle (waiting for its start time, sweeping, searching or waiting for the end of the sweep),
- no sweep has completed since the last reset,
- the last sweep that fired was aborted, because it left the memory part-written, or its result was cancelled.

Otherwise data is the count of the requested position in the last completed sweep, and zero for positions at or above that sweep's N. So a request in the result cycle r or earlier has err set, and a request from cycle r + 1 on returns the new counts. An abort before the sweep fires, for example while a timed start waits, leaves the counts of the previous sweep readable. The checker asserts both outcomes against the memory flag (a_read_refused_unless_valid, a_read_answered_when_valid).

Abort and reset
---------------

An abort in cycle a ends a waiting or running sweep, including one whose search has ended but whose result waits for the end of the sweep. Every strobe and rf_listen_on are low from cycle a + 1, no ADE write follows and no result is reported. An abort in the cycle of the result report cancels that result, as given under Result. Any other abort while the unit is idle has no effect.

A reset clears every control state, drops every strobe and rf_listen_on, clears led_acq_phase.valid and marks the ADE memory invalid. Read requests during reset are not answered. The RAM contents are not reset.

State across operations
-----------------------

Every register that carries a valid flag, a count, a loop state or a result from one sweep into the next is listed below with what clears it. The bound checker counts accepted starts and aborts, carries that count with each DE sample through the capture stages and asserts that no strobe, DE sample, ADE result or listen result leaves with the count of an earlier sweep (a_strobes_current, a_de_current, a_result_current).

.. list-table::
   :header-rows: 1
   :widths: 26 26 48

   * - Register or group
     - Carries
     - Start, abort, or why no clear is needed
   * - state, lead_count
     - Operation state and lead
     - Idle after an abort, a late start or the result. lead_count is loaded when the sweep fires
   * - valid_s1, valid_s2
     - Start decision in flight
     - Cleared by an abort, at the fire and at a late start
   * - gen_valid, next_ready, pair_valid
     - Pair generator and the current pair
     - Loaded at the fire and cleared by an abort
   * - window
     - Nanosecond count
     - Zero outside the sweep and post states
   * - reset_left
     - Reset pulse
     - Zero outside the sweep state and at an abort
   * - sweep_stop, sweep_over
     - End of the sweep and its compare
     - sweep_stop is loaded when the last pair leaves the generator. sweep_over is zero while the generator holds a pair, outside the sweep and post states and at an abort
   * - capture_valid
     - DE samples in the synchronizer stages
     - Cleared by an abort. At the end of a normal sweep the stages are empty before the analysis ends
   * - analysis_done
     - Searchback finished
     - Cleared at the fire and by an abort
   * - ADE valid_s1, candidate_s2, last_pair_s2, searching, read_valid_s1, above_valid_s2, done
     - Read-modify-write, maximum and searchback in flight
     - Cancelled by an abort of a waiting or running sweep. searching is also cleared at the fire
   * - ADE max_valid, max_value, max_index
     - Maximum of the last pass
     - Cleared at the fire
   * - ADE run, word_phase, found_index, found_phase, threshold
     - Searchback state
     - Reloaded by the last pair of the sweep before the search reads them
   * - ADE memory_valid, positions
     - ADE memory readable, and its position count
     - Cleared at the fire, where positions is reloaded. memory_valid is set at the end of the report cycle unless an abort comes in that cycle, so an abort up to the report cycle leaves the memory unreadable, and an abort before the sweep fires leaves the counts of the previous sweep readable
   * - Sweep constants, offset_sample, sweep_start, stage data
     - Edges and times of the sweep
     - No clear. They are loaded at the start, in the wait state or at the fire, before they are read
   * - result_valid, result_late
     - Result pulses
     - One cycle each, never from a sweep aborted before its report cycle
   * - Result fields, phase_time, phase_period
     - Result of the last complete sweep
     - Loaded at the end of each sweep and held for the control unit and acquisition
   * - phase_valid
     - Hand-off to acquisition
     - Cleared by an accepted start and by a timebase step. Set at the end of the report cycle with handoff unless an abort or a step comes in that cycle or a step came in the sweep, so an aborted or stepped sweep leaves no hand-off
   * - tb_checked, sweep_stepped
     - Step check enabled, and a step since the accepted start
     - tb_checked is set at the first clock edge after the reset release. sweep_stepped is loaded at an accepted start with the step of that cycle and set by a step while the unit is not idle

Latencies and constants
-----------------------

.. list-table::
   :header-rows: 1
   :widths: 40 16 44

   * - Item
     - Value
     - Note
   * - Start lead
     - 8 cycles
     - b(c) = ctl_unit_tb + 8·192
   * - Synchronizer
     - 2 cycles
     - itc_sync, two flops
   * - ADE read response
     - 3 cycles
     - request to led_ctl_rd.valid
   * - Late decision to late pulse
     - 3 cycles
     - from the cycle e whose d(e) is judged
   * - Nanosecond count width
     - 28 bits
     - covers 2·63·1,000·1,000 ns with margin
