Start of frame and timestamp (itc_sfd)
======================================

itc_sfd decides every framed symbol as +1, 0 or −1 from its prompt value, matches the last M decisions against the programmed start-of-frame pattern and, once the pattern is found and the first path is known, assembles the RX timestamp of the ranging marker from the mean symbol timing of the accumulation. It also reports the NCO phase averaged over the accumulation with its centre time. The decisions also go to tracking, which weights its loop updates with them.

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
     - One record per symbol start (start_time, mu, rate, nco_phase, nco_freq)
   * - fpd_sfd_result
     - in
     - fpd_result_t
     - First-path offset d and fraction
   * - cir_sfd_status
     - in
     - cir_status_t
     - acc_done and final_sym for the CIR-short rule, acc_count and last_sym for the accumulation sums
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

The prompt lane of a symbol is the lowest lane of acq_sfd_stream with tap = p and use_lag set, in a cycle that is valid and framed, once a lane with sym_start has been seen in this receive at or before it. A tap-p lane in the first framed cycle ahead of the first sym_start lane belongs to no framed symbol and is ignored. Its symbol number follows the lane rule of the stream (sym, plus one when a lane after lane 0 and at or before the prompt lane has sym_start). y = (y_I, y_Q) is its 14-bit correlator output. Every prompt lane produces exactly one decision. The symbol framing keeps a lane at tap p in every symbol, also after a slip, so every framed symbol has one decision.

Reference
---------

The reference is a complex sum S = (S_I, S_Q) of REF_W = 21 bits signed per component, with a count n from 0 to 64. Both are cleared at start. Each decision d of a prompt value y updates them, from the first framed symbol up to and including the symbol whose decision completes the pattern match:

.. code-block:: text

   d = 0:            no change
   d != 0, n < 64:   S <- S + d*y,              n <- n + 1
   d != 0, n = 64:   S <- S - (S >>> 6) + d*y

so S is the running sum of the decision-weighted prompt values over the first 64 weighted symbols and then a moving average with the same scale (64 times the prompt amplitude). >>> is an arithmetic shift right, and no update can leave the 21-bit range because no prompt component exceeds 8,128 in magnitude. From the ranging marker on the reference is frozen.

The first prompt lane of the receive in a cycle with seeded set clears S and n before its decision, so the reference is built only from prompts that were derotated with the seeded carrier word and resampled at the seeded rate. Before the seed a clock offset turns the prompt by a large angle from symbol to symbol (about 117° at 40 ppm and L = 127 for a 7.9872 GHz carrier), and a sum over those prompts does not match the prompts that follow the seed. That prompt is decided +1 by the n = 0 rule below, or 0 in a held cycle. A seed inside the pattern makes a pattern symbol the first prompt of the reference. When that symbol is −1 the reference is inverted, and when it is 0 the reference starts from noise. The run of the pattern match keeps either from committing a marker.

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

All products are exact. The test places the threshold at half the expected projection of a ±1 symbol on the reference, because S has about n times the prompt amplitude. S, n and P are those left by the previous decision. P and the scaled reference 2n·S are formed by one multiplier that takes their four products in turn. They settle 6 cycles after an update of S or n, and prompt lanes lie at least 20 cycles apart (a symbol of N − 1 samples at L = 8). The first prompt of a reference is taken as +1, because it lies in the preamble: acquisition, seeding and accumulation all need preamble symbols after it.

sfd_trk_decision carries valid for one cycle, the symbol number and d (TERN_PLUS, TERN_ZERO, TERN_MINUS), 3 cycles after the acq_sfd_stream cycle of the prompt lane. The prompt lane is selected in the first cycle. In the second its value is multiplied by the reference, already scaled by 2n, and the projection is summed. One pair of multipliers therefore serves all three lanes.

Pattern match
-------------

Pattern symbol m (0 ≤ m < M, M = sfd.len) is s(m) = +1 when pos[m] is set and neg[m] clear, −1 when neg[m] is set and pos[m] clear, and 0 otherwise. Pattern symbol 0 is sent first.

The search counts decisions from the restarts of the reference. The seeded restart is one, and every clear of a held cycle after it is another. The decision i = 0 is the restart's own: the decision of the prompt that the seeded restart clears the reference for, or the first decision after a held clear. Later decisions are numbered i = 1, 2 and so on until the next restart. Decisions made before the seeded restart have no number and never count, because they come from prompts that may turn from symbol to symbol. A receive without a seeded restart never finds the pattern.

Held cycles reach the search only before the accumulation ends. The control unit refuses a lock count above RX_ACC[10:0] − 2, so a gain step decided before lock reaches the correlator while the accumulation still runs, and its held cycles restart the accumulation as well as the count.

Windows
~~~~~~~

After the decision of symbol k with number i ≥ M − 1, the window is the last M decisions, numbers i − M + 1 to i, and the run is the decisions before it without the restart's own, numbers 1 to i − M. For the window:

.. code-block:: text

   count     = number of m with decision(i - M + 1 + m) =  s(m)
   negated   = number of m with decision(i - M + 1 + m) = -s(m)
   R         = i - M                         run length
   X         = decisions of the run other than +1
   H         = decisions 5 to 16 other than +1
   qualified = R >= 16  and  H <= 1  and  16*X <= R

A 0 decision agrees with a 0 pattern symbol in both counts. The restart's own decision is +1 by the n = 0 rule without any evidence, so it may lie in a window but never in a run. Decisions 1 to 4 count in R and X but not in H, because they are taken against a reference of at most four prompts. The noise of that reference and the timing error of a delay-lock loop that has not yet settled spread their projections up to about twice as wide as later ones (RMS 0.29 of the prompt amplitude at decision 1, 0.20 at decision 4 and 0.16 once settled, at the SNR of the acquisition target, make sfd-long-preamble). Counted in H, they would fail the head of about one preamble in 300 at that SNR. Leaving them out of H helps only runs of 32 decisions or more, because X still counts them and 16·X ≤ R allows a single other decision below R = 32, so a run of 16 to 31 decisions with two others among decisions 1 to 4 is refused as before. R and X stop at 2^16 − 1, and a run is not qualified once either has stopped. No frame needs more, because a preamble holds at most 4,095 symbols.

The search stops at the first window whose count is at least match_min or whose negated count is at least T_neg. When the count reaches match_min and the run is qualified, the pattern is found: sfd_ctl_match pulses in the same cycle as that decision on sfd_trk_decision, 3 cycles after the prompt lane, and the ranging marker is symbol marker_sym = k + 1. The coefficient switch of the sequence check is timed from this pulse, as given in Correlator and acquisition (itc_acq), section Switch latency. Otherwise the frame is refused: the count reached match_min over a run that is not qualified, or the negated count reached T_neg. A refusal sets no marker, sfd_ctl_match does not pulse, and sfd_ctl_result pulses with cir_short set in cycle m + 8, where m is the cycle in which the decision of the refused window is on sfd_trk_decision. When both counts reach their thresholds in one window, the count decides. After a refusal, decisions are still issued and the reference still follows them until control ends the receive. Control resolves a race of a refusal with the SFD timeout as given in the Receive section of the interface specification, under CIR short.

T_neg is formed from the pattern and match_min at start:

.. code-block:: text

   W_j(m) = +1                 m < M - j
            s(m - M + j)       m >= M - j          (0 <= j <= M)
   c_j    = number of m with W_j(m) = -s(m)
   T_neg  = max(match_min, 1 + max over j of c_j)

W_j is the noiseless window of M − j preamble symbols decided +1 followed by pattern symbols 0 to j − 1. T_neg therefore lies above every window that a clean preamble running into the pattern produces, including the preamble alone (c_0 is the number of −1 pattern symbols). The unit forms it one window per cycle, and it is final M + 4 cycles after start, long before the M-th decision of the receive. When T_neg > M the negated pattern is never found.

Why the run
~~~~~~~~~~~

A reference that was started inside the pattern or after the frame is not the code symbol. A restart on a −1 pattern symbol inverts it, and one on a 0 pattern symbol, in the silence after the frame or on a false detection builds it from noise. The decisions against such a reference can form the pattern anywhere in the frame or after it, and the accumulation taken after the restart lies in the same symbols, so the CIR-short rule, which compares the accumulation with the marker, cannot see the fault. The run asks for the evidence that only a preamble gives: decisions 5 to 16 after the restart of +1 with at most one other, and at most one other decision in every 16 of the whole run.

The head of the run is longer than any stretch of one pattern that follows a restart inside it. A restart on pattern symbol j leaves at most M − 1 − j ≤ 15 pattern decisions after its own, so the first 16 decisions of the run reach past the end of the pattern, and a qualified window lies wholly after the frame. The symbols right after the pattern are silence, a sequence block or, after the gap, a payload burst. Silence is decided 0 against every reference. A sequence block is despread with the preamble code, so its projection is a sum of L chips of random sign, and it passes half of the reference only by chance. A restart on pattern symbol j meets silence at decision M − j, so 16 − max(4, M − 1 − j) of the decisions that H counts lie after the frame. The head therefore fails for every restart inside the pattern that meets silence, except a restart on symbol 0 of a 16-symbol pattern, whose head holds one silent decision. The window after a head that does not fail lies in silence, where it agrees with the pattern only on its 0 symbols.

The configuration check (interface specification, Configuration checks) refuses the patterns that a window of the preamble running into the pattern, of the pattern running into silence, or of silence alone matches with match_min or more, or with match_min − 1 and one decision off by one step (a +1 or −1 decided 0, or a 0 decided +1 or −1). For a window of the pattern running into silence only its pattern symbols count for the step, because an error there also makes the true window miss. Such a window would be taken ahead of the true pattern or just after it, in a noiseless frame or after one small decision error. A noiseless frame therefore either commits the true marker or is refused, whatever the symbol of the seeded restart. A restart that leaves fewer than 16 decisions before the pattern is refused even when its reference is right, because the true window is the first to reach match_min and its run is short.

The run starts again at every held clear, because the new reference is taken from whichever symbol follows the gain step. The accumulation also restarts at a held cycle, so a frame whose accumulation ends in the preamble has at least RX_ACC[10:0] − 1 decisions of run after its last held clear. With RX_ACC[10:0] of 17 or more a gain step therefore never shortens a committing frame below the run. With fewer, a frame whose last gain step lies fewer than 17 symbols before the pattern is refused.

A receive opened late in the preamble of one frame can acquire on its pattern and frame the symbols that follow, so that a frame sent after a short gap is seeded and accumulated in its own preamble. The run judges the decisions from the seeded restart on, which is also the first accumulated symbol, and not the symbols where acquisition or the seed of the carrier loop took place. The four seed products of the carrier loop come from the first prompts after framing (tracking specification, Carrier loop), and here they can pair two pattern symbols of the frame before, or a pattern symbol with the gap. A product of a +1 and a −1 pattern symbol lies near half a turn, so the seeded word is off by about a quarter of that per symbol (44° per symbol at L = 8), and the gear products turn it back during the accumulation. The accumulated preamble symbols are then summed at a phase that moves from symbol to symbol, and the decisions after the restart turn to 0 and −1 until the word has settled. The head of the run fails, the window of the true pattern is refused, and firmware sees CIR_SHORT and no timestamp group for that frame. Such a CIR can still place the first path correctly, but the run cannot tell it from one that does not, and a frame is received only when its own preamble holds the acquisition and the seed of the loops (interface specification, Receive, CIR short). Without noise the prompt of a silent gap symbol is 0 and a seed product with both components 0 is skipped, so a receive whose first product pairs the last pattern symbol with the gap takes its seed in the next preamble and commits. With noise that product takes a random angle, and whether such a frame commits depends on the noise of the gap.

A payload can hold data that a run cannot tell from a preamble, for example a symbol of exactly N ns whose burst matches the code, with all-zero data. The payload layout rules of the configuration checks (interface specification, Configuration checks) therefore keep every payload sparse against the framing symbols, and the run then fails in it whatever the data. A noiseless single path is assumed, and the DC estimate of the front end, which is frozen at lock, is taken to leave silent samples at 0.

A pulse reaches the prompt samples only within 8 ns of its centre, because its ADC samples are 0 beyond 5 ns and the Farrow filter reads two samples on either side. A burst of B pulses 8 ns apart therefore reaches a span of σ + 1 samples, σ = 8·(B + 1), and at most τ = ⌈(σ + 1)/N⌉ + 1 framing symbols. A framing symbol that no burst reaches has the prompt 0, which is decided 0 against any reference because both thresholds are strict. A head that passes needs at least 11 of the 12 framing symbols of decisions 5 to 16 reached, so at least q = ⌈11/τ⌉ bursts must reach a stretch of 12·N ns. Burst j starts at j·S or j·S + ⌊S/2⌋ after the start of the payload, so q consecutive bursts span at least (q − 1)·S − ⌊S/2⌋, and they can all reach the stretch only when that is at most 12·N − 1 + σ. The spacing rule S ≥ 3·N + 4·σ excludes this for every τ:

.. code-block:: text

   tau = 2  (B <= L - 2)              q = 6   4.5*S >= 13.5*N + 18*sigma  >  12*N + sigma
   tau = 3  (L <= 17, B >= L - 1)     q = 4   2.5*S >=  7.5*N + 10*sigma  >= 12*N + sigma   (sigma >= N)
   tau = 4  (L = 8, B >= 15)          q = 3   1.5*S >=  4.5*N +  6*sigma  >= 12*N + sigma   (sigma >= 2*N)

A restart inside a payload therefore never passes the head, and H is final after decision 16, so its run never qualifies. A slip of the framing moves a boundary by one sample, which the 8 ns reach covers with 1 ns to spare.

A restart on pattern symbol j makes its first decision after the pattern at i0 = M − j. The silence rule leaves the first two framing symbols after the sequence, or after the pattern when K = 0, without any reach of a burst, so they are decided 0. For 5 ≤ i0 ≤ 15 both lie in decisions 5 to 16 and the head fails. For i0 ≤ 4 decisions 5 to 16 are twelve consecutive framing symbols after the pattern, silent or in the payload, and the count above applies. For i0 = 16 (j = 0, M = 16) the head can pass only when every pattern symbol equals s(0), because 16·X ≤ R allows one other decision at R = 16 and decision 16 is silent. All +1 is refused by the pattern check, and all −1 is accepted only with SFD_MATCH 16, whose window at R = 16 begins with the second silent symbol and so agrees in at most 15. Every later window has a run with at least two silent decisions and at least two others in every twelve symbols of payload, which 16·X ≤ R never allows again. A restart in the silence builds its reference from prompts of 0, after which every decision is 0. With K > 0 a restart in the pattern meets sequence blocks first. When i0 + K ≤ 15 the two silent symbols still lie in decisions 5 to 16 and the head fails, and otherwise the blocks pass the head only by chance, as above. A restart in the last 15 preamble symbols leaves the true window a run shorter than 16, and its later windows are not covered by this argument (design review, P6).

The other candidates were not taken. A floor on the reference from a noise statistic needs a noise figure on the scale of the prompts before the pattern, and the only one the receive path forms, the noise floor of the CIR, is ready only after the accumulation, which a wrong restart has already taken. A minimum accumulation alone does not stop a reference inverted by a −1 pattern symbol, because the accumulated symbols then lie in the pattern and decide as +1. The run with the pattern checks needs neither.

Noise
~~~~~

In noise alone a decision against any reference is +1 with probability at most 1/2, and any one nonzero value with at most 1/2, whatever the earlier decisions, because the projection z of a prompt of noise is symmetric about 0 and both thresholds lie at ±P/(2n) ≥ 0. A restart in noise (a false detection, or a seed on a 0 pattern symbol followed by silence) commits a marker only when some run qualifies and the window after it reaches match_min. With N1 the number of nonzero pattern symbols, Z = M − N1 and A = match_min − Z agreements needed on them, the probability of a wrong marker per restart is at most

.. code-block:: text

   P_run  = sum over R >= 16 of  sum over x <= floor(R/16) of  C(R, x) * 2^-(R - x)   = 1.07e-3
   P_win  = C(N1, A) * 2^-A
   P      <= P_run * P_win

P_run uses the ratio of the run alone, and the head only lowers it (to 1.0689e-3 with H over decisions 5 to 16, because most of the sum comes from runs of 16 to 31 decisions with one other, which every head passes). A receive restarts at the seed and at each held clear, so its bound is P times the number of restarts. For eight nonzero symbols with match_min = 8 P is 4.2e-6, and for sixteen with match_min = 14 it is 7.8e-6. The bound does not use the stop at the first window that reaches a threshold, which ends most such receives earlier as refused. It covers prompts of noise only.

A frame whose seed lies in the preamble commits a wrong marker only when noise moves decisions so that a window other than the true one reaches match_min first. The pattern check leaves every noiseless window of the preamble or of the pattern running into the other's neighbour at least two one-step errors from match_min, or one decision of the wrong sign, counting the error that makes the true window miss. With q the probability that a prompt is decided one step off, q = Q(A_p/(2σ)) for a prompt of amplitude A_p along the reference and noise σ in that direction, such a window is reached with a probability of order q² (5.9e-6 at 12 dB per prompt, where q = 2.4e-3) times the number of position pairs that it needs. The noisy model run of the test plan measures the rate.

Run counters
~~~~~~~~~~~~

R and X are held in two 16-bit counters (run_length and run_others), and H in a 2-bit counter (run_head_others). The seeded restart and every held clear set all three to 0. A decision i with i ≥ M adds decision i − M + 1 to them, which is the decision that the next window leaves out. It is added to H only while R is at least 4 and below 16, so H covers decisions 5 to 16 of the run. The run of a window is thus complete one decision ahead, and its qualification is registered long before the next prompt, so the match reads it from a flop and keeps its latency of 3 cycles.

R and X stop at 65,535, and H stops at 2, which fails the head test as any larger value would. The registered qualification is R ≥ 16, H ≤ 1 and 16·X ≤ R with neither R nor X at 65,535, so a run whose counter has stopped is never qualified, as the window rule requires.

Timestamp
---------

The CIR position found by first-path detection is an average over the accumulated symbols, so the timestamp does not use the marker's own start time and μ. It uses the mean of start_time + 64·μ over the accumulated symbols, carried to the marker at the tracked symbol period. The same averages give the time, NCO phase and frequency at the centre of the accumulation.

Symbol values
~~~~~~~~~~~~~

Every record on trk_sfd_sym (symbol j, in symbol order from j = 0) gives three values. The first record of the receive sets t_0 = start_time and φ_0 = nco_phase. With Δ(a, b) = (a − b) mod 2^40 read as a signed 40-bit value:

.. code-block:: text

   x(j) = Δ(start_time(j), t_0) * 2^8 + mu(j)             units, 8 fraction bits
   f(j) = nco_freq(j)                                     signed 32 bits
   u(0) = 0
   u(j) = u(j-1) + g(j)                                   modulo 2^64
   g(j) = E + wrap32(nco_phase(j) - nco_phase(j-1) - E)
   E    = f(j-1) * n(j)
   n(j) = (Δ(start_time(j), start_time(j-1)) >> 6) mod 2^12

wrap32(v) is v modulo 2^32 read as a signed 32-bit value, and n(j) is the number of samples in symbol j − 1 (N − 1 to N + 1). A timebase jump inside the frame breaks n(j), but it also invalidates the timestamp, which control reports. u is the NCO phase unwrapped from symbol 0 (2^32 per turn). E is the advance expected from the previous frequency word over the samples of the symbol, so the unwrapping is exact while the frequency changes by less than half a turn per symbol. The values of the last eight symbols are kept.

Accumulation sums
~~~~~~~~~~~~~~~~~

cir_sfd_status is watched for changes of acc_count. A change to 0 clears the sums. A change to 1 starts them with the symbol j_f = last_sym:

.. code-block:: text

   Sx = x(j_f)        Su = 0        Sf = f(j_f)        u_f = u(j_f)

Every further change adds the symbol j = last_sym:

.. code-block:: text

   Sx = Sx + x(j)     Su = Su + (u(j) - u_f)     Sf = Sf + f(j)

At acc_done, with A = acc_count and j_l = last_sym, the means are taken with rounding half up, from the cycle after acc_done by a restoring division of one quotient bit per cycle:

.. code-block:: text

   mean(S) = floor((2*S + A) / (2*A))         floor of the exact quotient, also for S < 0

   mx = mean(Sx)      mu_avg = mean(Su)      mf = mean(Sf)

The three means are ready 72 cycles after acc_done, before any first-path result can arrive (at least 92 cycles).

Centre of the accumulation
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Field
     - Value
   * - centre_time
     - (t_0 + ((mx + 2^7) >>> 8)) mod 2^40, the mean start time of the accumulated symbols in 1/64 ns
   * - centre_phase
     - (φ_0 + u_f + mu_avg) mod 2^32, the unwrapped NCO phase averaged over the accumulated symbols
   * - centre_freq
     - mf mod 2^32, the mean NCO frequency word of the accumulated symbols

With a constant frequency word the NCO phase is linear in time, so centre_phase is the phase at centre_time to within the rounding of the means.

Marker reference
~~~~~~~~~~~~~~~~

The accumulation is carried to the marker at the rate r of the frequency word of the marker record (symbol M = marker_sym), signed, in units of 2^−32 and positive when the transmitter's clock runs fast:

.. code-block:: text

   r   = floor(nco_freq * rate_ratio / 2^32)    (nco_freq signed, rate_ratio unsigned)

The word is the carrier loop's estimate, or the register word when the carrier loop is off. The rate field of the record is not used, because the DLL integrator that it includes is still settling at the marker. r is formed in three cycles after the marker record is taken. The symbol period in units with 12 fraction bits and the marker reference are

.. code-block:: text

   T12 = 2^18 * N - ((64 * N * r + 2^19) >>> 20)
   K   = ((M - j_f) mod 2^16) + ((M - j_l) mod 2^16)
   a8  = mx + ((K * T12 + 2^4) >>> 5)

K/2 is the distance from the mean accumulated symbol to the marker, so a8 is the mean of start_time + 64·μ over the accumulated symbols, carried to the marker, in units with 8 fraction bits relative to t_0. The timestamp is

.. code-block:: text

   timestamp = t_0 + ((a8 + 2^7) >>> 8) + 64*(p + d) + fraction    (mod 2^40)

with d = fp_offset and fraction = fp_frac of the preamble first-path result. With μ = 0, r = 0 and symbols of exactly N samples, a8 is 2^8 times the marker's start time less t_0, and the timestamp is start_time(M) + 64·(p + d) + fraction.

CIR short
~~~~~~~~~

A refused frame is reported as a short CIR. At the match, the frame has a short CIR when accumulation has not signalled acc_done in an earlier cycle of this receive, or when bank 0 took a lane from the first pattern symbol or later. final_sym of the CIR status is the last symbol from which bank 0 took a lane, which includes the owed lanes of taps p − 2 and p − 1 taken from the symbol after the accumulation:

.. code-block:: text

   W         = min(sb_window, N/2 - 1)
   wrap      = 1 when p < W + 4, else 0
   cir_short = !acc_done_seen  or  (final_sym - (marker_sym - M - wrap)) mod 2^16 < 2^15

Tap t of framing symbol j correlates the samples from t to t + N − 1 after the start of j. A tap that first-path detection reads below tap 0 of a peak at p (the searchback window down to p − W and the four taps ahead of the searchback tap) therefore holds the early paths of symbol j + 1, and so do taps N − 2 and N − 1 when p = 0, which the symbol after the accumulation supplies when they are owed. When wrap is 1 those taps of the last preamble symbol would hold the first pattern symbol, which is sent as +1, −1 or 0 times the code, so the boundary moves one symbol earlier. A found peak more than a tap below p, far from the DLL's centre, can still reach one or two further taps.

An accumulation that runs into the pattern cannot have ended before the match, so the first condition covers it. A short frame does not wait for the first-path result.

Result
~~~~~~

sfd_ctl_result.valid pulses once per receive. With m the cycle of sfd_ctl_match, r the cycle of the marker record on trk_sfd_sym and f the cycle of fpd_sfd_result.valid, it pulses in cycle max(m + 6, r + 7, f + 3) + 5, and in cycle max(m + 3, r + 4) + 5 for a short frame, which does not wait for the first path. After a refusal it pulses in cycle m + 8, with m the cycle of the decision of the refused window, because no marker record is needed. The records of the last four symbols are kept, so the marker record is found whether it arrived before or after the match.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Field
     - Value
   * - cir_short
     - As above
   * - timestamp
     - As above, 0 when cir_short is set
   * - centre_time, centre_phase, centre_freq
     - As above, 0 when cir_short is set
   * - marker_sym
     - k + 1, 0 after a refusal
   * - marker
     - The marker symbol record as received from tracking, 0 after a refusal

Latency
~~~~~~~

With the first-path result and the means in, the result pulses max(m + 11, r + 12), as above. The match m comes 3 cycles after the prompt lag of the last pattern symbol leaves the correlator, and tracking issues the marker record r as its own specification states. For L = 127 and every p both terms lie about 350 cycles after the end of the start-of-frame pattern, inside the 600 cycles of the specification. The top-level tests measure the figure at the ports.

Start, abort and reset
----------------------

start clears the reference, the flag of the seeded restart, the decision history, the record store, the symbol values, the accumulation sums, the match and the result state, and every valid flag of the decision, averaging and result pipelines, exactly as abort does. It then forms T_neg. abort returns the unit to idle, and no decision, match or result is issued until the next start. A start can also come while the unit runs, which restarts it for a turnaround receive without an abort.

acq_sfd_stream, trk_sfd_sym, cir_sfd_status and fpd_sfd_result are ignored in the cycle of start or abort. A prompt lane, record, accumulation count or first-path result that was in flight when a receive ended or restarted therefore never reaches the new receive. A prompt lane of the new receive comes at the earliest in cycle s + 1 and its decision in cycle s + 4, so no decision, match or result is issued in cycles s + 1 to s + 3 after a start or abort in cycle s. The first prompt lane of a receive is the first one after a sym_start lane of its own stream, and its symbol number comes from the tap and symbol counters that itc_acq restarted with it.

rst_n clears every control flop, the record store and every valid flag. The reference sums are cleared by start, not by reset.

State across operations
~~~~~~~~~~~~~~~~~~~~~~~

The table lists every register that could carry a valid flag, a count, a sum or a result from one receive into the next, and what keeps it out.

.. list-table::
   :header-rows: 1
   :widths: 24 26 50

   * - Register
     - Carries
     - Start, abort, or why no clear is needed
   * - running, sym_seen, restart_taken, fill_open, fill
     - Run flag, first symbol start, seeded restart, number of the next decision
     - Cleared by start and abort, running set again by start
   * - run_length, run_others, run_head_others
     - R, X and H of the run
     - Cleared by start and abort, and again by the seeded restart and every held clear
   * - run_qualified
     - Qualification of the run
     - Formed from run_length, run_others and run_head_others in every cycle while the unit runs, and first read M − 1 decisions after the seeded restart
   * - prompt_s1, clear_s1, restart_s1, prompt_s2, clear_s2, restart_s2, decision_out.valid
     - Prompt pipeline
     - Nothing enters in the cycle of start or abort, and the later stages drop what they hold in that cycle
   * - ref_i, ref_q, ref_count, ref_empty
     - Reference sum and count
     - Cleared by start. Nothing updates them between an abort and the next start
   * - ref_term, power_i, power_q, power, scaled_ref_i, scaled_ref_q
     - Shared multiplier and its products
     - Run only while the unit runs and settle 6 cycles after the start clears the reference. The first decision of a receive is taken with ref_empty and reads none of them
   * - history, matched, match_pulse, refuse_pulse, refused, marker_sym
     - Decision history, match and refusal
     - Cleared by start and abort
   * - agree_old, negated_old
     - Agreement counts of the history
     - Formed from the cleared history in every cycle while the unit runs, and first read M decisions after the start
   * - probe, probe_feed, probe_left, probe_on, hits_q, hits_valid, hits_count, count_valid, negated_threshold, negated_armed, window_mask, negated_expect
     - Negated threshold and pattern
     - Reloaded by start. Abort stops the probe and disarms the negated count
   * - records, marker_seen, acc_done_seen, fp_seen
     - Marker records, accumulation end, first path
     - Cleared by start and abort
   * - marker_record, fp_offset, fp_frac, cir_short
     - Marker, first path, short flag
     - marker_record is cleared by start and captured only after the match. fp_offset and fp_frac are read only with fp_seen, cir_short only after the match or refusal that writes it
   * - result_done, stage_valid
     - Result pipeline
     - Cleared by start and abort
   * - base_seen, valid_s1 to valid_s3, event_s1, summing, avg_missing (itc_sfd_avg)
     - Record pipeline and sum events
     - Cleared by start and abort
   * - ring valid flags (itc_sfd_avg)
     - Symbol values of the last eight symbols
     - Cleared by start. The ring is written only while the unit runs
   * - prev_time, prev_phase, prev_freq, prev_u (itc_sfd_avg)
     - Previous symbol of the unwrapping
     - The first record of a receive sets the base and u = 0, so the step from the earlier receive is never used
   * - prev_count (itc_sfd_avg)
     - Last accumulation count
     - Loaded from acc_count at start and abort. The CIR engine clears acc_count at both, so the first count of the new receive is a change
   * - first_u, first_sym, sum_x, sum_u, sum_f, div_count, avg_last_sym (itc_sfd_avg)
     - Accumulation sums and bounds
     - Loaded by the first count of an accumulation and by acc_done of the receive before the division reads them
   * - div_start, dividers, have_x, have_u, have_f, centre_valid (itc_sfd_avg, itc_sfd_div)
     - Division and means
     - The dividers and the have flags are cleared by start and abort, which also overrides a div_start in that cycle
   * - avg_centre_time, avg_centre_phase, avg_centre_freq and the result data stages
     - Means and timestamp
     - Written by the division and the result pipeline and read only with their valid flags

Checks
------

rtl/chk/itc_sfd_chk.sv is bound to itc_sfd. It checks that at most one decision is issued per symbol number, that the match, the refusal and the result pulse at most once per receive, and that a receive never has both a match and a refusal. The result comes only after one of them, and exactly 8 cycles after a refusal with cir_short set and neither marker nor timestamp. No decision, match or result is issued in cycles s + 1 to s + 3 after a start or abort in cycle s. The reference count never exceeds 64 and its empty flag follows it. The seeded restart comes at most once per receive and only with a prompt, and it leaves a count of at most 1 and a decision other than −1. Every decision against a reference sees P and 2n·S formed from the current S and n. A result without cir_short comes only after a first-path result and the means, and every symbol added to the accumulation sums is found among the kept values.

The search is checked against a shadow that the checker keeps from the decisions on sfd_trk_decision. The checker requires a clear for every framed, valid and held cycle of the stream while the unit runs, and the shadow numbers the decisions from the seeded restart and every such clear. It counts the decisions other than +1 after the restart's own, and those among decisions 5 to 16, without saturation, and it takes X as the first count less the other decisions of the window. Its run is qualified only while R is below 65,535. A match or a refusal comes only with a decision whose window lies wholly after the seeded restart and the last held clear, so never before the seed, and T_neg is formed by then. The first such window whose count reaches match_min or whose negated count reaches T_neg always ends the search. A match needs both the count and a qualified run of the shadow. A refusal needs a count that reaches match_min over a run that is not qualified, or a negated count that reaches T_neg.

The checker also tags every operation. A counter advances at every start and abort, and shadows of the prompt, record, averaging and result pipelines carry the count at which their data entered. It checks that start clears the reference, that every decision, match, reference update and result, every symbol written to the ring, every sum event and the division belong to the current count, that the reference a decision is taken against was built in the current operation, and that the marker record and the means of a result were written in it.
