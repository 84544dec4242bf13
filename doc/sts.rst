Sequence generator and check (itc_sts)
======================================

itc_sts generates the chips of the secure ranging sequence and checks the sequence CIR against the preamble CIR. One AES-128 core runs in counter mode and serves two channels, one for the transmitter and one for the correlator. Each channel holds the code of its next block in a one-deep buffer, so the consumer loads a whole block at once at its block boundary. The check compares the first path of CIR bank 1 with the first path of CIR bank 0 and tests the sequence peak against the noise floor of bank 1.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Contents
   * - itc_sts
     - Core arbitration, consistency check
   * - itc_sts_chan
     - One channel: counter, block count, code buffer
   * - itc_sts_aes
     - AES-128 encryption, one round per cycle, round keys expanded on the fly
   * - itc_sts_sbox
     - AES S-box as a constant table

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
   * - ctl_rx_cfg, ctl_tx_cfg
     - in
     - rx_cfg_t, tx_cfg_t
     - sts.blocks (K), sts.tolerance, sts.pn_floor
   * - ctl_rx_cmd, ctl_tx_cmd
     - in
     - cmd_t
     - start and abort of each direction
   * - ctl_sts_key
     - in
     - sts_key_t
     - Active key and the transmit and receive starting counters
   * - sfd_sts_match
     - in
     - logic
     - Start-of-frame match, seen by the bound checker only
   * - fpd_unit_result
     - in
     - fpd_result_t
     - Preamble first path (fp_offset)
   * - fpd_sts_result
     - in
     - fpd_result_t
     - Sequence first path (fp_offset, peak_mag, noise)
   * - acq_sts_take, tx_sts_take
     - in
     - logic
     - The consumer loads the presented code in this cycle
   * - sts_acq_code, sts_tx_code
     - out
     - sts_code_t
     - Code of the next block (valid, block, neg)
   * - sts_ctl_result
     - out
     - sts_result_t
     - Consistency result, one-cycle valid

Every output is driven from a flop.

Keystream and chips
-------------------

Block b of an operation (0 ≤ b < K) is the AES-128 encryption, as defined in FIPS-197, of the counter block C0 + b modulo 2^128 under the key. C0 is ctl_sts_key.tx_counter for a transmit and ctl_sts_key.rx_counter for a receive. Every 128-bit value (key, counter, keystream block) is read as a big-endian byte string, so byte i of the value is bits [127 − 8i : 120 − 8i]. Byte 0 of the key is therefore bits [31:24] of the KEY word at 0x050C, and the counter block is the big-endian 128-bit number C0 + b. This is the counter mode of the cryptography package with the initial counter block C0.

Chip k of block b (0 ≤ k < L) is −1 when keystream bit k is 1 and +1 when it is 0. Keystream bit k is bit 7 − (k mod 8) of output byte ⌊k/8⌋, which is bit 127 − k of the output block. Bits from k = L on are not used. On the port, neg[k] holds keystream bit k for k from 0 to 126, and bit 127 of the keystream (the least significant bit of byte 15) is never used.

With the key and input of FIPS-197 Appendix C.1 (key 000102…0f, C0 = 00112233…ff, output 69c4e0d86a7b0430d8cdb78070b4c55a), block 0 has neg[0] = 0 (byte 0x69 = 0110 1001), neg[1] = 1, neg[2] = 1 and neg[7] = 1.

Channels
--------

The transmit channel starts on ctl_tx_cmd.start and the receive channel on ctl_rx_cmd.start, each when its K (sts.blocks of its own configuration) is not 0. A start loads the channel counter with C0, clears its buffer and its block count, and the channel then prepares K blocks in order. An abort of the same direction (ctl_tx_cmd.abort or ctl_rx_cmd.abort) clears the channel and cancels a job that the core runs for it. Abort wins over a start in the same cycle. Operations never overlap, so a start of one direction also clears the channel of the other direction, which ends a transmit channel left with a prepared code by a late or aborted frame. The key and the counter are read from ctl_sts_key while a channel prepares blocks, so ctl_sts_key must not change from the start until the last block has been taken.

A channel asks the core for block b when it runs, its buffer is empty and b < K. When the job completes, the buffer holds the block and the code port shows valid = 1, block = b and neg as above. The consumer pulses take in the cycle in which it loads the code, valid is low from the next cycle and the channel asks for block b + 1. After block K − 1 has been taken, valid stays low until the next start. The code and its valid flag hold until take, abort or a new start of the channel.

Timing
------

A job that starts in cycle j loads the counter block XOR the key into the state in cycle j and applies rounds 1 to 10 in cycles j + 1 to j + 10. The buffer is loaded at the end of cycle j + 11, and the code is valid from cycle j + 12. The channel counter is incremented during the job, one 32-bit word per cycle from the least significant word, and is settled well before the next job of the channel.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Event
     - Code valid from cycle
   * - Start in cycle c
     - c + 13 (job starts in c + 1)
   * - Take in cycle a
     - a + 13 (job starts in a + 1)

No job starts in a cycle with a start or an abort of either direction. The core serves one channel at a time, and only one channel runs, so a new code is always ready 13 cycles after a take, against a block of N ns, which is 21.3 cycles at L = 8. The receive channel is started at the receive start and its block 0 is ready long before the start-of-frame match, which needs at least 20 received symbols.

Consistency check
-----------------

fpd_unit_result.valid during a receive captures the preamble offset d0 = fpd_unit_result.fp_offset. When fpd_sts_result.valid is high in cycle c of the same receive, with d1 = fpd_sts_result.fp_offset, the check forms

.. code-block:: text

   diff       = d1 − d0                                 12-bit signed, no wrap
   agree      = |diff| ≤ tolerance                      tolerance in taps, unsigned
   clear      = 256 · peak_mag > pn_floor · noise       exact, 41 bits
   consistent = seen0 and agree and clear

where tolerance = ctl_rx_cfg.sts.tolerance, pn_floor = ctl_rx_cfg.sts.pn_floor is an unsigned u8.8 value (256 is 1.0), peak_mag and noise are the fields of fpd_sts_result, and seen0 says that a preamble result has been captured since the receive start. The offsets are not reduced modulo N. Both are formed by the same rule of the first-path specification (Result) and lie between −N and N/2 + 2, so diff fits its 12 bits. Note that tap p − 1 of the sequence CIR holds one block fewer for every block with an early slip, while the preamble CIR holds its full count, so diff can reach ±2 or more on a channel whose first paths agree.

sts_ctl_result is valid for one cycle in cycle c + 3 with consistent, fp_offset = d1, peak_mag and noise of fpd_sts_result. A receive start clears seen0. A receive start or abort in cycles c to c + 2 cancels the result, and a result is never produced outside a receive. An inconsistent result does not end the frame. The control unit commits it as the sequence group and sets STS_FAIL.

Sequence threshold
------------------

The bank-1 passes of itc_fpd take the threshold rule of the preamble passes with the peak fraction b replaced by bs = max(b, f) at every searchback tap more than five taps ahead of the sequence peak, where f is the floor for the number of block chips K·L in the table below (u0.8, 256 is 1.0). The six near taps, from five taps ahead of the peak up to the peak, keep b. The noise part a·NOISE is unchanged.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - K·L
     - f
   * - below 28
     - refused with CFG_ERR
   * - 28 to 37
     - 0xF0
   * - 38 to 45
     - 0xE0
   * - 46 to 52
     - 0xD0
   * - 53 to 65
     - 0xC0
   * - 66 to 81
     - 0xB0
   * - 82 to 101
     - 0xA0
   * - 102 to 129
     - 0x90
   * - 130 to 171
     - 0x80
   * - 172 to 234
     - 0x70
   * - 235 to 338
     - 0x60
   * - 339 to 531
     - 0x50
   * - 532 to 948
     - 0x40
   * - 949 to 2,135
     - 0x30
   * - 2,136 and more
     - 0x20

A floor is needed because the block codes are random. On a noiseless single path the sequence CIR at m chips from the peak holds S(m) times the pulse, where S(m) is the sum of the products of every block chip with the chip m places away in the received stream. These are at most K·L independent terms of ±1 (a term is 0 where that chip is a zero chip of the pattern), while the peak is K·L times the pulse. The searchback takes a sidelobe when \|S(m)\| > bs·K·L, which puts d1 at least one chip (8 taps) ahead of d0, so a consistent frame fails the check. f is the smallest multiple of 1/16 for which the binomial tail P(\|S(m)\| > f·K·L), summed over the 126 nonzero chip lags of a code of at most 127 chips, stays at or below 1e-6 at this K·L and at every larger one. Below 28 block chips no fraction up to 0xF0 meets that bound, so the control unit refuses a receive with 0 < K·L < 28 (interface specification, Configuration checks). A sequence at L = 16 to 27 therefore needs K ≥ 2, and from L = 28 on K = 1 is accepted.

The near taps keep b because a first path up to 4 ns ahead of a stronger later path lies there, and the preamble search takes it with b. Its centre lies up to 4.5 taps ahead of the peak tap, so its oldest tap above b can lie five taps ahead. The sidelobes of the peak path do not need the floor there. The peak tap lies within half a tap of the pulse centre, so the sidelobe at m chips is centred at least 7.5 taps from the peak tap and at least 2 ns from every near tap. With every \|S(m)\| within f·K·L and f up to 0xF0, the pulse ripple and the sidelobes of all lags together hold every near tap that lies 2 ns or more ahead of the pulse centre below 0.152 of the peak tap (raised-cosine pulse of 2 ns period and roll-off 0.5). The taps of a single path are real multiples of one complex value, so the magnitude rule keeps their ratio. For b ≥ 0x30 a near tap is therefore taken only on the rising side of the peak lobe, as in the preamble CIR, and a block sidelobe can be taken only at a tap more than five taps ahead, where bs applies. A noiseless consistent single-path frame therefore loses its flag to a block sidelobe with a probability of at most 1e-6 whenever b ≥ 0x30, whatever the key, the searchback window and the tolerance.

A later path behind the peak has sidelobes of its own. When it lies 8m − 5.5 to 8m + 0.5 ns behind the peak, its sidelobe at m chips falls on the near taps and is taken when a·\|S(m)\| > b·K·L, with a its amplitude relative to the peak, where the floor would have held it. This moves d1 at most six taps ahead of d0. It is most frequent at short sequences and with a later path close to the peak in strength. A floating-point sketch of the rules of itc_fpd on noiseless CIRs with random block codes at K·L = 28 and a later path 3 dB below the peak gives \|diff\| > 3 in 66, 58, 74, 30 and 10 of 1,000 frames with the later path 3, 3.5, 4, 4.5 and 5 ns behind it, against none with the floor on every tap. At K·L = 127 it gives at most 2 of 1,000. These rates were not measured on the model.

With b = 0x40 the floor raises the threshold for K·L below 532 only, so the results below at K = 64 are those of the preamble fraction. A first path weaker than bs times the sequence peak and more than five taps ahead of it is found in the preamble CIR only, so on a two-path channel with such a first path diff reaches the spacing of the two paths in taps. An early ghost in the sequence is seen by the check when it reaches the threshold of its tap, which a noiseless ghost as strong as the genuine signal does at every K·L that the check accepts.

Setting the tolerance
---------------------

Firmware sets sts.tolerance to the largest \|diff\| that a frame without a ghost shows at the SNR of the application. A ghost that lies no further ahead of the preamble first path than the tolerance then passes the check, so the tolerance also bounds the advance that a ghost gains unflagged. On a consistent frame diff moves away from 0 for three reasons. Noise moves either first path, most of all in a sequence CIR of few blocks. The block codes are random, so their sidelobes add to the taps around a weak first path, which the periodic preamble code does not do. A block with an early slip leaves tap p − 1 of the sequence CIR one block short.

The table gives the 99.9 % point of \|diff\| on the model over two-path channels (make sts-tolerance). Every frame has a unit first path and a later path 0 to 4 ns behind it with 0 to 10 dB more power, and the delay and phase of the later path, the channel delay and the carrier phase are drawn at random. The receive runs with L = 127, a 64-symbol preamble, 32 accumulated symbols, p = 40, noise_mult 0x30, peak_frac 0x40, a noise block of 64 taps and a searchback window of 32 taps. The noisy frames have the SNR at which the preamble CIR reaches an accumulated peak-to-noise of 30 dB (the ranging target of the requirements). The sequence CIR is then 15 dB below the preamble CIR at K = 1 and 3 dB above it at K = 64.

.. list-table::
   :header-rows: 1
   :widths: 16 24 30 30

   * - K
     - Clock offset
     - Noiseless
     - 30 dB accumulated peak-to-noise
   * - 64
     - +40 ppm
     - 3
     - 4
   * - 64
     - −40 ppm
     - 2
     - 3
   * - 64
     - 0
     - 2
     - 3
   * - 1
     - +40 ppm
     - 3
     - 21
   * - 1
     - −40 ppm
     - 3
     - 24
   * - 1
     - 0
     - 3
     - 21

Each entry comes from 1,000 frames. Up to 4 of them end without a timestamp or a sequence result at the lower SNR, and those frames are not counted. At 0 ppm no slip occurs, yet \|diff\| reaches 3, so noise and the code sidelobes set the tolerance more than the early slip does. The first-path threshold lies at a quarter of the peak, and a first path 10 dB below the later path is only about 2 dB above it, so a small change in either CIR can move the searchback tap onto the later path.

At K = 64 the tolerance must be 4. The table below gives the frames that are still flagged at that tolerance when a ghost as strong as the genuine signal and ahead of it by the advance shown is added to the sequence alone, at +40 ppm and 30 dB, 100 frames each. A ghost up to 3 ns (0.9 m) ahead of the first path therefore passes the check in every frame, and one 4 ns ahead in most frames.

.. list-table::
   :header-rows: 1
   :widths: 28 36 36

   * - Ghost advance
     - K = 64, tolerance 4
     - K = 1, tolerance 32
   * - 2 ns
     - 0
     - 0
   * - 3 ns
     - 0
     - 0
   * - 4 ns
     - 15
     - 0
   * - 6 ns
     - 100
     - 0
   * - 8 ns
     - 100
     - 0
   * - 12 ns
     - 100
     - 0

At K = 1 and the SNR of the ranging target no tolerance that passes 99.9 % of the consistent frames separates them from ghost frames. The sequence CIR of one block lies 15 dB below the preamble CIR, so the noise crosses the threshold inside the searchback window and d1 falls up to 24 taps ahead of d0. A tolerance of 4 fails 4 to 9 of 1,000 consistent frames, and a tolerance of 32, which passes them, flags none of the ghost frames at any advance. Without noise a tolerance of 3 is enough at K = 1 and L = 127 on the two-path channels of the table. At fewer block chips a later path can move d1 further (Sequence threshold). The SNR at which one block separates the two has not been measured, so no tolerance is given for K = 1 with noise.

Reset
-----

rst_n clears both channels, the core, the code valid flags, seen0 and the result valid flag. The data registers (state, round key, buffers, counters) are not reset.

State across operations
-----------------------

The table lists every register that could carry a valid flag, a count or a result from one operation into the next, and what keeps it out. A stop of a channel is an abort of its own direction or a start of the other one.

.. list-table::
   :header-rows: 1
   :widths: 24 26 50

   * - Register
     - Carries
     - Start, abort, or why no clear is needed
   * - active, in_flight, issued (itc_sts_chan)
     - Channel run flag, job in flight, blocks asked for
     - A start loads active, clears in_flight and issued. A stop clears active and in_flight
   * - carry (itc_sts_chan)
     - Counter increment in progress
     - Cleared by start and stop
   * - counter (itc_sts_chan)
     - Counter block of the next job
     - Loaded with C0 by start
   * - code_valid (itc_sts_chan)
     - Prepared code
     - Cleared by start and stop
   * - busy, done (itc_sts_aes)
     - Core job
     - A job ends with its channel, and done is suppressed in the cycle of a start or abort. No job starts in a cycle with a start or abort of either direction
   * - state, round_key, rcon, round (itc_sts_aes), core_owner_tx
     - Job data and owner
     - Loaded when a job starts
   * - rx_running, preamble_seen
     - Receive flag, seen0
     - Receive start sets rx_running and clears seen0, receive abort clears both
   * - check_valid_s1, check_valid_s2, result_valid
     - Consistency check
     - Cancelled by a receive start or abort
   * - preamble_offset, code_block, code_neg, the check data stages and the result fields
     - Data under a valid flag
     - Read only with seen0, the code valid flag or the result valid flag

Checker
-------

rtl/chk/itc_sts_chk.sv is bound to itc_sts. It checks that each take comes with a valid code, that a valid code belongs to a running operation, carries the number of blocks taken so far and a block below K, and holds until take, abort or a start, that valid falls after a take, that block 0 is ready at the start-of-frame match, that the receive key and counter are stable while blocks remain, and that a result is a one-cycle pulse three cycles after fpd_sts_result.valid and only within a receive. It also tags every operation: a counter of each direction advances at its own start and abort and at a start of the other direction, and a third one at every receive start and abort. It checks that every core job completes in the operation that asked for it, that a valid code of each channel was prepared in the current operation of its direction, and that the preamble offset and the check of every result belong to the current receive.

rtl/chk/itc_sts_chan_chk.sv is bound to the code channel itc_sts_chan. It checks that the block codes are offered for the counters C0 + b in order and that each is taken exactly once, which make formal also proves with the AES core replaced by the identity.

Unit testbench
--------------

dv/unit/sts/ drives the core and the whole unit (test_sts.py) from flat ports. The expected values come from the cryptography package and from the rules above.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Stimulus and check
   * - aes_fips_vectors
     - FIPS-197 Appendix B and Appendix C.1, output and the 11 cycles from start to done
   * - aes_random_blocks
     - 64 random keys and blocks back to back against AES-128 of the cryptography package
   * - aes_abort_and_restart
     - Abort in mid-job (no done), restart in mid-job
   * - channel_transmit_blocks, channel_receive_blocks
     - K = 8 with a counter that carries across a 32-bit word, K = 64 with the counter wrapping modulo 2^128, random take delays. Every code, block number and the 13-cycle ready time are checked against the counter mode of the cryptography package
   * - channel_fips_key
     - The example above
   * - channel_restart_and_abort
     - Abort in mid-job, a receive start that clears a transmit code, K = 0
   * - channel_handover_in_job
     - A transmit stopped 1 to 10 cycles into its job and a receive started after it, in the same cycle or alone, and the mirror case. The new direction's block 0 must come exactly 13 cycles after its start with the model's code, and the stopped direction shows no code for 26 cycles
   * - check_boundaries, check_random, check_abort_cancels
     - Tolerance and peak-to-noise boundaries, a missing preamble result, offsets at ±N/2, 200 random cases, and an abort in each cycle of the check
   * - check_start_cancels
     - A receive start without an abort in each cycle of the check, which must cancel the result

Constants
---------

.. list-table::
   :header-rows: 1
   :widths: 30 14 56

   * - Name
     - Value
     - Meaning
   * - Job length
     - 12 cycles
     - Job start to code valid
   * - Check latency
     - 3 cycles
     - fpd_sts_result.valid to sts_ctl_result.valid
   * - pn_floor format
     - u8.8
     - 0x0100 asks for a peak above the noise floor
