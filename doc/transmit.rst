Transmitter (itc_tx)
====================

The transmitter turns the active transmit configuration into ternary pulse slots at the pulse-generator port. It has three parts. An arming pipeline computes the chip-0 time of the frame from the command. A comparator then checks the remaining time against the pipeline lead in every cycle and either fires the frame or flags it late. Finally a chip sequencer walks the frame one chip every 8 ns and places each chip in its 1 ns slot. The sequencer never stalls, and no part of the unit waits on another unit once the frame has fired.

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

Bits at k ≥ L are ignored. The start-of-frame pattern has M symbols (M = ctl_tx_cfg.sfd.len), and pattern symbol m is +1, −1 or 0 from sfd.pos[m] and sfd.neg[m] by the same rule. The frame contains npre = ctl_tx_cfg.npre preamble symbols followed by the M pattern symbols, so it holds F = L·(npre + M) chips. Chip n of the frame (0 ≤ n < F) belongs to symbol s = ⌊n/L⌋ and code chip k = n mod L. Its value is c(k) for s < npre and p(s − npre)·c(k) otherwise, where the product of two ternary values is the usual one.

Chip n is sent at time S + 512·n, where S is the chip-0 time of the frame. A chip of value 0 sends no pulse but keeps its time. The ranging marker is the start of the first symbol after the pattern, at time S + 512·F. In the present frame format the marker is also the end of the frame.

k0 is the index of the first nonzero chip of the code (the smallest k < L with c(k) ≠ 0). For a code without a nonzero chip k0 is 0. The control unit refuses such a code, so the transmitter never starts with one.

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

Once fired, chip n is placed at slot position q_n = ⌊R/64⌋ + 8·n counted from slot 0 of cycle o, so it appears in cycle o + ⌊q_n/3⌋ on lane q_n mod 3. Because 8 ns is longer than one cycle, a cycle holds at most one chip. A chip of value +1 sets tx_pulse_pos on its lane and a chip of value −1 sets tx_pulse_neg. Every other bit is 0, so both bits of one slot are never set.

tx_fine_delay takes the value R mod 64 in cycle d + 1 and keeps it until the next frame fires. It is 0 after reset and 0 for an immediate start.

Front-end enable and end of frame
---------------------------------

Let o_m be the cycle that holds the marker position (slot position ⌊R/64⌋ + 8·F). rf_tx_on is high from cycle d + 1 (13 cycles before o) through o_m and low from o_m + 1. done and ts_valid pulse together in cycle o_m + 1, with

   marker_time = S + 512·F

   timestamp = S + 512·F + ant_delay

where ant_delay is ctl_tx_cfg.ant_delay (16 bits, unsigned). Both values include the fine delay through S. They stay on tx_ctl_status until the next frame reports. At the done cycle the marker has already left, and marker_time lies in [tb(o_m + 1) − 192, tb(o_m + 1)).

busy is high from c_s + 1 until the unit is idle again. It falls in the cycle in which done or late is seen, or in the cycle after an abort.

Abort and reset
---------------

ctl_tx_cmd.abort in cycle a returns the unit to idle in cycle a + 1, whatever its state. The slots of cycle a can still carry a pulse. From cycle a + 1 every slot is 0, rf_tx_on is low, and done, late and ts_valid are not pulsed for that frame. An abort while the unit waits for its target sends nothing and does not flag late.

rst_n clears the state, the slots, rf_tx_on, tx_fine_delay and every status field at once, and no start is taken while it is low. A start in the first cycle after the release is accepted. The design has a single clock domain, so a reset of the transmitter is a reset of the whole block.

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
   * - done and ts_valid
     - o_m + 1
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
     - Chip period in ns (512 units)
   * - Fire to chip 0
     - 14 cycles
     - TX_LEAD_CYCLES − 2, the decision sees tb(d − 2)
   * - rf_tx_on ahead of chip 0
     - 13 cycles
     - TX_LEAD_CYCLES − 3
