First-path detection (itc_fpd)
==============================

itc_fpd finds the first path in the accumulated preamble CIR. It starts when accumulation ends and reads bank 0 in four passes, each of a fixed or programmed number of words: the peak, the noise floor, the searchback window and the first-path neighbourhood. It reports the first path as a signed offset from the programmed peak tap p, so a first path that wraps through tap 0 stays in the symbol period of the peak.

The integer part is built. The 8x upsampling FIR and the peak interpolation are not built yet, so the fraction is 0. They will take the first-path neighbourhood from the fourth pass. The channel window for the payload is not built yet either, and fpd_cfg.chan_window is not used.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Contents
   * - itc_fpd
     - Pass sequencer, read addresses, threshold, offset and result
   * - itc_fpd_word
     - Magnitudes of a word and the per-pass reductions (maximum, masked sum, first tap above threshold)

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
     - code.len (L, N = 8L), cir.peak_tap (p), fpd (a, b, Wsb, noise block)
   * - ctl_rx_cmd
     - in
     - cmd_t
     - start and abort
   * - cir_fpd_status
     - in
     - cir_status_t
     - acc_done starts the passes
   * - fpd_cir_rd, cir_fpd_rd
     - out, in
     - cir_rd_req_t, cir_rd_rsp_t
     - Word reads of bank 0, answered two cycles later
   * - fpd_unit_result
     - out
     - fpd_result_t
     - One-cycle pulse with the result

Magnitude
---------

Every tap value (I, Q, 24-bit signed) is given the magnitude

.. code-block:: text

   hi  = max(|I|, |Q|)
   lo  = min(|I|, |Q|)
   mag = hi + (lo >> 2)

The magnitude of −2^23 is 2^23, and mag fits MAG_W = 25 bits unsigned. All comparisons below are between these magnitudes.

Passes
------

The CIR has N taps in words 0 to L − 1. All tap arithmetic is modulo N and all word arithmetic modulo L. A pass that reads n words starting at tap s reads words ⌊s/8⌋, ⌊s/8⌋ + 1, ..., one per cycle, and the tap in slot k (0 to 7) of read j has window position q = 8j + k − (s mod 8). Only taps with q inside the pass window take part, so a word that is read twice (at both ends of a window) contributes different taps each time.

Pass 1, peak
~~~~~~~~~~~~

Words 0 to L − 1 are read. The peak is the tap with the largest magnitude. On equal magnitudes the lowest tap wins. peak_tap and peak_mag are that tap and its magnitude.

Pass 2, noise floor
~~~~~~~~~~~~~~~~~~~

The noise block holds B = 2^k taps with

.. code-block:: text

   k     = min(noise_log2, floor(log2 L) + 2)
   start = (peak_tap + N/2 - B/2) mod N

so the block is centred half a symbol away from the peak and never longer than N/2. It covers the taps with window position 0 ≤ q < B counted from start, and (start mod 8 + B + 7) >> 3 words are read. The noise floor is the sum of the B magnitudes shifted right by k (rounding towards zero).

Threshold
~~~~~~~~~

.. code-block:: text

   thr_a     = min((noise * a) >> 4, 2^25 - 1)      a = noise_mult, u4.4
   thr_b     = (peak_mag * b) >> 8                  b = peak_frac, u0.8
   threshold = max(thr_a, thr_b)

Pass 3, searchback
~~~~~~~~~~~~~~~~~~

The window is the taps from peak_tap − W to peak_tap, oldest first, with W = min(sb_window, N − 1). It starts at s = (peak_tap − W) mod N, covers the window positions 0 ≤ q ≤ W and takes ((s mod 8) + W) >> 3 + 1 words. The first path fp_tap is the tap with the lowest window position whose magnitude is strictly above the threshold. When no tap is above the threshold (only possible when thr_a ≥ peak_mag), fp_tap is peak_tap.

Pass 4, neighbourhood
~~~~~~~~~~~~~~~~~~~~~

Two words are read: the word of tap (fp_tap − 1) mod N, then the word of tap (fp_tap + 1) mod N. They give the values of the three taps fp_tap − 1, fp_tap and fp_tap + 1 (modulo N). The value of fp_tap is taken from the first word unless fp_tap mod 8 = 0.

Result
------

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Field
     - Value
   * - valid
     - One-cycle pulse, once per receive
   * - peak_tap, peak_mag
     - Pass 1
   * - noise
     - Pass 2
   * - threshold
     - As above
   * - fp_tap
     - Pass 3
   * - fp_offset
     - d = ((fp_tap − p + N/2) mod N) − N/2, 11-bit signed, −N/2 ≤ d < N/2
   * - fp_frac
     - 0 until interpolation is built, in 1/64 ns, signed
   * - fp_val[0], fp_val[1], fp_val[2]
     - Values of taps fp_tap − 1, fp_tap and fp_tap + 1 (modulo N)

Timing
------

The passes run back to back. Each pass issues its reads in consecutive cycles and the next pass starts when the last word of the previous one has been reduced. The result is valid

.. code-block:: text

   T = L + n2 + n3 + 35

cycles after the cycle in which acc_done is high, with n2 and n3 the word counts of passes 2 and 3 above. The worst case is L = 127, n2 = 33 and n3 = 128, which gives 323 cycles, inside the 400-cycle limit of the specification.

Start, abort and reset
----------------------

fpd waits for acc_done after start. An acc_done while idle (no receive running) or after the result of the current receive is ignored. abort returns it to idle at once and cancels the passes. rst_n clears the sequencer, the counters and every valid flag. The data registers of the reductions are not reset.

Checks
------

rtl/chk/itc_fpd_chk.sv is bound to itc_fpd. It checks that reads are issued only between acc_done and the result, that every answer arrives two cycles after its request, that the result pulses at most once per receive, that fp_tap lies inside the searchback window, that d lies in [−N/2, N/2) and matches fp_tap, and that the threshold is at least b times the peak.
