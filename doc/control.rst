Control unit
============

itc_ctl holds the register port, the staging and active configuration, the sequencing of receive, transmit and listen, and the committed results. It has no arithmetic beyond comparisons and additions of times, so this section describes its structure, its timing towards the other units and the exact cycles of its decisions. What software sees at the ports and registers is in the interface section.

Structure
---------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Contents
   * - itc_ctl
     - Wrapper with the ports used in itc_top
   * - itc_ctl_pkg
     - Register offsets, STATUS bit positions, writable masks of the configuration words, command and phase encodings
   * - itc_ctl_apb
     - APB4 completer, window read requests and their time-out, the wait of a CMD write for the sidelobe check
   * - itc_ctl_regs
     - Control registers, STATUS and IRQ_EN, staging configuration, CODE window, command register, read multiplexer
   * - itc_ctl_key
     - KEY window, active key and counters, high-water mark and the counter checks
   * - itc_ctl_buf
     - TX_BUF and RX_BUF, the transmitter's read port and the decoder's byte writes
   * - itc_ctl_check
     - Configuration checks and the listen position count, registered
   * - itc_ctl_pattern
     - Pattern rule of the receive checks, in itc_ctl_check
   * - itc_ctl_code_check
     - Code sidelobe rule of the receive checks, in itc_ctl_check
   * - itc_ctl_seq
     - Timebase register and check, pending start, operation flags, timeouts, active configuration, unit commands, STATUS events, STATE
   * - itc_ctl_res
     - Result groups and the captured high words

Register port
-------------

The completer has four states. In the idle state a transfer starts in any cycle with psel high, so the setup phase is not required to be seen. The start registers the address and the direction and decides the response. A register access moves straight to the done state, in which pready is high for one cycle. A write to CMD while the code sidelobe result is not current (chk_apb_code_current low) moves to the hold state instead, and from there to the done state in the cycle after the result is current. The address decode of CMD (reg_apb_cmd) is taken from paddr in itc_ctl. A window read moves to the window state and sends one request, a single-cycle pulse on ctl_cir_rd or ctl_led_rd registered from the address of the setup cycle. The unit answers with exactly one valid pulse, and the completer moves to the done state in the cycle after that pulse. If no answer arrives within 64 cycles, the access ends with an error.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Window request field
     - Source
   * - ctl_cir_rd.bank
     - paddr[13]
   * - ctl_cir_rd.tap
     - paddr[12:3]
   * - ctl_cir_rd.imag
     - paddr[2]
   * - ctl_led_rd.index
     - paddr[11:2]

In the done state, prdata is driven from the register selected by the registered address, or from the window answer held since the window state. A write, the W1C clear of STATUS and the capture of a high word happen at the edge that ends the done state. The error decision is made from the live address in the start cycle and includes the non-secure KEY check.

Commands and starts
-------------------

A CMD write is registered, so the sequencer sees a command in cycle a + 1, one cycle after the access. It judges the command against its own flags at the start of that cycle. busy is high while a start is pending or any operation runs. A start is refused with BUSY when busy is high, and otherwise with CFG_ERR when the registered check result for its operation is low. An accepted start loads the active configuration at the end of cycle a + 1. A receive start loads ctl_rx_cfg, a transmit start ctl_tx_cfg (and ctl_rx_cfg with TURN), and a listen start ctl_led_cfg. START_TIME, WHEN and, with TURN, TURN_DELAY are copied into the pending start.

The pending start is tested from cycle a + 2 on. For a timed receive the test in cycle c computes

   remaining = (T − tb_time(c)) mod 2^40

and fires when remaining[39] is set or remaining < 192. tb_time(c) is the value on the port, which becomes ctl_unit_tb in cycle c + 1. The start pulse on ctl_rx_cmd is registered, so it appears in cycle c + 1 together with the stage-0 samples of cycle c. A start at tb_sync fires in the cycle of the pulse. Every other start fires in its first test cycle.

Commands to the units use cmd_t.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Field
     - Use
   * - start
     - One-cycle pulse in cycle c + 1. The active configuration has been stable since cycle a + 2
   * - when
     - Always WHEN_NOW for receive. For transmit and listen WHEN_TIME after a WHEN 1 command and WHEN_NOW otherwise, since a start at tb_sync is resolved by ctl
   * - time_at
     - The copied START_TIME, or the turnaround time for a turnaround receive. Valid from the start pulse until the next start
   * - abort
     - One-cycle pulse in the cycle after the operation ends

Ends and restarts
-----------------

An operation ends in cycle e, the last cycle in which its run flag is high. The events below end it. A normal end ends only its own operation, and every other event ends every operation that runs or waits.

.. list-table::
   :header-rows: 1
   :widths: 30 22 48

   * - Event in cycle e
     - Ends
     - Abort pulse in cycle e + 1
   * - Last expected group of a receive commits
     - The receive
     - ctl_rx_cmd
   * - tx_ctl_status.done (TX_DONE)
     - The transmit
     - None, because the transmitter is idle from the cycle of its report
   * - led_ctl_result.valid (LISTEN_DONE)
     - The listen
     - None, because the listen unit is idle from the cycle of its report
   * - PRE_TIMEOUT, SFD_TIMEOUT, FRAME_TIMEOUT, ADC_GAP, CIR_SHORT, TX_LATE (tx_ctl_status.late), LISTEN_LATE (led_ctl_result.late), abort command, TB_JUMP
     - Every operation
     - ctl_rx_cmd, ctl_tx_cmd and ctl_led_cmd, each while its operation runs in cycle e
   * - rst_n low
     - Every operation
     - None, because the reset clears every unit

So the receive units get an abort at every end of a receive, and the transmitter and the listen unit at every end that they did not report themselves. An operation that waits for its trigger in cycle e has sent no start and gets no abort. start and abort of one command are never high in the same cycle. An end in the cycle after the start pulse is possible (an abort command judged in that cycle), and its abort then follows the start by one cycle.

A command is judged against the state at the start of its cycle, so a start judged in cycle e is refused with BUSY. The earliest accepted start is judged in cycle e + 1, fires in cycle e + 2 and pulses start in cycle e + 3. These rules follow, for every kind of end and for receive, transmit and listen alike.

* No start pulse on any command comes in the cycle of an abort pulse on any command or in the cycle after it. The shortest spacing from an abort pulse to the next start pulse is two cycles.
* A unit gets a start only after its last operation has ended. Between two receive starts there is a receive abort. Between two transmit or listen starts there is an abort of that command or the unit's own done report.
* After TX_DONE or LISTEN_DONE in cycle e, the next start of the same unit comes in cycle e + 3 at the earliest.
* The reset takes the place of the abort for the first start after it. The reset values of the staging registers fail the checks of every operation, so that start comes only after register writes that follow the release.

A turnaround receive belongs to its transmit. It is armed by the transmitter's marker and can start while the transmit runs or in any cycle after TX_DONE, but never within two cycles of an abort, because every abort during the transmit also cancels the armed receive. itc_sts takes both commands, and its receive start in a turnaround comes without an abort of its transmit channel, which that start stops as the sequence specification describes.

Receive sequencing
------------------

The unit events are taken only while the receive runs, which is from the start pulse in cycle s until the cycle in which the receive ends. A run counter is zero in cycle s and advances by one every cycle. An acquisition counter is set to one in the cycle after acq_ctl_detect and advances by one every cycle. Both are TIMEOUT_W bits wide and compared for equality with the active timeout.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Error
     - Condition in the cycle it is raised
   * - PRE_TIMEOUT
     - pre_timeout ≠ 0, no detect so far or in this cycle, run counter = pre_timeout
   * - SFD_TIMEOUT
     - sfd_timeout ≠ 0, detected, no sfd_ctl_match so far or in this cycle, no CIR_SHORT in this cycle, acquisition counter = sfd_timeout
   * - FRAME_TIMEOUT
     - frame_timeout ≠ 0, no normal end and no CIR_SHORT in this cycle, run counter = frame_timeout
   * - ADC_GAP
     - rxin_ctl_gap high
   * - CIR_SHORT
     - sfd_ctl_result.valid with cir_short

The three groups of a receive commit on these inputs while the receive runs. Each is taken once, on its first valid pulse, and a done flag holds it until the next receive start.

.. list-table::
   :header-rows: 1
   :widths: 20 30 50

   * - Group
     - Commits on
     - Expected when
   * - timestamp
     - sfd_ctl_result.valid without cir_short
     - always
   * - sequence
     - sts_ctl_result.valid
     - ctl_rx_cfg.sts.blocks ≠ 0
   * - payload
     - dem_ctl_result.valid
     - ctl_rx_cfg.pay.sym_ns ≠ 0

The receive ends normally in the cycle in which every expected group is done, counting a group that commits in that cycle. A valid pulse of a group that is not expected is ignored. Only the first acq_ctl_detect and the first sfd_ctl_result.valid of a receive count. The phase shown in STATE is derived from acq_ctl_detect, cir_ctl_status.acc_count, cir_ctl_status.acc_done, fpd_ctl_result.valid, the timestamp commit and the normal end, each held from its first pulse until the end of the receive.

dem_ctl_byte.valid writes data to RX_BUF byte index while the receive runs with a payload expected. The write happens at the end of the cycle of the pulse, and there is no other writer. The start of a receive with a payload expected clears all 128 bytes at the end of the cycle of its start pulse. Its abort pulse clears them again at the end of the cycle of the pulse when pay_done_q is low, that is when the payload group did not commit. No byte can be written in that cycle, because the write needs the run flag, which fell at the end of the cycle before.

rf_rx_on is the registered run flag of the receive, so it is high from cycle s to the cycle of the end and low from the cycle of the abort pulse.

Result capture
--------------

fpd_ctl_result is held when its valid pulse arrives during a receive, because the first path is normally ready before the start-of-frame match. The receive group then commits in the cycle of sfd_ctl_result.valid and takes these values.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Register
     - Source
   * - RX_TS
     - sfd_ctl_result.timestamp
   * - FP_INDEX, FP_TAP, PEAK_MAG, NOISE, THRESHOLD
     - The held fpd_ctl_result, or the live one if its valid pulse comes in the commit cycle
   * - FP_VALUE
     - fp_val[0] (the tap before the first path), fp_val[1] (at it) and fp_val[2] (after it), I then Q
   * - CLOCK_OFFSET
     - trk_ctl_result.clock_offset in the commit cycle
   * - NCO_PHASE, NCO_FREQ_RX, NCO_TIME
     - sfd_ctl_result.centre_phase, centre_freq and centre_time
   * - RX_DIAG
     - rxin_ctl_status.gain and sat_count in the commit cycle. The gain is frozen from lock, so it is the gain at lock
   * - RX_ACC_COUNT
     - cir_ctl_status.acc_count in the commit cycle
   * - RX_INFO[17]
     - A tb_sync in any cycle of the receive up to and including the commit cycle

The sequence group takes consistent, fp_offset, peak_mag and noise of sts_ctl_result into STS_INFO[17], STS_FP, STS_PEAK and STS_NOISE. The payload group takes crc_ok and bytes of dem_ctl_result into PAY_INFO[17] and PAY_INFO[30:24]. Both carry the frame number of the receive and set their valid bit.

The TX group takes tx_ctl_status.timestamp on ts_valid during a transmit. The listen group takes found_index, max_index, max_value and sweep_start on led_ctl_result.valid during a listen. With TURN, the turnaround time is tx_ctl_status.marker_time + TURN_DELAY, computed when ts_valid arrives.

Configuration mapping
---------------------

The staging words map onto the fields of rx_cfg_t, tx_cfg_t and led_cfg_t as named in the register map.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Field
     - Source
   * - rx_cfg.trk.dll_prop_shift, dll_rate_shift, carrier_shift
     - TRK_CFG0[4:0], [12:8], [20:16]
   * - rx_cfg.trk.rate_ratio
     - TRK_CFG1
   * - rx_cfg.sts, tx_cfg.sts: blocks, tolerance, pn_floor
     - STS_CFG[6:0], [15:8], [31:16]
   * - rx_cfg.pay, tx_cfg.pay: sym_ns, burst, bytes
     - PAY_CFG0[11:0], [16:12], [23:17]
   * - rx_cfg.pay, tx_cfg.pay: burst_code
     - PAY_CFG1[15:0]
   * - rx_cfg.pay, tx_cfg.pay: gap_ns (20 bits)
     - {PAY_CFG0[27:24], PAY_CFG1[31:16]}
   * - led_cfg.last_index, last_phase
     - N − 1 and (N − 1)·tstep from LED_CFG0, computed by itc_ctl_check

code.pos and code.neg are decoded from the CODE window, chip k being 01 for pos and 11 for neg, and every chip from L on is passed as zero. The transmit configuration shares the code, the start-of-frame, the sequence and the payload fields with the receive configuration.

The check results are registered every cycle. A command is judged at least three cycles after the access cycle of the last staging write, so a check may take two register stages from the staging copy and still be current. Four checks use both stages. The listen position count divides Ts − 1 by tstep by restoring division, five quotient bits per stage, and gives N − 1 as the quotient and (N − 1)·tstep as Ts − 1 minus the remainder. The values are meaningless for a configuration that the listen checks refuse. The counter checks add K to each 128-bit staging counter in the first stage and compare in the second. The pattern rule is described below. The chip check of a receive counts the nonzero chips of code.pos | code.neg in eight groups of 16 in the first stage. The second stage sums the group counts and compares acc_symbols with the smallest count that gives 8 accumulated chips, taken from a table for 1 to 7 chips (8, 4, 3, 2, 2, 2 and 2) and 1 from 8 chips on. The sidelobe check runs a pass of its own, described below. The peak fraction floor is a compare of b alone. The payload layout check is one stage, and so is the lock check, which compares the lock count plus 2 with the accumulation count in 12 bits so that neither wraps. The delay-lock loop check is one stage as well. It takes ⌈log2 N⌉ as 3 plus the bit length of L − 1, adds twice the proportional shift and 3 in 7 bits, and compares the rate shift with the sum.

itc_ctl_pattern takes the staging sfd field (M, pos, neg, match_min) and evaluates the pattern rule of the interface specification for all windows at once. The pattern is decoded with 0 from symbol M on, which stands for the silence after it. A window of the preamble running into the pattern is the pattern delayed by M − j symbols behind +1 symbols, and a window of the pattern running into silence is the pattern advanced by j symbols, so 16 shifts of each kind cover every window for M up to 16. Shifts above M are not masked, because their windows repeat W_0 and V_M. A window V_j is one step off only at m < M − j, where it holds a pattern symbol, so its step is taken only where symbol m + j lies below M. The first stage compares every window with the pattern for m < M, counts the agreements of each window, adds one to the count of a window with a position one step off, and compares the 32 counts with match_min. It registers one flag per window, set when the count is below match_min. The second stage is the AND of the 32 flags, taken into the registered receive result, which also judges a transmit with TURN. A match_min of 0 is always refused.

itc_ctl_code_check evaluates the sidelobe rule in a pass over the lags 1 to 64, eight lags a cycle. A pass starts in every cycle in which the code (pos, neg and L), the peak fraction b or the searchback window differs from the copy that the pass holds, and in the first cycle out of reset. The start loads the copy and a rotation register with the staging code and drops the figures of the previous pass, so a change in the middle of a pass restarts it. In each of the next eight cycles the rotation register passes through eight single-chip rotations modulo L, each an OR per bit with chip 0 taken into chip L − 1, which the length selects. The eight rotations are the code at the eight lags of that cycle, and the last is loaded back. For every lag the first stage counts the chips in which the code and the rotated code agree and those in which they differ (127 bits each, in groups of 16), and registers the counts with the lags that reach into the clamped window (8·k − 7 ≤ W and 2·k ≤ L + 1). R(0) is counted from the copy into a register of its own. The second stage takes |R(k)| as the difference of the two counts, refuses when 256·|R(k)| exceeds (b − 8)·R(0) for one of the lags, which is the rule with its 8·R(0) margin moved onto b, and collects the refusals of the pass. The pass then stops until the next start. The result is current from the cycle after the second stage of the last eight lags, ten cycles after the start, for as long as the staging fields equal the copy. chk_apb_code_current is this flag without a register, so it falls in the very cycle in which a changed staging field first appears. The register port holds a CMD write until it is high, and because no staging write can complete during that wait, the registered receive result that the sequencer reads in cycle a + 1 is that of the finished pass. No other logic reads the result, and the transmit with TURN is judged in the same cycle.

KEY window and high-water mark
------------------------------

itc_ctl_key holds the twelve staging words, the active sts_key_t and the mark H (129 bits). An accepted receive or transmit start loads ctl_sts_key from the staging words at the end of the judging cycle, together with the other active copies, and ctl_sts_key then holds until the next such start. A listen start does not load it.

The first stage registers Ct + K and Cr + K as 129-bit sums from the staging counters and K. The second registers five flags against the current H and the first stage: Ct ≥ H, Cr ≥ H, Ct + K ≤ 2^128, Cr + K ≤ 2^128 and Cr ≥ Ct + K. The sequencer combines them with K = 0 into the counter results for receive, transmit and turnaround. An accepted start with K ≠ 0 loads H with Cr + K for a receive or a turnaround and with Ct + K for a transmit. A write access to key words 0 to 3 clears H at the end of its access cycle. No start can be accepted in that cycle, because a command is judged in the cycle after its own access.

TX_BUF port
-----------

TX_BUF and RX_BUF are 32 words of flops each. A request on tx_ctl_buf (req with a byte index) is answered in the next cycle on ctl_tx_buf with valid high and the byte as stored at the end of the request cycle. The port serves one request per cycle and ignores whether a transmit runs.

Wrappers
--------

Every RAM, clock gate and synchronizer of the design sits behind one of these modules.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Module
     - Behaviour
   * - itc_ram_sp
     - Single port, DEPTH words of WIDTH bits, no write mask. en with we writes wdata, en without we reads, and rdata is valid in the next cycle. rdata is undefined after a write cycle
   * - itc_ram_1r1w
     - One read and one write port. A read is valid in the cycle after re. A read of the address written in the same cycle returns the old word
   * - itc_sync
     - Two flops per bit, reset to zero. Each bit is synchronized on its own, so a multi-bit value must be Gray-coded or held stable
   * - itc_rst_sync
     - Asserts asynchronously with rst_n and releases at the second rising edge after rst_n rises
   * - itc_clk_gate
     - gclk follows clk in every cycle whose enable was high at the preceding falling edge of clk and stays low otherwise, so a flop on gclk loads exactly in the cycles in which a flop on clk with that enable would. With ITC_ASAP7_MACROS defined it is the ASAP7 integrated clock gate ICGx1_ASAP7_75t_R with its scan enable tied low

With ITC_ASAP7_MACROS defined, a RAM of more than 4,096 bits is built from ASAP7 macros, fakeram7_128x64 for itc_ram_sp and fakeregfile_128x64 for itc_ram_1r1w, tiled in rows of 128 words and columns of 64 bits. A CIR bank of 128 words by 384 bits takes six macros. Without the define, and for smaller arrays, the behavioural model is used.

State across operations
-----------------------

The sequencer takes a unit's report only while the operation of that unit runs, so a report that arrives after an abort or an error is dropped. The abort pulses and the spacing of the next start are those of Ends and restarts. The registers that carry anything from one operation into the next are listed below.

.. list-table::
   :header-rows: 1
   :widths: 26 26 48

   * - Register or group
     - Carries
     - Start, abort, or why no clear is needed
   * - pend_q
     - A start that waits for its time or tb_sync
     - Set by an accepted start or a turnaround arm, cleared when it fires or when any end stops all operations
   * - pend_op_q, pend_when_q, pend_time_q
     - Operation, trigger and time of the waiting start
     - Rewritten at every accepted start and turnaround arm, read only while pend_q is set
   * - turn_q, turn_delay_q
     - Turnaround armed by a transmit with TURN
     - Rewritten at every accepted start. turn_q is cleared at the arm and at the end of the transmit. A transmit with TURN cancelled while it waits for tb_sync leaves turn_q set, which needs no clear because turn_q is read only together with ts_valid of a running transmit and the next accepted start rewrites it
   * - rx_run_q, tx_run_q, led_run_q
     - The running operations
     - Set when the start fires, cleared at the normal end, an error or an abort
   * - frame_q
     - Frame count
     - Never cleared, as the interface specification numbers frames across operations
   * - rx_frame_q, tx_frame_q, led_frame_q
     - Frame number of the running operation
     - Loaded when the start of that operation fires
   * - ctl_rx_cfg, ctl_tx_cfg, ctl_led_cfg, ctl_sts_key
     - Active configuration and key
     - Loaded by an accepted start and held after the end. No unit reads them while idle
   * - detected_q, matched_q, acc_done_q, fpd_done_q, ts_done_q, sts_done_q, pay_done_q, rx_invalid_q
     - Receive progress and the done flags of the three groups
     - Cleared when a receive fires, updated only while it runs
   * - run_count_q
     - Cycles since the receive start
     - Zero when a receive fires
   * - sfd_count_q
     - Cycles since the first detect
     - No clear. It is set to one in the cycle after the first acq_ctl_detect of the receive and read only after it
   * - phase_q
     - STATE phase
     - Idle at an accepted start and search when a receive fires. An error or abort freezes it, as the interface specification states
   * - ctl_rx_cmd, ctl_tx_cmd, ctl_led_cmd
     - Start and abort pulses, when and time_at
     - The pulses last one cycle. when and time_at are loaded whenever a start fires
   * - fpd_pending_q
     - First-path figures held for the timestamp group
     - No clear. Each receive loads it with its own first-path result, and its timestamp group commits only after that result or in the same cycle (start-of-frame specification), so the group never takes the figures of an earlier receive. The checker asserts it (a_first_path_current)
   * - Result groups and the captured high words
     - The last committed RX, STS, PAY, TX and LED groups
     - Held until the next commit of the same group, with the frame number that identifies the operation. An abort commits nothing
   * - RX_BUF
     - Decoded bytes
     - Cleared at the start of a receive with a payload and by its abort pulse when its payload group did not commit, so an ended receive leaves either its committed bytes or zero
   * - STATUS, irq
     - Events since the last W1C clear
     - Sticky by design. An abort sets ABORTED and OP_END only, and after the end of an operation no group, completion bit or interrupt of it can follow
   * - cmd_q
     - The command in the cycle after its write
     - Valid for one cycle
   * - H in itc_ctl_key
     - High-water mark of the counters
     - Moved at an accepted start and kept after an abort, as the interface specification states

Assertions
----------

itc_ctl_chk is bound to itc_ctl. It checks the APB completer (PSLVERR only with PREADY, PREADY only in an access phase and never in reset, zero data on a read error), the requester rules it relies on, single-cycle window requests, single-cycle start and abort pulses that never coincide, the stability of every active configuration and of the active key from one cycle before its start to the end of its operation, the relation of rf_rx_on to start and abort, the opening of a timed receive, the exclusion of listen from the other operations, the timebase register, irq against STATUS and IRQ_EN, the TX_BUF answer one cycle after each request, the payload gap rules of every accepted receive and transmit start over the full 20-bit gap, the DE sample delay of every listen start (a_led_de_delay), the pattern rule of every receive start, recomputed window by window from the active configuration (a_rx_pattern_rule), the lock count of every receive start at most the accumulation count less 2 (a_rx_lock_rule), the delay-lock loop rule of every receive start (a_rx_dll_rule), a high-water mark that only grows between clears, and an empty RX_BUF after the start of a receive with a payload and after the abort pulse of one whose payload group did not commit (a_rx_buf_start_clear, a_rx_buf_end_clear). It counts the receive starts and tags the held first-path figures with the receive that took them, so that a timestamp group never commits figures of an earlier receive (a_first_path_current). Every group commits and every completion bit of STATUS is set only while its operation runs, and every start pulse to a unit follows a start that fired (a_rx_groups_in_run, a_completion_in_run, a_rx_start_fired and the like).

The rules of Ends and restarts are checked at the command outputs. The checker forms the end of a receive from the STATUS events and the group commits, and asserts that every such end is followed by a receive abort and that every receive abort follows such an end (a_rx_end_abort, a_rx_abort_cause). A transmit or listen is aborted exactly in the cycle after an ending event other than its own report (a_tx_stop_abort, a_tx_abort_cause and the like). No unit is started before its last operation has ended (a_rx_start_ended, a_tx_start_ended, a_led_start_ended), no start pulse comes in the cycle of an abort pulse or in the cycle after it (a_start_after_abort), and a transmit or listen start comes at least three cycles after the done report of its unit (a_tx_start_after_end, a_led_start_after_end). The checker counts the reset as an abort in the first cycle after the release. The cover c_rx_restart_shortest is reached by a receive start two cycles after a receive abort.

itc_ctl_apb_chk is bound to itc_ctl_apb and itc_ctl_key_chk to itc_ctl_key. They carry the properties that make formal proves on the same modules: PREADY within 65 cycles and never in reset, a CMD write completing only after a cycle with a current sidelobe result, one window request per window read, a failed window read completing with PSLVERR and zero data, and for the key window that the counter checks follow the table of doc/interface.rst and that no counter value is used twice between key writes.
