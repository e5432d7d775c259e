Burst demodulator microarchitecture
===================================

The demodulator runs at three rates. The front end and the preamble detector
take one filtered sample at a time, at most one a clock. Timing recovery turns
the samples into chip strobes, one a chip and about one every two clocks, each
carrying the on-time sample and the half-chip sample after it. Carrier
derotation and the chip buffers work on strobes. Everything after the chip
buffers runs once a symbol of 64 chips, clocked and time-shared, and must be
done with a symbol within 127 clocks. At one sample a clock a symbol lasts
about 128 clocks, and the sample clock offset and the timing loop's steps can
shorten it to 127.4 (see Symbol schedule).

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
     - The decoder's synchronizer. ``ports_open`` rises one cycle after the
       internal reset ends and is qualified by the internal reset level, so
       it is low from the instant ``rst_n`` falls whatever the gate register
       holds.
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
     - Ping-pong chip buffers, marker test, PN cover generator, despreading,
       64-point fast Hadamard transform, timing error sum of the winning row
       over the half-chip samples.
   * - Decision and estimation
     - ``fk_dm_decide``, with ``fk_dm_cordic`` and ``fk_dm_divider``
     - Argmax, CORDIC shared by four jobs, timing error, amplitude and noise
       sums, signal test, sequential divider for the timing scale and G.
   * - Metric output
     - ``fk_dm_out``
     - Metric scaling, output buffer on a RAM wrapper, pending count,
       truncation and stand-in beat, ``m_axis`` master.
   * - Control
     - ``fk_dm_ctrl``, with ``fk_dm_regs`` and ``fk_event_counter``
     - APB4 slave, registers and counters, burst state machine,
       configuration sampled at detection, repetition and symbol counts.

The top ``fk_demod`` connects the units by name. The file list is
``rtl/fk_demod.f``. The wrappers ``fk_reset_sync`` and ``fk_ram_1r1w`` come
from ``rtl/wrap/`` and the counter ``fk_event_counter`` from ``rtl/``, all
shared with the decoder.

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
     - Symmetric pre-add, constant products, adder tree, rounding to 10 bits.
     -
   * - 5
     - Filtered sample (``front_all_sample_s5``). Correlator delay line
       shifted, ``|y|^2`` formed.
     - Interpolator window shifted. Strobe decision.
   * - 6, 7
     - Correlator adder tree, c_k registered at the end of 7. Phase memory and
       ring read in 7.
     - Farrow coefficients with the first Horner product in 6, first
       Horner sum and second product in 7.
   * - 8
     - c_k rounded to cq_k. Energy sum E_k updated.
     - Second Horner sum and third product.
   * - 9, 10
     - Products d_k and the leaving product, rounded. Ring written with
       cq_k and ``|y_k|^2`` at the end of 9. Held energy H_k, the larger of
       E_k and the energy held four blocks back, registered at the end of
       9.
     - Scaling by one third, rounding. Chip strobe valid in 10
       (``timing_carrier_chip_s10``).
       Carrier phase to table address.
   * - 11
     - Repetition sum S_k, with the sum one repetition back and the leaving
       product taken as zero after a clear.
     - Sine and cosine.
   * - 12, 13
     - Phase memory written at the end of 12. Power and level products.
     - Complex products, rounding. Derotated chips valid in 14
       (``carrier_corr_chip_s14``).
   * - 14
     - Threshold compare and peak compare. Crossing valid in 15
       (``detect_ctrl_cross_s15``).
     - Chip written into the fill buffer. After chip 63 the symbol's
       processing starts in cycle 15 (c0).

The threshold test of a sample is made in cycle 14, which bounds the THRESH
case of the interface chapter's table at 16 cycles.

A restart (CTRL.ENABLE set) clears the filter and correlator delay lines, the
interpolator window, the energy sums, the held energies, the peak window and
the sample counters in one cycle. It also clears the valid bit of every stage of the front end,
the detector, the timing unit and the carrier unit, so the samples and chips
in flight are dropped and none of them reaches a later unit. The sample
offered in the cycle of the restart completes its handshake and is dropped
too. The next seven accepted samples only fill the filter, and the eighth
gives filtered sample 0. The correlator, decision and output units have no
restart.

A restart drops the samples and strobes in flight in the front end, the
detector and the timing unit. The carrier pipeline, the correlator, the
decision unit and the output unit do not take it. The control accepts a
restart only in IDLE, and after a burst the state reads IDLE from the cycle
after the one in which the last strobe (chip 63 in cycle 10) ended the burst.
The timing unit stops at that strobe, so a restart finds it empty, while the
carrier can still hold chip 63 in cycles 11 to 13. Those chips reach the fill
buffer, and the burst's last symbol is processed and emitted as when ENABLE
stays set.

Preamble detector
-----------------

The correlator delay line holds the last 127 filtered samples. The 64 taps two
samples apart are summed with the signs of p by two adder trees, one for I and
one for Q, in cycles 6 and 7, and the result is rounded to 12 bits (cq). The
energy has one running sum for each sample parity, updated from ``|y|^2`` of
the sample entering and of the one 128 K_det samples older, which the ring
returns.

For the threshold test the unit keeps, for each parity, the energy at the
first sample of each of the last five blocks of 128 samples (ten 30-bit
registers). In cycle 9 it takes the larger of E_k and the one four blocks
back, which at a block's first sample is the next register down because the
shift happens at the end of that cycle. The result feeds the level product in
place of E_k.

The algorithm's sum S_k = S_(k - 128) + d_k - d_(k - 128 K_det) needs the
product that leaves the sum, which is made again from stored correlations
rather than stored itself, because a product takes 40 bits and a correlation
only 24. Two memories serve it.

* The ring holds cq and ``|y|^2`` for the last 2,048 samples, addressed by the
  sample number modulo 2,048. Sample k reads the word of sample
  k - 128 K_det in cycle 7 and writes its own in cycle 9. K_det is at most
  15, so the two addresses of one sample differ, and the read of a later
  sample never meets a write of its address.
* The phase memory holds, for each of the 128 phases k mod 128, the last cq,
  the cq read from the ring one repetition earlier, which is
  cq_(k - 128 (K_det + 1)) when read back, and S. It is read in cycle 7 and
  written in cycle 12. The next read of the same phase is at least 128 cycles
  later.

From these the unit forms d_k from cq_k and cq_(k - 128), and the leaving
product from cq_(k - 128 K_det) and cq_(k - 128 (K_det + 1)), with the same
rounding, so it equals the product that entered the sum K_det repetitions
earlier. Neither memory is reset. The detector counts the filtered samples
since the restart and reads the phase memory as zero while the count is below
128, and the ring as zero while it is below 128 K_det. The threshold test is
enabled from sample 128 (K_det + 1). That count saturates at 2,048, while the
ring and phase addresses and the 16-bit sample numbers that the units pass
come from a counter that wraps.

K_det reaches the detector on ``ctrl_detect_det_reps``, the DET_REPS register
itself, and the detector latches it at the restart. The control latches the
same value at the restart and passes it to the decision unit on a port of its
own, ``ctrl_decide_det_reps``, for the timing scale U. The configuration
sampled at detection holds no K_det.

A crossing counts only in SEARCH and only for a sample after the resume
index. At the end of a burst the control sets the resume index to the number
of the filtered sample that completed its last chip. After reset and after a
restart the resume index is 0xFFFF, the number before sample 0, so every
sample counts. A sample is after the resume index when its number less the
index, taken modulo 2^16 as a signed value, is positive. The first such
sample arms the detector, which then stays armed until the control leaves
SEARCH, so the wrap of the sample numbers never stops a search.

At the end of every received burst the control raises
``ctrl_detect_received_end`` for one cycle. The burst ends on the strobe of
its last chip in cycle 10, and the control registers the pulse from it, so
the pulse comes in the cycle in which the filtered sample n_e that completed
that chip is in cycle 11 of the detector, and any later sample is in cycle 10
or before.

The detector decides there how far to clear. In cycle 9 it squares cq and
the cq of one repetition earlier, each with two 12 x 12 multipliers, and in
cycle 10 it compares 16 K_det times each square with the energy of the
sample, so that the flag of a sample is ready when the sample is in cycle
11; a sample whose two products both exceed the energy is aligned. A counter of
the samples that have passed cycle 11 since the last aligned one saturates at
127. At the pulse the last 128 samples up to n_e held an aligned one when the
flag of n_e itself is set or the counter is below 127. The detector counts
the samples that pass cycle 11 after n_e in a second counter, which the
pulse sets to 251 after such an end and to zero after any other, and which
saturates at 251 + 128 x 15 = 2,171. Reset and a restart set both counters
to their saturation values. While the count is below 251 the new product
enters the repetition sum as zero, while it is below 379 the sum read from
the phase memory does, and while it is below 251 + 128 K_det the leaving
product does,
which gives the algorithm chapter's sum after n_e exactly. Sample n_e itself
takes the count before the pulse. The three flags are registered from the
next count, so the adder of cycle 11 waits on no compare. The memories, the
correlation words and the energies are not touched.

The first crossing in SEARCH, at sample k_0, is the detection. It opens a peak
window of 128 samples, the crossing sample included, which keeps the first
sample k* of the largest power S_re^2 + S_im^2, the power of the sample before
it and, one sample later, the power of the sample after it. From these three
the detector forms the quarter step q of the algorithm chapter by the sample
after the window. The estimates are taken one repetition after the peak, so
the detector watches for sample k* + 128, at most k_0 + 255, and issues
``detect_all_peak_s15`` with it. The event carries k*, q, and S and the
unrounded c of sample k* + 128. The detector keeps running through every
burst, and the control only listens to it in SEARCH and ACQUIRE.

Timing and carrier recovery
---------------------------

At the event the control passes the start sample k* + 258 and q to the timing
unit, which starts its NCO at k* + 258 + q / 4 samples with a zero rate. The
correlation c_(k*) ends its window at k*, so the following repetitions start at
k* + 2, k* + 130 and k* + 258, and the third is the first of PULL_IN. ACQUIRE's
jobs (two CORDIC runs and a division) take about 60 cycles, and the first
strobe comes at least 132 samples after the event at k* + 128.

The interpolation instant of the half-chip sample is exactly one sample after
the on-time instant, so both use one mu. A filtered sample m produces a
strobe when m = floor(t) + 3, t being the chip's on-time instant, because
both four-sample windows are then complete. The window register holds five
filtered samples. A strobe is one ``dm_chip_t`` with the two interpolated
samples, each 11 bits.

The carrier NCO advances once a strobe. The on-time sample is derotated with
the NCO phase and the half-chip sample with that phase plus half the
frequency word, by two complex multipliers that share a cosine table with two
read ports.

Both loops take one error per symbol or preamble repetition from the decision
unit and apply it between chip 63 of the next symbol and chip 0 of the one
after, so an error from symbol s acts from chip 0 of symbol s + 2, whatever
the clock. The error arrives by c40, and the strobe of chip 63 of symbol
s + 1 comes at least 127 cycles after that of symbol s, so the update never
waits.

Symbol correlator
-----------------

Each chip stream has a fill buffer and a hold buffer of 64 chips, swapped at
c0. In cycle c0 the on-time chips are multiplied by the despreading signs,
the preamble p or the 64 cover chips of this symbol, and loaded into the
transform register. The transform is the constant-geometry form of the
Sylvester Hadamard transform. One stage of 32 complex butterflies, whose
outputs x(2i) + x(2i + 1) go to position i and x(2i) - x(2i + 1) to position
i + 32, is applied six times in c1 to c6, and the register then holds c(a) in
natural row order from c7. The arithmetic is exact, so the result equals the
algorithm's transform bit for bit. The algorithm's clamps are symmetric, so
the despread chips keep their 11 bits, and each stage adds one bit, up to 17.

The cover generator steps its LFSR once a cycle and fills the next symbol's
64 cover chips in c23 to c86. After a repetition before the payload it starts
again from the seed at c23, and after a payload symbol it runs on, so the
chips ready at the c0 of payload symbol 0 are s_0 to s_63 whichever
repetition carried the marker. Because despreading is applied to the buffered
symbol, the choice between p and the cover is made at c0 from the symbol's
kind.

The marker test of the algorithm chapter is made at c0 of the repetition
that it decides on, so that a repetition that passes is despread by the cover
as payload symbol 0 with no second pass and no change of latency. The
correlator sums v_r as the chips are written: each on-time chip's real part,
negated where p is -1, times 2 K_a, into a 23-bit register that the chip 0 of
the next repetition restarts. At c0 the register holds v_r, and two more hold
v_(r-1) and v_(r-2), shifted at every c0. From these and A_q two 26-bit
bounds are registered in every cycle, the larger of 2 v_(r-2) - A_q and
2 (v_(r-2) + v_(r-1)) - A_q and the negation of the second, so that the test
at c0 is two compares. The control asks for the test with
``ctrl_corr_marker_test``, handed over with the symbol information, on MARKER
repetitions from P + K_a + 1 of a burst that has not been ended. When the test
passes, the correlator latches the symbol as payload symbol 0, with the last
flag set if N is 1, and reports the result to the control in c1.

The timing error sum is formed from the half-chip hold buffer and the winner's
row. It is the sum over chips k = 0 to 62 of (w_k - w_(k + 1)) times half-chip
sample k, where w_k is the row's Hadamard entry times the despreading sign.
The Hadamard entry is -1 where the bitwise AND of row and chip index has odd
parity. The signs and half-chip samples of nine chips a cycle are registered
in c15 to c21 and summed a cycle later, in c16 to c22.

Symbol schedule
---------------

.. list-table::
   :header-rows: 1

   * - Cycles
     - Work
     - Unit
   * - c0
     - Buffer swap, marker test, despreading, transform load. The control's
       symbol information (kind, payload index, last, code slot) is latched
       with the symbol, as payload symbol 0 when the marker test passes.
     - corr, ctrl
   * - c1
     - Marker test result to the control.
     - corr
   * - c1 to c6
     - Six butterfly stages.
     - corr
   * - c7
     - c(0) into Z in ESTIMATE.
     - decide
   * - c7 to c14
     - Argmax over eight rows a cycle by an eight-way compare and a running
       maximum (PAYLOAD only, row 0 otherwise), and metric products
       (PAYLOAD).
     - decide, out
   * - c8 to c15
     - Metric rounding, offset and clamp into the beat register.
     - out
   * - c7 to c69
     - One row a cycle squared into S_v (ESTIMATE only).
     - decide
   * - c15
     - Winner and its c(a) registered.
     - decide
   * - c15 to c21
     - Signs and half-chip samples of the timing error sum, nine chips a
       cycle.
     - corr
   * - c16 to c22
     - Timing error sum over the half-chip samples.
     - corr
   * - c15 to c32
     - CORDIC on the winner's c(a), phase error valid in c33.
     - decide
   * - c16 to c27
     - Beat written to the output buffer, one word a cycle.
     - out
   * - c23 to c25
     - Timing error product with the winner, scaling, valid in c26.
     - decide
   * - c26 to c40
     - Loop filters of both loops, held for symbol s + 2.
     - timing, carrier
   * - c33 to c52
     - CORDIC on Z and the amplitude A_q, after the last ESTIMATE
       repetition.
     - decide
   * - c70 to c75
     - Signal test after the last ESTIMATE repetition.
     - decide
   * - c76 to about c105
     - G by the divider after a passing test.
     - decide

Every per-symbol job ends by c75, and the next symbol starts at c127 at the
earliest. A chip lasts at least 1.998 samples at the clamped timing rate, and
the timing loop's proportional step can move one strobe by up to half a sample,
so a symbol is never shorter than 127.4 samples. The transform register is read
until c69, the half-chip hold buffer and the cover chips until c22. No job of
one symbol overlaps the same job of the next. The divider runs once a burst and
has at least the first MARKER repetition to finish before the first payload
symbol needs G.

A burst ends at the strobe of a last chip (the interface chapter, Burst
sequence), while that symbol is still to be processed. The detector's next
event comes at least 128 samples later, by which time the symbol's CORDIC job
has ended, so ACQUIRE's jobs never meet those of the burst before. The
symbol's code slot and last flag travel with it from c0, because the control
samples a new configuration at the next detection, which can come before the
symbol's beat is written.

Decision and estimation
-----------------------

The CORDIC is iterative, 16 micro-rotations at one a cycle after a half-plane
fold, which is kept for the full circle or dropped for the folded angle. It
has four jobs, taken in a fixed order so that none waits:

* In ACQUIRE the angle and magnitude of S, then the angle of c, both of
  sample k* + 128, from which the unit forms the carrier NCO's frequency word
  and initial phase. The sequential divider, one quotient bit a cycle, turns
  the magnitude of S into the timing scale while the CORDIC works on c.
* From PULL_IN on, the phase error of every repetition and symbol in c15 to
  c32, the full angle in PULL_IN and ESTIMATE and the folded one later.
* After the last ESTIMATE repetition, the magnitude of Z, the complex sum of
  c(0) over ESTIMATE, in c33 to c50, once its phase error is done.

The jobs of ACQUIRE end before PULL_IN's first symbol exists, and the job on
Z ends long before the next repetition's c15.

In ESTIMATE the unit sums Z and S_v over the K_a repetitions, S_v with one
multiplier. After the last ESTIMATE repetition it makes the signal test without
a divide, Z nonzero and 1,008 ``|Z|^2`` >= 64 K_a S_v, in c70 to c75. For a
passing burst it compares 63 A_q^2 with 43 K_a S_v to choose the smaller
quotient of G and has the divider form that one alone, so G needs one division
of about 25 cycles.

The timing error is the real part of the winner's c(a) times the conjugate
of the half-chip sum, multiplied by the scale from ACQUIRE and shifted. The
products are formed over three cycles with two multipliers.

Metric output
-------------

In PAYLOAD the output unit scales eight rows a cycle, mu(a) = clamp(round(G
Re c(a)) + 20, 0, 63), with eight 16 x 17 multipliers, and fills the 384-bit
beat register by c16.

The output buffer is one ``fk_ram_1r1w`` of 256 words of 32 bits, split into
16 slots of 16 words, of which a beat uses 12. A slot's ``tlast`` and
``tuser`` are kept in flops beside it. The writer stores a beat in 12
consecutive cycles from c16. The reader starts a beat when a complete one is
in the RAM and its assembly register is free, reads 12 words in 12 cycles and
passes the assembled beat to the output register, which drives ``m_axis`` and
loads when it is empty or its beat is being taken. The 16 beats of the
buffer include the assembly and output registers.

A pending count rises when a write starts and falls when ``m_axis`` accepts a
beat, both registered. A symbol overflows when the count is 16 at c16. A count
below 16 leaves at least one slot whose read has finished, so the writer never
meets the reader on one address, which the two-port macro could not resolve.
A beat takes 12 cycles to drain while a new beat comes every 127 cycles or
more.

The truncation state has three bits: one set once the burst has written a
beat, one set while the burst drops its symbols and one set while a stand-in
is owed. The first two are loaded afresh at symbol 0 of each burst. The first
overflow of a burst sets the dropping flag, sets the stand-in flag if the
burst has written a beat, and tells the control to count OVERFLOWS. A symbol
of a dropping burst is neither written nor counted again, so a burst whose
symbol 0 overflows emits nothing. While the stand-in flag is set, every symbol
write of any burst is refused, and the stand-in, 12 words of metrics 20 with
``tlast`` set, is written in the first cycle in which the count is below 16
and the writer is idle. Writing it clears the flag.

Control
-------

.. list-table::
   :header-rows: 1

   * - From
     - Event
     - To
   * - IDLE
     - CTRL.ENABLE set. The signal processing restarts.
     - SEARCH
   * - SEARCH
     - CTRL.ENABLE cleared
     - IDLE
   * - SEARCH
     - Crossing. Configuration sampled, DETECTS counts.
     - ACQUIRE
   * - ACQUIRE
     - Strobe of the first chip, on time at sample k* + 258 + q / 4
     - PULL_IN
   * - PULL_IN
     - Chip 0 of repetition P
     - ESTIMATE
   * - ESTIMATE
     - Chip 0 of repetition P + K_a
     - MARKER
   * - MARKER
     - Marker test passed (c1 of the repetition that it makes payload symbol
       0). The burst status registers are loaded.
     - PAYLOAD
   * - MARKER
     - Last chip of repetition P + K_a after a failed signal test, or of
       repetition R + 2 after the marker test on repetition R + 1 failed.
       FALSE_DETECTS counts.
     - SEARCH or IDLE
   * - PAYLOAD
     - Last chip of symbol N - 1, or when N is 1 of the repetition after it.
       BURSTS counts.
     - SEARCH or IDLE

The return goes to IDLE when CTRL.ENABLE is clear. Every transition after
ACQUIRE is tied to a chip strobe or to the processing of a repetition, which
the strobes drive, so the state follows the waveform and never a count of
clocks. The decisions that end a burst are ready long before the end. The
marker test result is known at c1 and the signal test at c75 of a repetition,
while the end they cause comes at the last chip of the next repetition. On
leaving a burst the control passes the last strobe's sample number to the
detector, which tests crossings from the next sample. The timing unit produces
no strobe after the burst's last chip.

The repetition that passes the marker test has been counted as a repetition
at its last chip, so on the result the control takes one off the repetition
count and sets the payload count to 1, and the next repetition is handed over
as payload symbol 1. When N is 1 that count already equals N. The control then
raises ``ctrl_timing_ending`` at once and hands the next repetition over as a
MARKER repetition without the test, which gives no beat, and the burst ends at
its last chip.

The APB slave follows the decoder's register block. The address is decoded in
the setup phase and registered, and the access phase completes with no wait
state. A write is checked against its field's range and, for the four
repetition registers, against the sum rule computed from the register values
with the written one in place. The counters are instances of
``fk_event_counter``, as in the decoder. An event only sets a step flag, and
the counter shows the new value from the next cycle, taken from a register
that holds the value plus one, with the low half's carry registered, so no
32-bit carry chain follows an event.

Inter-unit signals
------------------

The top connects the units by these signals. Stage suffixes follow the sample
pipeline and the symbol schedule, and signals without one are registers that
change only between bursts or on an APB write.

.. list-table::
   :header-rows: 1

   * - Signal
     - Type
     - From, to
     - Meaning
   * - ``ctrl_all_restart``
     - logic
     - ctrl, front, detect, timing, carrier
     - CTRL.ENABLE set from IDLE. Clears the delay lines and the sample
       numbering, and the carrier's pending loop update.
   * - ``front_all_sample_s5``
     - ``dm_sample_t``
     - front, detect and timing
     - Filtered sample with its sample number.
   * - ``ctrl_detect_search``, ``_resume_index``
     - logic, ``sample_index_t``
     - ctrl, detect
     - Crossings count in SEARCH, for samples after the resume index. The
       index is 0xFFFF after reset and after a restart.
   * - ``ctrl_detect_received_end``
     - logic
     - ctrl, detect
     - One-cycle pulse after the end of a received burst, in the cycle in
       which the sample that ended it is in the detector's cycle 11. From
       the next sample on the repetition sum takes no product with a window
       at or before that sample, or, when the last repetition up to it held
       an aligned product, no product of that sample or an earlier one.
   * - ``ctrl_detect_det_reps``, ``ctrl_detect_thresh``
     - ``logic [REPS_W-1:0]``, ``logic [THRESH_W-1:0]``
     - ctrl, detect
     - DET_REPS and THRESH as the registers hold them. The detector latches
       K_det at the restart and reads THRESH on every sample.
   * - ``ctrl_decide_det_reps``
     - ``logic [REPS_W-1:0]``
     - ctrl, decide
     - K_det as latched at the last restart, for the timing scale.
   * - ``detect_ctrl_cross_s15``
     - ``dm_cross_t``
     - detect, ctrl
     - Detection. The control samples the configuration and counts.
   * - ``detect_all_peak_s15``
     - ``dm_peak_t``
     - detect, ctrl and decide
     - Sample k* + 128, with k*, q, and S and c of that sample.
   * - ``ctrl_timing_start``
     - ``dm_timing_start_t``
     - ctrl, timing
     - On-time instant of the first PULL_IN chip, k* + 258 and q.
   * - ``ctrl_timing_ending``
     - logic
     - ctrl, timing
     - The next strobe of a chip 63 is the burst's last.
   * - ``decide_all_acquire``
     - ``dm_acquire_t``
     - decide, carrier and ctrl
     - Frequency estimate, NCO frequency word, initial phase and timing
       scale, once a burst.
   * - ``timing_all_chip_s10``
     - ``dm_chip_t``
     - timing, carrier and ctrl
     - Chip strobe with its chip index and sample number.
   * - ``carrier_corr_chip_s14``
     - ``dm_chip_t``
     - carrier, corr
     - Derotated chip.
   * - ``ctrl_corr_symbol``, ``ctrl_corr_marker_test``
     - ``dm_symbol_info_t``, logic
     - ctrl, corr
     - What the next symbol is, and whether the marker test applies to it,
       latched at its c0.
   * - ``ctrl_corr_amplitude``
     - ``logic [AMPLITUDE_W-1:0]``
     - ctrl, corr
     - A_q of the running burst, for the marker test.
   * - ``corr_ctrl_marker_c1``
     - ``dm_marker_t``
     - corr, ctrl
     - Result of the marker test.
   * - ``corr_all_symbol_c7``, ``corr_all_rows_c7``
     - ``dm_symbol_t``, ``rows_t``
     - corr, decide and out
     - The symbol's information and its 64 correlations, held until the
       next c0.
   * - ``decide_corr_winner_c15``
     - ``dm_winner_t``
     - decide, corr
     - Winning row, 0 outside PAYLOAD.
   * - ``corr_decide_timing_sum_c23``
     - ``dm_timing_sum_t``
     - corr, decide
     - Signed half-chip sum of the winning row.
   * - ``decide_timing_error_c26``
     - ``dm_loop_error_t``
     - decide, timing
     - Timing error of the symbol, with the gain set to use.
   * - ``decide_carrier_error_c33``
     - ``dm_loop_error_t``
     - decide, carrier
     - Phase error of the symbol, with the gain set to use.
   * - ``ctrl_all_config``
     - ``dm_burst_cfg_t``
     - ctrl, all
     - Configuration sampled at detection.
   * - ``decide_ctrl_estimate``
     - ``dm_estimate_t``
     - decide, ctrl
     - Signal test result, A_q, S_v and G after ESTIMATE.
   * - ``decide_out_gain``
     - ``logic [GAIN_W-1:0]``
     - decide, out
     - G of the current burst.
   * - ``out_ctrl_overflow``
     - logic
     - out, ctrl
     - The first symbol of a burst to overflow, at its c16. OVERFLOWS
       counts.

Observation points
------------------

The testbench compares the values of the algorithm chapter's records at these
signals, which monitors bind to in ``fk_demod``. Each is valid in the cycle its
suffix gives, and the monitor aligns them by sample number or symbol.

.. list-table::
   :header-rows: 1

   * - Record
     - Signals
   * - Every filtered sample
     - y in ``front_all_sample_s5``, C in ``detect_corr_s8``, Dq in
       ``detect_diff_s11``, E in ``detect_energy_s9``, S in
       ``detect_sum_s12``, the crossing in ``detect_ctrl_cross_s15``
   * - Every repetition and symbol
     - the symbol information and c(a) in ``corr_all_symbol_c7`` and
       ``corr_all_rows_c7``, w in ``decide_corr_winner_c15``, e_p in
       ``decide_carrier_error_c33``, X in ``decide_timing_product_c25``,
       e_t in ``decide_timing_error_c26``, the metrics in ``out_beat_c16``,
       and the NCO words for chip 0 in ``timing_nco_s10`` and
       ``carrier_nco_s10`` at the strobe of chip 0
   * - Every detection
     - n_0 (k_0 here) in ``detect_ctrl_cross_s15``, n* (k*) in
       ``detect_all_peak_s15``, theta, M_S, F, phase_0 and U in
       ``decide_all_acquire``, Z, A_q, S_v, G_q and the signal test in
       ``decide_ctrl_estimate``, the marker repetition and the end of the
       burst in ``ctrl_burst_end``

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
     - 15 x 24
     - 360
     - flops
   * - Correlator delay line
     - 127 x 20, every tap read on every sample
     - 2,540
     - flops
   * - Ring
     - 2,048 x (cq 24, ``|y|^2`` 19)
     - 88,064
     - ``fk_ram_1r1w``, sixteen 2P 256x32 macros
   * - Phase memory
     - 128 x (cq 24, old ring value 24, S 48)
     - 12,288
     - ``fk_ram_1r1w``, three 2P 256x32 macros
   * - Chip buffers
     - two streams x fill and hold x 64 x 22
     - 5,632 in four arrays of 1,408
     - flops, read 64 at once
   * - Marker sums
     - 3 x 23 and 2 x 26
     - 121
     - flops
   * - Transform register
     - 64 x 34
     - 2,176
     - flops
   * - Output buffer
     - 256 x 32, 16 slots
     - 8,192
     - ``fk_ram_1r1w``, one 2P 256x32 macro

The chip buffers and the transform register are read whole at c0 and by row
slices afterwards, which a macro cannot do. The ring and the phase memory see
one read and one write a sample, which the two-port macros give.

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
   * - Reader, 12 word reads with a registered RAM output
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
     - 5 k
     - 0.5 k
     -
   * - Detector
     - 32 k
     - 3.8 k
     - 19
   * - Timing
     - 8 k
     - 0.5 k
     -
   * - Carrier
     - 6 k
     - 0.3 k
     -
   * - Correlator
     - 25 k
     - 8 k
     -
   * - Decision
     - 12 k
     - 1 k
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
     - about 100 k
     - about 16 k
     - 20

At the density of the decoder's gf32 synthesis (``make synth``, 34.0 mm^2 for
2.08 M cells, about 16 um^2 a cell), the logic takes about 1.6 mm^2 and the
twenty 2P 256x32 macros 1.93 mm^2, so the block needs about 3.5 mm^2 before
halos. The ring is the largest single item. Its sixteen macros are set by the
2,048 words that K_det up to 15 needs and by its 43-bit word, of which the
second column of macros holds only 11 bits. The RAM wrapper tiles every
two-port array with the 256x32 macro. Tiled with the 1024x32 macro the ring
would take four macros and about 0.5 mm^2 less.

The synthesis of the whole block at 96 MHz on the slow corner (``make synth``)
gives 159 k cells, of which 19.0 k are flops, and 4.17 mm^2, of which the
twenty macros take 1.93 mm^2. The logic is therefore about 2.2 mm^2, more
than the estimate above.
