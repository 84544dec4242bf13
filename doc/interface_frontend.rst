ADC and gain control ports
--------------------------

The ADC delivers three complex samples per cycle on adc_i and adc_q with adc_valid, and the block drives the receiver gain through agc_gain with the agc_gain_update and agc_gain_settled handshake.

.. list-table::
   :header-rows: 1
   :widths: 22 8 70

   * - Port
     - Dir
     - Behaviour
   * - adc_valid
     - in
     - High in every cycle whose three samples are valid. It must be high in every cycle of a receive.
   * - adc_i, adc_q
     - in
     - Lane k of the cycle is the sample at tb_time + 64·k of the same cycle, 6-bit two's complement. −32 and +31 count as saturated.
   * - agc_gain
     - out
     - Gain code, 0 for the least gain. It changes only in a cycle with agc_gain_update high and keeps its value between receives. Reset sets it to 0.
   * - agc_gain_update
     - out
     - One-cycle pulse with every new code, at the start of every receive and with every step of the gain loop, only while rf_rx_on is high.
   * - agc_gain_settled
     - in
     - Asynchronous level. After every update pulse the front end must pull it low from the next cycle on, keep it low for at least two clock cycles and raise it once the new gain has settled. A pulse that comes while the level is still low from an earlier one restarts that wait. The block acts only on the level from the cycle after the pulse on, so a low that ends by the pulse cycle is not taken as the answer to a new pulse.

ADC gap
~~~~~~~

A receive takes the ADC samples from the cycle in which it starts to the cycle in which it ends. A cycle of a receive with adc_valid low is an ADC gap. The first gap sets STATUS.ADC_GAP and ends the receive, and the samples of the gap cycle are not used. adc_valid is ignored outside a receive.

Gain handshake
~~~~~~~~~~~~~~

A receive runs from the cycle s in which rf_rx_on rises to its last cycle e. The block puts RX gain_init (AGC_CFG) on agc_gain and pulses agc_gain_update in cycle s + 1, the cycle after rf_rx_on rises. It then waits until it has seen agc_gain_settled low and afterwards high, both through a two-flop synchronizer, so the port is seen two cycles late. The samples from the start of the receive until the cycle in which the settled level is seen high are marked as settling: they are not used for detection, for the DC estimate or for the CIR.

With the gain loop enabled (AGC_CFG bit 0), the block then measures the power over windows of 2^window_log2 cycles and steps the code by one after a window whose power is above AGC_POWER[15:0] (down) or below AGC_POWER[31:16] (up), within 0 to 31. A step decided in cycle x puts the new code on agc_gain with a pulse in cycle x + 1. Every step repeats the handshake and marks the samples as settling again. Steps stop at lock, after which agc_gain keeps its value until the receive ends. The exact power measure, window timing and hold cycles are given in the front-end specification. A receive with the loop on can acquire only when the power window is at least one symbol long (2^window_log2 ≥ N/3 cycles) and the band of AGC_POWER is wider than the swing of the window power over the code. A shorter window sees the window power of a sparse code swing past the band, so the loop steps through the preamble and every step restarts the warm-up of the detector.

No pulse comes after cycle e, and agc_gain then keeps the code of the last pulse until the next receive. A receive that ends in cycle s therefore gives no pulse and leaves agc_gain unchanged, and a step decided in cycle e is dropped.

An update pulse in cycle u with agc_gain_settled low in cycles u + 1 to u + S (S ≥ 1) and high again from u + S + 1 marks the samples presented on adc_i and adc_q in cycles u − 1 to u + S + 2 as settling. A front end that never pulls agc_gain_settled low keeps the samples settling, and the receive then ends with a preamble or frame timeout. A low pulse shorter than two cycles can be missed by the synchronizer with the same result.

Reset
~~~~~

During reset agc_gain is 0 and agc_gain_update is low. Samples are ignored until a receive starts, so the ADC may run or stop freely outside a receive and across a reset.
