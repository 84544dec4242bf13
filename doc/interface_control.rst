Register port
-------------

The register port is an APB4 completer. A register access other than a CMD write completes without wait states, so PREADY is high in the first cycle of the access phase. A read of the CIR or ADE window is passed to the unit that holds the data, and PREADY stays low until that unit answers. A window read that is not answered within 64 wait states completes with PSLVERR and zero data.

Every write to CMD, an abort included, waits for the code sidelobe check (receive checks below). The check starts again whenever a write changes L (CODE_CFG[6:0]), a chip below L in the CODE window, the peak fraction (FPD_CFG0[15:8]) or the searchback window (FPD_CFG1[9:0]). With w the cycle in which PREADY is high for the last such write, PREADY of a CMD write is high in the first cycle of its access phase or in cycle w + 12, whichever is later, so it waits at most 10 cycles. A write that leaves these fields unchanged, such as a write to a chip from L on, does not start the check again. The check also starts in the first cycle out of reset, which then takes the place of cycle w + 1.

Read data are taken from the register in the cycle in which PREADY is high, called the access cycle. A write takes effect at the end of that cycle, so the next transfer already sees it. The two low address bits are ignored.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Access
     - Response
   * - Mapped register or window, read or write
     - PSLVERR low
   * - Address not in the map
     - PSLVERR high, zero read data, no effect
   * - KEY window with PPROT[1] high (non-secure)
     - PSLVERR high, zero read data, no effect
   * - KEY window with PPROT[1] low
     - Write stored, read returns zero
   * - CIR window read while the receive pipeline owns the bank
     - PSLVERR high, zero read data
   * - ADE window read while a sweep runs
     - PSLVERR high, zero read data
   * - Write to a read-only register, RX_BUF, ADE or CIR
     - No effect, PSLVERR low
   * - Read of CMD or the KEY window
     - Zero, PSLVERR low

PSTRB selects the bytes of a write. A byte whose strobe is low keeps its old value in a read-write register, clears nothing in STATUS, and is taken as zero in CMD, so a CMD write with PSTRB[0] low issues no command. PPROT[0] and PPROT[2] are not decoded.

Every register and every location of the CODE, KEY, TX_BUF and RX_BUF windows resets to zero, except ID.

Operations
----------

Three operations exist: receive, transmit and listen. Only one of them runs or waits at a time. The single exception is the turnaround, in which the receive started by a transmit may run while that transmit finishes. A start is accepted only when no operation runs or waits, and only when the staging configuration passes the checks listed below. An accepted start loads the active configuration from the staging registers and the CODE window, and it copies START_TIME and TURN_DELAY, so later writes to any of them have no effect on that operation. A receive or transmit start also loads the active key and both starting counters from the KEY window.

Cycle numbers below count clock cycles at the ports. Cycle a is the cycle in which PREADY is high for the CMD write.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Cycle
     - Event
   * - a
     - CMD is written
   * - a + 1
     - The command is judged against the operations running or waiting in this cycle. A refused start sets BUSY or CFG_ERR, and an accepted one loads the configuration
   * - a + 2
     - The operation waits for its trigger. STATE shows it with bit 3 set. The trigger is tested in this cycle and every later one
   * - c
     - The first cycle, from a + 2 on, in which the trigger holds
   * - c + 1
     - The operation runs. For a receive, rf_rx_on rises

The trigger depends on WHEN and on the operation.

.. list-table::
   :header-rows: 1
   :widths: 22 26 52

   * - WHEN
     - Operation
     - Trigger in cycle c
   * - 0, immediately
     - any
     - Always, so c = a + 2
   * - 1, at START_TIME
     - receive
     - (T − tb_time) mod 2^40, read as a signed 40-bit value, is below 192, where T is START_TIME
   * - 1, at START_TIME
     - transmit, listen
     - Always. The unit receives T and times the start itself, as described in its own section
   * - 2, at tb_sync
     - any
     - tb_sync is high

A receive takes the ADC samples presented in cycle c and every later cycle. For a timed receive, cycle c is therefore the cycle whose three samples contain time T (tb_time ≤ T < tb_time + 192). A START_TIME that has already passed when the command is accepted opens the window at once, in cycle a + 2. For a start at tb_sync, the first samples are those presented with the tb_sync pulse, on the new timebase. A tb_sync in cycle a or a + 1 does not trigger the start. No timeout runs while an operation waits for its trigger, so a start at tb_sync waits until a tb_sync comes or the operation is ended by an abort, a timebase jump or a reset.

Abort (OP 4) ends every operation that runs or waits in cycle a + 1. An abort while nothing runs or waits has no effect and sets no status bit. A CMD write with an OP value other than 1 to 4, or with WHEN 3, has no effect.

Turnaround
~~~~~~~~~~

A transmit start with TURN set also checks and loads the receive configuration. When the transmitter reports the ranging marker, which commits the TX group, a receive is armed as a timed receive with

   T = (TX timestamp − TX_ANT_DELAY + TURN_DELAY) mod 2^40

and it starts under the rule for WHEN 1 from the cycle after the TX group commits. The receive can therefore open while the transmit frame is still being sent, so TURN_DELAY must reach past the end of that frame. A transmit that ends without a marker (TX_LATE or abort) arms no receive. The armed receive counts as a new frame.

Frame numbers
~~~~~~~~~~~~~

A 16-bit frame counter advances on every accepted start and on every armed turnaround receive. The first frame after reset is number 1, and the counter wraps. STATE[31:16] shows the counter. Each result group carries the number of the operation that produced it.

STATE
~~~~~

STATE[2:0] shows the running receive first, then a running transmit, then a running listen. When none runs, it shows the operation that waits for its trigger, with bit 3 set. During a turnaround it shows the transmit until the receive starts.

The receive phase in STATE[7:4] follows the receive pipeline one cycle after each step.

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Value
     - Phase
     - Entered
   * - 0
     - idle
     - At reset and when any start is accepted
   * - 1
     - search
     - When the receive starts
   * - 2
     - seed
     - When acquisition is declared
   * - 3
     - accumulate
     - While the CIR accumulation count is nonzero before it completes (a gain step before lock returns the phase to 2)
   * - 4
     - first path
     - When accumulation completes
   * - 5
     - start of frame
     - When the first-path result is ready
   * - 6
     - done
     - When the receive ends normally, after its last group
   * - 7
     - sequence and payload
     - When the timestamp group commits and a sequence or payload group is still to come

An error or an abort freezes the phase at the step where the receive stopped, and the phase keeps that value until the next start is accepted.

Receive sequencing
------------------

A receive runs from cycle s = c + 1, the first cycle with rf_rx_on high. Its result groups are the timestamp group in every receive, the sequence group when K (STS_CFG) is not 0, and the payload group when the PAY_CFG0 symbol length is not 0. Each group commits in the cycle in which its unit reports it during the receive, and only the first report of each counts. The receive ends normally in the cycle in which the last of its groups has committed, so a receive with K = 0 and no payload ends with its timestamp group. The end sets OP_END and takes rf_rx_on low from the next cycle.

Every error listed below ends the receive in the cycle e in which the error is raised, sets the error's STATUS bit and OP_END at the end of cycle e, and takes rf_rx_on low from cycle e + 1. A group that has committed by cycle e stays committed, and the groups still to come are lost. STS_FAIL and CRC_FAIL are not errors. They are set with their group, and the receive continues to its next group.

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - Group
     - Source
     - STATUS bits set with the commit
   * - timestamp
     - start-of-frame result without CIR short
     - RX_TS
   * - sequence
     - sequence check result
     - RX_STS, and STS_FAIL when the consistency flag is clear
   * - payload
     - payload decoder result
     - RX_PAYLOAD, and CRC_FAIL when the CRC-32 did not match

A report of a group that the receive does not expect (a sequence result with K = 0, a payload result without payload) is ignored. A receive whose expected group never comes, for example because the frame carries no sequence, ends only by its frame timeout or an abort, so firmware sets RX_FRAME_TIMEOUT for every receive with a sequence or a payload.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Error
     - Raised in cycle
   * - PRE_TIMEOUT
     - s + RX_PRE_TIMEOUT, unless acquisition was declared in a cycle up to and including that one. rf_rx_on is then high for exactly RX_PRE_TIMEOUT + 1 cycles
   * - SFD_TIMEOUT
     - d + RX_SFD_TIMEOUT, where d is the cycle in which acquisition was declared, unless the start-of-frame pattern matched in a cycle from d up to and including that one, or CIR_SHORT is raised in that cycle
   * - FRAME_TIMEOUT
     - s + RX_FRAME_TIMEOUT, unless the receive ended normally or CIR_SHORT was raised in that cycle or earlier. The timeout thus bounds the whole frame, its sequence and payload groups included
   * - ADC_GAP
     - g + 2 for a cycle g at the ports with adc_valid low. When g + 2 is the commit cycle of a group, the group commits and ADC_GAP is set as well
   * - CIR_SHORT
     - The cycle in which the timestamp is ready with accumulated symbols at or after the first start-of-frame symbol, or in which the result of a refused start-of-frame search arrives (receive interface, CIR short). No group commits

A timeout register of zero disables that timeout. A receive with RX_PRE_TIMEOUT and RX_FRAME_TIMEOUT both zero therefore waits for a preamble until an abort or an error such as ADC_GAP ends it, and one with RX_SFD_TIMEOUT and RX_FRAME_TIMEOUT both zero waits in the same way for the start-of-frame pattern after acquisition, also after a false detection on noise. The receive pipeline events that these rules refer to are defined in the receive sections of the specification.

Timebase
--------

tb_time is checked in every cycle from cycle X + 3, where rst_n rises in cycle X, so a step in cycle X + 2 is not flagged. In a cycle j in which tb_time differs from its value in cycle j − 1 plus 192, modulo 2^40, and tb_sync is low, TB_JUMP is set at the end of cycle j. It is set whether or not an operation runs, and it ends every operation that runs or waits in cycle j. Every step of tb_time, with or without tb_sync, also drops the listen hand-off to acquisition at the end of its cycle (listen interface).

A tb_sync in a cycle in which an operation runs sets TS_INVALID. If the operation is a receive, its timestamp group carries RX_INFO[17] set when the tb_sync came up to and including the commit cycle of that group. The operation is not ended. A receive runs in the cycles with rf_rx_on high. A transmit runs from cycle c + 1 until the cycle in which TX_DONE or TX_LATE is raised, and a listen from cycle c + 1 until the cycle in which LISTEN_DONE or LISTEN_LATE is raised, both inclusive. A tb_sync while an operation waits for its start time marks nothing, and the start time is then compared with the new timebase.

Results and interrupts
----------------------

A result group commits in one clock edge and then stays unchanged until the next group of the same kind commits. A receive commits its groups as described under receive sequencing. The TX group commits when the transmitter reports the ranging marker, and the listen group when the sweep result is ready.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Group
     - Registers
   * - timestamp
     - RX_INFO, RX_TS, FP_INDEX, FP_TAP, FP_VALUE, PEAK_MAG, NOISE, THRESHOLD, CLOCK_OFFSET, NCO_PHASE, NCO_FREQ_RX, NCO_TIME, RX_DIAG, RX_ACC_COUNT
   * - sequence
     - STS_INFO, STS_FP, STS_PEAK, STS_NOISE
   * - payload
     - PAY_INFO
   * - TX
     - TX_INFO, TX_TS
   * - listen
     - LED_INFO, LED_RESULT, LED_START

STS_INFO and PAY_INFO carry the frame number of the receive, as RX_INFO does. PAY_INFO[30:24] is the number of payload bytes that the decoder wrote to RX_BUF.

RX_BUF is written byte by byte while the payload is decoded, before its group commits, so it is the one result that does not change in a single edge. Every byte of RX_BUF is cleared when a receive with a payload starts (the cycle of the start pulse), and byte n of the payload is written when it is decoded, during the receive only. From the commit of a payload group until the next receive with a payload starts, RX_BUF holds the bytes of that group and zero at and above the PAY_INFO byte count. A receive that ends before its payload group commits leaves RX_BUF zero, in the cycles given in the payload section.

TX_BUF is not shadowed. The transmitter reads byte n when it encodes that byte, through a read port that answers one cycle after each request with the value at the end of the request cycle. Firmware therefore writes TX_BUF before the transmit start and leaves it alone until TX_DONE. A write during a transmit changes the frame if it lands before the transmitter reads the byte, and a write in the cycle of the read is not seen by that read.

A read of RX_TS_LO, TX_TS_LO, LED_START_LO, NCO_TIME_LO or TB_LO captures the matching high word at the end of the access cycle. The HI register returns the captured value, which is zero until the first read of the LO register. A group that commits in the same cycle as the read of its LO word leaves a consistent pair from before the commit.

STATUS bits are set at the end of the cycle of their event and are visible from the next cycle. irq is high in every cycle in which STATUS and IRQ_EN share a set bit.

Configuration checks
--------------------

A start whose staging configuration fails any of these checks is refused with CFG_ERR, and nothing starts. The checks read the staging registers and the high-water mark as they were at the end of cycle a − 1, which always includes every earlier write and the mark moved by every earlier start.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Operation
     - Refused when
   * - receive
     - L < 8; all chips 0 to L − 1 of the CODE window are 0; M outside 4 to 16; a window of the preamble, of silence, or of either joined to the pattern is too close to the pattern (below); the accumulation count is 0 or above 1,024; the lock count RX_ACC[26:16] is above the accumulation count less 2; RX_ACC[10:0] times the number of nonzero chips among chips 0 to L − 1 of the CODE window is below 8; the peak fraction FPD_CFG0[15:8] is below 0x30; the code equals a nonzero cyclic shift of itself or of its negation (below); a code sidelobe comes within 8/256 of the peak fraction inside the searchback window (below); the peak tap p is N = 8·L or more; the delay-lock loop rule below fails; K above 64; K > 0 with L < 16; K > 0 with K·L < 28; with K > 0, the receive counter fails the high-water mark (sequence counters); with a payload, a payload layout rule below fails
   * - transmit
     - L < 8; all chips 0 to L − 1 are 0; M outside 4 to 16; the preamble length is below 16; K above 64; with K > 0, the transmit counter fails the high-water mark; with a payload, a transmit layout rule below fails. With TURN set, also every receive check, and the counter rule for a turnaround
   * - listen
     - Ts outside 20 to 1,000; tstep outside 1 to 20 or not below Ts; Tw outside 4 to 100; PG = 0; DE delay < 5; Ts − Tw − 2·tstep < DE delay + reset pulse + 3; Ts + tstep − Tw < dump pulse (all in ns)

The pattern rule keeps the start-of-frame search from taking a window of the preamble or of silence for the pattern. With s the pattern as given in the start-of-frame section, the windows are

.. code-block:: text

   W_j(m) = +1 for m < M - j,   s(m - M + j) otherwise      0 <= j < M   preamble running into the pattern
   V_j(m) = s(m + j) for m < M - j,   0 otherwise           1 <= j <= M  pattern running into silence

W_0 is the preamble alone and V_M is silence alone. The agreement of a window is the number of m with window(m) = s(m), and a window is one step off at m when window(m) and s(m) differ by one (a 0 against +1 or −1). The receive is refused when some W_j agrees in SFD_MATCH or more symbols, or in SFD_MATCH − 1 with at least one position one step off, or when some V_j agrees in SFD_MATCH or more symbols, or in SFD_MATCH − 1 with a position m < M − j one step off. One small decision error must not bring a window ahead of the true pattern to SFD_MATCH, nor one just after it, where an error in a pattern symbol also makes the true window miss. For example, +1 +1 0 0 with SFD_MATCH 4 is refused, because W_3 = +1 +1 +1 0 agrees in 3 and is one step off at m = 2, while eight −1 with SFD_MATCH 8 starts, because W_7 agrees in 7 but differs only in sign at m = 0, and V_1 agrees in 7 and differs only at m = 7, which is silence.

The chip rule refuses a receive whose preamble CIR is built from fewer than 8 accumulated chips. The first-path interpolation does not need it. Without noise the ADC rounds every accumulated chip alike, so the interpolation error is the same at any accumulation down to a single chip (first-path specification, Accuracy). The input level that the 3-unit bound needs is given in the receive interface, under Timestamp accuracy.

The peak fraction rule keeps the searchback off the leading sidelobe of the pulse itself. That sidelobe lies 2 to 3 ns ahead of the pulse peak, and once the ADC has rounded it, it can reach about a sixth of the peak. With b below the floor and a noise part that does not raise the threshold, the searchback can take it and report a noiseless pulse about 3 ns early.

The sidelobe rule keeps the searchback from taking a code sidelobe as the first path. R(k) is the periodic autocorrelation of chips 0 to L − 1 at a lag of k chips, b is the peak fraction and W is the searchback window FPD_CFG1[9:0] limited to 4·L − 1. A receive is refused when, for some lag k from 1 to ⌈W/8⌉, 256·|R(k)| + 8·R(0) > b·R(0). The margin of 8/256 of the peak covers the ADC rounding, which lifts a sidelobe tap by up to 2.1 % of the peak at the input levels of Timestamp accuracy. For example, the code 1 0 −1 1 0 0 1 −1 has R(0) = 5 and R(1) = −3, so with W = 16 it is refused up to b = 0xA1 and accepted from 0xA2 on.

The shift rule refuses a code that a receive cannot place in its symbol. A receive is refused when |R(k)| = R(0) for some lag k from 1 to ⌊L/2⌋, which covers every lag, because R(L − k) = R(k). That holds exactly when the code equals its own cyclic shift by k chips or the negation of it. The preamble then looks the same at two lags 8·k ns apart, so the CIR holds a copy of the path of equal magnitude 8·k taps away. Acquisition can frame either of them, and the peak pass takes the lower tap, so the timestamp can be early by 8·k ns, or the pattern is never formed. A code whose largest sidelobe is smaller than R(0) leaves the path the largest lag of the preamble. For example, 1 0 0 0 −1 0 0 0 (R(4) = −R(0)) and, at L = 9, 1 0 0 1 0 0 1 0 0 (R(3) = R(0)) are refused, while 1 0 0 0 −1 0 1 0 (R(0) = 3, R(4) = −2) passes it. The sidelobe rule still refuses that code for W from 25 on unless b is at least 0xB3.

The delay-lock loop rule keeps the loop of the tracking unit stable and damped at every level and phase of the prompt, except for the limit cycle of a proportional shift of 2 at L ≤ 13 that the tracking specification states (DLL, Loop stability). With s_p the proportional shift TRK_CFG0[4:0] and s_r the rate shift TRK_CFG0[12:8], a receive is refused when s_p or s_r is not 0 and s_p < 2, or when s_r is not 0 and s_r < 2·s_p + ⌈log2 N⌉ + 3. ⌈log2 N⌉ is 3 plus the bit length of L − 1, so it is 6 at L = 8 and 10 from L = 65 to 127. A rate integrator needs a proportional step to be stable, and a proportional step of 1/2 oscillates at a strong prompt. A rate integrator whose gain per symbol comes near the square of the proportional gain at the smallest discriminator slope leaves the loop ringing through the accumulation. For example, at L = 127 a rate shift of 16 is refused and 17 accepted with s_p = 2, and 18 is refused and 19 accepted with s_p = 3. The tracking specification gives the loop model and the measurements behind the rule.

A payload is configured when the PAY_CFG0 symbol length S is not 0. Its layout is checked with B the burst length, W the channel window (FPD_CFG0[29:24]), G the gap (PAY_CFG0[27:24]·65,536 + PAY_CFG1[31:16]) and N = 8·L, all in ns where they are times.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Operation
     - Refused when
   * - receive
     - B outside 1 to 16; W = 0; S < 3·N + 32·(B + 1); G < 8·L·K + 1,200; G < 8·L·(K + 2) + 8
   * - transmit
     - B outside 1 to 16; S < 3·N + 32·(B + 1); G < 8·L·(K + 2) + 8

The spacing rule (S ≥ 3·N + 32·(B + 1)) and the silence rule (G ≥ 8·L·(K + 2) + 8) keep a payload from passing for a preamble, whatever its data. A payload whose bursts reach every framing symbol can be given data that keeps every prompt on the same side of the reference, and a payload symbol of exactly N ns with a burst that matches the code is a preamble symbol. A receive opened after the frame's own pattern would then take a run in the payload, and later data would complete a window of the pattern, so a marker far behind the real one would be committed. The start-of-frame specification (Why the run) gives the argument. In short, a pulse reaches the prompt samples within 8 ns of it, so a burst reaches a span of 8·(B + 1) ns, and bursts lie at least S − ⌊S/2⌋ apart. The spacing rule then leaves at least two of any twelve framing symbols of a payload untouched, and those are decided 0, so the head of a run begun in a payload always fails. The silence rule leaves the first two framing symbols after the sequence (after the pattern when K = 0) silent, which ends the head of a run begun in the pattern. The rules hold for a single path, because a later path adds its delay to the reach of every burst. For example, at L = 16 with B = 5 a payload needs S ≥ 576 and, with K = 0, G ≥ 264, and at L = 127 with B = 16 it needs S ≥ 3,592.

The spacing rule also keeps every half-symbol, ⌊S/2⌋, longer than the burst spread over the channel window plus the 24 ns pipeline of the payload receiver (8·(B − 1) + W + 24 ns, at most 16·B + 79), so the decoder keeps up with the stream, and every burst clear of the next half. The gap rule of the receive makes the payload begin at least 1,200 ns (the 400-cycle first-path budget) after the K sequence blocks, so the channel window from the first-path search is ready before the first payload symbol. A receive with a sequence needs L ≥ 16, because the correlator cannot load a block code in time for shorter codes, and at least 28 block chips (K·L), because below that no sequence threshold keeps the block sidelobes of a random key off the first path (sequence specification, Sequence threshold).

Collisions
----------

.. list-table::
   :header-rows: 1
   :widths: 38 62

   * - Requests that meet
     - Outcome
   * - APB read of a CIR bank while the receive pipeline owns it
     - PSLVERR with zero data. The pipeline is not disturbed
   * - APB read of the ADE window while a sweep runs
     - PSLVERR with zero data. The sweep is not disturbed. A read set up in the commit cycle of the sweep's result or later returns the new counts (listen interface)
   * - Start while an operation runs or waits
     - Refused with BUSY. The running operation, its active configuration and the frame counter are unchanged
   * - Start judged in the same cycle as the end of the running operation (error, timeout, completion)
     - Refused with BUSY, because the command is judged against the state at the start of the cycle
   * - Start while idle, in the same cycle as TB_JUMP
     - Accepted. TB_JUMP is set and the new operation is not ended
   * - Abort while idle
     - No effect
   * - Abort while an operation waits for its start time or tb_sync
     - The operation never starts. ABORTED and OP_END are set
   * - Abort while a receive runs, in any phase
     - The receive ends at once and rf_rx_on falls. Groups not yet committed are lost. ABORTED and OP_END are set
   * - Abort while a transmit runs, before its first pulse or during the frame
     - The transmitter stops as described in the transmit section. TX_DONE is not set and no turnaround receive is armed. ABORTED and OP_END are set
   * - Abort while a turnaround receive is armed or runs
     - The receive and the transmit, if still running, both end. ABORTED and OP_END are set
   * - Abort while a listen sweep runs
     - The sweep stops. LISTEN_DONE is not set. ABORTED and OP_END are set
   * - Abort, error or completion in the same cycle
     - Every event of that cycle is recorded. A group that commits in that cycle stays committed with its STATUS bit, and every error bit is set
   * - tb_sync while an operation runs
     - TS_INVALID is set and the operation continues. A receive's group carries RX_INFO[17]
   * - Write to a shadowed register (0x0100 to 0x01FF, CODE, KEY) during an operation
     - The staging copy changes and reads back the new value (KEY reads zero). The running operation keeps its active copy until the next accepted start
   * - Write to a key word during an operation
     - The running operation keeps its active key and counters. The high-water mark is cleared at once, so the range of the running operation is no longer guarded
   * - Start while a receive waits for its sequence or payload group
     - Refused with BUSY, whatever its counter or layout. The high-water mark and the running receive are unchanged
   * - Start that fails the counter rule and another check
     - Refused with CFG_ERR once. The mark is unchanged
   * - Sequence or payload result in the same cycle as an error or abort that ends the receive
     - The group commits with its STATUS bits, and the error or ABORTED is set. The receive ends
   * - Sequence or payload result after the receive has ended
     - Ignored
   * - TX_BUF write during a transmit
     - The byte changes. The frame carries the new value only if the transmitter reads the byte after the write cycle
   * - RX_BUF read in the cycle in which a decoded byte is written to the same word
     - Returns the word before the write
   * - Timed listen start whose time has passed or lies inside the listen lead
     - LISTEN_LATE and OP_END are set, and no sweep runs
   * - Write to START_TIME or TURN_DELAY while an operation waits
     - No effect on that operation
   * - W1C write to STATUS in the same cycle as a hardware set of the same bit
     - The bit stays set
   * - Read of a LO word in the same cycle as its group commits
     - Returns the old low word and captures the old high word
   * - Window read that is not answered
     - PSLVERR with zero data after 64 wait states

Reset
-----

rst_n clears every control state at once. All registers take their reset values, every operation is dropped without a status bit, rf_rx_on and irq go low and PREADY goes low. The logic leaves reset at the second rising clock edge after rst_n rises. Until then no port accepts a transfer: PREADY stays low, and the ADC stream, tb_time, tb_sync and the front-end inputs are ignored. The high-water mark of the sequence counters is cleared. The contents of the CIR banks and the ADE memory are undefined after reset.

A transfer whose setup phase falls into the reset is answered after the release. The completer starts a transfer in the first cycle after the release in which PSEL is high, whether or not PENABLE is already high, and raises PREADY in the next cycle. Such a transfer sees the reset values.
