CIR banks and engine (itc_cir)
==============================

itc_cir holds the two CIR banks and the read-modify-write engine that updates them from the correlator stream. Before the symbol framing runs, the engine keeps the Trigg-Leach state of every lag in bank 1 and returns the updated state to acquisition. After the loops are seeded it accumulates the programmed number of symbols into bank 0. After the start-of-frame pattern it accumulates the K sequence blocks into bank 1, which acquisition no longer needs by then. It also serves the word reads of first-path detection and the tap reads of the APB CIR windows.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Contents
   * - itc_cir
     - Mode and accumulation control, lane decode, word schedule, read ports, status
   * - itc_cir_lane
     - Per-lane update pipeline (accumulation and Trigg-Leach operators)
   * - itc_cir_slip
     - Slip taps p − 2 and p − 1, their last hits and the mean term added for a symbol without a clean hit
   * - itc_cir_bank
     - One bank of six itc_ram_sp 128x64 instances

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
     - code.len (L, N = 8L), cir (acc_symbols, lock_symbols), acq.rho_shift (r), sts.blocks (K)
   * - ctl_rx_cmd
     - in
     - cmd_t
     - start and abort
   * - acq_cir_stream
     - in
     - acq_stream_t
     - Correlator output, three lags per cycle
   * - cir_acq_tl
     - out
     - cir_tl_stream_t
     - Updated Trigg-Leach state of the same three lags
   * - cir_rxin_lock
     - out
     - logic
     - Lock, high until the receive ends
   * - cir_unit_status
     - out
     - cir_status_t
     - acc_done, sts_done, lock, owned, acc_count, last_sym
   * - fpd_cir_rd, cir_fpd_rd
     - in, out
     - cir_rd_req_t, cir_rd_rsp_t
     - Word read port for first-path detection
   * - ctl_cir_rd, cir_ctl_rd
     - in, out
     - cir_apb_req_t, cir_apb_rsp_t
     - Tap read port for the APB windows

Banks
-----

Each bank is 128 words of 384 bits, built from six itc_ram_sp instances of 128 x 64 that are always enabled and written together. Word w holds taps 8w to 8w + 7. Tap k of a word (k = tap mod 8) occupies bits [48k + 47 : 48k], with the I value in the upper 24 bits and the Q value in the lower 24 bits, which is the packing of cir_word_t. Macro m holds bits [64m + 63 : 64m]. A word is always read and written whole.

Bank 0 holds the preamble CIR as 24-bit signed I and Q sums. While the Trigg-Leach state is kept, bank 1 holds e_f (24-bit signed) in the I half and e_a (24-bit unsigned) in the Q half of every tap. During the sequence it holds the sequence CIR in the format of bank 0. Taps at and above N are never written by the engine.

RAM contents are undefined after reset. The engine therefore never reads a word before it has written it in the same pass: the first visit of a word in a pass writes without reading, and the taps of that word that the visit does not update are written as zero. The rules below define a pass for each operator.

Lanes and stream order
----------------------

The engine takes the lanes of acq_cir_stream in stream order, lane 0 to lane 2 of one cycle and then the next cycle. Each lane carries its tap and its symbol number. The symbol number of lane j is sym, plus one when a lane k with 0 < k ≤ j of the same cycle has sym_start.

A lane is engaged when it belongs to the current pass of the active operator (defined below) and its tap is below N. An engaged lane is updated when its cycle is valid and the lane has use_lag set. The Trigg-Leach operator does not update a lane of a held cycle, and the accumulation operator never updates a straddled lane (see Accumulation operator), whichever state handles it. Every engaged lane occupies its tap in the word being visited. An engaged lane that is not updated leaves its tap unchanged (zero on a first visit).

A cycle in which any lane has sts set is a sequence cycle. Only its sts lanes can be engaged, and only in the sequence pass on bank 1. The Trigg-Leach and accumulation operators engage no lane of a sequence cycle, and a sequence cycle changes no accumulation state (WAIT, RUN, DONE, C, the slip-tap state, lock), except that it ends OWE as described below.

Consecutive engaged lanes with taps in the same word form one visit of that word. A visit starts at an engaged lane whose predecessor in stream order is not engaged, lies in another word or ended the previous pass, and it ends at the last engaged lane before the next visit starts or the engagement ends. Two lanes of one visit may carry the same tap (a lane with use_lag clear and the lane after it), and only the lane with use_lag set updates the tap. A tap that the framing passed over with a skip lane has no lane in that symbol and keeps its value in that visit.

Trigg-Leach operator
--------------------

The Trigg-Leach pass runs on bank 1 from the start of the receive until the first framed cycle. A lane is engaged while the receive runs, its cycle is valid and not framed, and its tap is below N. The visited flags of bank 1 are cleared at start, so the first visit of every word in the receive writes without reading and a tap is zero until its first update.

For an updated lane with statistic ε (24-bit signed) and the stored state e_f, e_a of its tap, the new state is

.. code-block:: text

   e_f' = e_f + ((ε   - e_f) >>> r)
   e_a' = e_a + ((|ε| - e_a) >>> r)

with r = ctl_rx_cfg.acq.rho_shift (0 to 15). The differences are formed in 25-bit signed arithmetic, >>> is an arithmetic shift right (rounding towards minus infinity), and the magnitude of ε = −2^23 is 2^23. Each result lies between the old state and its target, so e_f' fits 24 bits signed and e_a' fits 24 bits unsigned without saturation.

Return stream
~~~~~~~~~~~~~

Every cycle of acq_cir_stream appears on cir_acq_tl exactly 6 cycles later (input cycle c, output cycle c + 6), with valid, tag and sym copied. Lane j carries the tap of lane j and

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Lane
     - ef, ea
   * - engaged in the Trigg-Leach pass and updated
     - The new state e_f', e_a'
   * - engaged in the Trigg-Leach pass, not updated
     - The stored state (zero if its word had not been visited before in this receive)
   * - any other lane
     - Zero

Accumulation operator
---------------------

Accumulation runs on bank 0 once the loops are seeded. It is controlled per lane in stream order by the states WAIT, RUN, OWE and DONE, with a count C of completed symbols. Lanes of cycles without valid are never engaged and change no state. A cycle holds at most one sym_start lane.

An early slip spoils two taps next to the peak, so bank 0 takes both from the symbols on either side of the slip (see Framing in the tracking specification). With p = cir.peak_tap, the symbol that the slip shortens has no lane for tap t_o = (p − 1) mod N. The lane ahead of the lead sample has tap t_s = (p − 2) mod N and takes every chip but its first after the slip point, so it holds lag t_o. This lane is called straddled, and the engine finds it because the lane after it carries tap (t_s + 2) mod N. It lies in the symbol that holds the lead sample, or in the symbol before when p = 0 or 1. t_s and t_o are the slip taps. A lane *hits* slip tap t when it has use_lag set, carries tap t and is not straddled. Every other tap has exactly one updated lane in every symbol, with or without a late slip.

For each slip tap t the engine holds the last hit A_t of the accumulation and a count D_t of the accumulated symbols after that hit without one. A hit of t in RUN adds y + D_t·m_t to the tap, with

.. code-block:: text

   m_t = (A_t + y) >>> 1          (I and Q separately, y and A_t after the shift s below)
   m_t = y                        when the accumulation has no earlier hit of t

and then sets A_t ← y and D_t ← 0. Each symbol without a hit thus contributes the mean of the hits in the symbols on either side of it, rounded down. D_t is 0 or 1, because the tracking loop never slips early in two consecutive symbols. The lane that starts a symbol carries tap 0, or tap 1 after an early slip at p = 1. It can hit t_o at p = 1 and t_s at p = 2, and such a hit uses D_t after the increment for the symbol that the lane ends. At p = 2 the lane is straddled when its own symbol holds an early slip.

When the last accumulated symbol has no hit of a slip tap, OWE takes the first hit of that tap after the accumulation and adds only D_t·m_t, so the symbol of that hit is not accumulated. While a tap is owed, OWE engages every lane of the words w_s = t_s >> 3 and w_o = t_o >> 3, which are the same word unless t_o is a multiple of 8, and only the hits of owed taps update their tap. The visit that takes the last owed hit is the closing visit. OWE ends at the first lane after it, even when that lane lies in the other slip word, as tap 0 does after a closing visit of word N/8 − 1 at p = 1. Every tap of bank 0 then holds exactly acc_symbols symbols.

.. list-table::
   :header-rows: 1
   :widths: 12 30 58

   * - State
     - Lane condition
     - Action
   * - WAIT
     - valid, framed, seeded, sym_start, not held
     - Enter RUN with C = 0, D_s = D_o = 0 and no earlier hit of either slip tap, clear the visited flags of bank 0. The lane is then handled as any other RUN lane, as the first lane of the first symbol
   * - RUN
     - valid and held
     - Restart: the accumulation is discarded, C = 0, enter WAIT. The lane is not engaged
   * - RUN
     - sym_start
     - The symbol ends: C ← C + 1, D_t ← D_t + 1 for each slip tap t that no lane of the symbol hit, and last_sym ← symbol number of the lane − 1. When C reaches acc_symbols with D_s = D_o = 0, enter DONE and the lane is not engaged. When C reaches acc_symbols with D_s or D_o above 0, enter OWE and handle this lane by the OWE rows. Otherwise the lane is handled as any other RUN lane, as the first lane of the next symbol
   * - RUN
     - any other lane
     - Engaged (when its tap is below N). A hit updates its slip tap as above
   * - OWE
     - valid and held
     - Restart as in RUN
   * - OWE
     - D_s or D_o above 0, tap in word w_s or w_o
     - Engaged. A hit of a slip tap t with D_t > 0 adds D_t·m_t to the tap and sets D_t ← 0, and when both counts are 0 final_sym ← symbol number of the lane. Other lanes are not updated
   * - OWE
     - D_s = D_o = 0, tap in the word of the closing visit
     - Engaged, not updated (the rest of the closing visit)
   * - OWE
     - D_s or D_o above 0, tap in neither word
     - Not engaged
   * - OWE
     - D_s = D_o = 0, tap in another word
     - Enter DONE. The lane is not engaged
   * - DONE
     - any lane
     - Not engaged

When RUN enters DONE directly, final_sym ← last_sym. A sequence cycle or a cycle without valid in OWE enters DONE without acc_done, and the frame is then short (see the CIR-short rule of the start-of-frame specification). Bank 0 then keeps the owed lanes taken before that cycle, and no later lane is taken. A sequence cycle in RUN takes no lane either, so a block inside the accumulation leaves the taps of the lanes without sts in its first and last cycles one symbol short. Through itc_top neither case arises, because an accumulation that has not ended or still owes lanes at the match makes the frame short, and the short result ends the receive before the first lane of block 0 comes. RUN and OWE also end when the receive ends. Held cycles restart the accumulation whether or not lock has been declared. After lock the gain and DC estimate are frozen, so only a settle period that started before lock and is still in flight through the correlator can arrive, and the restart keeps the count exact. When acc_symbols is 0 (refused at start by the control unit) the engine ends after one symbol.

For an updated lane with correlator output y (14-bit signed I and Q) the tap becomes

.. code-block:: text

   v     = y >>> s                    (I and Q separately)
   s     = max(0, ceil(log2(acc_symbols)) - 10)
   acc' = acc + v                    (24-bit two's complement, I and Q separately)

where acc is zero on the first visit of the word in the accumulation. For every legal count (1 to 1,024) s is 0, and the sum of 1,024 symbols of magnitude up to 8,128 per component stays below 2^23. For the unused encodings 1,025 to 2,047 s is 1. The first symbol therefore writes every word without reading, and each tap of bank 0 at acc_done holds the sum over the C accumulated symbols of y of the updated lane that carried that tap. A slip tap holds the same sum with m_t in place of each symbol that did not hit it. The other lags ahead of the slip point, and the lags of the symbol before from tap p + 7 on, still take some of their chips across the slip, as the tracking specification describes.

Taking the slip taps from the neighbouring symbols keeps the timestamp of a short accumulation within the 3-unit invariant while the delay-lock loop still pulls in. At +40 ppm and L = 127 with RX_ACC[10:0] from 8 to 27 from the first seeded symbol, a noiseless single path lies between −1.12 and +1.88 units of the arrival over 40 receives (test_rx_slip.py, test_short_accumulation_invariant_model). At RX_ACC[10:0] = 8 that is also the worst case of the same symbols accumulated at their true lags (test_short_accumulation_ideal_model). Taking tap t_o from a symbol after the accumulation, which the loop samples at another delay, and keeping the straddled lane put the same receives up to 4.88 units late.

A restart discards the visit that was in progress at the held lane, so that word is not written. Words whose visit had ended before the held lane are still written. In the same way, the visit in progress when the Trigg-Leach pass ends (the first framed cycle) or when a cycle without valid arrives is not written. A sequence cycle that ends OWE only ends the engagement, so the visit of word w_s or w_o in progress at it is written with the owed lanes it took. A cycle without valid during a receive is an ADC gap, which ends the receive. The contents of bank 0 after a restart are undefined until the new accumulation completes, and every word of the completed accumulation has been rewritten.

Lock
~~~~

cir_rxin_lock rises when C reaches lock_symbols at a symbol end, at the WAIT to RUN transition when lock_symbols is 0, or when C reaches acc_symbols, whichever comes first. Lock does not wait for OWE. It stays high until the receive ends. It is registered with the engine state, so it rises 2 cycles after the acq_cir_stream cycle of the lane that caused it.

Status
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Field
     - Value
   * - acc_done
     - One-cycle pulse 10 cycles after the acq_cir_stream cycle whose lane entered DONE from RUN or OWE. The last word of bank 0 is written at most 9 cycles after that cycle, so the bank is complete when acc_done is seen. Without owed taps this is the lane that completed the count. Otherwise it is the first lane after the closing visit, which takes the last owed lane from the symbol after the last accumulated one
   * - sts_done
     - One-cycle pulse when the sequence pass in bank 1 is complete, see Sequence accumulation
   * - lock
     - Same as cir_rxin_lock
   * - owned
     - High from the cycle after start up to and including the cycle of abort
   * - acc_count
     - C, updated 2 cycles after the lane that changed it, zero from start and after a restart
   * - last_sym
     - Symbol number of the last completed accumulated symbol, updated with acc_count
   * - final_sym
     - Symbol number of the last symbol from which bank 0 took a lane: the symbol of the last owed lane, or last_sym without owed taps. Valid from acc_done

Taps are owed only when an early slip leaves the last accumulated symbol without a hit. At p ≥ 2 that symbol holds the lead sample and owes both taps. At p = 0 the symbol after it starts on the lead sample, and both taps are owed. At p = 1 tap t_o is owed when the last accumulated symbol starts on the lead sample, and tap t_s when the symbol after it does. The tracking loop never slips early in two consecutive symbols, so the symbol after the accumulation supplies every owed hit and final_sym is last_sym or last_sym + 1. At +40 ppm and L = 127 an early slip comes once in 24.6 symbols.

Sequence accumulation
---------------------

The sequence pass runs on bank 1 with the accumulation operator. Its lanes are those that acquisition marks with sts, which cover the K blocks from tap s0 of the first block (see the acquisition specification) in the tap addresses of the preamble framing. A lane is engaged when the receive runs, its cycle is valid, the lane has sts set and its tap is below N. It is updated when it also has use_lag set. Held cycles are updated like any other, because the gain is frozen at lock.

The pass starts at the first lane with sts set, which acquisition always marks as a lane of block 0 (sts_first). In that cycle the visited flags of bank 1 are cleared, so the first visit of every word in the pass writes without reading and a tap is zero until its first update. s0 is a multiple of 8, so the first N lags write every word that they touch from its first tap, and every later visit reads the word and adds to it. For an updated lane

.. code-block:: text

   acc' = acc + (y >>> s)           (24-bit two's complement, I and Q separately)
   s    = max(0, ceil(log2(K)) - 10)

which gives s = 0 for every K from 1 to 64, and the sum of 64 blocks of magnitude up to 8,128 stays far below 2^23. Each tap of bank 1 at the end of the pass therefore holds the sum of y over the updated sts lanes that carried that tap, with zero for a tap that no sts lane updated.

Bank 1 has no owed lanes. Every block has its own code, and the payload follows block K − 1, so no later block can supply the lag. A block with an early slip therefore leaves tap (p − 1) mod N of bank 1 one block short. At +40 ppm and L = 127 a block holds an early slip with a probability of 1/24.6 (4.1 %). With K = 1 that tap of the sequence CIR is then zero, and with K = 64 it holds 61 or 62 blocks. A missing lag at p − 1 can move the sequence first path by more than one tap in either direction, so the consistency check can fail on a frame whose two first paths agree (see the sequence check in the interface specification).

The pass ends at the first lane without sts after an sts lane, in stream order and in a valid cycle. sts_done then pulses once, 10 cycles after the acq_cir_stream cycle of that lane, and the last word of bank 1 is written at most 9 cycles after it. A pass that is cut by abort or by a cycle without valid does not pulse sts_done. A second pass in the same receive is not started.

Word schedule
-------------

Each visit makes at most one read and one write of its word. The engine registers the stream (stage s0), decodes the lanes (s1) and updates a lane in two stages (s3, s4). The read of a visit that is not a first visit is issued when its first lane is in s1, so the word arrives in time for s3. Its cycle is fixed by the stream, so a read always has the bank port.

The write of a visit is issued from one of four word buffers when its last lane is in s7. When an engine read of the same bank or a moved write falls in that cycle, the write moves to the next cycle (s8), where it takes the port ahead of every other access. Only one engine write is issued per cycle, so a single write path serves both banks. The buffer is complete once the last lane has left s4 and is loaded again only by the fourth visit after, so it still holds the word in s8.

A visit of a word spans 8 lanes, 9 or more when taps repeat and 7 when a slip skips a tap label. As long as every visit spans at least 6 lanes, no bank sees two engine accesses in one cycle, whatever the order and spacing of the slips. Two reads of a bank in adjacent cycles, a moved write that meets a read, or two writes in one cycle each need a visit of 5 lanes or fewer. A fixed distance between read and write fails for some patterns. At seven cycles, for example, two 9-lane visits in a row or three 7-lane visits in a row put a write and a read of one bank in the same cycle. With L ≥ 8 a word is visited again at the earliest 63 lanes later, long after its write.

OWE visits are whole visits of words w_s and w_o, because while a tap is owed OWE engages every lane of those words and not only the owed lanes. A visit of a single owed lane could end in the same cycle as the last RUN visit at p = 1 and p = 2, and the engine takes one visit end per cycle. Every word of bank 0 was written by the first accumulated symbol, so every OWE visit reads its word.

A lane of tap t_s is known to be straddled when it is decoded in s1, because the lane after it is in the same cycle or in lane 0 of the cycle in s0. A lane in a cycle without valid never follows it, because such a cycle ends the receive. The slip taps add a register pair A_t and a one-bit D_t for each of the two taps, and a hit updates its tap with two terms, y and D_t·m_t, where other lanes add one.

Read ports
----------

First-path port
~~~~~~~~~~~~~~~

A request on fpd_cir_rd (req high for one cycle, bank, word address) in cycle c is answered on cir_fpd_rd in cycle c + CIR_RD_LATENCY = c + 2 with valid high and the whole word. Requests can be issued every cycle. First-path detection reads bank 0 only after acc_done and bank 1 only after sts_done, when the engine no longer uses them, and only while the receive owns the banks. A request while the banks are not owned, or to a bank in a cycle in which the engine accesses that bank, is an error that the bound checker reports.

APB port
~~~~~~~~

A request on ctl_cir_rd (req high for one cycle, bank, tap, imag) in cycle c is answered on cir_ctl_rd in cycle c + 2 with valid high. When the bank is owned in cycle c or start is pulsed in cycle c, the answer has err = 1 and data 0 and the RAM is not accessed. Otherwise err is 0 and data is the I (imag = 0) or Q (imag = 1) value of the tap, sign-extended from 24 to 32 bits. A tap at or above N of the last receive reads whatever the bank holds. The control unit issues one request at a time.

While a receive runs both banks are owned, so the engine and first-path detection are the only users of the RAMs and an APB read never meets them. Ownership is released by abort, which the control unit pulses at the end of every receive. The word reads of first-path detection need no ownership check, because they are issued only during the receive.

CIR contents seen by software
-----------------------------

Bank 0 holds a valid preamble CIR after a receive whose timestamp group committed, until the next receive starts. After reset, after an aborted or failed receive and while a receive runs, its contents are undefined. Bank 1 holds the sequence CIR after a receive in which sts_done pulsed. After a receive without a completed sequence pass it holds the Trigg-Leach state of acquisition, or a partial sequence, and no CIR. Both windows read err while the receive owns the banks, as the interface specification states.

Start, abort and reset
----------------------

start clears the mode, the accumulation state, the count C, the slip-tap state, final_sym, lock, the sequence pass state and the visited flags of both banks, cancels every pipeline stage and sets owned. acq_cir_stream is ignored in the cycle of start or abort, so no lane or visit of an earlier receive reaches a bank after a start, also when the start restarts a turnaround receive without an abort. abort clears the same state, cancels every pipeline stage (so no write of the engine follows abort) and releases ownership. When start and abort arrive in the same cycle, abort wins. rst_n clears every control flop, including the pipeline valid flags and the read-port valid flags; the word buffers, the lane data registers and the RAM contents are not reset. No read port answers a request made while rst_n is low.

State across operations
-----------------------

The engine keeps no result of its own from one receive to the next apart from the bank contents. The table lists every register that carries a valid flag, a count, a loop state or a result, and what clears it at a start and at an abort. Registers not listed hold stage data that is loaded together with a valid flag of the table and read only under it.

.. list-table::
   :header-rows: 1
   :widths: 24 28 48

   * - Register or group
     - Carries
     - Start, abort, or why no clear is needed
   * - running
     - Ownership of the banks
     - Set by start, cleared by abort
   * - acc_state, acc_count, last_sym, lock
     - Accumulation mode, symbol count, last symbol, lock
     - Cleared by start and by abort
   * - seq_state
     - Sequence pass
     - Returned to its wait state by start and by abort
   * - visited_acc, visited_tl, buffer_count
     - First visit of each word in the pass, word buffer rotation
     - Cleared by start. An abort needs no clear, because no visit is decoded until the next start
   * - valid_s0
     - Stream cycle taken
     - Not set in the cycle of start or abort, and not set while the banks are not owned
   * - valid_s1 to valid_s5, lane controls of s1 to s4, write_pipe, done_pipe, seq_done_pipe
     - Lanes, visits, bank writes and the two done pulses in flight
     - Cancelled by start and by abort
   * - word_buffer
     - The word of a visit
     - No clear. Every visit loads its buffer in s2, with zero on its first visit in the pass or with the bank word, before a lane reads it
   * - read_bank_s2, fpd_bank_s1, apb_bank_s1, apb_slot_s1, apb_imag_s1
     - Bank and field of a read in flight
     - No clear. Loaded with every request and read only with its answer
   * - fpd_valid_s1, fpd_valid_s2, apb_valid_s1, apb_valid_s2, apb_err_s1, apb_err_s2
     - Read answers in flight
     - No clear. Every request is answered exactly two cycles later whatever start or abort comes between. First-path detection drops the answers of an aborted receive by its own read tags, and a window answer belongs to the APB access that waits for it
   * - Bank contents
     - CIR and Trigg-Leach state
     - Kept, as described under CIR contents seen by software. A pass writes a word first with a sum from zero, so nothing of an earlier receive enters a sum

A start ends a running receive in the unit even when no abort came before it, so it cancels the stages in the same way as an abort. The control unit always sends an abort at the end of a receive and its next start at least two cycles later, so at the top level the pipeline is already empty at every start.

Checks
------

rtl/chk/itc_cir_chk.sv is bound to itc_cir. It checks that a bank never sees two accesses in one cycle, that a read of the engine never hits a word that has not been written in the current pass, that the engine never accesses a bank that is not owned, that first-path reads come only while the banks are owned (a_fpd_owned), that a word buffer is never loaded while the write of an earlier visit from it is still waiting (a_buffer_written), that a cycle holds at most one symbol start and one visit end, that a word buffer is never loaded and updated in the same cycle, that acc_done pulses at most once per receive and only with C equal to acc_symbols and D_s = D_o = 0, that every tap below N holds exactly acc_symbols symbols in bank 0 when acc_done pulses, a hit of a slip tap counting D_t + 1 symbols in RUN and D_t in OWE and a straddled lane none, unless a sequence pass has begun in the receive (a_tap_count), that D_t never exceeds 1, that OWE holds a completed count, engages only lanes of words w_s and w_o and, once nothing is owed, only the rest of the closing visit, and updates only the slip taps, that final_sym is not before last_sym at acc_done, that sts_done pulses at most once per receive and only after a sequence pass, that lock never falls during a receive, that every request on either read port is answered exactly two cycles later, and that the APB port answers err while owned. Every start and every abort opens a new operation in the checker, and each stage, bank write and done pulse carries the operation in which its stream cycle was taken. No Trigg-Leach return, bank write, acc_done or sts_done may leave the engine with an earlier operation than the current one (a_tl_current, a_write_current, a_late_write_current, a_done_current).

The same checker also holds the ownership properties that make formal proves with the RAMs cut: a window read reaches a bank only while no receive owns the banks and no start is pulsed, it reads the addressed word and shares its cycle with no other access to that bank, and a window request while the banks are owned is answered with err and zero data two cycles later. Under the stream rules listed in Formal properties of the test plan, make formal also proves by induction that no bank sees two accesses of the engine, first-path detection and the windows in one cycle.
