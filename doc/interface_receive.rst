Receive
-------

A receive searches the ADC stream for the programmed preamble, places the acquired peak at CIR tap p (RX_PEAK), accumulates a fixed number of preamble symbols into the preamble CIR, finds the first path in it, matches the start-of-frame pattern and reports the RX timestamp of the ranging marker. The marker is the start of the first symbol after the pattern, and the timestamp is its arrival at the ADC through the first path, in 1/64 ns on the timebase. The receive antenna delay is not part of the block, so software subtracts it.

Steps
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Step
     - Behaviour
   * - Search
     - The correlator runs on every lag and the Trigg-Leach detector tests each lag after the warm-up. A candidate is verified over the dwell symbols. While settling after a gain step the detector restarts its warm-up
   * - Seed
     - The symbol framing starts so that the peak lag falls at tap p. Accumulation waits until the loops hold their seed
   * - Accumulate
     - Exactly RX_ACC[10:0] symbols are summed into every tap of the preamble CIR, starting at a symbol boundary. A symbol that holds an early slip of the symbol framing has no clean lane of taps p − 2 and p − 1, and each of those taps takes the mean of the symbols on either side of it instead, including the symbol after the accumulation. A gain step before lock discards the sum and restarts it at the first symbol boundary after the gain has settled. Lock is declared after RX_ACC[26:16] symbols without a gain step, and the gain and DC estimate are frozen from then on. A gain step that reaches accumulation while it takes owed taps after the last accumulated symbol also restarts it. RX_ACC[26:16] must be at most RX_ACC[10:0] − 2, so that every gain step decided before lock reaches the accumulation before it ends, and a larger lock count is refused at start
   * - First path
     - The first path is searched in the accumulated CIR, as described below. Its result is ready within 400 cycles after the end of accumulation, which is the last owed tap when the accumulated symbols owe taps, or the end of the last accumulated symbol otherwise
   * - Start of frame
     - Every symbol is decided as +1, 0 or −1 and the last M decisions are compared with the pattern. At least SFD_MATCH of them must agree, after a run of at least 16 decisions since the seed that are nearly all +1 (CIR short below). The timestamp is ready within 600 cycles after the end of the pattern
   * - Done
     - The timestamp and first-path group commits and the receive ends

Results
~~~~~~~

The timestamp and first-path group commits as one. The CIR taps and magnitudes below refer to the preamble CIR of N = 8·L taps.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Register
     - Meaning
   * - RX_TS
     - Marker reference + 64·(p + d) + fraction, modulo 2^40. The marker reference is the mean start time (start of tap 0 plus μ) of the accumulated symbols, carried to the marker symbol at the tracked symbol period
   * - FP_INDEX
     - d, the first-path tap relative to p, from −N to N/2 + 2, and the fraction from −32 to 31 in 1/64 ns. The first path lies at p + d + fraction/64 taps
   * - FP_TAP
     - The first-path tap (the tap nearest the interpolated first path) and the peak tap, 0 to N − 1
   * - FP_VALUE
     - I and Q of the taps before, at and after the first path, modulo N, as accumulated
   * - PEAK_MAG
     - Magnitude of the peak tap, the larger of abs(I) and abs(Q) plus a quarter of the smaller
   * - NOISE
     - Mean magnitude of a block of 2^k taps centred half a symbol from the peak, with k = min(FPD_CFG0[19:16], ⌊log2 L⌋ + 2)
   * - THRESHOLD
     - max(a·NOISE, b·PEAK_MAG), with a = FPD_CFG0[7:0] (u4.4) and b = FPD_CFG0[15:8] (u0.8)
   * - RX_ACC_COUNT
     - Number of accumulated symbols, equal to RX_ACC[10:0] for every committed group
   * - NCO_PHASE, NCO_FREQ_RX, NCO_TIME
     - Unwrapped NCO phase and frequency word averaged over the accumulated symbols, and the mean start time of those symbols to which they refer

The searchback finds the oldest tap in the window [peak − Wsb, peak] (modulo N, Wsb = FPD_CFG1[9:0], limited to N/2 − 1) whose magnitude is strictly above THRESHOLD. An 8x upsampling FIR around that tap and a parabola through the peak of the first-path lobe then place the first path to 1/64 ns. The peak tap is the first tap of largest magnitude. d is counted in two parts, the offset of the peak from p and the distance of the first path from the peak:

.. code-block:: text

   d    = D(peak − p) + D(fp − peak)
   D(x) = ((x + N/2) mod N) − N/2

The peak is placed within half a symbol of p, and the first path lies between Wsb + 1 taps ahead of the peak and three taps behind it, so the second part is its true distance from the peak. Every first path that the window can take is therefore reported in the symbol period of the peak, also when it wraps through tap 0 (a negative d close to −p rather than a value near N) and when it lies more than N/2 taps ahead of p (d below −N/2). The exact arithmetic is given in the first-path section.

Timestamp accuracy
~~~~~~~~~~~~~~~~~~

With a noiseless single-path input the timestamp minus the receive antenna delay lies within 3 units of the true arrival at the ADC when:

- the configuration passes the checks of the control interface,
- and the peak of one received pulse lies between 29 and 31 ADC steps in magnitude (the modulus of I + jQ).

The gain ahead of the ADC and the gain code must place the input in that range. At lower levels the rounding of the ADC is a larger part of the pulse. Above 31 steps I or Q clips at some carrier phases, which distorts the pulse. Note that a fixed rms level places a sparse code higher, because the same power is carried by fewer pulses. The bound holds at every accumulation from the chip minimum up, because the ADC rounds every accumulated chip alike and the first-path filter is matched to the pulse (first-path specification, Accuracy). make test checks it on the model at the boundary of the chip rule, as listed in the test plan under Chip minimum of the accumulation.

The peak-fraction and sidelobe rules of the configuration checks keep the searchback off taps that are not the first path. The leading sidelobe of the pulse itself lies 2 to 3 ns ahead of its peak and, once the ADC has rounded it, reaches about a sixth of the peak, and the rounding lifts a code sidelobe tap by up to 2.1 % of the peak at these input levels (measured at L = 8). With noise a code whose sidelobe lies within a few percent of b can give a first path one chip early.

The timestamp carries the accumulation to the marker at the rate of the marker record's NCO word (tracking specification, Marker references), so the bound also needs that word to give the clock offset. TRK_CFG1 must hold the ratio of the sample rate to the carrier frequency in use, and with the carrier loop off NCO_FREQ must give the clock offset. A rate error Δε moves the timestamp by 64·N·Δε units for every symbol between the centre of the accumulation and the marker, which at L = 127 and 40 symbols is 2.6 units per ppm. The checks cannot see either register's error.

CIR short
~~~~~~~~~

The accumulated symbols and the owed taps after them must all lie in the preamble. When the pattern is matched, CIR_SHORT is raised if accumulation has not completed yet or if the last symbol from which the CIR took a tap is at or after the first pattern symbol (marker symbol − M). When p < min(FPD searchback window, N/2 − 1) + 4 the taps that first-path detection reads below the peak wrap through tap 0 and hold the symbol after the one they were accumulated in, so the last such symbol must then lie one symbol earlier. The receive then ends without a group. RX_ACC[10:0] must therefore leave room between acquisition and the pattern for the seed of the loops and the accumulation. The accumulation and its owed taps take RX_ACC[10:0] symbols, one more when an early slip at the end of the accumulation leaves taps owed, and one more again when the first-path taps wrap.

CIR_SHORT is also raised when the start-of-frame search refuses the frame. The search counts only decisions made after the seed of the loops, and it starts its count again after every gain step. It stops at the first window of M decisions that agrees with the pattern in at least SFD_MATCH symbols, or with the negated pattern in at least T_neg symbols, where T_neg is the larger of SFD_MATCH and one more than the negated agreement of any noiseless window of preamble symbols running into the pattern. The pattern is found only when the window agrees with the pattern and at least 16 decisions lie between the seed (or the last such gain step) and the window, with at most one of decisions 5 to 16 and at most one in every 16 of all of them other than +1. Every other stop is a refusal, and it ends the receive as CIR_SHORT. The rule keeps a seed inside the pattern, after the frame or on noise from committing a wrong marker. A frame is therefore received only when its preamble holds the acquisition, the seed of the loops (up to six symbols with the carrier loop, tracking specification, Seeded) and at least 17 further symbols before the pattern, counted from the seed and from the last gain step before lock, of which the accumulation and its owed taps are part. The transmit check accepts preambles from 16 symbols, which is the format's limit and shorter than any receive can take. The exact rule, its reasons, its limit for payloads that repeat the code, and the probability that it leaves in noise are given in the start-of-frame section.

The result of a refusal reaches control in cycle m + 8, where m is the cycle of the decision that ended the search, while the SFD timeout is still running. An SFD timeout raised in cycle m + 7 or earlier ends the receive as SFD_TIMEOUT and the later result is ignored. One raised in cycle m + 8 loses against the result, and the receive ends as CIR_SHORT. Exactly one of the two STATUS bits is set.

CIR windows
~~~~~~~~~~~

CIR0 (0x4000) holds the preamble CIR: tap t at 0x4000 + 8·t (I) and 0x4004 + 8·t (Q), 24-bit signed and sign-extended. CIR1 (0x6000) has the same layout. While a receive runs, both banks belong to the receive pipeline, and a read of either window completes with PSLVERR and zero data. The read is answered in the same way when the receive starts in the cycle of the request. A read whose access phase begins in cycle e + 1, the cycle after the last receive cycle e, still completes with PSLVERR and zero data. A read whose access phase begins in cycle e + 2 or later returns the bank contents.

The banks are RAMs whose contents are undefined after reset, so a window reads meaningful data only after a receive has written it. CIR0 holds the CIR of a frame from the commit of that frame's timestamp group until the next receive starts. Software therefore knows that CIR0 is valid when RX_INFO[16] is set and no receive has been started since the frame in RX_INFO[15:0]. After reset, and after a receive that ended without a group (error or abort), CIR0 is undefined. Taps at and above N read old contents. CIR1 holds the acquisition state of the last receive, or the sequence CIR when the frame had one.
