Burst demodulator algorithm
===========================

This chapter defines the waveform that the burst demodulator ``fk_demod``
receives and its arithmetic bit for bit. The C model (``model/fk_dm_model.c``)
implements it directly, and the RTL must produce the same detector values,
correlations, decisions, NCO words, loop states and metrics for every input
sample. Integers are two's complement. ``x >> s`` is an arithmetic shift right
(floor division by 2^s), and sat_w(x) clamps x to the range of a w-bit signed
integer.

Parameters and formats
----------------------

.. list-table::
   :header-rows: 1

   * - Item
     - Value or format
   * - Preamble p
     - 64 chips, chip k is -1 where bit k of 0x0FBB19AA1852D068 is set and +1
       otherwise
   * - Cover s
     - LFSR b(n + 17) = b(n + 14) xor b(n), b(0) to b(16) all 1, chip
       s_n = 1 - 2 b(n) for payload chip n
   * - Matched filter
     - 15 taps, h(0) to h(7) = 127, 70, -10, -16, 7, 3, -3, 1, h(-k) = h(k),
       output y 10 bits, look-ahead 7 input samples
   * - Detector words
     - correlation C 16 bits, Cq 12 bits, product Dq 20 bits, sum S 24 bits,
       energy E 26 bits unsigned
   * - THRESH
     - 16 bits unsigned, T = THRESH / 2^16, default 2000
   * - R (PRE_REPS)
     - 6 bits, default 32, at least K_det + P + K_a + 10
   * - K_det, P, K_a (DET_REPS, PULL_REPS, AMP_REPS)
     - 4 bits each, 1 to 15, defaults 8, 6 and 8
   * - Signal test S
     - S^2 = 49 / 16 (S = 1.75)
   * - Timing NCO
     - tau, sample index with 24 fraction bits; rate nu 16 bits signed
       (2^-24 samples a chip); mu 8 bits
   * - Carrier NCO
     - phase 24 bits (2^-24 cycle); frequency F 18 bits signed
       (2^-24 cycles a chip)
   * - Sine and cosine
     - 1,024 points a cycle, 12 bits signed, amplitude 2047
   * - Chip words
     - on-time and half-chip samples 11 bits after interpolation and after
       derotation
   * - Correlations c(a)
     - 17 bits, 64 rows, Sylvester Hadamard order
   * - CORDIC
     - vectoring, 16 iterations, angle 16 bits signed (2^-16 cycle)
   * - Timing scale U
     - 24 bits unsigned, from the detector sum once a burst
   * - Timing error
     - 16 bits signed (about 3,300 a sample of timing error)
   * - Loop gains
     - eight gains (timing and carrier, Kp and Ki, acquisition and tracking),
       each a 4-bit mantissa m and a 5-bit shift s, gain m / 2^s, m = 0
       disables
   * - FREQ_EST (status)
     - 16 bits signed, the CORDIC angle of the detector sum, f = value / 2^22
       cycles a chip
   * - AMPLITUDE (status)
     - S_A, 24 bits signed, sum of Re c(0) over the K_a repetitions
   * - NOISE (status)
     - S_v >> 10, 32 bits unsigned, S_v the sum of Re c(a)^2 for a = 1 to 63
       over the K_a repetitions
   * - G (status)
     - 16 bits unsigned, G = value / 2^20
