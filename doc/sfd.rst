Start of frame and timestamp (itc_sfd)
======================================

itc_sfd decides every framed symbol as +1, 0 or −1 from its prompt value, matches the last M decisions against the programmed start-of-frame pattern and, once the pattern is found and the first path is known, assembles the RX timestamp of the ranging marker. The decisions also go to tracking, which weights its loop updates with them.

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
     - code.len (L, N = 8L), sfd (M, pattern, match_min), cir.peak_tap (p)
   * - ctl_rx_cmd
     - in
     - cmd_t
     - start and abort
   * - acq_sfd_stream
     - in
     - acq_stream_t
     - Correlator output, for the prompt lag of each symbol
   * - trk_sfd_sym
     - in
     - trk_sym_t
     - One record per symbol start
   * - fpd_sfd_result
     - in
     - fpd_result_t
     - First-path offset d and fraction
   * - cir_sfd_status
     - in
     - cir_status_t
     - acc_done and last_sym for the CIR-short rule
   * - sfd_trk_decision
     - out
     - sfd_decision_t
     - One decision per symbol
   * - sfd_ctl_match
     - out
     - logic
     - One-cycle pulse when the pattern is found
   * - sfd_ctl_result
     - out
     - sfd_result_t
     - One-cycle pulse with the timestamp or the CIR-short flag

Prompt values
-------------

The prompt lane of a symbol is the lowest lane of acq_sfd_stream with tap = p and use_lag set, in a cycle that is valid and framed, once a lane with sym_start has been seen in this receive at or before it. A tap-p lane in the first framed cycle ahead of the first sym_start lane belongs to no framed symbol and is ignored. Its symbol number follows the lane rule of the stream (sym, plus one when a lane after lane 0 and at or before the prompt lane has sym_start). y = (y_I, y_Q) is its 14-bit correlator output. Every prompt lane produces exactly one decision, so a symbol that loses its prompt lag (a symbol of N − 1 samples with p = N − 1) gets no decision and shifts the match window by one.

Reference
---------

The reference is a complex sum S = (S_I, S_Q) of REF_W = 21 bits signed per component, with a count n from 0 to 64. Both are cleared at start. Each decision d of a prompt value y updates them, from the first framed symbol up to and including the symbol whose decision completes the pattern match:

.. code-block:: text

   d = 0:            no change
   d != 0, n < 64:   S <- S + d*y,              n <- n + 1
   d != 0, n = 64:   S <- S - (S >>> 6) + d*y

so S is the running sum of the decision-weighted prompt values over the first 64 weighted symbols and then a moving average with the same scale (64 times the prompt amplitude). >>> is an arithmetic shift right, and no update can leave the 21-bit range because no prompt component exceeds 8,128 in magnitude. From the ranging marker on the reference is frozen.

A framed, valid and held cycle of acq_sfd_stream before the match clears S and n, because a gain step changes the prompt amplitude. The next prompt value then starts a new reference. Decisions, updates and clears take effect in stream order. Within one cycle the decision of the prompt lane comes first, so a held cycle whose prompt decision completes the match does not clear the reference.

Decision
--------

For the prompt value y of a symbol:

.. code-block:: text

   held cycle:                    d = 0
   n = 0:                         d = +1
   otherwise:
     z = y_I*S_I + y_Q*S_Q
     P = S_I*S_I + S_Q*S_Q
     d = +1   when 2*n*z >  P
     d = -1   when 2*n*z < -P
     d =  0   otherwise

All products are exact. The test places the threshold at half the expected projection of a ±1 symbol on the reference, because S has about n times the prompt amplitude. S, n and P are those left by the previous decision. The first prompt of a reference is taken as +1, because it lies in the preamble: acquisition, seeding and accumulation all need preamble symbols after it.

sfd_trk_decision carries valid for one cycle, the symbol number and d (TERN_PLUS, TERN_ZERO, TERN_MINUS), 5 cycles after the acq_sfd_stream cycle of the prompt lane.

Pattern match
-------------

Pattern symbol m (0 ≤ m < M, M = sfd.len) is s(m) = +1 when pos[m] is set and neg[m] clear, −1 when neg[m] is set and pos[m] clear, and 0 otherwise. Pattern symbol 0 is sent first. After the decision of symbol k, with at least M decisions issued in the receive, the match count is the number of m for which the decision of symbol k − M + 1 + m equals s(m). The pattern is found at the first k whose count is at least match_min. sfd_ctl_match pulses in the same cycle as that decision on sfd_trk_decision, 5 cycles after the prompt lane, which is well inside the N/6 cycles that the sequence check will allow for the coefficient switch. No further match is searched in the receive, and the ranging marker is symbol marker_sym = k + 1.

Timestamp
---------

The timestamp needs three inputs: the match, the record of the marker symbol on trk_sfd_sym and the first-path result. The records of the last four symbols are kept, so the marker record is found whether it arrived before or after the match. With the marker record (start_time, mu) and the first-path result (d, fraction):

.. code-block:: text

   timestamp = start_time + 64*(p + d) + ((mu + 2^7) >>> 8) + fraction    (mod 2^40)

mu has 14 fraction bits in samples, so (mu + 2^7) >>> 8 is μ in 1/64 ns rounded to the nearest unit, halves upwards. d is fp_offset and fraction is fp_frac (0 until interpolation is built).

The timestamp uses the marker's own start time and μ. When the DLL moves the framing during accumulation, this reference will be replaced by the mean of start_time + 64·μ over the accumulated symbols, extrapolated to the marker at the tracked symbol period, as the tracking specification states. In the current build μ is 0 and every symbol lasts exactly N samples, so both references are equal and the formula above is exact.

CIR short
~~~~~~~~~

At the match, the frame has a short CIR when accumulation has not signalled acc_done in an earlier cycle of this receive, or when last_sym lies at or after the first pattern symbol:

.. code-block:: text

   cir_short = !acc_done_seen  or  (last_sym - (marker_sym - M)) mod 2^16 < 2^15

An accumulation that runs into the pattern cannot have ended before the match, so the first condition covers it. A short frame does not wait for the first-path result.

Result
~~~~~~

sfd_ctl_result.valid pulses once per receive. With m the cycle of sfd_ctl_match, r the cycle of the marker record on trk_sfd_sym and f the cycle of fpd_sfd_result.valid, it pulses in cycle max(m + 3, r + 4, f + 3), and in cycle max(m + 3, r + 4) for a short frame, which does not wait for the first path.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Field
     - Value
   * - cir_short
     - As above
   * - timestamp
     - As above, 0 when cir_short is set
   * - marker_sym
     - k + 1
   * - marker
     - The marker symbol record as received from tracking

Latency
~~~~~~~

The result waits for the prompt lag of the last pattern symbol to leave the correlator. Tracking issues the marker record in the cycle in which the marker's tap-0 sample leaves it, which is where the start-of-frame pattern ends. With D the correlator delay of the acquisition specification and the first-path result already in, the result follows the marker record by at most

.. code-block:: text

   max(4, floor((p + 2 - N)/3) + D + 16)

cycles. For L = 127 and p = N − 1 this is 352 cycles, and the unit testbench measures 352 cycles for that case. The ingest and framing stages ahead of tracking add a few cycles, so the timestamp target of the specification (600 cycles after the end of the start-of-frame pattern) is met for every p and L. The top-level tests measure the figure at the ports.

Start, abort and reset
----------------------

start clears the reference, the decision history, the record store, the match and the result state. abort returns the unit to idle, and no decision, match or result is issued until the next start. rst_n clears every control flop, the record store and every valid flag. The reference sums are cleared by start, not by reset.

Checks
------

rtl/chk/itc_sfd_chk.sv is bound to itc_sfd. It checks that at most one decision is issued per symbol number, that the match and the result pulse at most once per receive and the result only after the match, that the reference count never exceeds 64, and that the result without cir_short comes only after a first-path result.
