Symbol framing and tracking (itc_trk)
=====================================

itc_trk sits between the receive front end and the correlator. It turns the 8-bit derotated samples into the 7-bit correlator input and labels the stream with the symbol framing: which sample is tap 0 of a symbol, which lags are used, whether the framing runs and whether accumulation may start. It issues one record per symbol for start-of-frame detection and timestamping.

The framing part described here is built. The early-late DLL, the carrier loop and the Farrow filter are not built yet. Until they are, μ is 0, no slip occurs, every lag is used, trk_rxin_nco.valid is low and trk_ctl_result.clock_offset is 0. The sections on slips and on the marker references give the rules those parts will follow and how the framing is prepared for them.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Contents
   * - itc_trk
     - Stream stage (conversion, labels, record), loop outputs
   * - itc_trk_frame
     - Alignment after detection, symbol-start counter, symbol number, seeded flag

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
     - code.len (L, N = 8L), cir.peak_tap (p), rxin.nco_freq
   * - ctl_rx_cmd
     - in
     - cmd_t
     - start and abort
   * - rxin_trk_stream
     - in
     - rxin_stream_t
     - Derotated receive stream
   * - acq_trk_detect
     - in
     - acq_detect_t
     - Verified peak lag time
   * - sfd_trk_decision
     - in
     - sfd_decision_t
     - Per-symbol decision, for the loop weights (not used by the framing)
   * - acq_trk_stream
     - in
     - acq_stream_t
     - Correlator output, watched for the prompt lags that seed the loops
   * - trk_acq_stream
     - out
     - trk_stream_t
     - Framed correlator input
   * - trk_sfd_sym
     - out
     - trk_sym_t
     - One record per symbol start
   * - trk_rxin_nco
     - out
     - trk_nco_t
     - NCO frequency from the carrier loop, valid low
   * - trk_ctl_result
     - out
     - trk_result_t
     - Clock-offset estimate, 0

Stream stage
------------

trk presents the samples that arrive on rxin_trk_stream in cycle m on trk_acq_stream in cycle m + 1 (input cycle m, output cycle m + 1). tag, hold and the lane order are passed unchanged. Each component is saturated to 7 bits:

.. code-block:: text

   smp = min(63, max(-64, x))

valid is the input valid while a receive runs, from the start cycle up to but not including the abort cycle, so the output is invalid from the cycle after abort. use_lag is 1 on every lane.

Framing
-------

Framing starts from the acquisition hand-off. In cycle c_d acq_trk_detect.valid is high with peak_time. The symbol starts then lie on the lattice

.. code-block:: text

   t(k) = peak_time - 64 * p + 64 * N * k     (mod 2^40, k integer)

so that the peak lag falls at tap p. The first symbol start (symbol 0) is the first lattice point at or after lane 0 of input cycle c_d + 15. In exact integer terms, with R = c_d + 1, tag(R) the input tag of cycle R and base = (peak_time − 64·p) mod 2^40:

.. code-block:: text

   delta  = bits [22:6] of (base - tag(R)) mod 2^40, read as a signed 17-bit value
   offset = (delta - 42) mod N                (0 <= offset < N)

Symbol 0 starts at lane offset counted from lane 0 of input cycle R + 14 = c_d + 15. The remainder is formed by a shift-subtract search of twelve steps, one per cycle, so the detection must come with a peak lag at most 2^16 − 42 samples before lane 0 of input cycle R, which acquisition meets by a wide margin.

From then on a counter u holds the number of samples from lane 0 of the input cycle to the next symbol start:

.. code-block:: text

   u(R + 14) = offset
   sym_start on lane u(m)            when u(m) < 3
   u(m + 1)  = u(m) - 3 + N          when u(m) < 3
   u(m + 1)  = u(m) - 3              otherwise

N ≥ 64, so a cycle holds at most one symbol start, and every symbol is exactly N samples long. framed is high from the output cycle that holds the sym_start lane of symbol 0 until the receive ends. Lanes ahead of that lane in the same cycle belong to no symbol. The framing runs on every input cycle, valid or not, because it follows the sample time. A second detection in the same receive is ignored.

Symbol records
--------------

Every output cycle with a sym_start lane j carries a record on trk_sfd_sym in the same cycle:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Value
   * - valid
     - 1 in that cycle only
   * - sym
     - 0 for the first symbol start, then +1 per start (modulo 2^16)
   * - start_time
     - tag + 64·j (mod 2^40), the time of the tap-0 sample
   * - mu
     - 0
   * - nco_phase
     - rxin nco_phase + j·f (mod 2^32), the NCO phase of the tap-0 sample
   * - nco_freq
     - f = ctl_rx_cfg.rxin.nco_freq, the word that derotated that sample

Seeded
------

The carrier loop and the DLL are seeded from the prompt values of symbols 0 and 1, so accumulation must not start before those two prompt lags have left the correlator. trk watches acq_trk_stream. A lane counts as a prompt lag when its cycle is valid and framed, the lane has use_lag set and tap = p, and a sym_start lane has been seen on acq_trk_stream since the start of the receive, at this lane or earlier. Let a2 be the cycle that carries the second prompt lag. seeded is high on trk_acq_stream from the first output cycle at or after a2 + 2 that holds no sym_start lane, and it stays high until the receive ends.

seeded therefore never rises in a cycle with a symbol start. The first symbol start after seeded rises is the first one in a cycle with seeded high, and accumulation starts there under either reading. When the loops are built, their seed computation time will be added to a2 in this rule, so that the first accumulated symbol is the first one taken with the seeded loops.

Slips and μ
-----------

The DLL will add a fractional delay μ (MU_W = 16 bits signed, MU_FRAC_W = 14 fraction bits, in samples) that the Farrow filter applies per sample, ramping at the tracked rate. The integer part of the delay moves into the framing once per symbol, at the sample where the prompt lag's window starts (tap p), by changing the next reload of u from N to N − 1 or N + 1. At N + 1 the lag that starts at the slip sample is dropped with use_lag = 0, and at N − 1 the slip point is where the missing lag lies. Placed there, the discontinuity lies outside every window from the searchback window to the peak. The record of each symbol carries the μ of its tap-0 sample. In the framing part the reload is always N and μ is 0, and the slip sample is the one with tap p of every symbol.

Marker references
-----------------

Two rules govern the time and phase that refer the CIR to the ranging marker once the loops move the framing and the NCO during accumulation.

Time. The CIR position reported by first-path detection is an average over the accumulated symbols. The timestamp therefore uses the reference a_M = mean_j(start_time_j + 64·μ_j) + (M_sym − j̄)·T_sym in place of start_time_M + 64·μ_M, where j runs over the accumulated symbols, j̄ is their mean symbol number, M_sym is the marker symbol and T_sym is the tracked symbol period in 1/64 ns. In the framing part, with μ = 0, no slip and a timebase that steps by 192, start_time_j = start_time_0 + 64·N·j for every symbol, so a_M equals start_time_M and the timestamp formula of start-of-frame detection is exact.

Phase. The first-path phase is an average over the accumulated symbols, so the reported NCO phase must be the mean of the unwrapped NCO phase at the tap-0 samples of those symbols, given with the centre time of the accumulation and the frequency estimate, so that software can refer the phases of several instances to one time. With the register frequency word the NCO phase is floor(f·t/64), linear in time, so the mean equals the phase at the centre time and differs from the marker's phase by f·(t_M − t_c)/64 exactly.

The records already carry start time, μ, NCO phase and frequency for every symbol, so both averages can be formed from them once the accumulation bounds are known.

Reset and restart
-----------------

rst_n clears the framing state, the counters, the seeded and framed flags and the output valid flags. start clears the same state and a start without an abort restarts the unit. abort returns it to idle. The sample registers are not reset.

Checks
------

rtl/chk/itc_trk_chk.sv is bound to itc_trk. It checks that a cycle holds at most one sym_start lane, that successive symbol starts are exactly N samples apart, that the first start lies on the lattice of the detected peak, that the detected peak lies within the range of the alignment, that framed rises with the first symbol start, that seeded rises only in a framed cycle without a symbol start and stays high until the receive ends, that a record with the right start time and the next symbol number accompanies every symbol start and no other cycle, and that nothing is valid while the unit is idle. With the register frequency word and no slips, these checks together with the NCO phase check of the front end show that the start times and NCO phases of the records lie on straight lines, which is what makes both marker references above exact in the framing part.
