Architecture
============

Itchen-UWB is a single-clock receive and transmit baseband. Every datapath runs at 333.33 MHz and carries three samples per cycle, so sample k of a cycle sits at timebase value T + 64·k, where T is the timebase of that cycle. The receive and transmit streams never stall. They carry a valid flag and event markers but no ready signal, and every unit keeps up with the full rate or follows a fixed schedule. Flow control exists only on the APB port and on the RAM ports, which run fixed schedules.

Block diagram
-------------

.. code-block:: text

   adc --> rxin --> trk (Farrow) --> acq (correlator) --+--> cir (bank 0, bank 1) <--> fpd --+--> sts
             ^         ^  ^                             +--> trk (framing, DLL, carrier)     |
             +- NCO ---+  +-----------------------------+--> sfd (decisions, timestamp) <---+
                          trk (Farrow) ---------------------------------> dem <-- fpd (channel window)
   sts --> acq (block codes), tx (block chips)
   led_de --> led --> strobes, found phase --> acq
   ctl <--> every unit (active configuration, commands, events, results)
   tx --> pulse slots, fine delay

Each unit owns its state and its part of the specification. itc_ctl holds the registers and sequences operations, and the other units act on its commands and report events.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Unit
     - Function
   * - itc_rxin
     - ADC ingest and valid check, DC tracking, saturation count, gain loop with the settle handshake, carrier NCO and derotation
   * - itc_trk
     - Symbol framing of the receive stream, Farrow fractional-delay filter, delay-lock loop, carrier loop and clock-offset estimate
   * - itc_acq
     - 127-tap ternary correlator, three lags per cycle, Trigg-Leach statistic, decision and dwell verification, listen window
   * - itc_cir
     - Two CIR banks of 1,024 complex 24-bit taps in single-port macros, coherent accumulation and Trigg-Leach smoothing, read ports
   * - itc_fpd
     - Peak, noise floor, threshold, searchback through tap 0, first-path value and offset
   * - itc_sfd
     - Per-symbol ternary decisions, start-of-frame match, ranging marker and timestamp
   * - itc_tx
     - Exact-time start with the late check, chip generation, fine delay, TX timestamp
   * - itc_led
     - Listen sequencer with the 1 ns phase accumulator, strobe masks, ADE memory, maximum and searchback
   * - itc_ctl
     - APB4 registers and windows, shadowed configuration, operation sequencing, timeouts, interrupts, result groups

itc_sts holds the AES-128 core that makes the sequence block codes for itc_acq and itc_tx and the consistency check of the two first paths. itc_dem combines the payload bursts over the channel window, tracks the residual carrier phase and decodes the soft values with a 64-state Viterbi decoder and CRC-32.

Air format
----------

Firmware defines the whole format. A code symbol is L ternary chips (L from 8 to 127) placed every 8 ns, so a symbol lasts N = 8·L ns and the circular CIR holds N taps. A frame is a preamble of repeated code symbols, a start-of-frame pattern of M symbols (4 to 16) in which each symbol is the code times a programmed +1, 0 or −1, then K sequence blocks and the payload. The ranging marker is the start of the first symbol after the pattern, and both timestamps refer to it. The time of a delayed transmit is the time of its first pulse, which is chip k0 of the first preamble symbol, where k0 is the first nonzero chip. An all-zero code is a configuration error.

Receive path
------------

The ADC stream is registered together with the timebase, and every later event that enters a timestamp carries the timebase value of its ingest cycle. Latencies never enter timestamp arithmetic.

itc_rxin removes DC, applies the gain loop and derotates the samples with the carrier NCO, whose phase is loaded from the timebase at receive start so that instances with equal frequency words derotate identically. While the gain settles after a step the samples are marked hold.

itc_trk converts the stream to the 7-bit correlator input and labels it with the symbol framing. The framing is a symbol-start flag on the lane that holds tap 0 of a symbol window, one per symbol, and a record per symbol with its start time, µ and the NCO state. Before acquisition there is no framing.

itc_acq correlates three consecutive lags per cycle, y(t) = Σ c(k)·x(t + 8k), over a delay line that carries the per-sample flags with the data. Before acquisition, bank 1 of itc_cir holds the Trigg-Leach state of every lag modulo N, updated by the cir engine in stream order from the statistic ε = \|y\|² − κ·m̂. The test e_f ≥ λ·e_a after the warm-up is free of scale, so a sidelobe lag with a steady positive statistic can pass it before the peak lag comes round, which is common at high SNR. The first lag that passes therefore only opens a scan of the next full symbol of returned lags, and the lag with the largest e_f in that symbol becomes the candidate. It is verified over the dwell symbols at lags within ±1, and the verified peak time goes to itc_trk, which starts the framing so that the peak falls at the programmed tap p. When the scan winner lies on the tap of the largest lag of the last complete block before the first hit, or on a tap next to it modulo N, the scanned symbol counts as the first dwell symbol, so a receiver opened on the first preamble symbol does not lose a symbol to the scan. ε is scaled down by a shift that grows with the code length instead of saturating, so the peak of a full-scale input stays unique. The delay line and adder trees of the correlator have no load enables. They run on a gated clock (itc_clk_gate) that stops outside an operation.

itc_cir accumulates exactly the programmed number of symbols into bank 0, starting at the first symbol after the loops are seeded. A symbol that holds an early slip has no clean lane of lags p − 2 and p − 1, so both taps take the mean of the symbols on either side of it, and every tap holds exactly the programmed count. The banks are single-port RAMs of 128 words by eight complex taps, so the engine collects eight taps, prefetches the word and writes it back. The first symbol writes without reading. The input is shifted right by max(0, ⌈log2 count⌉ − 10) so that no sum overflows 24 bits. A gain step before lock discards the accumulation, which restarts at the next symbol after the gain settles. Lock freezes the gain and the DC estimate.

itc_fpd then reads bank 0 in fixed passes: the peak, a power-of-two noise block half a symbol from the peak, the searchback window [peak − Wsb, peak] modulo N, oldest first, and the neighbourhood of the first path. The first tap above max(a·noise, b·peak) is the first path. An 8x polyphase FIR matched to the pulse interpolates the neighbourhood, and a parabola through the largest upsampled magnitude of the first lobe gives the fraction in 1/64 ns. Its position leaves as a signed offset from p counted through the peak, d = D(peak − p) + D(fp − peak) with D(x) = ((x + N/2) mod N) − N/2, so a first path that wraps through tap 0 or lies more than half a symbol ahead of p stays in the symbol period of the peak.

itc_sfd decides each symbol as +1, 0 or −1 from the prompt value against a reference phasor built over the preamble from the first prompt taken after the loops are seeded, and matches the last M decisions with the pattern. The RX timestamp is the start time of the marker symbol plus (µ + p + d)·64 plus the fraction, modulo 2^40. When the CIR took a lane from the first pattern symbol or later, including the owed lanes of taps p − 2 and p − 1 that make up for an early slip, the frame ends with CIR_SHORT and no timestamp. The boundary is one symbol earlier when the taps that first-path detection reads below the peak wrap through tap 0.

Tracking references
~~~~~~~~~~~~~~~~~~~

The delay-lock loop moves the path inside the CIR window while the symbols are accumulated, so the CIR holds the path position averaged over the accumulation and not the position at the marker. The timestamp therefore refers the first path to the mean of symbol start plus µ over the accumulated symbols, extrapolated to the marker at the tracked clock rate. The mean is taken over the differences (start_i − start_0) mod 2^40 read as signed, plus µ_i, and start_0 is added back modulo 2^40, so a timebase wrap inside the accumulation does not disturb it. The sums restart whenever the accumulation in bank 0 restarts. The count is a register value, so the mean is formed by a shift-subtract divider with round-half-up, which fits easily in the timestamp budget. The extrapolation multiplies the rate error by the distance D in symbols from the accumulation centre to the marker, so the rate is held to 2^−12 unit per symbol or finer, which keeps D·N·(rate error) under one unit up to D = 1,024 at L = 127.

For the same reason the block reports the NCO phase at the centre of the accumulation, together with the centre time and the frequency, so that software can refer the first-path phases of all instances to one time. The average is taken over an unwrapped phase counter that integrates the frequency word and never wraps within a frame, and the result is reduced to one turn. With the loop gains set to zero µ is 0, the rate is nominal and the NCO frequency is constant, so the mean symbol start extrapolated to the marker equals the marker start exactly.

Sequence check
~~~~~~~~~~~~~~

The sequence CIR (bank 1) starts with the coefficient switch at lag s0 = ⌊(p − N/2)/8⌋·8 modulo N of block 0, aligned down to a CIR word so that every word is touched once per block, and accumulates K·N lags into the same tap addresses, the first N of them without reading. A lag up to N/2 − 7 taps before the peak is therefore stored, and an early ghost that wraps through tap 0 is found. The bank follows the tracked framing (the symbol-start flags shifted by s0) like bank 0, so a slip moves both CIRs together. The start-of-frame decision must reach the coefficient select within ⌊N/6⌋ cycles of the last pattern symbol's prompt lag, which bounds the adder-tree, decision and match pipeline. The sequence check therefore needs L ≥ 16, and a start with a shorter code and K > 0 is refused.

Every frame takes an explicit starting counter for the AES-128 counter mode from the KEY window, one for transmit and one for receive. One monotonic high-water mark per key is shared by transmit and receive. A start whose counter lies below the mark, or whose range of K counters wraps the 128-bit counter, is refused with CFG_ERR, and an accepted start moves the mark to the end of its range at once, so a reset in mid-frame cannot leave sent counters unmarked. A key write and a reset clear the mark, and firmware owns uniqueness of counters across key loads.

Transmit path
-------------

A delayed transmit for first-pulse time T schedules chip 0 at S = T − 512·k0 and compares (S − now) modulo 2^40, read as signed, every cycle with the pipeline lead. Armed inside the lead or in the past, or passed without firing, it sends nothing and flags TX_LATE. Otherwise the frame starts in the cycle whose output window holds S, in slot ⌊(S − t0)/64⌋ with fine delay (S − t0) mod 64 held for the whole frame, so the first pulse lands on T to the unit. Chip generation never stalls.

Listen mode
-----------

A sweep has N = ⌈Ts/tstep⌉ offsets φ = i·tstep. Pair i integrates Tw from φ in one pulse period (int_plus, then dump) and Tw from φ + tstep in the next (int_minus), then samples the comparator a programmed delay later and pulses reset. Passes alternate upward and downward, and the last pass always runs downward, so a sweep of PG passes takes exactly PG·N·2·Ts at odd PG as well as at even PG. Edges are computed in integer nanoseconds from the sweep start and turned into per-cycle masks, so they never drift. ADE counts live in a 128x64 RAM, the maximum is tracked during the last pass, and a streaming searchback over indices 0 to the maximum finds the start of its cluster. The found phase goes to the result registers and, when enabled, to the acquisition window.

Control
-------

Configuration registers are shadowed, and the active copy loads on an accepted start, so a running operation never sees a change. Receive, transmit and listen are mutually exclusive, and a start while busy is refused without touching the running operation. Results commit in groups as each becomes ready. Every error sets a STATUS bit, ends the operation and can raise irq.

Budgets
-------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Budget
   * - Clock
     - 3.0 ns at the ASAP7 slow corner: one 32-bit add plus a short add, or one 16x16 multiply, per stage
   * - CIR RAM
     - two accesses per eight taps, at most 0.75 per cycle at full rate
   * - Listen decision
     - last DE bit to result within 64 cycles for N ≤ 64
   * - First path
     - acc_done (after the last owed lane) to result within 400 cycles
   * - Timestamp
     - end of the start-of-frame pattern to the RX timestamp within 600 cycles
