Listen mode
-----------

A listen operation drives the differential energy detector of the front end through one sweep and reports the phase at which the energy of a repeated pulse rises. The detector integrates for Tw at a phase φ in one pulse period (led_int_plus, then led_dump) and for Tw at φ + tstep in the next (led_int_minus). It then presents one comparison bit on led_de, and led_reset clears it for the next pair. The block steps φ over N = ⌈Ts/tstep⌉ positions, repeats the sweep over PG passes and counts the bits that are 1 per position. The passes alternate in direction, and the last one always runs downward to position 0, so a sweep lasts exactly 2·PG·N·Ts at every PG and every pair lies inside that span. The unit specification (itc_led) gives the exact edge of every strobe.

Setup and start
~~~~~~~~~~~~~~~

Firmware writes LED_CFG0 to LED_CFG2 and issues CMD with OP 3. WHEN 0 starts at once, WHEN 1 at START_TIME and WHEN 2 at the next tb_sync. A start is refused with CFG_ERR, and nothing is driven, unless

- Ts is 20 to 1,000 ns, tstep is 1 to 20 ns and below Ts, Tw is 4 to 100 ns and PG is 1 to 63,
- the DE sample delay is 5 ns or more,
- Ts − Tw − 2·tstep ≥ DE sample delay + reset pulse + 3 ns,
- Ts + tstep − Tw ≥ dump pulse.

The sweep start T0 is reported in LED_START. For a start at a time it is START_TIME rounded up to the next nanosecond of the strobe ports. A start at a time is late when that nanosecond lies less than eight cycles ahead when the start reaches the listen unit, or has already passed. The difference is read as a signed 40-bit value, as for a transmit, so a START_TIME 2^39 units or more ahead is also late. A late start sets STATUS.LISTEN_LATE and OP_END, ends the operation and runs no sweep. No strobe is driven, rf_listen_on stays low, the listen group does not commit and the ADE window keeps the counts of the previous sweep. A start with WHEN 0 or 2 is never late. The listen unit judges the start in the cycle of its start pulse, c + 1, and in every later cycle until the sweep starts, and STATUS.LISTEN_LATE is set at the end of the third cycle after the judging cycle (c + 4 for a time that had passed at the start pulse).

Port behaviour
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Port
     - Behaviour during a sweep
   * - rf_listen_on
     - High from the cycle holding T0 until the cycle of the last reset pulse, low otherwise
   * - led_int_plus, led_dump, led_int_minus, led_reset
     - Bit k of a cycle drives the nanosecond at tb_time + 64·k of that cycle. Every edge lies on a whole nanosecond counted from T0, so edges never drift over the sweep, and no two strobes are high in the same nanosecond.
   * - led_de
     - Read once per pair at the clock edge that ends the cycle holding the nanosecond one DE sample delay after int_minus ends. The comparator must show the pair's bit at that edge.

A DE sample delay of 5 ns reads in time a comparator whose output changes as late as the clock edge after the first cycle without int_minus, whatever the lane in which int_minus ends. The shorter delays that faster comparators would allow are refused, because the block cannot tell which comparator is fitted.

Results and interrupt
~~~~~~~~~~~~~~~~~~~~~

When the sweep ends, the block finds the maximum count, searches back from it over the positions whose count is at least the maximum minus one, allowing gaps shorter than the LED_CFG2 window, and reports the first position of that cluster. The listen group (LED_INFO, LED_RESULT, LED_START) commits, STATUS.LISTEN_DONE and STATUS.OP_END are set and irq follows IRQ_EN. This happens at the end of cycle r, counted in clock cycles from cycle 0, the cycle whose tb_time holds T0 (tb_time = T0 − 64·λ0 with λ0 = 0, 1 or 2). With all times in nanoseconds, r = ⌈(2·PG·N·Ts + λ0)/3⌉, the first cycle that begins at or after the end of the sweep, or a later cycle while the search still runs. With N ≤ 64 the search adds at most 16 cycles. The sweep counts cycles, not the timebase. Cycle r without the search is therefore the first cycle whose tb_time is at or after T0 + 64·2·PG·N·Ts (modulo 2^40) only when no tb_sync steps the timebase during the sweep. With PG 10, Ts 100 ns, tstep 5 ns, Tw 30 ns and a DE sample delay of at most 31 ns, r = 13,334 and cycle r begins 40,000 to 40,002 ns after T0.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Register
     - Content
   * - LED_RESULT
     - Found position, position of the maximum (lowest on a tie) and the maximum count
   * - LED_START
     - T0
   * - ADE window
     - Count of position i at 0x1000 + 4·i after a completed sweep, zero at and above N

An ADE window read completes with PSLVERR and zero data while a listen operation is waiting or running, after a reset until a sweep completes, and after a sweep that was aborted once it had fired. The listen unit judges a read in the cycle after its setup phase. A read whose setup phase is in cycle r or later returns the counts of the sweep that committed in cycle r. A read whose setup phase is in cycle r − 1 or earlier completes with PSLVERR, even though its PREADY comes after cycle r.

An abort (CMD OP 4) commits no result, and every strobe and rf_listen_on are low from cycle a + 3 (from j + 2 for a TB_JUMP in cycle j). A TB_JUMP ends the listen in the same way. Whether such an end or the result wins is set by the cycle in which the control unit sees the end, which for a CMD write with PREADY in cycle a is cycle a + 1, and for TB_JUMP the cycle j of the timebase step.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - End seen in cycle
     - Outcome
   * - r − 1 or earlier
     - The listen ends without a result. ABORTED (or TB_JUMP) and OP_END are set, LISTEN_DONE is not, the listen group keeps its earlier content and nothing is handed to acquisition. The listen unit fires the sweep in cycle −5, so after an end seen in cycle −5 or later every ADE window read completes with PSLVERR until the next sweep commits. An end seen in cycle −6 or earlier, for example while a start at a time waits for START_TIME, leaves the ADE window with the counts of the previous sweep
   * - r
     - The group commits as above, with LISTEN_DONE and OP_END. ABORTED (or TB_JUMP) is set as well
   * - r + 1 or later
     - The listen has ended. An abort has no effect, and a TB_JUMP only sets its STATUS bit

A CMD OP 4 write with PREADY in cycle r − 2 and a TB_JUMP in cycle r − 1 thus both cancel the result, and a CMD OP 4 write with PREADY in cycle r − 1 leaves it committed.

Listen then receive
~~~~~~~~~~~~~~~~~~~

With LED_CFG1 bit 31 set, the found phase (T0 + found position · tstep) and Ts are handed to acquisition when the listen group commits. They stay valid until the next listen start or the next timebase step, and a receive with the ACQ_CFG1 listen window enabled uses them to limit detections to a window around the predicted phase. Acquisition takes the hand-off in the cycle of the receive's start pulse, c + 1 for a receive that fires in cycle c, and keeps that copy until the receive ends. A receive that takes no hand-off runs without the window.

The found phase is a phase within the pulse period, so the window repeats every Ts. It admits every lag that lies within the ACQ_CFG1 half-width of the found phase plus a whole number of periods (acquisition specification, Listen window). The window therefore lines up with the preamble symbol of N = 8·L ns exactly when Ts divides N. It then admits the same N/Ts stretches of every symbol, Ts apart, and the stretch that holds the arrivals holds them in every symbol. A symbol longer than the longest Ts lines up in the same way, for example the 1,016 ns symbol of L = 127 with a Ts of 508, 254 or 127 ns, and the arrivals can then lie one or more periods after the found phase. With a Ts that does not divide N, the stretches move by N mod Ts from one symbol to the next. The arrivals are then inside the window only in the symbols in which a stretch passes over them, so acquisition comes late or not at all. The block does not check the pairing, and a receive with the window enabled must follow a listen whose Ts divides N.

A timebase step is a cycle j in which tb_time differs from its value in cycle j − 1 plus 192, modulo 2^40, counted from cycle X + 3, where rst_n rises in cycle X, so a step in cycle X + 2 is not flagged. It is a step whether tb_sync is high (a load) or low (TB_JUMP). A tb_sync that continues the count is no step and keeps the hand-off, because it leaves the found phase in line with the pulses on the shared timebase, whereas a load moves the time axis of every instance on the shared timebase at once and drops the hand-off in each. A step in cycle j drops a valid hand-off at the end of cycle j, so a receive whose start pulse comes in cycle j + 1 or later runs without the window until another listen hands a phase off. This includes a receive started at the same tb_sync (WHEN 2), which fires in cycle j. A listen that sees a step hands nothing off. The cases near the commit cycle r, for a listen whose start pulse came in cycle c + 1, are listed below.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Step in cycle
     - Outcome
   * - c or earlier
     - The sweep is not affected. A step without tb_sync while a listen waits for tb_sync ends it without a start pulse, so no listen fires in the cycle of a TB_JUMP. A timed listen gets its start pulse in c + 1 and waits for START_TIME in the listen unit, so a step during that wait belongs to the rows below
   * - c + 1 to r − 1, without tb_sync
     - The listen ends with TB_JUMP and without a result, as in the table above. Nothing is handed off
   * - c + 1 to r − 1, with tb_sync
     - The listen continues and TS_INVALID is set. Its strobes stay on the timebase on which its start was decided, which is the new one only when the load comes before a timed start is decided. The group commits in cycle r with LISTEN_DONE, and nothing is handed off in either case
   * - r
     - The group commits with LISTEN_DONE, and TB_JUMP or TS_INVALID is set as well. Nothing is handed off, so led_acq_phase.valid never rises
   * - r + 1 or later
     - The hand-off is valid from cycle r + 1 until the end of the step cycle. A TB_JUMP only sets its STATUS bit

A receive that runs in cycle j keeps the hand-off it took at its start. A step without tb_sync ends that receive with TB_JUMP. After a load with tb_sync the receive continues with TS_INVALID and its window on the old timebase, so it can miss the preamble and end by a timeout.
