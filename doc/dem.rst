Payload receiver (itc_dem)
==========================

itc_dem receives the payload that follows the ranging marker. It takes the tracked sample stream, the channel window that first-path detection cuts from the preamble CIR and the marker record of start-of-frame detection. For every half of a payload symbol it despreads the burst and combines the result with the conjugate channel window. The two half values of a symbol are scaled, rotated by the tracked residual carrier phase and turned into max-log soft values for both code bits. A 64-state Viterbi decoder with its survivor memory in a 1R1W register file decodes them, and the bytes go to the RX buffer with a CRC-32 check at the end.

The unit never stalls the stream. The combining keeps up with any layout that meets the half-symbol limit below, and the phase loop, the decoder and the traceback all finish their work for a symbol before the next one arrives.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Contents
   * - itc_dem
     - Arming, end position of the first half, channel window store, CRC-32 and byte output
   * - itc_dem_comb
     - Position labels, burst despreading, window products and half-symbol sums
   * - itc_dem_soft
     - Amplitude estimate, scaling, rotation, soft values and the phase loop
   * - itc_dem_vit
     - Branch metrics, add-compare-select in four rounds of 16 states, survivor writes, traceback and byte order

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 18 52

   * - Port
     - Dir
     - Type
     - Use
   * - clk, rst_n
     - in
     - logic
     - Clock and asynchronous active-low reset
   * - ctl_rx_cfg
     - in
     - rx_cfg_t
     - code.len (L, N = 8L), cir.peak_tap (p), fpd.chan_window (W), pay
   * - ctl_rx_cmd
     - in
     - cmd_t
     - start and abort
   * - trk_dem_stream
     - in
     - trk_stream_t
     - Tracked stream with the symbol-start labels
   * - sfd_dem_result
     - in
     - sfd_result_t
     - marker_sym and cir_short of the frame
   * - fpd_dem_result
     - in
     - fpd_result_t
     - fp_offset (d) and peak_mag of the preamble CIR
   * - fpd_dem_chan
     - in
     - fpd_chan_t
     - Channel window, one tap per cycle
   * - dem_ctl_byte
     - out
     - dem_byte_t
     - One decoded payload byte with its index
   * - dem_ctl_result
     - out
     - dem_result_t
     - End of the payload with the CRC outcome and the byte count

The configuration fields are read from ctl_rx_cfg, which holds the active copy for the whole receive. B is pay.burst, c_b is −1 where bit b of pay.burst_code is set and +1 elsewhere, T_sym is pay.sym_ns and G_ns is pay.gap_ns. A payload has S = 8·(bytes + 4) + 6 symbols.

Payload positions
-----------------

Every sample of the stream gets a position, an unsigned 24-bit count of nanoseconds in the transmitter's time, taken modulo 2^24. The position restarts on every symbol-start lane and counts up by one per lane in between:

.. code-block:: text

   T = k * N                 on the symbol-start lane of symbol k (k = 0 for the first after start)
   T = T(previous lane) + 1  on every other lane

Only symbol-start lanes of cycles with framed set count, because the labels of an idle tracking stream carry no meaning. The count runs over every lane of every cycle from symbol 0 on, whether valid, hold or use_lag is set or not, because the framing advances with the sample time. A slip therefore displaces the lanes of one code symbol by at most one position, which costs a small part of one burst. Lanes before symbol 0 carry no position and never contribute.

With d = fp_offset of the latest fpd_dem_result and CHAN_LEAD = 1 (itc_pkg) the number of window taps ahead of the first path, the window of half h of payload symbol n ends its despreading at

.. code-block:: text

   E(0, 0)     = marker_sym * N + G_ns + p + d - CHAN_LEAD + 8 * (B - 1)   (mod 2^24)
   E(n, 1)     = E(n, 0) + floor(T_sym / 2)
   E(n + 1, 0) = E(n, 1) + T_sym - floor(T_sym / 2)

The product marker_sym·N uses the 16-bit symbol number of the marker record. Half 0 of a symbol is therefore its first floor(T_sym/2) ns.

Channel window
--------------

fpd_dem_chan delivers W = fpd.chan_window taps (1 to 63), tap j in the j-th valid cycle after start. Tap j is CIR tap fp_tap − CHAN_LEAD + j, as itc_fpd sends it. Every tap is scaled to 8 bits as it arrives, with the shift taken from peak_mag of the latest fpd_dem_result:

.. code-block:: text

   sh_w   = max(0, bitlen(peak_mag) - 7)
   h_j.i  = val.i >>> sh_w          (floor)
   h_j.q  = val.q >>> sh_w

bitlen(x) is the number of bits up to the leading one (0 for x = 0). Because peak_mag is at least the larger component of every tap, h_j lies in [−128, 127]. Taps that have not arrived are 0. The window must be complete before the first sample of half (0, 0) enters the combining.

Despreading and combining
-------------------------

Let x[i] be the i-th sample of the stream (lane 0 before lane 1 and lane 2, I and Q signed 7-bit) and T[i] its position. The despread value of sample i collects the burst that ends at it:

.. code-block:: text

   D[i] = sum over b = 0 .. B - 1 of c_b * x[i - 8 * (B - 1) + 8 * b]

D has 12 bits per component and is exact. A half (n, h) is open from the arming on. For every sample in order, with rel = (T[i] − E(n, h)) mod 2^24 read as a signed 24-bit value:

.. code-block:: text

   0 <= rel < W   z(n, h) += conj(h_rel) * D[i]
   rel >= W - 1   half (n, h) is complete after this sample, and the next half opens with sample i + 1

so a sample that completes a half can still contribute to it, and no sample contributes to two halves. The complex product is taken exactly. z has 26 bits per component and never overflows, because |h| ≤ 128, |D| ≤ 1,024 and W ≤ 63. Halves are opened until all S symbols are complete.

Scaling and rotation
--------------------

When half 1 of symbol n completes, both half values of the symbol are processed together. The magnitude is the one of first-path detection, mag(z) = max(|z.i|, |z.q|) + (min(|z.i|, |z.q|) >> 2), and the amplitude estimate A follows the larger half:

.. code-block:: text

   m(n)  = max(mag(z(n, 0)), mag(z(n, 1)))
   A(0)  = m(0)
   A(n)  = A(n - 1) + ((m(n) - A(n - 1)) >>> 4)        n >= 1, floor
   sh(n) = max(0, bitlen(A(n - 1)) - 7)                with A(-1) = m(0)
   v     = sat(z >>> sh(n), -2047, 2047)               per component, floor

Both halves are rotated by the phase θ(n) of the loop below. θ is a 24-bit fraction of a turn. The index and the table are those of the receive NCO in itc_rxin, and both units take C and S from itc_sincos_pkg (C and S in [−128, 128]):

.. code-block:: text

   idx = ((θ + 2^14) >> 15) mod 512
   C   = round(128 * cos(2 * pi * idx / 512))
   S   = round(128 * sin(2 * pi * idx / 512))
   u.i = (v.i * C + v.q * S) >>> 7                      floor
   u.q = (v.q * C - v.i * S) >>> 7

Rotating the combined value by −θ is the same as rotating every tap of the channel window by θ, at one product per half instead of W. The two halves share one scaler and one rotator, half 0 a cycle ahead of half 1.

Soft values
-----------

With a = u(n, 0).i and b = u(n, 1).i, the max-log values of the two code bits are

.. code-block:: text

   L133 = |a| - |b|
   L171 = a + b
   s    = sat((L + 4) >>> 3, -31, 31)

A soft value is a signed 6-bit number, positive for a coded 0. The 133 bit selects the half (0 for half 0) and the 171 bit the polarity (0 for the burst code as programmed), so L171 is the max-log difference max(a, b) − max(−a, −b).

Phase loop
----------

The loop is decision-directed and of second order. It starts every payload with θ(0) = 0 and ν(0) = 0, and symbol n is rotated with θ(n). After symbol n:

.. code-block:: text

   sel       = 0 if |a| >= |b|, else 1
   pol       = +1 if u(n, sel).i >= 0, else -1
   e         = sat(pol * u(n, sel).q, -127, 127)
   ν(n + 1)  = (ν(n) + e * 2^7) mod 2^24
   θ(n + 1)  = (θ(n) + e * 2^11 + ν(n + 1)) mod 2^24

The nominal amplitude of u lies between 64 and 160, so the proportional gain is 0.1 to 0.2 per radian and the loop tracks a phase ramp of 0.03 rad per symbol with a decision error rate of about one percent at 8 dB per symbol. ν is a frequency in turns per symbol and is allowed to wrap with θ.

The loop starts from the phase of the channel window, that is, from the carrier phase during the preamble accumulation. The carrier phase at the first payload symbol must therefore lie within a quarter turn of it, which the carrier loop of itc_trk must keep through the sequence. A larger offset inverts the polarity decisions until the loop has turned, and the payload is then lost.

Viterbi decoder
---------------

The code has generators 133 and 171 (octal) and constraint length 7. A state holds the last six input bits with the newest at bit 5. Input bit u taken from state s gives the register r = s + 64·u, the code bits parity(r & 133) and parity(r & 171), and the next state r >> 1. Target state t is therefore reached with input bit t >> 5 from the predecessors ((t << 1) & 63) + j for j = 0 and 1.

Branch metrics correlate the soft pair (s133, s171) of the step with the expected bits:

.. code-block:: text

   bm = (c133 ? -s133 : s133) + (c171 ? -s171 : s171)

Path metrics are 12-bit values kept modulo 4,096. A step updates the 64 states in four cycles, 16 at a time:

.. code-block:: text

   cand_j = (PM(((t << 1) & 63) + j) + bm_j) mod 4096        j = 0, 1
   dec(t) = 1 if (cand_1 - cand_0) mod 4096, read as signed 12-bit, is > 0, else 0
   PM'(t) = cand_dec(t)

so a tie keeps the even predecessor. The targets are taken in the order 0 to 15, 32 to 47, 16 to 31 and 48 to 63, so that the first two groups read the lower half of the metrics and the last two the upper half. The results of the first two groups are held until the half they read has been used, and every new metric and the survivor word are in place in the fourth cycle. Soft pairs must therefore arrive at least 4 cycles apart. The metrics start at 0 for state 0 and at −512 (3,584) for every other state. The spread between any two metrics stays below 1,256, so every modular comparison equals the comparison of the unbounded sums and no normalization step is needed. A model may keep unbounded integers and reduce them modulo 4,096 only to compare with the RTL.

Survivor memory and traceback
-----------------------------

The 64 decisions of step i form one word, bit t for target state t, written to address i mod 128 of a 128x64 itc_ram_1r1w. Decoding runs in blocks of 16 steps with a traceback depth of 96. Block b covers steps 16·b to 16·b + 15. For a step i and its state t, the decoded bit of step i is t >> 5 and the state of step i − 1 is ((t << 1) & 63) + dec_i(t).

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Traceback
     - Rule
   * - Regular
     - For every block b with e = 16·b + 111 < S − 1, once step e is written, trace from state 0 at step e down to step 16·b and keep the bits of steps 16·b to 16·b + 15
   * - Final
     - Once step S − 1 is written, trace from state 0 at step S − 1 down to the first step of the first block without a regular traceback and keep every bit

The tail returns the encoder to state 0, so the final traceback starts from the true state. Regular tracebacks start from state 0 as well, which the depth of 96 steps makes as good as a start from the best state for this code. A traceback reads one word per cycle, at most 112 words. Regular tracebacks are 16 steps apart and a step is at least 16 cycles, so a traceback never waits for another except the final one, which follows the last regular traceback when both are due. No word is overwritten before it is read, because fewer than 17 steps are written during a traceback.

Bytes and CRC
-------------

Byte q of the payload holds the decoded bits of steps 8·q to 8·q + 7, least significant bit first. After each traceback its bytes are issued in ascending order, one per cycle. Bytes 0 to bytes − 1 leave on dem_ctl_byte with their index. Bytes bytes to bytes + 3 are the received CRC-32, least significant byte first. The CRC-32 is the reflected IEEE polynomial with initial value and final XOR 0xFFFFFFFF, and crc_ok is set when the CRC of the data bytes equals the received one. The RTL checks this by running the CRC over data and received CRC and comparing the register with the residue 0xDEBB20E3. Tail bits are decoded but never issued. dem_ctl_result pulses in the cycle after the last CRC byte, with bytes = pay.bytes. A failed CRC is only reported and never ends the frame.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Output
     - Content
   * - dem_ctl_byte
     - valid for one cycle per data byte, index q (0 to bytes − 1), data
   * - dem_ctl_result
     - valid for one cycle per payload, crc_ok, bytes

Arming and layout
-----------------

The unit arms on sfd_dem_result.valid with cir_short clear when pay.sym_ns and fpd.chan_window are not 0. Half (0, 0) is open for the samples that arrive on trk_dem_stream from the cycle after sfd_dem_result.valid on. Nothing is armed for a frame without payload or without a window. The combining, the phase loop and the decoder keep up when

.. code-block:: text

   floor(T_sym / 2) >= 8 * (B - 1) + W + 24

The first two terms are the span of a despread burst. The last, 24 ns, gives the phase loop and the decoder at least 16 cycles per symbol. The spacing rule of the control checks (interface specification, Configuration checks) keeps every accepted layout above this limit. The arming and the channel window must come before the first sample of half (0, 0) reaches the combining, which the payload gap covers when it holds the first-path and timestamp latencies.

The soft pairs are visible for testbenches on soft_vit_pair inside u_dem (valid, s133, s171), one per symbol in order.

Timing
------

The cycle numbers below let a model place every output. Let m be the cycle in which the sample that completes half 1 of symbol n arrives on trk_dem_stream.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Event
     - Cycle
   * - Soft pair of symbol n on soft_vit_pair
     - m + 19
   * - Last add-compare-select cycle of step n, survivor write
     - a(n) = m + 23
   * - Traceback due after step e is taken
     - τ = max(a(e) + 1, f), where f is the cycle after the last byte of the previous traceback (f = τ' + R' + K' + 2 for the previous one)
   * - Byte k of a traceback (k = 0 for its first byte) on dem_ctl_byte
     - τ + R + 4 + k, where R is the number of steps traced
   * - dem_ctl_result
     - τ + R + K + 4 for the final traceback

K is the number of bytes that a traceback issues, 2 for a regular one and bytes + 4 − low/8 for the final one, where low is its lowest step. CRC bytes take their cycles like data bytes but do not appear on dem_ctl_byte. Only the final traceback can wait for another.

Reset and restart
-----------------

rst_n clears every control state, the metrics and the output valid flags. start clears the positions, the channel window, the phase loop, the decoder and the CRC, and abort returns the unit to idle. The survivor memory is not cleared, because every word is written before it is read.

State across operations
~~~~~~~~~~~~~~~~~~~~~~~

Start and abort act alike on every register below (the clear of the unit), except that start also sets the run flag. The table lists every register that could carry a valid flag, a count, a sum or a result from one receive into the next, and what keeps it out.

.. list-table::
   :header-rows: 1
   :widths: 24 26 50

   * - Register
     - Carries
     - Start, abort, or why no clear is needed
   * - active, armed, arm_s1 to arm_s3
     - Run flag, arming
     - Cleared by the clear. active also falls after the last byte
   * - fp_offset, window_shift, tap_count, window
     - First path, window scaling, channel window
     - Cleared by the clear, so taps that do not arrive are 0
   * - sym_start_s0, counting, last_pos, next_base (itc_dem_comb)
     - Payload positions
     - Cleared by the clear, and a symbol start in its cycle is dropped
   * - half_open, half_index, sym_count, end_cur, done_s3 to done_s7 (itc_dem_comb)
     - Open half and its completion
     - Cleared by the clear and loaded again by the arming
   * - acc, half0_z, comb_soft_pair (itc_dem_comb)
     - Half sums
     - Cleared by the clear. Products taken in the cycle of the clear still reach acc in the five cycles after it, which does no harm because the arming clears acc again before any half of the new payload opens
   * - take_s3, valid_s4 to valid_s7, cycle_s7 (itc_dem_comb)
     - Products in flight
     - Reset. cycle_s7 returns to zero in the cycle after its last product, so acc stays known from reset on
   * - rel_s3 to lane_s6, half_s3 to half_s7, the despreading stages, the sample history, the burst weights (itc_dem_comb)
     - Data of the stages, old samples
     - Data stages, each written only with the valid or done flag of its stage. The history and the weights are written only while a receive runs or in the cycle of the clear. Every product that joins a half sum is taken while the half is open, and the history holds only samples of the receive when the first half opens
   * - stage_valid, first_pending, amplitude, rate, theta, cos_theta, sin_theta, soft_vit_pair (itc_dem_soft)
     - Soft pipeline, amplitude estimate, phase loop
     - Cleared by the clear
   * - acs_busy, acs_round, metric, step, queue_valid, queue_final, queue_start, queue_low, next_low (itc_dem_vit)
     - Add-compare-select, path metrics, traceback requests
     - Cleared by the clear, the metrics to their start values
   * - state, reading, word_valid (itc_dem_vit)
     - Traceback and its RAM read in flight
     - Cleared by the clear. trace_final, trace_low, read_step and trace_state are loaded when a traceback starts
   * - decoded, survivor memory (itc_dem_vit)
     - Decoded bits, decisions
     - Every bit and word is written in the current payload before it is read
   * - vit_byte_valid, vit_byte_last, crc, last_seen, dem_ctl_byte, dem_ctl_result
     - Byte output, CRC, result
     - Dropped in the cycle of the clear and cleared by it

Checks
------

rtl/chk/itc_dem_chk.sv is bound to itc_dem. It checks that consecutive symbols are at least 16 cycles apart, that half values leave only while a half is open, that every soft pair follows its half values by ten cycles, that a traceback request never finds the queue taken, that the traceback reads only steps that have been written and not yet overwritten, that dem_ctl_byte indices rise by one from 0 and stay below the byte count, and that dem_ctl_result pulses at most once per receive, after every data byte, with the configured byte count. It also tags every operation: a counter advances at every clear, and shadows of the window products, the soft pipeline, the survivor words and the tracebacks carry the count at which their data entered. It checks that no half value, soft pair, survivor word read or byte of an earlier count leaves, and that a half sum holds no product taken before the last clear or arming.

rtl/chk/itc_dem_vit_chk.sv is bound to itc_dem_vit. It checks that the decoded byte indices run from 0 to bytes + 3 in order, each once, and that the output queue is never overwritten, which make formal also proves with the survivor RAM cut. It also checks that no soft pair arrives before the last add-compare-select cycle of the step before.

Unit testbenches
----------------

dv/unit/dem holds two testbenches, both checked against the project model (dv/model/dem.py). itc_dem_vit_chk is bound in both, and itc_dem_chk in the itc_dem one.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Testbench
     - Cases
   * - test_dem_vit
     - itc_dem_vit alone: noisy payloads at the shortest and at random symbol spacing, the longest payload, all-zero and all-one data, an empty payload, random soft values, and a full-scale codeword whose path metrics are compared with the model at every step, wrap and reach a spread above 500
   * - test_dem
     - itc_dem from a synthetic stream with symbol starts, a multipath channel and the window and marker inputs: half values, soft pairs and their cycles, bytes, CRC outcome and the cycle of dem_ctl_result, for a clean short payload, an empty payload, noise with a carrier phase ramp, B = 16 at the shortest half-symbol, 127 bytes at the narrowest layout, slips of both signs inside the payload, a payload whose CRC fails, two receives in a row, a start without an abort at five points of a payload (before the arming, in the combining and decoding, in the last traceback) followed by a whole payload, and a gap of 70,011 ns that needs all 20 bits of pay.gap_ns
   * - test_dem_limits
     - The itc_dem testbench at the limits of its layout: W = 63 with B = 16 and B = 1 at the narrowest half-symbol, W = 1 with d at both ends of its range, p = 0 with a negative d, L = 127 with d = −508 and a large positive d, and a marker at symbol 500 with an empty payload (extreme_layouts), even byte counts whose final traceback waits for the last regular one (final_traceback_waits), and a start without an abort at 83 points spread over a receive and in 22 cycles in a row, each followed by a whole payload (restart_sweep)

The stream of the itc_dem testbench drops framed, the samples and the result inputs from the cycle after a start until its row 0, as itc_trk and the units before itc_dem do. The streams carry no invalid or hold cycles, and the carrier phase ramp is the only impairment of the tracking loops, so the interplay with itc_trk is left to the top-level tests.
