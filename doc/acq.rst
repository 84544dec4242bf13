Correlator and acquisition (itc_acq)
====================================

itc_acq correlates the receive stream with the programmed ternary code, three lags per cycle, and passes every lag to the CIR engine, to tracking and to start-of-frame detection. Before the symbol framing runs, it also forms the energy statistic of every lag, tests the Trigg-Leach state that the CIR engine returns, verifies a candidate over a few symbols and hands the peak lag time to tracking.

The unit is split into seven modules:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Contents
   * - itc_acq
     - Values derived from the configuration, coefficient registers, tap and symbol numbers, output stages
   * - itc_acq_seq
     - Sequence block codes, block boundaries, coefficient select per lag
   * - itc_acq_corr
     - One itc_acq_line and three itc_acq_tree, with the sums joined to the stream flags
   * - itc_acq_line
     - Lane realignment, sample delay line, span flags, window flags delayed to meet the tree sums
   * - itc_acq_tree
     - One lag's ternary adder tree for I and Q
   * - itc_acq_stat
     - Lag energy, running mean, statistic ε, warm-up
   * - itc_acq_tl
     - Trigg-Leach test, candidate, dwell verification, listen window, detection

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
     - code (L, pos, neg), acq (κ, λ, W, V, window), cir.peak_tap (p), sts.blocks (K). rho_shift is used by the CIR engine only
   * - ctl_rx_cmd
     - in
     - cmd_t
     - start and abort (when and time_at are not used)
   * - trk_acq_stream
     - in
     - trk_stream_t
     - Framed correlator input, three samples per cycle
   * - cir_acq_tl
     - in
     - cir_tl_stream_t
     - Updated Trigg-Leach state of three lags per cycle
   * - led_acq_phase
     - in
     - led_phase_t
     - Found listen phase and period
   * - sfd_acq_match
     - in
     - logic
     - One-cycle pulse when the start-of-frame pattern is found
   * - sts_acq_code
     - in
     - sts_code_t
     - Code of the next sequence block (valid, block, neg)
   * - acq_sts_take
     - out
     - logic
     - One-cycle pulse when the presented block code is loaded
   * - acq_unit_stream
     - out
     - acq_stream_t
     - Correlator output, three lags per cycle
   * - acq_trk_detect
     - out
     - acq_detect_t
     - One-cycle pulse with the verified peak lag time

Sample numbering
----------------

Sample n of the receive stream is lane n mod 3 of the cycle that presents it on trk_acq_stream, and x(n) is its 7-bit complex value. Lag t is the correlation window that starts at sample t. A sample is part of the operation when it is presented after the start cycle and before the abort cycle. Samples outside the operation count as invalid, not held, not framed and not seeded.

Correlator
----------

Coefficients
~~~~~~~~~~~~

Chip k of the code (0 ≤ k < L) is c(k) = +1 when pos[k] is set and neg[k] is clear, −1 when neg[k] is set and pos[k] is clear, and 0 otherwise. Chips at k ≥ L are never used. The coefficients are held in one register per tap slot. These registers follow the configuration while the unit is idle and hold it from the start cycle until the operation ends. Slot s holds chip L − 1 − s for s < L and zero for L ≤ s < 127, so the newest sample of a window always meets slot 0. The number of −1 chips, n_minus, is loaded with them.

Every adder tree takes its own copy of the slot vector and of n_minus, and n_minus travels through the tree stages with its lag. The copy of each tree is selected per lag from the preamble set above or from a sequence block code, as described under Sequence blocks.

Delay line and latency
~~~~~~~~~~~~~~~~~~~~~~

The correlation is

.. math::

   y(t) = \sum_{k=0}^{L-1} c(k)\, x(t + 8k)

computed separately for I and Q. The delay line holds 337 words of three samples (1,011 samples) with the use_lag, sym_start and skip flags of every sample. The input is delayed by e = (L − 1) mod 3 samples before it enters the line, so that in every cycle the newest sample of the three lags in flight sits in the same place for every L. All samples of the three lags of input cycle c′ are in the line in the cycle after cycle c′ + D, which presents the newest of them (sample 3c′ + 2 + 8(L − 1), lane 2 − e), with

.. math::

   D = \frac{8(L-1) + e}{3} = \left\lceil \frac{8(L-1)}{3} \right\rceil

Tap slot s of lane j reads the sample 8s + 2 − j places behind the newest sample of the line.

The delay line, the adder trees and the data registers of the output stages have no load enable. They are clocked by a gated clock (itc_clk_gate, the ASAP7 integrated clock gate in the ASAP7 build) that runs from the start cycle up to and including the abort cycle, so they load in exactly the cycles in which the ungated design would. The use_lag, sym_start and skip flags stay in the line words. They are needed D cycles after the sample enters, and D depends on L, so a separate delay would hold the same number of flops. With the gated clock, make synth UNIT=itc_acq mapped the unit before the skip flag was added to the line words to 96,621 cells (16,057 µm²) with 262 ps of slack at the slow corner before placement, against 132,532 cells (18,581 µm²) with load enables. The skip flags add 1,011 flops, and the figure has not been measured again.

The gate adds its own delay to the gated clock, so paths from the ungated registers (the coefficients, the running means) into gated registers gain hold risk, and paths back lose setup margin by the skew between the two clocks. The unit is too large for the layout machine, and the statistic is the only sub-module with registers on both clocks that fits it, so the statistic and the gate are laid out together as itc_acq_stat_gated, connected as in the unit. make pnr-clock-gate reports from that layout the insertion delay of the gated and the ungated registers, the worst setup and hold slack of the gated registers and of the gate's enable, at both corners. In the unit the gate also drives the delay line and the trees, so its tree there is deeper than in this layout. The figures below were taken after routing, with the parasitics of the routed layout.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - Slow corner (WC)
     - Fast corner (BC)
   * - Insertion delay, 437 gated registers
     - 198 to 228 ps
     - 106 to 123 ps
   * - Insertion delay, 234 ungated registers
     - 202 to 225 ps
     - 109 to 127 ps
   * - Worst setup and hold slack, gated registers
     - +671 ps, +25 ps
     - +1,422 ps, +15 ps
   * - Worst setup and hold slack, gate enable
     - +2,131 ps, +151 ps
     - +2,204 ps, +106 ps

The clock-tree synthesis balances the gated and the ungated registers to within a few picoseconds of each other in this layout, and the hold repair of the flow covers the rest.

Each term is x, the bitwise complement ~x, or 0, so no negation or multiplier is needed. The complement equals −x − 1, and n_minus is added once at the end to correct it. The tree is pipelined in three stages, each with at most three levels of adders no wider than 13 bits:

.. list-table::
   :header-rows: 1
   :widths: 12 48 20

   * - Stage
     - Work
     - Result width
   * - s1
     - Term select, sums of 8 slots (16 groups, slot 127 is zero)
     - 10 bits
   * - s2
     - Sums of 8 group sums (2 results)
     - 13 bits
   * - s3
     - Sum of both, plus n_minus
     - 14 bits (CORR_W)

No sum overflows, because the magnitude of y is at most 127 · 64 = 8,128. The whole pipeline is fixed:

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Registers
   * - s0
     - Delay line input word, span flags, tag of the lag cycle
   * - s1 to s3
     - Adder trees, flags of the first sample of each window
   * - s4
     - Squares of y_I and y_Q, tap and symbol numbers
   * - s5
     - Energy e
   * - s6
     - κ · M and the mean, fill and warm-up update
   * - s7
     - ε and the output stream

Lag t of lane j of cycle c′ therefore appears on acq_unit_stream in cycle c′ + D + 8, counted in cycles of trk_acq_stream.

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 40

   * - L
     - e
     - D
     - Latency D + 8 in cycles
   * - 8
     - 1
     - 19
     - 27
   * - 31
     - 0
     - 80
     - 88
   * - 64
     - 0
     - 168
     - 176
   * - 127
     - 0
     - 336
     - 344
   * - general
     - (L − 1) mod 3
     - (8(L − 1) + e) / 3
     - D + 8

Output stream
~~~~~~~~~~~~~

Output cycle c′ carries lags 3c′, 3c′ + 1 and 3c′ + 2 in lanes 0 to 2. Its span is the set of samples 3c′ to 3c′ + 2 + 8(L − 1), which covers the three windows.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Field
     - Value
   * - valid
     - Every sample of the span is valid. Cleared in the cycle after abort and held clear until the span of a new operation is complete
   * - hold
     - At least one sample of the span has hold
   * - framed, seeded
     - Every sample of the span has the flag
   * - tag
     - tag of the input cycle c′, reconstructed as tag(c′ + D) − 64 · (8(L − 1) + e) modulo 2^40. It equals the real tag when the timebase advanced by 192 in every cycle of the span
   * - lane[j].use_lag, lane[j].sym_start
     - Flags of sample 3c′ + j, forced to 0 in a cycle without valid
   * - lane[j].sts, lane[j].sts_first
     - The lag was correlated with a sequence block code, and with the code of block 0, see Sequence blocks. Forced to 0 in a cycle without valid
   * - lane[j].y
     - y(3c′ + j), I and Q
   * - lane[j].eps
     - Statistic ε of the lag, see below
   * - lane[j].tap
     - CIR tap of the lag
   * - sym
     - Symbol number of lane 0

Tap and symbol numbers run in output lane order. The tap counter is 0 until the first output cycle with valid, whose lane 0 gets tap 0. Before the first sym_start lane of the operation the tap advances by one per lane modulo N = 8L. A sym_start lane has tap 0, or tap 1 when it also has skip. From the first sym_start on, any other lane has the tap of the lane before it, plus one when that lane has use_lag set, plus one when this lane has skip, still modulo N. A skip lane therefore advances the tap by two, and the tap it passes over has no lane in that symbol. skip is set by the symbol framing on the lead sample of an early slip and is not an output field. The symbol number is 2^16 − 1 until the first sym_start lane and increases by one (modulo 2^16) at every sym_start lane, so the first symbol is 0. sym is the number of lane 0 after lane 0 has been counted, and a later lane at or after a sym_start lane of the same cycle belongs to sym + 1.

Statistic
---------

Energy and running mean
~~~~~~~~~~~~~~~~~~~~~~~

The energy of a lag is e = y_I² + y_Q², an unsigned 27-bit value, formed in two stages (squares in s4, sum in s5).

An output cycle is qualified when it is valid, not held and not framed. Every lane keeps its own running mean state M (32 bits, unsigned), updated once per qualified cycle with the energy of its lag. The update is exact integer arithmetic, with S = 5:

#. Fill. The first 2^S = 32 qualified cycles of the operation add: M ← M + e.
#. Run. Every later qualified cycle leaks: M ← M − ⌊M / 2^S⌋ + e.

M therefore approximates 2^S times the mean lag energy of the lane. A cycle that is valid and held restarts the fill: all three M are set to 0, and the next qualified cycle is the first of a new fill. M is set to 0 by start. Framed cycles leave M unchanged.

Statistic ε
~~~~~~~~~~~

A lag is measured when its cycle is qualified and the fill was complete before the cycle (the 33rd qualified cycle of a fill and later). For a measured lag

.. math::

   \varepsilon = \left\lfloor \frac{2^{S+6} e - \kappa \cdot M}{2^{S+6+G}} \right\rfloor

where κ is the 8-bit register value (u2.6), M is the lane's state before the update with this lag's energy, and G is a scale shift that depends on the code length:

.. math::

   G = \max\left(0, \left\lceil \log_2 L^2 \right\rceil - 8\right)

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - L
     - G
   * - 8 to 16
     - 0
   * - 17 to 22
     - 1
   * - 23 to 32
     - 2
   * - 33 to 45
     - 3
   * - 46 to 64
     - 4
   * - 65 to 90
     - 5
   * - 91 to 127
     - 6

Every lag that is not measured has ε = 0. With G = 0 the statistic is e − ⌈κM / 2^11⌉, as in earlier builds.

ε never saturates. The magnitude of y is at most 64L per component, so e ≤ 8,192 L² and M ≤ 2^S · 8,192 L². The positive bound 8,192 L² / 2^G and the negative bound 255 · 128 · L² / 2^G both lie inside the signed TL_W = 24 bit range for every L and κ, so the peak of a full-scale noiseless input keeps its own value and is not tied with its neighbours. The Trigg-Leach state of the CIR engine keeps its 24-bit format, because e_f and e_a stay between 0 and the range of ε.

Warm-up
~~~~~~~

The measured lags of an operation are counted in lane order from the end of the fill. The lag whose count reaches W · N (counting from 0) arms the detector, and its time (tag + 64 · lane) becomes the arm time. With W = 0 the first measured lag arms it. A held cycle disarms the detector and restarts the fill, so the count starts again from 0 after the next fill. Arming and disarming are decided in stage s6, so they take effect in the cycle before the output cycle that causes them appears on acq_unit_stream.

Decision
--------

Trigg-Leach test
~~~~~~~~~~~~~~~~

The CIR engine returns e_f and e_a of three lags per cycle on cir_acq_tl. The time of lane k of a returned cycle is τ = tag + 64k. A returned lane hits when

.. math::

   e_f > 0 \quad\text{and}\quad 16\, e_f \ge \lambda \cdot e_a

with λ the 8-bit register value (u4.4), compared exactly. A lane is armed when the detector is armed and τ − arm time, read as a signed 40-bit value, is at least 0.

Listen window
~~~~~~~~~~~~~

The window is active when window_enable is set, led_acq_phase.valid is set and period_ns is not 0. led_acq_phase is taken while the unit is idle and held from the start cycle on, like the configuration, which is no restriction because a listen operation never runs during a receive. With P = 64 · period_ns and H = 64 · window_ns, a lane is inside the window when δ = (τ − phase_time) mod P satisfies δ ≤ H or δ ≥ P − H. Here τ − phase_time is first taken modulo 2^40 as an unsigned value, so the found phase must lie less than 2^40 units before the lag. A lane is always inside when the window is not active.

P is the listen period, not the symbol, so the window admits the same taps in every symbol only when 64·N is a multiple of P. The listen interface specification gives the pairing (Listen then receive).

The unit keeps δ as a running phase that advances by 192 per returned cycle, so no divider is needed. The phase is derived serially from the first returned cycle of an operation and again from any returned cycle whose tag is not 192 above the tag of the previous returned cycle. The derivation takes 18 cycles, and during it no lane is inside the window. The fill before arming lasts at least 32 cycles, so every armed lane of a contiguous return stream sees the exact test.

Search, peak scan and dwell
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The Trigg-Leach test is scale-free, so a sidelobe lag whose ε stays positive passes it as readily as the peak. In a clean or strong signal the first lag to pass is often a sidelobe that comes before the peak in stream order. The detector therefore looks at the whole next symbol after the first hit and verifies the lag with the largest e_f. When that lag lies on the tap of the largest lag of the last complete block of N lanes before the first hit, or on a tap next to it, the scanned symbol already counts as the first dwell symbol, which saves one symbol whenever the detector was armed over the signal.

The detector searches from start. A returned cycle is evaluated in the cycle after it arrives on cir_acq_tl, against the arm state of that cycle. Returned cycles are taken only after the first valid cycle of the operation has left on acq_unit_stream, because after a start without an abort the CIR engine can still return lags of the earlier operation. Its lanes are taken in order. Returned lanes are counted in stream order over the returned cycles with valid, from 0 at the first returned lane of the operation.

Block maxima. Returned lane n belongs to block ⌊n/N⌋. In every state the detector keeps, for the block in progress, the lane with the largest e_f among the block's lanes that are inside the window, a tie going to the earliest lane. When a block is complete its maximum becomes the look-back lag. A block without a lane inside the window gives no look-back lag. The look-back lag of a returned cycle is the one of the last block completed before that cycle.

#. Search. The lowest lane that is valid, armed, inside the window and hits is the first hit. The tap of the look-back lag of its cycle is recorded as the look-back tap b (none when there is no look-back lag).
#. Scan. The scan covers exactly N returned lanes, starting with the lane after the first hit. Every returned lane counts, whether it is inside the window or not. Among the scanned lanes that are inside the window, the lane with the largest e_f becomes the candidate, with candidate time τ_c. A tie goes to the earliest lane. Armed is not tested here. When no scanned lane was inside the window, the search resumes with the next returned cycle. The candidate is confirmed when b exists, the tap of the candidate lane is b − 1, b or b + 1 modulo N, and the candidate lane hits. With V = 0, or with V = 1 and a confirmed candidate, the detection is declared when the scan ends, with peak time τ_c. Otherwise the first dwell symbol is centred on τ_c + 64N, and a confirmed candidate enters it as the second of the V dwell symbols (one dwell symbol already passed).
#. Dwell. For a dwell symbol centred on time T, the lanes with τ − T equal to −64, 0 or +64 form its triple. The symbol closes at the first returned lane with τ − T ≥ 64 (signed), and it passes when any lane of its triple, up to and including the closing lane, hits. Armed and window are not tested here. When the symbol passes and is the V-th (counting the confirmed scan), the detection is declared with peak time T. When it passes and is not the last, the next symbol is centred on T + 64N. When it fails, the candidate is dropped and the search resumes with the next returned cycle.
#. A disarm (a held output cycle) during the scan or the dwell drops the first hit or the candidate, and the search waits for the next arm. Held cycles therefore follow the same rule in the scan as in the dwell.

The first dwell symbol takes every lane of the returned cycle that ends the scan and of the cycles after it. Its triple can begin at the last scanned lane (when the candidate is the first scanned lane), so that lane counts for the scan and for the triple. The same returned cycle can therefore end the scan, close the first dwell symbol and, with V = 1, declare the detection.

In hardware the scan and the block maxima are running maxima. Stage s1 registers the three pairwise orders of the returned e_f values together with the λ products, and the evaluation stage compares the lanes of one cycle against the running maximum and against each other. A cycle that completes a block splits its lanes between the completed block and the next one. The search cycle registers b together with its two neighbours modulo N, so the confirmation compares the tap of the scan winner with three registers. No RAM is read.

Tap b is taken from the tap field of the returned lanes. Before framing that tap advances by one per lane modulo N, so N consecutive returned lanes carry every tap once, and the scanned lane with tap b is the look-back lag one or two symbols later. A neighbouring tap is accepted as well because a path that arrives between two samples splits its energy over two adjacent lags, and which of them has the larger e_f changes from symbol to symbol. Tap N − 1 and tap 0 are neighbours. A receiver opened on the first preamble symbol puts the first path on exactly that pair, whose two lags then fall into different blocks. Note that the tap counts returned lanes, not time. An input cycle without valid between the look-back block and the scan removes every output cycle whose span contains it, and the taps of the later lanes are shifted against time by the number of lanes removed. Unless that number is a multiple of N, the peak then no longer lies next to b, the scan is not confirmed, and the detection comes one symbol later through the dwell.

A detection pulses acq_trk_detect.valid for one cycle, two cycles after the returned cycle that caused it, with peak_time as above. The detector then stays done until the operation ends, so there is exactly one pulse or none per operation.

Sequence blocks
---------------

When K = sts.blocks is above 0 and L is at least 16, the correlator correlates K spans of N lags after the start-of-frame pattern with the block codes of itc_sts instead of the preamble code. Every span is centred on the peak tap p = cir.peak_tap and begins on a CIR word, so the sequence CIR in bank 1 has the same tap addresses as the preamble CIR in bank 0.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Value
     - Definition
   * - h
     - ⌊(p − N/2) / 8⌋, signed
   * - s0
     - 8h mod N, the switch tap
   * - σ
     - −1 when h < 0, otherwise 0
   * - m
     - Marker symbol, one above the symbol number of the prompt lane (tap p) whose decision completed the start-of-frame match

Taps and symbol numbers are those of the output stream. Block b (0 ≤ b < K) covers the lanes from the first lane of symbol m + σ + b with tap s0 up to, not including, the first lane of symbol m + σ + b + 1 with tap s0. Without slips every block holds N lags and the K blocks hold exactly K·N lags in a row. The first lane of block K (or the end of the receive) ends the sequence, and the lags after it use the preamble code again.

Chip k of block b (0 ≤ k < L) is −1 when neg[k] of its code is set and +1 otherwise. The chips go into the slots as for the preamble (slot s holds chip L − 1 − s), and n_minus is the number of set bits in neg[L − 1 : 0]. Every lag of block b is correlated with these coefficients and carries sts = 1 on acq_unit_stream, and the lags of block 0 also carry sts_first = 1. ε, the tap and symbol numbers and every other field follow the same rules as for a preamble lag.

Code handshake
~~~~~~~~~~~~~~

acq_sts_take pulses once per block, 7 cycles before the acq_unit_stream cycle that carries the first lane of the block. The code of block b must be presented on sts_acq_code with valid set and block = b from the second cycle before that take on, and held up to and including the take cycle. itc_sts can present block b + 1 from the cycle after the take. The unit takes no code for K = 0 or L < 16 (control refuses a receive with K > 0 and L < 16).

Switch latency
~~~~~~~~~~~~~~

The unit registers sfd_acq_match and, in the cycle after the pulse, finds the first lane of block 0 among the lags that enter the adder trees in the next cycle. itc_sfd pulses the match 5 cycles after the acq_unit_stream cycle of the prompt lane, which is 12 cycles after that lag entered the trees. The decision therefore reaches the coefficient select 14 cycles (42 lags) after the prompt lag of the last pattern symbol, against a bound of ⌊N/6⌋ cycles (21 at L = 16). The first lag of block 0 comes at least N/2 − 7 lags after that prompt lag, which is 57 lags at L = 16, so every code of 16 chips or more switches on time. At L = 8 the first lag of block 0 can come 25 lags (8 cycles) after the prompt lag, against the 14 cycles above. Meeting that would need the start-of-frame decision taken from the adder-tree output and a match path of about 2 cycles, so the sequence check stays limited to L ≥ 16. A switch on a speculative match is no way out, because the lags of a speculative block 0 include the prompt lag of the next pattern symbol, whose decision the match still needs.

Configuration
-------------

.. list-table::
   :header-rows: 1
   :widths: 20 14 66

   * - Field
     - Format
     - Use
   * - acq.kappa
     - u2.6
     - Mean multiplier κ in ε
   * - acq.rho_shift
     - 4 bits
     - Forgetting shift r of the CIR engine, ρ = 2^−r
   * - acq.lambda
     - u4.4
     - Test threshold λ
   * - acq.warmup
     - symbols
     - Warm-up W, counted in measured lags of N
   * - acq.dwell
     - symbols
     - Dwell symbols V
   * - acq.window_enable
     - 1 bit
     - Use the listen window
   * - acq.window_ns
     - ns
     - Window half-width

The fields reset to 0, so firmware writes them before the first receive. S is a design constant, not a register.

Settings per code length
~~~~~~~~~~~~~~~~~~~~~~~~

Firmware cannot know whether the receiver opens while the channel is still quiet or exactly on the first preamble symbol, so one setting per code length must meet the acquisition target of the specification in both cases. The target is acquisition within 8 symbols on at least 99 % of 500 preambles at the SNR where eq. 5.13 of "Synchronization for Impulse Radio UWB System" gives Pd 0.8 at Pfa 10^−6, with at most 10 false alarms in 10^7 noise-only lags. The settings below were chosen on the project model for that target.

.. list-table::
   :header-rows: 1
   :widths: 20 16 12 16 12 12

   * - L
     - κ
     - r
     - λ
     - W
     - V
   * - 8
     - 0xC0 (3.0)
     - 2
     - 0x0C (0.75)
     - 2
     - 1
   * - 9 to 127
     - 0xC0 (3.0)
     - 2
     - 0x0C (0.75)
     - 2
     - 2

A receiver opened on the first preamble symbol spends its symbols as follows. The front end holds the samples of the first h cycles after start while the gain settles (h = 13 in the model runs), and the fill takes the next 32 qualified cycles. With h = 13 that is 135 lags, which is 2.1 symbols at L = 8 and 0.13 symbols at L = 127. The warm-up then takes W·N measured lags. The Trigg-Leach state of the peak lag has seen nothing but the preamble, so the peak hits in the first symbol after the arm, at the latest in symbol

.. math::

   k = \left\lceil \frac{3h + 96 + W N}{N} \right\rceil

counted from 0 at the first preamble symbol. A noise or sidelobe lag that hits earlier only starts the scan sooner. The scan takes symbol k + 1 and counts as the first dwell symbol when it is confirmed, so the detection names symbol k + V, or k + V + 1 when the scan is not confirmed, and the target needs symbol 7 or earlier. With W = 2 and h = 13, k is 5 at L = 8, so V = 1 is needed for an unconfirmed scan to stay inside 8 symbols, and k is at most 4 from L = 9 on, where V = 2 fits. The settings keep an unconfirmed scan inside 8 symbols as long as the front end holds at most ((6 − V − W)·N − 96) / 3 cycles after start, which is 32 cycles at L = 8, 16 at L = 9, 53 at L = 16 and 645 at L = 127. A receiver that listens before the preamble is armed long before the first path arrives, so only the Trigg-Leach rise of the peak lag and the scan and dwell symbols count.

W = 2 is the shortest warm-up that keeps the false alarms down, because the Trigg-Leach state of a noise lag has then been updated only twice when the detector arms. With W = 1 the model detected on noise before the preamble in 2 of 500 receives at L = 127 and in 5 of 500 at L = 8.

The settings were measured on the model at L = 127 (the m-sequence of x^7 + x^6 + 1), L = 16 and L = 9 (the m-sequences of length 15 and 7 followed by zero chips) and L = 8 (code 1, 0, 0, 1, −1, 0, 0, 1) with 500 preambles per case, the receiver opened 24 to 25 symbols before the preamble (before) or with the first path inside the first sample period (first). The symbols used count the preamble symbol of the detection from 1. The figures come from dv/tests/test_acq_opening.py.

.. list-table::
   :header-rows: 1
   :widths: 14 14 16 32 24

   * - L
     - Opening
     - Within 8 symbols
     - Symbols used (preambles)
     - False alarms
   * - 127
     - before
     - 500 of 500
     - 3 (1), 4 (131), 5 (309), 6 (57), 7 (2)
     - 0 in 1.02 · 10^7 lags
   * - 127
     - first
     - 500 of 500
     - 5 (343), 6 (157)
     -
   * - 16
     - before
     - 500 of 500
     - 4 (115), 5 (313), 6 (71), 7 (1)
     - 0 in 1.00 · 10^7 lags
   * - 16
     - first
     - 500 of 500
     - 6 (284), 7 (216)
     -
   * - 9
     - before
     - 500 of 500
     - 4 (96), 5 (322), 6 (78), 7 (4)
     - 0 in 1.00 · 10^7 lags
   * - 9
     - first
     - 500 of 500
     - 6 (251), 7 (249)
     -
   * - 8
     - before
     - 500 of 500
     - 2 (4), 3 (79), 4 (306), 5 (109), 6 (2)
     - 0 in 1.00 · 10^7 lags
   * - 8
     - first
     - 500 of 500
     - 6 (219), 7 (281)
     -

The false alarms were counted over 100 noise-only receives of 10^5 lags each, every one of them opened and armed anew. Three more such sets on other seeds, run once outside the tests, gave no false alarm either (3.00 · 10^7 lags at L = 8 and 3.06 · 10^7 at L = 127). The other lengths between 10 and 126 follow from the symbol count above and were not measured.

Start, abort and reset
----------------------

The coefficients, n_minus and the other values derived from the configuration follow ctl_rx_cfg while the unit is idle and are frozen from the start cycle on. start clears the mean states, the fill, warm-up, tap and symbol counters, the span counters, the detector and the sequence state (match, block count, block maxima). abort clears the same state and returns the detector to idle, and the output stream is invalid from the cycle after abort.

A start can follow the abort of the earlier operation in the next cycle, or come without an abort to restart a turnaround receive. In both cases lags, Trigg-Leach returns and matches of the earlier operation are still in flight. The unit therefore takes none of trk_acq_stream, cir_acq_tl and sfd_acq_match in the cycle of start or abort, and start clears every output stage and every valid flag of the correlator pipeline as abort does. The first valid output of an operation is then a lag whose samples all belong to it, and its tap and symbol numbers count from its own first valid lane. The derived values are loaded in the start cycle as well as while idle, so a start without an abort also takes the configuration of the new operation. sts_acq_code is read only at a take, which comes at the earliest a symbol after the start. The unit has one clock input and one reset. Reset clears every control state (pipeline valid bits, counters, mean states, detector, phase) and the output stages, so that acq_unit_stream is known in every field from reset on, but not the delay line or the adder-tree registers. The coefficients and the other derived values are not reset either. They follow the configuration in every idle cycle, reset included, so a start in the first cycle after reset already uses them. While rst_n is low the outputs show no valid cycle and no detection, and the first start after reset behaves like any other.

State across operations
~~~~~~~~~~~~~~~~~~~~~~~

The table lists every register that carries a flag, a count, an accumulation, a detector state or a result from one operation into the next, and what removes it.

.. list-table::
   :header-rows: 1
   :widths: 26 22 52

   * - Register or group
     - Carries
     - Start, abort, or why no clear is needed
   * - active
     - Operation window
     - Set by start, cleared by abort
   * - Coefficients, n_minus and the values derived from the configuration
     - Code and lengths
     - Loaded while idle and in the start cycle
   * - prev_smp
     - Last input word, for the alignment delay
     - Its flags are taken as 0 in the start cycle, and the input is not taken in the start or abort cycle
   * - valid_run, hold_gap, framed_run, seeded_run and their s0 flags
     - Span runs
     - Restarted from an empty span in the start cycle
   * - Delay line, adder trees, early flags and the data of s1 to s7
     - Samples and lags in flight
     - None. A lag is valid only when its whole span was taken after the start cycle, and the data follow the valid flags
   * - valid_s1 to valid_s3 of the correlator, valid_s4 to valid_s7
     - Output flags
     - Cleared by start and abort
   * - tap_started, sym_seen, tap_next, sym_last
     - Tap and symbol numbers
     - Cleared by start and abort
   * - mean_q, fill_count, warm_count, measured_s6, arm_valid, eps_s7
     - Running mean, fill, warm-up and statistic
     - Cleared by start and abort. arm_time is data of arm_valid, and the energy and product registers are data
   * - State, match, block count, lane tap and flags of the sequence select, acq_sts_take
     - Sequence blocks
     - Cleared by start and abort. The staged and active block codes are data, loaded at a take
   * - lag_sent
     - A lag of this operation has left
     - Cleared by start and abort. No return is taken before it is set
   * - valid_s1 of the detector
     - Returned cycle
     - Cleared by start and abort, and loaded only with lag_sent set
   * - State of the detector, scan, candidate and dwell registers
     - Search, scan and dwell
     - SEARCH at start, IDLE at abort. The scan and dwell registers are loaded by the first hit that leaves SEARCH
   * - block_left, block_valid, look_valid
     - Block maxima
     - Restarted by start and abort. block_ef and block_tap are data of block_valid
   * - have_last, phase_busy, phase_ready
     - Running listen phase
     - Cleared by start and abort, so the phase is derived again from the first return. next_tag and the division registers are data of them
   * - phase_valid, phase_time, period
     - Found listen phase
     - Follow led_acq_phase while idle
   * - acq_trk_detect
     - Detection pulse
     - Held for one cycle only, and no detection is made in the start or abort cycle

Assertions
----------

rtl/chk/itc_acq_chk.sv is bound to itc_acq. It checks that every tap of a valid cycle is below N, that a sym_start lane has tap 0, or tap 1 when it has skip, that a skip lane has use_lag set and comes only after the first sym_start lane, that a cycle holds at most one skip lane, that use_lag and sym_start are only set in valid cycles, that ε is 0 unless the cycle is valid, not held and not framed, that nothing of the output is valid while the unit is idle or in the cycle after start or abort, that no detection pulses in that cycle, that no coefficient slot is both +1 and −1 and none at or above L is set, that the detection pulses at most once per operation, only while running and only when the detector was armed, that the detector is armed only after the fill, that a scan has between 1 and N lanes left, that the look-back tap of a scan is below N and its two registered neighbours are b − 1 and b + 1 modulo N (with cover points for a confirmation across the wrap in both directions), that a dwell always has a candidate, that the running listen phase stays below the period, that ε of a measured lag fits TL_W bits without saturation, that acq_sts_take pulses only with a valid code of the expected block that has been presented for at least two cycles, and that the sts flags are set only in valid cycles and never on more than K·(N + 1) lanes. Two checks keep the operations apart. A valid output cycle comes at least D + 9 cycles after the last start or abort, so the first sample of its span was taken after it, and a returned cycle is taken only after a valid lag of the operation has left.

Unit testbench
--------------

dv/unit/acq/ drives itc_acq alone from a stream player and records every valid output cycle and every detection. The expected values come from the project's reference model (the ItcAcq class of the model): the correlation, the span flags, tag, tap and symbol numbers, ε, the warm-up and the detection. The testbench also plays the CIR engine's part with a Trigg-Leach stand-in (e_f and e_a per tap, cleared at start, with a fixed return latency of three cycles) built on the model's update rule. Every recorded field and the cycle of every output and detection must match. Word 0 of a run is presented in the start cycle and is not taken. Unreset state starts random (Verilator --x-initial unique with a random reset seed).

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Stimulus
   * - correlator_l8, _l31, _l127
     - Random codes with junk above L and a chip coded as both +1 and −1, random 7-bit samples, invalid cycles, a hold burst, framing with symbol slips and dropped lags, timebase wrapping inside the run
   * - abort_and_restart
     - Abort in mid-stream, then a new operation with another L
   * - reset_mid_stream
     - Reset in mid-stream, then a start in the first cycle after reset ends
   * - restart_without_abort
     - A start while an operation runs, with returns of its lags still in the Trigg-Leach stand-in, then a preamble that must be acquired as by a fresh operation
   * - acquisition
     - L = 31 preamble in noise, the detection must lie within one lag of the true peak
   * - listen_window
     - The same with the window on the true phase (detected) and half a period off (the true peak is never taken)
   * - decision_in_noise
     - Noise with loose thresholds and a short preamble burst, so that candidates are dropped in the dwell
   * - dwell_neighbour_lags
     - A peak that moves by one lag per symbol, so that dwell symbols pass on a side lag alone
   * - hold_restarts_warmup
     - A hold during the warm-up
   * - sidelobe_first
     - Noiseless L = 127 m-sequence with V = 2 and V = 0, where a sidelobe hits first and the peak must be handed off, then a listen window around that sidelobe, which keeps the scan away from the peak
   * - scan_ties
     - Two equal paths on adjacent lags inside a listen window of 4 ns, met within the search cycle and within a scan cycle. The hand-off must be one of them, and the model decides which
   * - scan_end_dwell
     - A path that grows every symbol, so that the scan must end after exactly N lanes, with the next dwell symbol served by the cycle that ends the scan (closing in it or after it) and with V = 0 on a maximum in that cycle
   * - scan_dropped
     - A hold during the scan with V = 2 and V = 0, and a listen window with no lag in the scanned symbol
   * - noiseless_l127_peak
     - Full-scale noiseless L = 127 preamble, whose peak lag must be handed off exactly (the lag of the strongest sample offset, known from the stimulus)
   * - scan_confirm_wrap
     - Noiseless preambles at L = 8 and 127 on a path at lag 0 and a second path at lag N − 1 or N − 2, with W = 2, V = 1 and path levels that change after a few symbols. The look-back tap and the scan winner lie across the wrap in both directions (N − 1 and 0, 0 and N − 1), which confirms the scan and hands off its winner, or two taps apart (N − 2 and 0, 0 and N − 2), which does not and hands off the same tap one symbol later
   * - sequence_blocks
     - A framed stream with a match pulse and a stand-in for itc_sts at L = 16, 31 and 127, with p below and above N/2 and K = 1 and 3. The sts flags, the block boundaries, the take pulses and y of every sequence lag are checked against a direct correlation with the block codes
   * - skip_lane_taps
     - Framings with random early and late slips placed as tracking places them, at p = 0, 1, N/2, N − 2 and N − 1 with L = 8 and 127, with skip lanes in every lane position. The tap and symbol number of every lane from the first symbol start on must name the lag that the lane holds, which the test finds by labelling the samples of the framing and not by the tap rule

Run it with ``python3 -m pytest dv/unit/acq`` (ACQ_SEED selects the seed, ACQ_CASES a comma-separated list of cases, and the build goes to build/acq/unit under ITC_BUILD_ROOT). The expected position of the handed-off lag in the four scan cases and in scan_confirm_wrap follows from the stimulus and the rules above, and each case also checks it against the model. Because the model reports only the final detection, the intermediate first hits, scan results and dwell symbols are checked through their effect on the detection.
