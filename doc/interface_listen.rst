Listen mode
-----------

A listen operation drives the differential energy detector of the front end through one sweep and reports the phase at which the energy of a repeated pulse rises. The detector integrates for Tw at a phase φ in one pulse period (led_int_plus, then led_dump) and for Tw at φ + tstep in the next (led_int_minus). It then presents one comparison bit on led_de, and led_reset clears it for the next pair. The block steps φ over N = ⌈Ts/tstep⌉ positions, repeats the sweep over PG passes and counts the bits that are 1 per position. The passes alternate in direction, and the last one always runs downward to position 0, so a sweep lasts exactly 2·PG·N·Ts at every PG and every pair lies inside that span. The unit specification (itc_led) gives the exact edge of every strobe.

Setup and start
~~~~~~~~~~~~~~~

Firmware writes LED_CFG0 to LED_CFG2 and issues CMD with OP 3. WHEN 0 starts at once, WHEN 1 at START_TIME and WHEN 2 at the next tb_sync. A start is refused with CFG_ERR, and nothing is driven, unless

- Ts is 20 to 1,000 ns, tstep is 1 to 20 ns and below Ts, Tw is 4 to 100 ns and PG is 1 to 63,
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

A comparator whose output changes at the clock edge after the first cycle without int_minus needs a DE sample delay of at least 5 ns to be read in time.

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

An abort (CMD OP 4) stops the strobes and rf_listen_on in the next cycle and commits no result. A TB_JUMP ends the listen in the same way. Whether such an end or the result wins is set by the cycle in which the control unit sees the end, which for a CMD write with PREADY in cycle a is cycle a + 1, and for TB_JUMP the cycle j of the timebase step.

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

With LED_CFG1 bit 31 set, the found phase (T0 + found position · tstep) and Ts are handed to acquisition when the listen group commits. They stay valid until the next listen start, and a receive with the ACQ_CFG1 listen window enabled uses them to limit detections to a window around the predicted phase.
