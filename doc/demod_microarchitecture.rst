Burst demodulator microarchitecture
===================================

The demodulator runs at three rates. The front end and the preamble detector
take one filtered sample at a time, at most one a clock. Timing recovery turns
the samples into chip strobes, one a chip and about one every two clocks, each
carrying the on-time sample and the half-chip sample after it. Carrier
derotation and the chip buffers work on strobes. Everything after the chip
buffers runs once a symbol of 64 chips, clocked and time-shared, and must be
done with a symbol within 127 clocks, because at one sample a clock and a chip
clock 100 ppm fast a symbol lasts 127.99 clocks.

Per-sample and per-chip logic is a pipeline that moves on every clock and
carries a valid bit. Only the delay lines of samples and chips advance on a
valid sample or strobe. A gap in the input therefore delays a result but
changes neither its value nor its distance in cycles from the sample that
completed it, which gives the fixed latency of the interface chapter.

``fk_dm_pkg`` holds the widths, the register addresses, the states and the
packed structs passed between units. The interface chapter gives the ports and
registers, and the algorithm chapter the arithmetic of every unit.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Contents
   * - Reset
     - ``fk_reset_sync``
     - The decoder's synchronizer, with ``ports_open`` one cycle after the
       internal reset ends.
   * - Front end
     - ``fk_dm_front``
     - ``s_axis`` slave, input register, RRC matched filter as a symmetric
       constant-coefficient FIR at two samples a chip, sample index counter.
   * - Preamble detector
     - ``fk_dm_detect``
     - 64-chip sliding correlator, window energy, differential product with
       the correlation one repetition back, sum over K_det repetitions for each
       of the 128 sample phases, threshold test, peak pick, restart.
   * - Timing recovery
     - ``fk_dm_timing``
     - Timing NCO, two cubic Farrow interpolators, strobe generation, PI loop
       with acquisition and tracking gains.
   * - Carrier recovery
     - ``fk_dm_carrier``
     - Carrier NCO with load of frequency and initial phase, sine and cosine
       table, derotation of both chip streams, PI loop.
   * - Symbol correlator
     - ``fk_dm_corr``
     - Ping-pong chip buffers, PN cover generator, despreading, 64-point fast
       Hadamard transform, early and late correlation of the winning row.
   * - Decision and estimation
     - ``fk_dm_decide``
     - Argmax, CORDIC shared by three jobs, timing error, amplitude and noise
       sums, signal test, sequential divider for G and the status values.
   * - Metric output
     - ``fk_dm_out``
     - Metric scaling, output buffer on a RAM wrapper, pending count,
       truncation and stand-in beat, ``m_axis`` master.
   * - Control
     - ``fk_dm_ctrl``
     - APB4 slave, registers and counters, burst state machine,
       configuration sampled at detection, repetition and symbol counts.

The top ``fk_demod`` connects the units by name. The file list is
``rtl/fk_demod.f``, and the wrappers ``fk_reset_sync`` and ``fk_ram_1r1w``
come from ``rtl/wrap/``, shared with the decoder.

Sample pipeline
---------------

Cycles are counted from the cycle in which a sample is accepted on ``s_axis``
(cycle 0). Signal names end in ``_sK`` for a per-sample or per-chip value valid
in cycle K, and in ``_cK`` for a per-symbol value valid K cycles after the
symbol's processing starts.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Front end and detector
     - Timing, carrier and correlator
   * - 0
     - Input register and filter delay line written at the end of the cycle.
     -
   * - 1 to 4
     - Symmetric pre-add, constant products, adder tree, rounding.
     -
   * - 5
     - Filtered sample (``front_all_sample_s5``). Correlator delay line
       shifted. Phase memory read.
     - Interpolator window shifted. Strobe decision.
   * - 6, 7
     - Correlator adder tree, c_k registered at the end of 7.
     - Farrow coefficients, first Horner step.
   * - 8, 9
     - Differential product d_k. Product history read for
       d_(k - 128 K_det).
     - Horner steps, rounding. Chip strobe valid in 10
       (``timing_carrier_chip_s10``).
   * - 10
     - Repetition sum D_k. Product history written with d_k.
     - Carrier phase to table address.
   * - 11, 12
     - Phase memory written with c_k and D_k. Metric and threshold products.
     - Sine and cosine, complex products.
   * - 13
     - Threshold compare and peak compare. Crossing registered, valid in 14.
     - Rounding. Derotated chips valid in 14 (``carrier_corr_chip_s14``).
   * - 14
     - Detection event valid when the sample closes a peak window
       (``detect_ctrl_event_s14``).
     - Chip written into the fill buffer. After chip 63 the symbol's
       processing starts in cycle 15 (c0).

The threshold test of a sample is made in cycle 13, which bounds the THRESH
case of the interface chapter's table at 16 cycles.

Preamble detector
-----------------

The correlator delay line holds the last 127 filtered samples, and the 64 taps
two samples apart are summed with the signs of p by two adder trees, one for I
and one for Q, in cycles 6 and 7. The window energy is a running sum updated
from the sample entering and the one leaving the window.

The sample phase k mod 128 addresses two memories. The phase memory holds, for
each phase, the last correlation c and the repetition sum D. It is read in
cycle 5 for c_(k - 128) and D_(k - 128) and written in cycle 11 with c_k and
D_k. The next read of the same phase is at least 128 cycles later, so a read
never meets the write of its own address. The product history is a circular
buffer of 128 x 16 products addressed by the sample count since the restart.
Sample k reads d_(k - 128 K_det) in cycle 8 and writes d_k in cycle 10. When
K_det is 16 both refer to one address, and the read comes first.

The sum is D_k = D_(k - 128) + d_k - d_(k - 128 K_det), kept exactly in
integers, so it never drifts. Neither memory is reset. The detector counts the
samples since its restart (reset, or CTRL.ENABLE set from 0) and reads c and D
as zero while the count is below 128, and the old product as zero while it is
below 128 K_det. A crossing is armed when the count reaches 128 (K_det + 1) and
the control is in SEARCH.

The first crossing opens a peak window of 128 samples, the crossing sample
included. The window keeps the first sample of the largest metric, and at its
last sample the detector issues the event with the peak's sample index k*,
D_(k*) and c_(k*). A window is abandoned when the control leaves SEARCH.

Timing and carrier recovery
---------------------------

On a detection the control passes the start index k* + 258 to the timing unit.
The correlation c_(k*) ends its window at k*, so the repetitions after it start
at k* + 2, k* + 130 and k* + 258, and the timing NCO starts with mu = 0 at the
third of these, which is the first chip of PULL_IN. ACQUIRE lasts from the
event to that sample, at least 130 samples, and the CORDIC needs 40 cycles of
it.

The timing NCO holds the next on-time instant and the next half-chip instant.
A filtered sample m produces a strobe when m = floor(t_h) + 2, with t_h the
half-chip instant, because both interpolation windows are then complete. The
window register holds the last six filtered samples, which covers both
windows. A strobe is one ``dm_chip_t`` with the two interpolated samples.

The carrier NCO advances once a strobe. The two samples of a strobe are
derotated with their own phases, which the algorithm chapter gives, by two
complex multipliers sharing one quarter-wave table with two read ports.

Both loops take one error per symbol or preamble repetition from the decision
unit and hold it until the first strobe of the symbol two later. An error from
symbol s is therefore applied from chip 0 of symbol s + 2, whatever the
clock. The error arrives by c40, and chip 0 of symbol s + 2 reaches the timing
NCO at c119 at the earliest, so the hold never waits.

Symbol correlator
-----------------

Each chip stream has a fill buffer and a hold buffer of 64 chips, swapped at
c0. In cycle c0 the on-time chips are multiplied by the despreading signs,
the preamble p or the 64 cover chips of this symbol, and loaded into the
transform register. The transform is the constant-geometry form of the
Sylvester Hadamard transform: one stage of 32 complex butterflies, whose
outputs x(2i) + x(2i + 1) go to position i and x(2i) - x(2i + 1) to position
i + 32, is applied six times in c1 to c6, and the register then holds c(a) in
natural row order from c7. Each stage adds one bit.

The cover generator runs one LFSR step a cycle and fills the next symbol's 64
cover chips in c23 to c86. For the first payload symbol it is seeded in the
second marker repetition, once the control has seen that repetition's sign.
Because despreading is applied to the buffered symbol, the choice between p
and the cover is made at c0 and needs no guess about the marker.

The early and late correlations use the half-chip hold buffer and the winner's
row. The signs are the row's Hadamard entries, the parity of the bitwise AND
of row and chip index, times the despreading signs. Eight chips a cycle are
summed in c15 to c22, and chip 0's early term uses the last half-chip sample
of the previous symbol, which is kept in a register.

Symbol schedule
---------------

.. list-table::
   :header-rows: 1

   * - Cycles
     - Work
     - Unit
   * - c0
     - Buffer swap, despreading, transform load.
     - corr
   * - c1 to c6
     - Six butterfly stages.
     - corr
   * - c7 to c14
     - Eight rows a cycle: argmax by an eight-way compare and a running
       maximum, metric products.
     - decide, out
   * - c8 to c15
     - Metric rounding, offset and clamp into the beat register.
     - out
   * - c7
     - Re c(0) into the amplitude sum in ESTIMATE, its sign to the control
       in MARKER.
     - decide
   * - c7 to c69
     - One row a cycle squared into the noise sum (ESTIMATE only).
     - decide
   * - c15
     - Winner and its c(a) registered.
     - decide
   * - c15 to c22
     - Early and late correlations.
     - corr
   * - c15 to c32
     - CORDIC on the winner's c(a), phase error valid in c33.
     - decide
   * - c16 to c27
     - Beat written to the output buffer, one word a cycle.
     - out
   * - c23 to c25
     - Timing error, normalized, valid in c26.
     - decide
   * - c26 to c40
     - Loop filters of both loops, held for symbol s + 2.
     - timing, carrier
   * - c70 to c75
     - Signal test after the last ESTIMATE repetition.
     - decide
   * - c80
     - A burst that ends here leaves for SEARCH or IDLE.
     - ctrl

Every unit is done with a symbol by c80, and the next symbol starts at c127 at
the earliest. The transform register is read until c69, the half-chip hold
buffer until c22 and the cover chips until c22. No job of one symbol
overlaps the same job of the next.

A burst ends only at c80 of the repetition or symbol that decides its end (a
failed signal test, the timeout, or the last payload symbol), when no work of
the burst is left in any unit. The CORDIC and the divider are therefore free
when the next detection arrives, and its jobs never meet those of the
burst before.

Decision and estimation
-----------------------

The CORDIC is iterative, one micro-rotation a cycle after a quadrant
pre-rotation. It takes three jobs: the frequency estimate from the angle of
D_(k*) and the initial phase from c_(k*) in ACQUIRE, one after the other,
and the phase error of each repetition and symbol from PULL_IN on. The jobs
of ACQUIRE end before PULL_IN's first symbol exists, so the three never meet.

In ESTIMATE the unit sums S_A, the sum of Re c(0), and S_v, the sum of
Re c(a)^2 for a = 1 to 63, over the K_a repetitions, with one multiplier. After
the last ESTIMATE repetition it makes the signal test without a divide,
S_A > 0 and 63 S_A^2 >= S^2 K_a S_v, in c70 to c75. A passing burst starts the
sequential divider, which produces one quotient bit a cycle. It computes
G = min(63 S_A / S_v, 43 K_a / S_A) and sigma^2 = S_v / (63 K_a), and A is
S_A / K_a by a shift, since K_a is a power of two. The divider needs about 70
cycles once a burst and is done long before the first payload symbol, which
comes at least two marker repetitions later.

Metric output
-------------

In PAYLOAD the output unit scales eight rows a cycle, mu(a) = clamp(round(G
Re c(a)) + 20, 0, 63), with eight multipliers, and fills the 384-bit beat
register by c16.

The output buffer is one ``fk_ram_1r1w`` of 256 words of 32 bits, split into
16 slots of 16 words, of which a beat uses 12. A slot's ``tlast`` and
``tuser`` are kept in flops beside it. The writer stores a beat in 12
consecutive cycles from c16. The reader starts a beat when a complete one is
in the RAM and its assembly register is free, reads 12 words in 12 cycles and
passes the assembled beat to the output register, which drives ``m_axis`` and
loads when it is empty or its beat is being taken. While the sink is stalled
the buffer holds 16 beats, the assembly and output registers included.

A pending count rises when a write starts and falls when ``m_axis`` accepts a
beat, both registered. A symbol overflows when the count is 16 at c16. A count
below 16 leaves at least one slot whose read has finished, so the writer never
meets the reader on one address. The writer and the reader move one word a
cycle, so a beat takes 12 cycles to drain while a new beat comes every 127
cycles or more.

The truncation state has two bits: the burst has written a beat, and a
stand-in is owed. The first overflow of a burst sets the stand-in flag if the
burst has written a beat, and tells the control to count OVERFLOWS. While the
flag is set, every symbol write of any burst is refused, and the stand-in, 12
words of metrics 20 with ``tlast`` set, is written in the first cycle in which
the count is below 16 and the writer is idle. Writing it clears the flag.

Control
-------

.. list-table::
   :header-rows: 1

   * - From
     - Event
     - To
   * - IDLE
     - CTRL.ENABLE set (the detector restarts)
     - SEARCH
   * - SEARCH
     - CTRL.ENABLE cleared
     - IDLE
   * - SEARCH
     - Detection event. Configuration sampled, DETECTS counts.
     - ACQUIRE
   * - ACQUIRE
     - First chip strobe of the correlator (sample k* + 258)
     - PULL_IN
   * - PULL_IN
     - P repetitions processed (c7 of the last)
     - ESTIMATE
   * - ESTIMATE
     - K_a repetitions processed and the signal test passed (c75 of the last)
     - MARKER
   * - ESTIMATE
     - Signal test failed. FALSE_DETECTS counts at c80.
     - SEARCH or IDLE
   * - MARKER
     - Second negative repetition in a row (c8). STATUS burst values loaded.
     - PAYLOAD
   * - PULL_IN, ESTIMATE, MARKER
     - Repetition R + 2 since PULL_IN's start processed without a marker.
       FALSE_DETECTS counts at c80.
     - SEARCH or IDLE
   * - PAYLOAD
     - c80 of symbol N - 1. BURSTS counts.
     - SEARCH or IDLE

The return goes to IDLE when CTRL.ENABLE is clear. The control tells the
correlator at each c0 what the symbol is (preamble repetition or payload
symbol a) and whether it is the burst's last. It counts repetitions and
symbols in correlator symbols, which come from strobes, so no state times out
on clocks. The timing unit stops producing strobes after the last chip of the
burst, and after a false detection at its c80.

The APB slave follows the decoder's register block: the address is decoded in
the setup phase and registered, and the access phase completes with no wait
state. A configuration write is checked against its field range and, for the
four repetition registers, against the sum rule computed from the register
values with the written one in place, in the setup phase. The counters use
the decoder's split form, with a registered step and a 16-bit carry chain.

Memories
--------

Arrays over 4,096 bits use the two-port RAM wrapper and become SRAM macros.
Smaller arrays are flops.

.. list-table::
   :header-rows: 1

   * - Memory
     - Organization
     - Bits
     - Mapping
   * - Filter delay line
     - RRC taps x 24
     - under 1,000
     - flops
   * - Correlator delay line
     - 127 x 24, every tap read on every sample
     - 3,048
     - flops
   * - Phase memory
     - 128 x (c, 36 bits, and D, 40 bits)
     - 9,728
     - ``fk_ram_1r1w``, three 2P 256x32 macros
   * - Product history
     - 2,048 x 32 (16 repetitions of d)
     - 65,536
     - ``fk_ram_1r1w``, eight 2P 256x32 macros
   * - Chip buffers
     - two streams x fill and hold x 64 x 24
     - 6,144 in four arrays of 1,536
     - flops, read 64 at once
   * - Transform register
     - 64 x 36
     - 2,304
     - flops
   * - Output buffer
     - 256 x 32, 16 slots
     - 8,192
     - ``fk_ram_1r1w``, one 2P 256x32 macro

The chip buffers and the transform register are read whole at c0 and by row
slices afterwards, which a macro cannot do. The phase memory and the product
history see one read and one write a sample, which the two-port macros give.

Latency
-------

The interface chapter's figure of 57 cycles from the accepted sample k_last to
the beat on ``m_axis`` is the sum of these depths:

.. list-table::
   :header-rows: 1

   * - Step
     - Cycles
   * - Accept to filtered sample (input register, four filter stages)
     - 5
   * - Filtered sample to chip strobe (window, Farrow)
     - 5
   * - Strobe to derotated chip
     - 4
   * - Fill buffer write, symbol start
     - 1
   * - Start (c0) to beat register complete
     - 16
   * - Beat write to the RAM, 12 words
     - 12
   * - Reader: 12 word reads, registered RAM output
     - 13
   * - Assembly register to the output register, which drives ``m_axis``
     - 1
   * - Total
     - 57

The write starts 26 cycles before the beat is valid, which the overflow rule
of the interface chapter uses.

Cell and area budget
--------------------

The figures are estimates from the unit contents, not from a synthesis run.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - Macros
   * - Front end
     - 8 k
     - 1 k
     -
   * - Detector
     - 30 k
     - 4.5 k
     - 11
   * - Timing
     - 10 k
     - 0.6 k
     -
   * - Carrier
     - 8 k
     - 0.3 k
     -
   * - Correlator
     - 25 k
     - 8.5 k
     -
   * - Decision
     - 10 k
     - 0.8 k
     -
   * - Output
     - 8 k
     - 1.3 k
     - 1
   * - Control
     - 5 k
     - 0.8 k
     -
   * - Total
     - about 105 k
     - about 18 k
     - 12

At the density of the decoder's gf32 synthesis (``make synth``, 34.0 mm^2 for
2.08 M cells, about 16 um^2 a cell), the logic takes
about 1.7 mm^2 and the twelve 2P 256x32 macros 1.16 mm^2, so the block needs
about 3 mm^2 before halos. The product history is the largest single item,
and a smaller K_det maximum shrinks it in steps of one macro per two
repetitions.
