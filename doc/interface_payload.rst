Payload
-------

A frame can carry a payload of 0 to 127 bytes after the ranging marker. The transmitter appends a CRC-32 to the bytes of TX_BUF, encodes data, CRC and six zero tail bits with the rate-1/2 convolutional code of constraint length 7 (generators 133 and 171 octal) and sends one payload symbol per coded bit pair. The receiver decodes the symbols with a soft-decision Viterbi decoder, writes the bytes to RX_BUF and commits the payload group with the CRC outcome.

Layout
~~~~~~

Payload symbol n starts G_ns + n·T_sym ns after the ranging marker in the transmitter's time. Its first half lasts floor(T_sym/2) ns and its second half the rest. The first code bit of the pair (generator 133) selects the half that carries the burst, 0 for the first half, and the second (generator 171) its polarity, 0 for the burst code as programmed. The burst is B pulses 8 ns apart that start with the half, pulse b multiplied by −1 where bit b of the burst code is set. Bytes go on air least significant bit first, the CRC-32 least significant byte first.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Meaning
   * - PAY_CFG0[11:0]
     - T_sym, the payload symbol length in ns, 0 for a frame without payload
   * - PAY_CFG0[16:12]
     - B, the burst length in pulses (1 to 16)
   * - PAY_CFG0[23:17]
     - Payload bytes (0 to 127)
   * - PAY_CFG0[27:24]
     - Bits 19:16 of G_ns
   * - PAY_CFG1[15:0]
     - Burst code, bit b set for a −1 pulse
   * - PAY_CFG1[31:16]
     - Bits 15:0 of G_ns

G_ns = PAY_CFG0[27:24]·65,536 + PAY_CFG1[31:16] is the gap from the ranging marker to the first payload symbol in ns, 0 to 1,048,575. A receive after a long sequence needs the high bits, for example a gap of at least 66,224 ns at L = 127 and K = 64.

A receive combines each half over the W taps of the channel window (FPD_CFG0[29:24], 1 to 63). The layout rules of the control interface (Configuration checks) keep T_sym at least 3·N + 32·(B + 1) ns and the gap at least two code symbols longer than the sequence, so that no payload can pass for a preamble, and they keep floor(T_sym/2) above 8·(B − 1) + W + 24 ns, the span of a despread burst plus the pipeline of the payload receiver. The gap must also cover the time from the ranging marker to the end of the timestamp and first-path group, which the control unit checks at start.

Results
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Register
     - Meaning
   * - RX_BUF
     - Decoded payload, byte n in word n/4, lane n mod 4. Bytes beyond the payload read as zero
   * - PAY_INFO
     - Frame number, group valid, CRC good and the number of payload bytes
   * - STATUS[2] RX_PAYLOAD
     - The payload group is committed
   * - STATUS[10] CRC_FAIL
     - The CRC-32 of the decoded bytes did not match the received one

The payload group commits when the last CRC byte has been decoded, after the timestamp group and, where the frame has one, the sequence group. A CRC failure sets CRC_FAIL together with RX_PAYLOAD and does not end the frame early, and the earlier groups of the frame stay as committed.

A receive with a payload that ends before its payload group commits leaves RX_BUF all zero, as it was when that receive started. This holds for every end, whether an abort, an error, a timeout or a timebase jump. Let e be the cycle in which the receive ends, which is the last cycle with rf_rx_on high and, for an abort command, the cycle after its CMD access. Every byte of RX_BUF is cleared at the end of cycle e + 1. A read of RX_BUF with PREADY high in cycle e or e + 1 returns the bytes written before that cycle, and a read from cycle e + 2 on returns zero. The decoder writes no byte after cycle e, so no byte write meets the clear. STATUS shows the end from cycle e + 1. Because a transfer takes at least two cycles, a read of RX_BUF that follows a read of STATUS showing OP_END returns zero.

A payload group that commits in cycle e, together with the abort or error, counts as committed, and RX_BUF keeps its bytes. PAY_INFO is not changed by a receive that ends without its payload group, so it still holds the group of the last receive whose payload committed. A receive that ends before it runs, for example one aborted while it waits for its start time, leaves RX_BUF unchanged.
