Test plan
=========

The block is verified at the top level, with four itc_top instances on one timebase, against a bit-exact transaction model in Python written from this specification. The correlator, the CIR engine, the tracking arithmetic, the first-path search, the start-of-frame unit, the sequence generator and transmitter, and the payload receiver with its Viterbi decoder also have unit testbenches, which take their expected values from the same model. Every test runs with the bound assertion checkers of rtl/chk/ and from random initial state, on fixed seeds. Statistical targets are measured on the model.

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
   * - Tracking and timestamp
     - 3-unit invariant over 64 fractional delays, three lanes and a wrap in every instance, clock offsets of +40, −40 and 0 ppm with CLOCK_OFFSET, phase differences of four instances referred to one time, loops weighted by the pattern decisions, slips at the prompt window, marker reference half a sample off the grid, centre phase and centre sums, long packet rate hold
     - dv/tests/test_rx_track.py
   * - Ranging target
     - 1,000 model packets at 30 dB, 64-symbol preamble, up to ±40 ppm, and with a stronger later path 4 ns behind; a few packets through the RTL
     - dv/tests/test_ranging_target.py
   * - Acquisition hand-off and opening
     - noiseless L = 127 hand-off lag exact; target 4 with the receiver listening before the preamble and opened at its first symbol, at L = 8 and 127
     - dv/tests/test_acq_handoff.py, dv/tests/test_acq_opening.py
   * - Sequence check
     - loop-back with K = 1, 4 and 64, wrong key and counter, counter refusals, early ghost through tap 0, ghost in the start word, genuine path through tap 0, K = 0, commit order, switch on time with a late peak, short code refused
     - dv/tests/test_sts.py
   * - Payload
     - 0, 1 and 127 bytes with bursts of 1 and 16, a noisy channel, a CRC failure keeping the earlier groups, a short half-symbol refused, 127 bytes after K = 64 at 40 ppm
     - dv/tests/test_payload.py
   * - Model agreement
     - 24 packets with sequence and payload, the 1,024-symbol packet with a 127-chip code; the 20 sweeps are those of test_listen.py
     - dv/tests/test_agreement.py
   * - Tracking arithmetic
     - Farrow filter and CORDIC against the model
     - dv/unit/trk
   * - First path
     - 8x FIR and interpolation at all 64 positions, random multipath, tap-0 wrap, rising lobe at the window end, channel window, bank 1 with a ghost, abort, averaging over a wrap, a restart and slips
     - dv/unit/fpd
   * - Sequence generator and transmitter
     - FIPS-197 Appendix B and C.1 vectors, random blocks against the cryptography package, both code channels, hand-over of the core in mid-job, the consistency check, every transmit pulse against the model
     - dv/unit/sts
   * - Payload receiver
     - combining and soft values, Viterbi decoder with random noisy soft inputs, the longest payload, all-zero and all-one data and metrics at their limits, CRC outcome and output cycles
     - dv/unit/dem
   * - Mutants
     - one-line faults from dv/mutants/mutants.tsv, each against its catching test
     - make mutants

Planned cases
-------------

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Review row
     - Case
   * - A2
     - Receiver opened ten symbols before a noiseless packet: acquisition waits for the packet.
   * - B1
     - Positive clock offset with an early slip inside the accumulation: the timestamp keeps the 3-unit invariant once the correlator advances the tap count by two.

Cover points
------------

The bound checkers carry cover properties for an acquisition detection, a scan that ends without a candidate, a held correlator output, a gain update during a receive, an ADC gap and the rise of the framing's seeded flag. Coverage is not yet collected in CI, so these points are not reported, and the other units have no cover points yet.
