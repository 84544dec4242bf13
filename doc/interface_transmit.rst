Transmit ports
--------------

A transmit sends one frame of ternary pulses on tx_pulse_pos and tx_pulse_neg. The frame is npre preamble symbols (CODE_CFG[19:8]) of the code in the CODE window, followed by the M start-of-frame symbols of SFD_PATTERN, each of which is the code multiplied by its pattern value. Chips are 8 ns apart, so a symbol of L chips lasts 8·L ns. A chip of value 0 sends no pulse. The ranging marker is the start of the first symbol after the pattern.

From the marker on, the frame carries K sequence blocks (STS_CFG[6:0]) of L chips of ±1 each with the same chip timing, drawn from AES-128 in counter mode under the key of the KEY window from the transmit starting counter (the sequence section gives the chips). When PAY_CFG0 gives a symbol length T ≠ 0, the payload follows at G = PAY_CFG0[27:24]·65,536 + PAY_CFG1[31:16] ns after the marker: the PAY_CFG0 byte count n of TX_BUF, their CRC-32 and six tail bits, convolutionally encoded, one burst-position BPSK symbol of T ns per input bit. The burst of B pulses (PAY_CFG0[16:12]) 8 ns apart starts at the beginning of the half that the first coded bit selects, and PAY_CFG1[15:0] gives its polarities, inverted when the second coded bit is 1. The transmitter section gives the exact times, bit order and CRC. A layout must satisfy B ≥ 1, ⌊T/2⌋ ≥ 8·B and G ≥ 8·K·L. TX_BUF is read during the transmit and must not be written from the start until TX_DONE.

.. list-table::
   :header-rows: 1
   :widths: 22 8 70

   * - Port
     - Dir
     - Behaviour
   * - tx_pulse_pos, tx_pulse_neg
     - out
     - Bit k asks for a positive or negative pulse at tb_time + 64·k + tx_fine_delay of the same cycle. A cycle carries at most one pulse, and both bits of a slot are never high together.
   * - tx_fine_delay
     - out
     - Takes its value 13 cycles before the first slot of a frame and keeps it until the next frame. 0 after reset.
   * - rf_tx_on
     - out
     - High from 13 cycles before the cycle of chip 0 through the cycle that holds the end of the frame. Low otherwise.

Start time
~~~~~~~~~~

Cycle c_s below is the cycle in which the control unit issues the transmit start, and its relation to the CMD write is given in the control section. now is tb_time of cycle c_s + 1, and the lead is 3,072 units (16 cycles).

With CMD.WHEN = 1 the programmed time T = START_TIME is the time of the first pulse of the frame, which is chip k0 of the first preamble symbol, where k0 is the index of the first nonzero chip of the code. Chip 0 is placed at S = T − 512·k0, and chip n at S + 512·n. The transmit is late when S − now, taken modulo 2^40 as a signed 40-bit value, is below 3,072. Then nothing is sent, rf_tx_on stays low and STATUS.TX_LATE is set. This covers a target inside the lead, a target in the past and a target more than 2^39 − 1 units ahead. S − now = 3,072 is the earliest target that is sent.

An accepted target is sent in the cycle whose tb_time lies in (S − 192, S], on lane ⌊(S − tb_time)/64⌋ with tx_fine_delay = (S − tb_time) mod 64 of that cycle, so every pulse lands on its time to the unit. While waiting, the transmitter compares its target with the timebase in every cycle. A tb_time step (a reload with tb_sync) that jumps past the target before the frame has started makes the transmit late. A step backward delays it to the same target. A step that lands in the last 16 cycles up to chip 0, or during the frame, moves the pulses with it, and the operation is marked TS_INVALID by its tb_sync.

With CMD.WHEN = 0 chip 0 is sent in cycle c_s + 17 on lane 0 with tx_fine_delay 0, at now + 3,072. With CMD.WHEN = 2 the control unit turns the start into an immediate one in the cycle after tb_sync.

End of frame and timestamp
~~~~~~~~~~~~~~~~~~~~~~~~~~

The marker lies at S + 512·F with F = L·(npre + M). The frame ends E ns after the marker, where E = 8·K·L without payload and E = G + (8·(n + 4) + 6)·T with payload, so a frame without sequence and payload ends at the marker. In the cycle after the one whose slots hold the end of the frame, the transmitter reports the frame as sent, and the control unit sets STATUS.TX_DONE and commits the TX group. TX_TS holds

   TX timestamp = S + 512·F + TX_ANT_DELAY (modulo 2^40),

where TX_ANT_DELAY is unsigned. For a turnaround receive (CMD.TURN) the marker time S + 512·F without the antenna delay is passed to the control unit at the same time. When the frame ends at the marker it lies within the 192 units before tb_time of that cycle, and otherwise 64·E units earlier.

Abort and reset
~~~~~~~~~~~~~~~

An abort ends the transmit at once. Slots can still carry a pulse in the cycle in which the transmitter sees the abort but are all 0 from the next cycle on, rf_tx_on falls in that next cycle, and neither TX_DONE nor TX_LATE is set for the frame. An abort while the transmitter waits for its target sends nothing. An abort in the fire cycle d sends nothing and leaves tx_fine_delay unchanged. Reset clears the slots, rf_tx_on and tx_fine_delay at once.
