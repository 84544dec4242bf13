Transmitter (itc_tx)
====================

The transmitter turns the active transmit configuration into ternary pulse slots at the pulse-generator port. An arming pipeline computes the chip-0 time of the frame from the command. A comparator then checks the remaining time against the pipeline lead in every cycle and either fires the frame or flags it late. A pulse sequencer walks the frame event by event and places each pulse in its 1 ns slot: the chips of the preamble, the start-of-frame pattern and the sequence blocks every 8 ns, then the payload bursts. The sequence codes come from itc_sts, and the payload encoder reads TX_BUF, appends the CRC-32 and runs the convolutional code ahead of the sequencer. The sequencer never stalls, and nothing it needs from another unit is requested later than a block or a payload symbol ahead.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Contents
   * - itc_tx
     - Arming, comparator, pulse sequencer, sequence code register, status
   * - itc_tx_enc
     - TX_BUF reads, CRC-32, convolutional encoder, symbol queue

Every time in this section is a 40-bit value in 1/64 ns, and every sum and difference of times is taken modulo 2^40.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 18 6 18 58

   * - Port
     - Dir
     - Type
     - Function
   * - clk, rst_n
     - in
     - 1 each
     - Clock and asynchronous active-low reset
   * - ctl_unit_tb
     - in
     - tb_t
     - Registered timebase, tb_time of the previous cycle
   * - ctl_tx_cfg
     - in
     - tx_cfg_t
     - Active configuration, stable from one cycle before start until the operation ends
   * - ctl_tx_cmd
     - in
     - cmd_t
     - start, abort, when and time_at
   * - sts_tx_code
     - in
     - sts_code_t
     - Code of the next sequence block from itc_sts
   * - tx_sts_take
     - out
     - 1
     - The code on sts_tx_code is loaded in this cycle
   * - tx_ctl_buf
     - out
     - tx_buf_req_t
     - TX_BUF byte read (req, index)
   * - ctl_tx_buf
     - in
     - tx_buf_rsp_t
     - Answer of the control unit, valid one cycle after req
   * - tx_pulse_pos, tx_pulse_neg
     - out
     - 3 each
     - Pulse slots, bit k is slot k of the cycle
   * - tx_fine_delay
     - out
     - 6
     - Fine delay of every slot, in 1/64 ns
   * - rf_tx_on
     - out
     - 1
     - Transmit front-end enable
   * - tx_ctl_status
     - out
     - tx_status_t
     - busy, done, late, ts_valid, timestamp, marker_time

Every output is driven from a flop.

Frame format
------------

The code has L chips (L = ctl_tx_cfg.code.len). Chip k of the code is

- +1 when code.pos[k] is set and code.neg[k] is clear,
- −1 when code.neg[k] is set and code.pos[k] is clear,
- 0 otherwise.

Bits at k ≥ L are ignored. The start-of-frame pattern has M symbols (M = ctl_tx_cfg.sfd.len), and pattern symbol m is +1, −1 or 0 from sfd.pos[m] and sfd.neg[m] by the same rule. The frame begins with npre = ctl_tx_cfg.npre preamble symbols followed by the M pattern symbols, which hold F = L·(npre + M) chips. Chip n of the frame (0 ≤ n < F) belongs to symbol s = ⌊n/L⌋ and code chip k = n mod L. Its value is c(k) for s < npre and p(s − npre)·c(k) otherwise, where the product of two ternary values is the usual one.

Chip n is sent at time S + 512·n, where S is the chip-0 time of the frame. A chip of value 0 sends no pulse but keeps its time. The ranging marker is the start of the first symbol after the pattern, at time S + 512·F.

k0 is the index of the first nonzero chip of the code (the smallest k < L with c(k) ≠ 0). For a code without a nonzero chip k0 is 0. The control unit refuses such a code, so the transmitter never starts with one.

Sequence blocks
---------------

K = ctl_tx_cfg.sts.blocks sequence blocks follow the pattern, starting at the marker with the same chip timing. Block b (0 ≤ b < K) has L chips, and chip k of it is −1 when neg[k] of the code of block b is set and +1 otherwise, so a sequence chip is never 0. Chip k of block b is chip F + b·L + k of the frame and is sent at S + 512·(F + b·L + k). With K = 0 no block is sent.

tx_sts_take is high in the cycle whose slots hold the last chip before block b (the last pattern chip for block 0, the last chip of block b − 1 otherwise), and the code of block b is loaded into the active code register at the end of that cycle. The next chip is at least two cycles later. itc_sts guarantees a valid code at every take (its code is ready 13 cycles after the previous take, and a block lasts at least 21 cycles), and the bound checker asserts it.

Payload
-------

A frame carries a payload when ctl_tx_cfg.pay.sym_ns is not 0. With n = pay.bytes (0 to 127), the encoder input is n data bytes from TX_BUF, the four bytes of their CRC-32 and six zero tail bits, which makes

   Nsym = 8·(n + 4) + 6

input bits and as many payload symbols.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Step
     - Rule
   * - Bytes
     - Data byte m is TX_BUF byte m. Every byte, data or CRC, is sent least significant bit first.
   * - CRC-32
     - IEEE 802.3 CRC over the n data bytes: reflected polynomial 0xEDB88320, initial value 0xFFFFFFFF, final XOR 0xFFFFFFFF. The result c is sent as the bytes c[7:0], c[15:8], c[23:16], c[31:24] in that order, so the input bits after the data are c[0], c[1], …, c[31]. For n = 0, c is 0.
   * - Tail
     - Six zero bits after the CRC, which return the encoder to state 0
   * - Encoder
     - Rate 1/2, constraint length 7, start state 0. For input bit u(j), a(j) = u(j) ⊕ u(j−2) ⊕ u(j−3) ⊕ u(j−5) ⊕ u(j−6) (generator 133 octal) and b(j) = u(j) ⊕ u(j−1) ⊕ u(j−2) ⊕ u(j−3) ⊕ u(j−6) (generator 171 octal), with u(j) = 0 for j < 0
   * - Symbol
     - Payload symbol j carries a(j) and b(j). a(j) selects the half (0 the first, 1 the second) and b(j) the polarity (1 inverts the burst).

The bytes and the CRC are those of zlib.crc32: the input bits are the bits of the byte string data + crc32(data).to_bytes(4, "little"), each byte least significant bit first.

Payload times are whole nanoseconds from the marker. With G = pay.gap_ns, T = pay.sym_ns, H = ⌊T/2⌋, B = pay.burst and burst code w = pay.burst_code, pulse i of the burst of symbol j (0 ≤ i < B) is sent at

   S + 512·F + 64·(G + j·T + a(j)·H + 8·i)

with value (−1)^(w[i] ⊕ b(j)). The burst therefore starts at the beginning of its half, and H − 8·(B − 1) ns of the half follow its last pulse. The payload symbols run back to back without a gap.

The layout must satisfy B ≥ 1, H ≥ 8·B and G ≥ 8·K·L at start, so that every burst ends at least 8 ns before the next half and the payload starts after the last sequence chip. The bound checker asserts these rules, and a start that breaks them sends pulses at unspecified times.

TX_BUF reads
~~~~~~~~~~~~

The encoder reads byte 0 with tx_ctl_buf (req = 1, index = 0) in cycle c_s + 1 when n > 0, and the control unit answers on ctl_tx_buf in the next cycle. The encoder holds one byte ahead. It reads byte m + 1 in the cycle after it encodes the first bit of byte m, about eight payload symbols before byte m + 1 is needed. The encoder runs at most two payload symbols ahead of the air, and its first symbol is ready in cycle c_s + 4 when n > 0. TX_BUF must therefore not change from the start of a transmit with payload until TX_DONE. The encoder issues at most one read per cycle, never reads an index at or above n, and ignores ctl_tx_buf while it has no read outstanding.

Timing references
-----------------

Cycles are counted from c_s, the cycle in which ctl_tx_cmd.start is high. The unit accepts a start only while it is idle and ignores one while busy, and abort wins over a start in the same cycle. tb(c) denotes tb_time at the top-level port in cycle c, which is ctl_unit_tb in cycle c + 1. A slot output in cycle c is sent at tb(c) + 64·k + tx_fine_delay for lane k.

The reference time of the command is

   now = tb(c_s + 1)

and the lead in time units is

   LEAD = 192 · TX_LEAD_CYCLES = 3,072 (16 cycles).

Delayed start
-------------

With when = WHEN_TIME and time_at = T, the chip-0 time is

   S = T − 512·k0,

so the first pulse (chip k0) is sent at T. k0 and S are computed from the configuration and time_at captured in cycle c_s.

From cycle c_s + 3 on, in every cycle d the unit looks at

   R(d) = S − LEAD − tb(d − 2) and B(d) = S − tb(d − 2),

each read as a 40-bit two's complement value (−2^39 ≤ R, B < 2^39). In the first such cycle R equals S − now − LEAD and B equals S − now. B matters only within 3,072 units of half a wrap, where subtracting the lead would flip the sign of R. The cycle's outcome is:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - R(d)
     - Outcome
   * - R < 0 or B < 0
     - Late. Nothing is sent and tx_ctl_status.late pulses in cycle d + 1. The unit is idle from d + 1.
   * - 0 ≤ R < 192 and B ≥ 0
     - Fire. The frame is sent with chip 0 in cycle o = d + 14, slot ⌊R/64⌋ and fine delay R mod 64.
   * - R ≥ 192 and B ≥ 0
     - Wait for the next cycle.

While the timebase advances by 192 every cycle, R falls by 192 per cycle, so a target that was not late at the first look fires in exactly one cycle. The output cycle o is then the cycle with tb(o) ≤ S < tb(o) + 192, and S = tb(o) + 64·⌊R/64⌋ + (R mod 64).

A target is therefore inside the lead, and late, exactly when S − now < 3,072 as a signed value. S − now = 3,072 is the earliest accepted target, and it fires at once with slot 0 and fine delay 0. A target in the past, or one more than 2^39 − 1 units ahead, reads as negative and is late. A timebase step while the unit waits changes R by the size of the step. A step forward past the target makes R negative and the frame is late, and a step backward only makes the unit wait longer.

The decision in cycle d is final, so a step of tb_time in cycle d − 1 or later (the last 16 cycles up to chip 0, or during the frame) is not seen. The frame then keeps its place on the old timebase, and the control unit marks the timestamps of the operation invalid on the tb_sync that caused the step.

Immediate start
---------------

With when = WHEN_NOW the unit sets S = tb(c_s) + 192 + LEAD, which equals now + LEAD when the timebase advances normally. The frame then fires in cycle c_s + 3 with slot 0 and fine delay 0, and chip 0 is sent in cycle c_s + 17 at tb(c_s + 17). Any value of when other than WHEN_TIME is an immediate start.

Pulse slots
-----------

Once fired, a pulse at time S + 64·q is placed at slot position ⌊R/64⌋ + q counted from slot 0 of cycle o, so it appears in cycle o + ⌊(⌊R/64⌋ + q)/3⌋ on lane (⌊R/64⌋ + q) mod 3. Chip n has q = 8·n. Because pulses are at least 8 ns apart, a cycle holds at most one pulse. A pulse of value +1 sets tx_pulse_pos on its lane and a pulse of value −1 sets tx_pulse_neg. Every other bit is 0, so both bits of one slot are never set.

tx_fine_delay takes the value R mod 64 in cycle d + 1 and keeps it until the next frame fires. It is 0 after reset and 0 for an immediate start.

Front-end enable and end of frame
---------------------------------

The frame ends at position E, counted in nanoseconds from the marker:

   E = 8·K·L                 without payload

   E = G + Nsym·T            with payload

so E is the end of the last sequence block, or the end of the last payload symbol, and E = 0 for K = 0 without payload. Let o_e be the cycle that holds slot position ⌊R/64⌋ + 8·F + E. rf_tx_on is high from cycle d + 1 (13 cycles before o) through o_e and low from o_e + 1. done and ts_valid pulse together in cycle o_e + 1, with

   marker_time = S + 512·F

   timestamp = S + 512·F + ant_delay

where ant_delay is ctl_tx_cfg.ant_delay (16 bits, unsigned). Both values include the fine delay through S. They stay on tx_ctl_status until the next frame reports. For E = 0, marker_time lies in [tb(o_e + 1) − 192, tb(o_e + 1)) at the done cycle, and otherwise E·64 units earlier.

busy is high from c_s + 1 until the unit is idle again. It falls in the cycle in which done or late is seen, or in the cycle after an abort.

Abort and reset
---------------

ctl_tx_cmd.abort in cycle a returns the unit to idle in cycle a + 1, whatever its state. The slots of cycle a can still carry a pulse. From cycle a + 1 every slot is 0, rf_tx_on is low, and done, late and ts_valid are not pulsed for that frame. An abort while the unit waits for its target sends nothing and does not flag late. An abort in the fire cycle d sends nothing and leaves tx_fine_delay unchanged.

An abort also clears the encoder and drops a TX_BUF answer still on its way, and so does the late decision. rst_n clears the state, the slots, rf_tx_on, tx_fine_delay, tx_sts_take, tx_ctl_buf.req and every status field at once, and no start is taken while it is low. A start in the first cycle after the release is accepted. The design has a single clock domain, so a reset of the transmitter is a reset of the whole block.

State across operations
-----------------------

Every register that carries a valid flag, a count, a loop state or a result from one frame into the next is listed below with what clears it. The bound checker counts accepted starts and aborts and asserts that no pulse, take, done or TX_BUF read leaves the unit with the count of an earlier frame (a_pulses_current, a_status_current, a_encoder_current).

.. list-table::
   :header-rows: 1
   :widths: 26 26 48

   * - Register or group
     - Carries
     - Start, abort, or why no clear is needed
   * - state
     - Operation state
     - Idle after an abort, a late decision or the end of the frame
   * - immediate_s1, time_at_s1, first_chip_s1, symbols_s1, the s2 and s3 arming registers
     - Chip-0 time, target, marker, frame length and gap
     - No clear. They are loaded at the start and in the load, prep and wait states of each frame before the wait state reads them
   * - phase, chip_index, symbol, pulse_index, section
     - Position in the frame
     - Reloaded when the frame fires
   * - take, sequence_neg
     - Take pulse and the code of the current block
     - take is cleared by an abort. sequence_neg needs no clear, because a take loads it before the first chip of each block
   * - current_half, current_negate, current_last
     - The payload symbol being sent
     - No clear. The first symbol shift of the payload loads them, and they are read only in the payload section
   * - Encoder running, bit_index, read_req, read_due, next_valid, symbol_valid
     - Encoder progress, TX_BUF read in flight, the symbol ready
     - Cleared or reloaded by a start with a payload, by an abort and by a late decision. running also falls after the last tail bit, so the encoder is idle when a frame without payload starts
   * - Encoder crc, history, read_index, data_byte, next_byte
     - CRC, code state and byte position
     - Reloaded by a start with a payload, or loaded by the first byte before use
   * - tx_fine_delay
     - Fine delay of the last frame
     - Loaded when a frame fires. It is held afterwards and has no effect while every slot is 0
   * - status_timestamp, status_marker_time
     - TX timestamp and marker
     - Loaded at the end of each frame and read with ts_valid only

Latency summary
---------------

.. list-table::
   :header-rows: 1
   :widths: 46 54

   * - Event
     - Cycle
   * - busy high
     - c_s + 1
   * - First comparison (delayed start)
     - c_s + 3
   * - Fire of an immediate start
     - c_s + 3
   * - late pulse at the earliest
     - c_s + 4
   * - rf_tx_on and tx_fine_delay
     - d + 1
   * - Chip 0 in the slots
     - o = d + 14
   * - tx_sts_take of block b
     - Cycle of the last chip before block b
   * - First TX_BUF read
     - c_s + 1
   * - done and ts_valid
     - o_e + 1
   * - Slots quiet after abort
     - a + 1

Constants
---------

.. list-table::
   :header-rows: 1
   :widths: 30 14 56

   * - Name
     - Value
     - Meaning
   * - TX_LEAD_CYCLES
     - 16
     - Pipeline lead in cycles
   * - LEAD
     - 3,072
     - Lead in 1/64 ns
   * - CHIP_NS
     - 8
     - Chip period and burst pulse spacing in ns (512 units)
   * - Fire to chip 0
     - 14 cycles
     - TX_LEAD_CYCLES − 2, the decision sees tb(d − 2)
   * - rf_tx_on ahead of chip 0
     - 13 cycles
     - TX_LEAD_CYCLES − 3

Unit testbench
--------------

dv/unit/sts/test_tx_unit.py runs itc_tx with itc_sts and a TX_BUF stand-in that answers one cycle after each read. Every pulse (time and value), the done cycle, the timestamp and marker time, the end of rf_tx_on, the number of takes and the number of TX_BUF reads are compared with the transmit model of the project.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Stimulus
   * - sequence_blocks_only
     - K = 1 at L = 8, K = 5 at L = 31, K = 0, no payload
   * - payload_one_byte
     - Delayed start with a fine delay, K = 4, one byte, single-pulse bursts
   * - payload_empty_long_burst
     - No data bytes, 16-pulse bursts, K = 0 and no gap
   * - payload_shortest_symbols
     - T = 16 with B = 1, and T = 33 with B = 2 (odd symbol length)
   * - payload_longest
     - 127 bytes after 64 blocks, two-pulse bursts, across a timebase wrap
   * - abort_in_payload
     - Abort in the payload, then a whole frame
   * - payload_then_plain_frame
     - A payload frame, a frame without payload whose PAY_CFG0 still holds 40 bytes, a late payload frame without an abort after it, the frame without payload again, then another payload frame
