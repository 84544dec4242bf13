Interface
=========

Itchen-UWB has one clock (clk, 333.33 MHz) and one asynchronous active-low reset. Every datapath carries three samples per cycle on a 1 ns grid. The block sees the shared timebase on tb_time, and every time it reports or accepts is a 40-bit value in the units of that timebase (1/64 ns), taken modulo 2^40.

Ports
-----

All ports are synchronous to clk except rst_n, led_de and agc_gain_settled. Vector ports with three bits or lanes carry lane 0 in index 0, and lane k of a cycle sits at time tb_time + 64·k, where tb_time is the value on the port in that cycle.

.. list-table::
   :header-rows: 1
   :widths: 22 6 14 58

   * - Port
     - Dir
     - Width
     - Function
   * - clk
     - in
     - 1
     - Clock, 333.33 MHz
   * - rst_n
     - in
     - 1
     - Asynchronous reset, active low, released synchronously inside the block
   * - adc_valid
     - in
     - 1
     - adc_i and adc_q hold three valid samples
   * - adc_i, adc_q
     - in
     - 3 × 6
     - Samples in two's complement, lane 0 earliest
   * - tb_time
     - in
     - 40
     - Shared timebase in 1/64 ns, advancing by 192 every cycle and wrapping at 2^40
   * - tb_sync
     - in
     - 1
     - Timebase sync pulse; a step other than +192 is legal only in a cycle with tb_sync high
   * - led_de
     - in
     - 1
     - Listen comparator output, asynchronous, synchronized inside the block
   * - led_int_plus, led_int_minus, led_dump, led_reset
     - out
     - 3 each
     - Listen strobe masks; bit k drives nanosecond k of the cycle
   * - agc_gain
     - out
     - 5
     - Receiver gain code
   * - agc_gain_update
     - out
     - 1
     - One-cycle pulse when a new agc_gain is presented
   * - agc_gain_settled
     - in
     - 1
     - Asynchronous level from the front end, low after an update until the new gain has settled
   * - tx_pulse_pos, tx_pulse_neg
     - out
     - 3 each
     - Ternary pulse slots; slot k is sent at tb_time + 64·k + tx_fine_delay of its cycle; both bits of one slot are never high together
   * - tx_fine_delay
     - out
     - 6
     - Fine delay in 1/64 ns, constant for a frame
   * - rf_rx_on, rf_tx_on, rf_listen_on
     - out
     - 1 each
     - Front-end enables for receive, transmit and listen
   * - psel, penable, pwrite, paddr, pwdata, pstrb, pprot
     - in
     - 1, 1, 1, 16, 32, 4, 3
     - APB4 requester signals, byte address, word aligned
   * - prdata, pready, pslverr
     - out
     - 32, 1, 1
     - APB4 completer signals
   * - irq
     - out
     - 1
     - Level interrupt, high while any enabled STATUS bit is set

Port timing
~~~~~~~~~~~

The synchronous ports are timed from the rising edge of clk at the block's clk pin, at the slow and the fast corner. The SoC must meet the input figures, and the block meets the output figures.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Ports
     - Timing
   * - Synchronous inputs (adc_valid, adc_i, adc_q, tb_time, tb_sync and the APB requester signals)
     - Stable from 900 ps after a rising edge until at least 100 ps after the next rising edge
   * - Synchronous outputs
     - Change no earlier than 100 ps after a rising edge and are stable from 2,100 ps after it
   * - rst_n, led_de, agc_gain_settled
     - Asynchronous, no timing against clk

The block is timed with a BUFx2_ASAP7_75t_R driving every input and a load of 4 fF on every output.

Register map
------------

Addresses are byte offsets on the APB port. Every register is 32 bits wide, and reserved bits read as zero and ignore writes. Configuration registers (0x0100 to 0x01FF and the code and key windows) are shadowed: a write lands in the staging copy, which reads back, and the active copy used by the datapath is loaded from it when a start command is accepted. An access to an address that is not in the map completes with PSLVERR and, for a read, zero data, and has no effect. Only the words listed below are in the map between 0x0100 and 0x01FF, so an unlisted word there completes with PSLVERR, zero read data and no effect.

A 40-bit value is read as a low word followed by a high word. A read of the low word captures the high word, so the pair is consistent even if the value changes between the two reads.

Control
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 64

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x0000
     - ID
     - RO
     - 0x49544301
   * - 0x0004
     - CMD
     - WO
     - [2:0] OP: 1 start receive, 2 start transmit, 3 start listen, 4 abort; [5:4] WHEN: 0 immediately, 1 at START_TIME, 2 at the next tb_sync; [8] TURN: with OP 2, start a receive TURN_DELAY after the transmit ranging marker. Reads as zero.
   * - 0x0008
     - STATUS
     - W1C
     - Event bits, see below
   * - 0x000C
     - IRQ_EN
     - RW
     - One enable per STATUS bit, same positions
   * - 0x0010
     - STATE
     - RO
     - [2:0] operation (0 idle, 1 receive, 2 transmit, 3 listen); [3] waiting for its start time or tb_sync; [7:4] receive phase (0 idle, 1 search, 2 seed, 3 accumulate, 4 first path, 5 start of frame, 6 done); [31:16] frame number of the operation running or last run
   * - 0x0014
     - START_TIME_LO
     - RW
     - Start time [31:0] for WHEN 1
   * - 0x0018
     - START_TIME_HI
     - RW
     - [7:0] start time [39:32]
   * - 0x001C
     - TURN_DELAY
     - RW
     - [31:0] delay from the transmit ranging marker to the start of the turnaround receive, in 1/64 ns
   * - 0x0020
     - TB_LO
     - RO
     - Timebase [31:0], tb_time of the cycle before the access cycle; a read captures TB_HI
   * - 0x0024
     - TB_HI
     - RO
     - [7:0] captured timebase [39:32]

STATUS bits. Every bit is set by the hardware, cleared by writing one and raises irq while its IRQ_EN bit is set. Bits 16 and above are errors. Each of them ends the operation that runs or waits, except CFG_ERR, which only refuses a start.

.. list-table::
   :header-rows: 1
   :widths: 8 18 74

   * - Bit
     - Name
     - Set when
   * - 0
     - RX_TS
     - The receive timestamp and first-path group is committed
   * - 1
     - RX_STS
     - The sequence check group is committed
   * - 2
     - RX_PAYLOAD
     - The payload group is committed
   * - 3
     - TX_DONE
     - A transmit frame has been sent
   * - 4
     - LISTEN_DONE
     - The listen result is committed
   * - 5
     - OP_END
     - An operation ended, for any reason
   * - 8
     - BUSY
     - A start command was refused because an operation was running or waiting
   * - 9
     - STS_FAIL
     - The sequence check found the two first paths inconsistent
   * - 10
     - CRC_FAIL
     - The payload CRC-32 did not match
   * - 11
     - TS_INVALID
     - tb_sync was seen during the operation, so its timestamps are not on the timebase
   * - 16
     - ADC_GAP
     - adc_valid was low during an active receive
   * - 17
     - PRE_TIMEOUT
     - No acquisition within RX_PRE_TIMEOUT
   * - 18
     - SFD_TIMEOUT
     - No start-of-frame match within RX_SFD_TIMEOUT
   * - 19
     - FRAME_TIMEOUT
     - The frame did not end within RX_FRAME_TIMEOUT
   * - 20
     - CIR_SHORT
     - The preamble was too short: an accumulated symbol lies at or after the first start-of-frame symbol, or the start-of-frame pattern was found negated
   * - 21
     - TX_LATE
     - A delayed transmit could not start at its time; nothing was sent
   * - 22
     - TB_JUMP
     - tb_time stepped by other than +192 without tb_sync
   * - 23
     - CFG_ERR
     - A start was refused because its staging configuration is invalid or its sequence counters are already used
   * - 24
     - ABORTED
     - An abort command ended an operation
   * - 25
     - LISTEN_LATE
     - A timed listen start could not begin at its time; no sweep was run

Configuration
~~~~~~~~~~~~~

Fixed-point fields are unsigned unless marked signed. The notation u4.4 means four integer and four fraction bits.

.. list-table::
   :header-rows: 1
   :widths: 10 18 72

   * - Offset
     - Name
     - Fields
   * - 0x0100
     - CODE_CFG
     - [6:0] code length L (8 to 127); [19:8] transmit preamble length in symbols (16 to 4,095); [28:24] start-of-frame length M (4 to 16)
   * - 0x0104
     - SFD_PATTERN
     - [15:0] symbols of the pattern that are +1; [31:16] symbols that are −1; bit m is pattern symbol m, sent in order of m; a symbol with neither bit is 0
   * - 0x0108
     - SFD_MATCH
     - [4:0] minimum number of the M decisions that must equal the pattern
   * - 0x010C
     - RX_ACC
     - [10:0] symbols to accumulate (2 to 1,024); [26:16] symbols without a gain step before lock
   * - 0x0110
     - RX_PEAK
     - [9:0] CIR tap p at which the acquired peak is placed
   * - 0x0114
     - ACQ_CFG0
     - [7:0] κ (u2.6); [11:8] forgetting shift r (ρ = 2^−r); [23:16] λ (u4.4)
   * - 0x0118
     - ACQ_CFG1
     - [7:0] warm-up W in symbols; [11:8] dwell V in symbols; [25:16] listen window half-width in ns; [31] listen window enable
   * - 0x011C
     - FPD_CFG0
     - [7:0] noise multiplier a (u4.4); [15:8] peak fraction b (u0.8), which a receive checks against a floor and the code sidelobes (Configuration checks); [19:16] log2 of the noise block length; [29:24] channel window length for the payload
   * - 0x0120
     - FPD_CFG1
     - [9:0] searchback window Wsb in taps, limited to N/2 − 1 by the search
   * - 0x0124
     - AGC_CFG
     - [0] gain loop enable; [12:8] initial gain code; [19:16] log2 of the power window in cycles; [27:24] DC tracking shift
   * - 0x0128
     - AGC_POWER
     - [15:0] power above which the gain steps down; [31:16] power below which it steps up
   * - 0x012C
     - NCO_FREQ
     - Carrier NCO frequency word per sample (signed, 2^32 is one turn)
   * - 0x0130
     - RX_PRE_TIMEOUT
     - [23:0] cycles from receive start to acquisition, 0 disables
   * - 0x0134
     - RX_SFD_TIMEOUT
     - [23:0] cycles from acquisition to the start-of-frame match, 0 disables
   * - 0x0138
     - RX_FRAME_TIMEOUT
     - [23:0] cycles from receive start to the end of the frame, 0 disables
   * - 0x013C
     - TX_ANT_DELAY
     - [15:0] transmit antenna delay in 1/64 ns, added to the TX timestamp
   * - 0x0140
     - STS_CFG
     - [6:0] sequence blocks K (0 to 64), 0 for a frame without sequence; [15:8] first-path tolerance in taps; [31:16] sequence peak-to-noise floor. K·L must be 0 or at least 28. The sequence first-path search takes the peak fraction of FPD_CFG0 or the floor for K·L, whichever is larger, at taps more than five taps ahead of the sequence peak, and the peak fraction alone nearer the peak (sequence specification, Sequence threshold). The tolerance that firmware needs depends on K and the SNR (sequence specification, Setting the tolerance)
   * - 0x0144
     - PAY_CFG0
     - [11:0] payload symbol length in ns, 0 for a frame without payload; [16:12] burst length B (1 to 16); [23:17] payload bytes (0 to 127); [27:24] bits 19:16 of the payload gap
   * - 0x0148
     - PAY_CFG1
     - [15:0] burst code, bit b set for a −1 pulse; [31:16] bits 15:0 of the payload gap, the time from the ranging marker to the first payload symbol in ns
   * - 0x0150
     - LED_CFG0
     - [9:0] Ts in ns (20 to 1,000); [14:10] tstep in ns (1 to 20); [22:16] Tw in ns (4 to 100); [29:24] PG (1 to 63)
   * - 0x0154
     - LED_CFG1
     - [7:0] DE sample delay in ns; [12:8] dump pulse in ns; [20:16] reset pulse in ns; [31] hand the found phase to acquisition
   * - 0x0158
     - LED_CFG2
     - [9:0] listen searchback window in sweep positions
   * - 0x0160
     - TRK_CFG0
     - [4:0] delay-lock loop proportional shift; [12:8] delay-lock loop rate shift; [20:16] carrier loop shift; the itc_trk specification gives their use. A receive is refused with CFG_ERR when the delay-lock loop runs with a proportional shift below 2, or with a rate shift other than 0 below twice the proportional shift plus ⌈log2 N⌉ + 3, because the loop is unstable or rings through the accumulation there (Configuration checks). With the carrier loop off, the timestamp holds its accuracy only when NCO_FREQ gives the clock offset
   * - 0x0164
     - TRK_CFG1
     - Ratio of the sample rate to the carrier frequency (u0.32), which converts the carrier frequency estimate into the seed of the delay-lock loop rate

Results
~~~~~~~

Results are committed in groups. A group's registers change only when the next group of the same kind commits, and each group carries the frame number of the operation that produced it.

.. list-table::
   :header-rows: 1
   :widths: 10 18 72

   * - Offset
     - Name
     - Fields
   * - 0x0200
     - RX_INFO
     - [15:0] frame number; [16] group valid; [17] timestamp invalid (tb_sync during the frame)
   * - 0x0204
     - RX_TS_LO
     - RX timestamp [31:0]; a read captures RX_TS_HI
   * - 0x0208
     - RX_TS_HI
     - [7:0] RX timestamp [39:32]
   * - 0x020C
     - FP_INDEX
     - [10:0] first-path offset d from tap p (signed, −N to N/2 + 2); [22:16] first-path fraction in 1/64 ns (signed)
   * - 0x0210
     - FP_TAP
     - [9:0] first-path tap; [25:16] peak tap
   * - 0x0214 to 0x0228
     - FP_VALUE
     - I then Q of the taps before, at and after the first path, six words, 24-bit signed and sign-extended
   * - 0x022C
     - PEAK_MAG
     - [24:0] peak magnitude
   * - 0x0230
     - NOISE
     - [24:0] noise-floor magnitude
   * - 0x0234
     - THRESHOLD
     - [24:0] first-path threshold
   * - 0x0238
     - CLOCK_OFFSET
     - Clock-offset estimate, signed, in units of 2^−32 (one part per million is about 4,295); positive when the transmitter's clock runs fast against the local timebase. The accuracy is given in the itc_trk specification
   * - 0x023C
     - NCO_PHASE
     - Unwrapped NCO phase averaged over the accumulated symbols, modulo 2^32, valid at the centre time in NCO_TIME
   * - 0x0240
     - NCO_FREQ_RX
     - NCO frequency word at the centre time
   * - 0x0244
     - RX_DIAG
     - [4:0] gain code at lock; [31:16] saturated samples in the frame
   * - 0x0248
     - RX_ACC_COUNT
     - [10:0] symbols accumulated in CIR bank 0
   * - 0x0250
     - STS_INFO
     - [15:0] frame number; [16] group valid; [17] consistent
   * - 0x0254
     - STS_FP
     - [10:0] sequence first-path offset d1 from tap p (signed), formed from the sequence CIR by the rule of FP_INDEX with the threshold of the sequence specification (Sequence threshold) in place of THRESHOLD
   * - 0x0258
     - STS_PEAK
     - [24:0] sequence peak magnitude
   * - 0x025C
     - STS_NOISE
     - [24:0] sequence noise-floor magnitude
   * - 0x0260
     - PAY_INFO
     - [15:0] frame number; [16] group valid; [17] CRC good; [30:24] bytes received
   * - 0x0270
     - TX_INFO
     - [15:0] frame number; [16] group valid
   * - 0x0274
     - TX_TS_LO
     - TX timestamp [31:0]; a read captures TX_TS_HI
   * - 0x0278
     - TX_TS_HI
     - [7:0] TX timestamp [39:32]
   * - 0x0280
     - LED_INFO
     - [15:0] frame number; [16] group valid
   * - 0x0284
     - LED_RESULT
     - [9:0] found index; [25:16] index of the maximum; [31:26] maximum ADE value
   * - 0x0288
     - LED_START_LO
     - Sweep start time [31:0]; a read captures LED_START_HI
   * - 0x028C
     - LED_START_HI
     - [7:0] sweep start time [39:32]
   * - 0x0290
     - NCO_TIME_LO
     - Centre time of the accumulation [31:0], to which NCO_PHASE refers; a read captures NCO_TIME_HI
   * - 0x0294
     - NCO_TIME_HI
     - [7:0] centre time [39:32]

Windows
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 14 68

   * - Range
     - Name
     - Contents
   * - 0x0400 to 0x041C
     - CODE
     - Preamble code, shadowed; chip k in word k/16, bits [2(k mod 16)+1 : 2(k mod 16)], coded 00 for 0, 01 for +1, 11 for −1 (10 reads back as written and counts as 0)
   * - 0x0500 to 0x052C
     - KEY
     - Write only, reads zero: sequence key (0x0500 to 0x050C), transmit starting counter (0x0510 to 0x051C) and receive starting counter (0x0520 to 0x052C), least significant word first. Shadowed like the configuration
   * - 0x0800 to 0x087C
     - TX_BUF
     - Transmit payload, byte n in word n/4, lane n mod 4. Not shadowed
   * - 0x0900 to 0x097C
     - RX_BUF
     - Received payload, read only, same layout
   * - 0x1000 to 0x1FFC
     - ADE
     - Listen ADE count of position i at 0x1000 + 4·i, read only, [5:0]
   * - 0x4000 to 0x5FFC
     - CIR0
     - Preamble CIR, tap t at 0x4000 + 8·t (I) and 0x4004 + 8·t (Q), 24-bit signed and sign-extended, read only
   * - 0x6000 to 0x7FFC
     - CIR1
     - Sequence CIR, same layout at 0x6000

Sequence counters
~~~~~~~~~~~~~~~~~

Block b of a frame with K > 0 uses the counter value C + b, where C is the starting counter of the operation, so the frame uses the range C to C + K − 1. A transmit takes C from the transmit counter and a receive from the receive counter. A turnaround receive uses the receive counter that its transmit start loaded. Frames with K = 0 use no counter.

The block keeps one high-water mark H for the key, shared by transmit and receive. H is a 129-bit value, so it can hold 2^128. Reset and every write to a key word (0x0500 to 0x050C) set H to 0, whatever the strobes. Counter writes leave H alone. A start with K > 0 is judged against H as follows.

.. list-table::
   :header-rows: 1
   :widths: 20 44 36

   * - Start
     - Refused with CFG_ERR when
     - H after an accepted start
   * - receive
     - Cr < H, or Cr + K > 2^128
     - Cr + K
   * - transmit
     - Ct < H, or Ct + K > 2^128
     - Ct + K
   * - transmit with TURN
     - Ct < H, Ct + K > 2^128, Cr < Ct + K, or Cr + K > 2^128
     - Cr + K

Ct and Cr are the staging transmit and receive counters. A turnaround therefore needs the receive range to lie at or above the end of the transmit range. The mark moves at the end of the cycle in which the start is accepted, before the operation begins, and it is not moved back when the operation later fails or is aborted. A start with K = 0 neither reads nor moves H. Counter values stay unique under one key only while firmware does not rewrite the key, because a key write forgets every range used before it.

.. include:: interface_control.rst

.. include:: interface_frontend.rst

.. include:: interface_receive.rst

.. include:: interface_transmit.rst

.. include:: interface_payload.rst

.. include:: interface_listen.rst
