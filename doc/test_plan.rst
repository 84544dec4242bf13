Test plan
=========

The block is verified at the top level, with four itc_top instances on one timebase, against a bit-exact transaction model in Python written from this specification. The correlator, the CIR engine, the first-path search and the start-of-frame unit also have unit testbenches, which take their expected values from the same model. Every test runs with the bound assertion checkers of rtl/chk/ and from random initial state, on fixed seeds. Statistical targets are measured on the model.

Tests in place
--------------

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Feature
     - Cases
     - Test
   * - Registers and APB
     - reset values, read and write with byte strobes, access types, reserved bits, unmapped addresses, KEY window and PPROT, W1C against a hardware set, irq, four independent instances
     - dv/tests/test_regs.py
   * - Commands and errors
     - starts immediately, at a time and on tb_sync, start while busy, abort in each state, reserved WHEN, timebase jump, tb_sync during an operation, every configuration check, timeouts, frame numbers, shadow and active copies, turnaround delay
     - dv/tests/test_control.py
   * - Reset
     - reset in mid-transfer and mid-operation, one instance alone, an access in the first cycle after release, timebase check after reset
     - dv/tests/test_control.py
   * - Receive
     - noiseless single path on four antennas with antenna delays, bit-exact CIR and result group, first-path phase differences, timebase wrap, searchback through tap 0, gain step mid-accumulation and gain steps up, pattern with 0 and −1 symbols, CIR_SHORT, L = 8 and L = 127, the 1,024-symbol packet, ADC gap, the three timeouts, abort and reset mid-frame, CIR read while owned, commit and timestamp latency, noiseless hand-off over a sweep of delays, the first front-end cycles of a receive against the model
     - dv/tests/test_rx.py
   * - Acquisition target
     - 500 preambles at the SNR of Pd 0.8 and Pfa 1e-6, 1e7 noise-only lags
     - dv/tests/test_rx_acq_target.py
   * - Transmit
     - every slot and fine delay, timebase wrap, lead boundary on both sides, targets half a wrap away, far targets that must wait, leading zero chips, refused codes, immediate and tb_sync starts, timebase steps while armed, abort and reset mid-frame, loop-back into four receivers, turnaround
     - dv/tests/test_tx.py
   * - Listen
     - decision time target, 20 sweeps bit-exact, range ends, both gap rules, abort and reset mid-sweep, timed and tb_sync starts, hand-off to acquisition
     - dv/tests/test_listen.py
   * - Listen statistics
     - ADE histograms against eq. 11 and max-detection rate against eq. 15 of the Crepaldi et al. paper
     - dv/tests/test_listen_stats.py
   * - Correlator
     - L = 8, 31, 127, random flags, slips, timebase wrap, abort, reset, Trigg-Leach decision, dwell, listen window, listen phase with a sub-nanosecond fraction at both window edges, sidelobe first, scan ties and drops
     - dv/unit/acq
   * - CIR engine, first path, start of frame
     - partial words, slips, holds, 1,024 symbols at full scale, random RAM, ownership edges, wrapped first paths, CIR-short boundaries, decisions after the match
     - dv/unit/cir
   * - Mutants
     - one-line faults from dv/mutants/mutants.tsv, each against its catching test
     - make mutants

Planned cases
-------------

These cases belong to parts that are not built yet. Each is written here so that it is run when its part lands.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Review row
     - Case
   * - S1, F1, F6, F8
     - Noiseless path half a sample off the grid with the delay-lock loop running, 30 accumulated symbols and the marker 8 symbols later: the timestamp lies within 3 units. The same with a timebase wrap inside the accumulation, with a gain step at accumulated symbol 10, and on the 1,024-symbol packet at 40 ppm.
   * - S2, F2, F7
     - Four instances with independent frequency seeds at 30 dB: the reported centre phases, referred to one time, follow the antenna delays within the phase budget, with a 260 kHz residual carrier and with a 100 kHz NCO word.
   * - S3, F3
     - K = 1, p = 4, an early ghost 12 ns before the peak in the sequence only: the consistency flag clears. The same with L = 127, p = 0 and the ghost in word 63.
   * - S4, F9 to F11
     - Transmit from counter 100 with K = 4, then a turnaround receive from 104: accepted. A receive from 100 afterwards: refused with CFG_ERR. A reset in mid-frame, a key write, and a range that wraps the counter.
   * - F4, F5
     - The sequence check refused at L = 8, and a 40 ppm frame with K = 64 whose framing slips twice during the sequence.
   * - R3, R9
     - A 127-byte payload after 64 sequence blocks decoded without error at 12 dB per symbol, and a payload layout with a short half-symbol refused.
   * - A2
     - Receiver opened ten symbols before a noiseless packet: acquisition waits for the packet.

Cover points
------------

The bound checkers carry cover properties for an acquisition detection, a scan that ends without a candidate, a held correlator output, a gain update during a receive, an ADC gap and the rise of the framing's seeded flag. Coverage is not yet collected in CI, so these points are not reported, and the other units have no cover points yet.
