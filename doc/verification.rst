Verification
============

The decoder is verified by two testbenches under Verilator: the check-node
unit testbench (``test-cn``) and the top-level testbench (``test-top``), which
compares every layer with the C reference model. The bound checkers in
``rtl/check/`` are compiled into both, with assertions on.

Top-level tests
---------------

The top-level testbench drives the two streams and APB at the ports of one
build. On every frame it checks the compressed CN message and the a posteriori
write-back of each layer against the model, in the cycle the latency formula
gives, then the decisions, the status word and the output order. It also
checks the latency formula at the first output beat, the acceptance rules of
the first beat and of the tlast beat, that an output beat holds while
``m_axis_tready`` is low, that ``pready`` is high in every access phase
outside reset, that the three ports are closed at every clock edge while
``rst_n`` is low, in the cycle in which it rises and in the two after it, and
that a frame converged at tau = M has a zero syndrome. The first access after a reset is left out of the ``pready``
check, because the test ``resetwait`` counts its wait states. The registers of an idle block are compared with
the testbench's shadows at the end of every test. Both builds run the same
list (``dv/tests/cases/tests_gf32.txt`` and ``tests_gf64.txt``).

A frame from a slot with SHIFT or MULT entries that were never written is not
given to the model, because its decisions are undefined. The testbench reads
the slot's shifts back over APB before the frame, times every layer by the
latency formula on those shifts (taken modulo Z), and checks the first output
beat, the number of output beats, the unused decision bits, and the status
word except CONVERGED. LAYER must be the last layer issued and ITERS must
follow from it, and a frame that did not converge must have run IMAX
iterations. In the tests that have such frames, the testbench's own d_k is
also compared with the model's on every good frame.

.. list-table:: Top-level tests
   :header-rows: 1

   * - Test
     - Case
   * - ``smoke``
     - Noiseless frames of the small and full codes on both slots, decisions
       equal to the codeword sent.
   * - ``random``
     - Noisy frames of the full code at three Eb/N0 points on random slots,
       with gaps at the source and backpressure, and TAU lowered to Z + 9
       while frames are in the block.
   * - ``full8``
     - Frames that run all eight iterations back to back, with the latency
       target and the gf32 throughput target.
   * - ``stall``
     - A code whose block-row boundary stalls issue for the full hazard span.
   * - ``busyout``
     - A short frame behind a long one with a slow sink, so that the first
       output beat waits for the previous status beat.
   * - ``errframes``
     - Early and late tlast, a slot that is not VALID, and both at once,
       among good frames and behind a held sink. ERROR flags and their
       clearing.
   * - ``apb``
     - Unmapped and read-only addresses, strobes, reserved bits, ranges,
       table writes while VALID or busy, VALID cleared while busy, and IMAX
       and TAU written in the cycle a tlast beat is accepted. RECOVER's reset
       value, reserved bits 3 and 31, a low strobe, refusal while VALID or
       busy and read-back, and two frames decoded at an offset other than
       their table's.
   * - ``apbquiet``
     - Every table entry of both slots written and read back, RECOVER of
       both slots among them, refused writes that change nothing, and
       back-to-back transfers.
   * - ``reset``
     - Reset in the middle of an input frame, of decoding and of output, with
       an APB write and a first beat in the first cycle after it.
   * - ``switch``
     - Frames of two codes of different shapes alternating under
       backpressure, and one slot reloaded between them.
   * - ``theta0``
     - Noiseless frames at TAU from 1 to M max, stopping at layer
       max(Z - 1, tau - 1).
   * - ``saturated``
     - Channel values at the rails, toward the all-zero word and mixed.
   * - ``lastlayer``
     - A frame whose valid-layer counter is reset on the last layer at Imax,
       and one that converges on that layer.
   * - ``dr1``
     - A frame converging on its last layer at Imax with the next frame right
       behind it.
   * - ``dr4``
     - A frame that theta alone would stop early, and converged frames at
       tau = M whose decisions are checked against H after the run.
   * - ``dr8``
     - A code whose layer 0 reads the last symbol of the frame.
   * - ``ties``, ``column``
     - Frames built to give equal m1 values and two m1 minima in one lane on
       first touch.
   * - ``samecycle``
     - The rows of the same-cycle table of the interface specification.
   * - ``tausmall``
     - Noisy frames of the small code at TAU < M and Imax 6 that do not
       converge: one stopped by the counter on decisions that fail a check,
       one whose longest run is one layer short of tau, one whose run reaches
       tau before layer Z - 1 and breaks on it, and one that theta alone
       would stop early. Each is picked by model probes, its stop layer is
       rebuilt from the model's trace by the termination rule, and the
       status at the ports and FRAMES_CONV are checked against it. A frame
       of channel junk at Imax 15 gives the widest ITERS and LAYER, and
       noisy frames of the full code run at TAU 3.
   * - ``countread``
     - FRAMES_CONV and FRAMES_ERR read in the cycle a status beat counts.
   * - ``geomlate``
     - GEOM written during a frame on a slot that is not VALID. The frame
       keeps the beat count of its first beat.
   * - ``ignored``
     - ``s_axis_tuser`` flipped after the first beat, random gf32 padding
       bits (127 to 120 and the unused symbols of the last beat), random
       ``pprot``, and registers reached with paddr bits 1:0 set.
   * - ``resetwait``
     - A read set up in the cycle in which ``rst_n`` rises, which must take
       exactly two wait states, and one set up in the last closed cycle,
       which must take none, then a decoded frame.
   * - ``geomfirst``
     - GEOM written on a slot that is not VALID, to a longer and to a shorter
       beat count, with the access phase one cycle before, in and one cycle
       after the cycle of a first beat on that slot. The frame must take the
       old count when the write is in its first beat's cycle or later. A good
       frame and a frame on the new count follow each case into a slow sink,
       and ERROR is read after each. The slot is then loaded and decodes.
   * - ``unwritten``
     - Frames from slot 1 with GEOM and VALID of the full code and no SHIFT or
       MULT entry written since power-up, then with half of the entries
       written, each between good frames on slot 0, and then slot 1 fully
       loaded and decoding exactly. The entries start from the simulator's
       random initial state, and the test prints how many shifts are Z or
       more and how many multipliers are 0.
   * - ``unwrittenmult``
     - The same with every SHIFT entry of the full code written and no MULT
       entry, so that only the multipliers are unknown.
   * - ``shiftwrap``
     - Frames of random channel values from slot 0 at GEOM 4 x 4, with
       SHIFT[3][0] at Z and every other entry in use written, between good
       frames of the small code on slot 1, at the full input rate with the
       sink ready. The APB refuses Z, so the testbench deposits it into the
       table after reset and reads it back. With s[2][0] = 1 the last layer
       of block row 2 and the first of block row 3 share symbol 0 of column
       block 0 once the shift is taken modulo Z. No other lane meets at
       that boundary, and issue must stall there for the full hazard span
       (d_3Z - d_(3Z-1) = 7), which the test checks on every frame from
       slot 0.
   * - ``midsize``
     - Codes of 17 x 3 and 11 x 4 blocks (gf32) and of 9 x 4 and 9 x 3 blocks
       (gf64) on the two slots, with noiseless and noisy frames on random
       slots, gaps at the source, backpressure, and an early and a late
       tlast on the mid-size beat count.
   * - ``runaway``
     - Frames that ended all eight iterations with every decision wrong
       while Q' was clipped at 63 for the update as well (design review, row
       43). gf32 takes frames 1,889 and 904 of ``make fer VARIANT=gf32
       EBN0=4.25,4.5 FRAMES=2000`` on its full code at offset 2, and gf64
       the eight such frames at 1.5 dB of ``make fer VARIANT=gf64
       EBN0=1.0,1.25,1.5 FRAMES=2000`` on ``codes/r075.json`` at offset 0.
       The testbench draws each frame from the error-rate program's seed,
       point and frame number, and checks its count of wrong channel
       symbols. Every frame must end CONVERGED with the codeword sent, except
       gf32 frame 904, which may keep one wrong decision (against 52 wrong
       channel symbols), as the model's does. Run with SEED = 11 on both
       builds while the RTL still clipped Q' at 63 for the update, where
       every decision of every frame came out wrong (1,008 a frame on gf64,
       930 on gf32). On gf64 with the RTL that keeps Q' at 7 bits it passed
       with seeds 1 to 5 and 11, every frame converged in five or six
       iterations. It has not been run on that RTL on gf32.
   * - ``offsets``
     - The full code on slot 0 and the mid-size code (17 x 3 blocks on gf32,
       9 x 4 on gf64) on slot 1 at two different nonzero recovery offsets
       drawn from the seed, with noisy frames alternating between the slots
       back to back. At least two boundaries each way must have the next
       frame's first layer issued before the last write-back of the frame
       ahead. Slot 1 is then reloaded at a third offset while frames of slot
       0 are in the block. Every frame must decode differently in the model
       at the other slot's offset. Seeds 1 to 5 passed on both builds with
       the model and the RTL of the rule that clipped Q' at 63 for the
       update, with offsets of slot 0, slot 1 and its reload of (6, 5, 7),
       (6, 2, 3), (5, 7, 1), (5, 6, 7) and (4, 5, 6). On gf64 with the RTL
       that keeps Q' at 7 bits it passed with seeds 1 to 5 and 11. It has
       not been run on that RTL on gf32.

The frames that ``tausmall`` picks with SEED = 11 are these (small codes,
Imax 6, ``make test``). Every one ended at the layer that the termination
rule gives, with the status at the ports equal to the model's.

.. list-table:: Frames of ``tausmall``
   :header-rows: 1

   * - Case
     - gf32: TAU, stop layer, CONVERGED, checks failing
     - gf64: TAU, stop layer, CONVERGED, checks failing
   * - Stop on a failing check
     - 2, 345, 1, 59
     - 7, 729, 1, 8
   * - Longest run one short of tau
     - 3, 557, 0, 53
     - 8, 755, 0, 9
   * - Run reaching tau before layer Z - 1
     - 2, 90, 1, 48
     - 2, 81, 1, 73
   * - Theta alone would stop earlier
     - 6, 385, 1, 8
     - 3, 137, 1, 53

The test ``resetwait`` first found that ``pready`` stays low for two more
cycles than the interface specification then said, because the ports open one
cycle after the two-stage reset synchronizer releases the internal reset. The
specification was corrected to the design, and the test checks the corrected
figure. The test ``reset`` waits up to eight cycles for its first access and
had not seen the difference.

The test ``unwritten`` found that a shift that was never written and read
back as Z or more gave lane addresses outside the circulant on gf32, which the
sequencer checker's lane address property (``a_lane_addr`` in
``rtl/check/fk_seq_check.sv``) caught. The sequencer now reduces such a shift
modulo Z when a frame takes it, as the interface specification says, and the
test passes on both builds. On gf64 with SEED = 11 no shift that was never
written read back as Z or more, so the case is reached on gf32 only.

The test ``shiftwrap`` found that the sequencer checker formed the next
layer's lane address at a block-row wrap from the shift as the table held
it, while the sequencer takes it modulo Z. In every stall into block row 3
the checker found no hazard, and ``a_stall_on_hazard`` and
``a_stall_on_hazard_expr`` failed on both builds (seeds 1 to 3 on gf32, 1
and 2 on gf64), although the ports met the specification with assertions
off. The checker now reduces the shift modulo Z there as well, and the test
passes on the same seeds. No other checker, cover module, formal harness or
testbench routine takes a shift as an address without that reduction.

With SEED = 3 or 6, gf32 ``smoke`` used to fail in the first clock cycle,
with ``m_axis_tvalid`` (and with SEED = 3 ``s_axis_tready`` and ``pready``)
high while ``rst_n`` was low. The testbench makes ``rst_n`` fall 1 ps in, and
the reset synchronizer's flops start from the random state. Where its last
stage started at 0, the internal reset had no falling edge, so the port gate
and every flop behind it kept their start values until the first clock
edge. The synchronizer now qualifies its internal reset and its port gate by
the level of ``rst_n``, and the decoder's ``m_axis_tvalid`` is gated by the
port gate (design-review row 28). ``smoke``, ``reset`` and ``resetwait`` then
passed on seeds 1 to 20 on both builds, and ``make test`` runs the three
again on seeds 3, 6 and 23 (``make test-seeds``).

These behaviours of the interface specification have no top-level test:

* SEQ wrapping at 2^16 and the counters at 2^32. Reaching the wrap of SEQ
  takes 65,536 frames, and the testbench keeps the record of every frame.

Code slot tables
~~~~~~~~~~~~~~~~

The sequencer checker (``rtl/check/fk_seq_check.sv``) follows the SHIFT and
MULT tables of both slots from the APB port and ``seq_all_code_slots``
alone. A table write is accepted in an access phase with ``pready`` high,
PSLVERR low and ``pwrite`` high at a SHIFT or MULT address of the slot, and
its entry changes at the end of the cycle after that access phase. A write
whose access phase ``rst_n`` meets (``rst_n`` low at the edge that ends it)
may change its entry at the same edge, to the value written.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Property
   * - ``g_table_check[s].a_shift_stable``, ``g_table_check[s].a_mult_stable``
     - The table of slot s holds its value except at the edge where a write
       to it lands.
   * - ``g_table_check[s].a_shift_write``, ``g_table_check[s].a_mult_write``
     - At that edge the addressed entry takes the value written, or keeps
       its old value for a write met by reset, and every other entry of
       the slot holds its value.

The tables keep their contents through reset, so these four assertions are
not disabled by ``rst_n``. They start two edges after the first edge at
which ``rst_n`` is low, because the flop that posts a table write starts
from the random power-up state and can write once at the first edge. The
deposit of ``shiftwrap`` changes a table without a write, so that test turns
the checker's assertions off across it. Verilator turns every assertion off
at that call, not only those of the scope named. Without the call, the test
failed on ``g_table_check[0].a_shift_stable`` at the edge after the deposit
(gf32, SEED = 1).

Chain test
----------

The chain testbench joins the burst demodulator to the gf64 build of the
decoder as the shared-reset rule of the demodulator's interface requires: one
clock and one ``rst_n`` for both blocks, and the demodulator's ``m_axis``
wired directly to the decoder's ``s_axis``. The testbench drives both APB
ports, the demodulator's sample stream and a sink with random backpressure on
the decoder's output. The bound checkers of both blocks are compiled in, and
the simulation starts from a random state (``+verilator+rand+reset+2``).

After reset the testbench loads the small gf64 code of the test cases
(``dv/tests/cases/gf64/small.json``, N = 252) into decoder slot 0 and
``codes/r075.json`` (N = 1,008) into slot 1, then sets BURST_SYMS and
CODE_SLOT for the first burst and CTRL.ENABLE. When the code changes from one
burst to the next, both registers are written half way through the payload of
the burst before, between its detection and the next one.

Each burst carries a random codeword of its code and is made by the waveform
generator of the demodulator model, with a random carrier phase, a random
timing (the first chip anywhere within one symbol of samples), a frequency
offset within +/-0.4 % of the chip rate, a clock offset within +/-100 ppm and
a level between 1/16 and 1/4 of full scale. The first burst follows 1,600
samples of noise. In ``op`` and ``strong`` every other burst follows a
stretch of noise alone of 2,000 to 6,000 samples, and ``reset`` has one of
3,000 samples.

The chain has no case with BURST_SYMS = 1 or 2. Its testbench makes every
burst a codeword of the code in one of the decoder's slots, and the smaller
code has N = 252, so bursts of one and two symbols are run at the
demodulator's top level alone (``short_bursts``).

Every sample that the demodulator accepts goes in the same cycle to the
demodulator model, and every frame that the model completes goes through the
decoder model with the code of its slot. The testbench checks:

* every beat on the link (metrics, ``tlast`` and ``tuser``) against the
  demodulator model, and that a beat holds while ``tready`` is low;
* that every link beat is valid 57 cycles after the handshake of its
  symbol's last input sample (demodulator interface specification, section
  Latency) when the output buffer is empty, that is when the beat before was
  accepted 27 cycles or more before then, and never earlier in any case. The
  model emits a symbol's beat with that sample;
* every decision beat and status word against the decoder model, with SEQ
  counted from reset;
* the first output beat of every frame in the cycle of the decoder's latency
  formula (interface specification, section Latency), with the model's issue
  offsets, and the latency from the link's ``tlast`` to that beat against
  the 2,400-cycle target;
* the decisions against the codeword sent, and a zero syndrome for every
  frame reported converged, computed with the model's field arithmetic during
  the run and again by ``model/syndrome.py`` with galois on the decision files
  that each test writes, one a code slot;
* the start of every payload: the model's timing word for chip 0 of symbol 0
  must lie within 4 samples of the first payload chip sent, where a marker
  taken at the wrong repetition is 128 samples or more away. The RTL's
  payload start is not observed directly, but its beats equal the model's;
* that ``s_axis_tready``, ``m_axis_tvalid`` and ``pready`` of both blocks are
  low from time zero while ``rst_n`` is low, in the cycle in which it rises
  and in the two after, and that the demodulator's ``s_axis_tready`` is high
  in the cycle after those;
* at the end, DETECTS, FALSE_DETECTS and BURSTS against the model, OVERFLOWS
  at zero, and the decoder's FRAMES_IN, FRAMES_OUT, FRAMES_CONV and
  FRAMES_ERR against the frames seen since the last reset.

A cycle watchdog ends every test. The limit is the number of samples, with
the input gaps added, plus 60,000 cycles.

.. list-table:: Chain tests (``dv/tests/cases/tests_chain.txt``)
   :header-rows: 1

   * - Test
     - Case
   * - ``op``
     - Two bursts of the small code and one of the full code at the operating
       point, chip Ec/N0 -10.09 dB (Eb/N0 1.40 dB on the full code, where the
       decoder model reaches FER 1e-2 on ideal metrics). No burst may start
       its payload at the wrong repetition. Frames in error are counted, not
       failed.
   * - ``strong``
     - Two bursts of the small code at chip Ec/N0 +10 dB, with 10 % gaps in
       the input and the sink ready 70 % of the time. Every burst must give a
       frame that decodes to the codeword sent.
   * - ``reset``
     - Three bursts at +10 dB. A shared reset is applied when the decoder has
       taken 100 beats of the second, and the blocks are configured again.
       The rest of that burst is still sent. The third burst must decode, and
       the decoder must take and give exactly one frame after the reset, so
       neither block emits a partial frame.
   * - ``backtoback``
     - Three bursts of the small code at chip Ec/N0 0 dB with no noise
       between them, and the sink ready half of the time. Each burst's pulses
       are cut three chips from the centres of its first and last chips, so
       the next burst's first chip follows the last one by 6 to 7 chips.
       Every burst must decode.
   * - ``powerup``
     - One burst of the small code at +10 dB from the random start state of
       seed 8 (``+verilator+seed+8``), ``rst_n`` low from time zero.
   * - ``fer``
     - Two bursts of the full code at Eb/N0 1.6 dB with random offsets, the
       error-rate test below at a small count. Frames in error and missed
       bursts are counted, not failed.

``make test-chain`` builds the testbench (``build/chain/``), which takes
several minutes, runs the list two tests at a time with SEED = 11, and then
runs the syndrome script on every decision file. A test with no decision file
fails. A list line that ends in ``known:`` and a reason is run and reported,
but its failure does not fail the target.

Chain test results
~~~~~~~~~~~~~~~~~~

The figures below come from ``make test-chain`` with SEED = 11 on a shared
machine, on the RTL with the recovery offset and the reset synchronizer's
level qualification, where all five tests passed. No test had a mismatch on
the link or at the decoder's output. Every first output beat came in the
cycle of the decoder's latency formula, and every one of the 3,628 link
beats was valid exactly 57 cycles after its last sample, each with the
output buffer empty. The CPU times are those of an earlier run of the four
first tests.

.. list-table:: Chain tests, SEED = 11 (``make test-chain``)
   :header-rows: 1

   * - Test
     - Bursts
     - Frames decoded, in error
     - Marker errors
     - Link beats
     - Worst latency
     - Cycles
     - CPU time
   * - ``op``
     - 3 (2 small, 1 full)
     - 3, 0
     - 0
     - 1,512
     - 1,284
     - 218,488
     - 60 s
   * - ``strong``
     - 2
     - 2, 0
     - 0
     - 504
     - 143
     - 92,774
     - 28 s
   * - ``reset``
     - 3, one cut by the reset
     - 2, 0
     - 0
     - 604
     - 143
     - 124,179
     - 34 s
   * - ``backtoback``
     - 3
     - 3, 0
     - 0
     - 756
     - 143
     - 117,561
     - 31 s
   * - ``powerup``
     - 1
     - 1, 0
     - 0
     - 252
     - 143
     - 44,547
     - 

The syndrome script found no converged frame with a nonzero syndrome among
the eleven frames written. In the earlier run the four first simulations took
153 s of CPU time and about 2.5 minutes of wall time with two tests at a
time, and up to 247 s of CPU time under heavier load. The build and all five
tests took 8 minutes with two jobs on a loaded machine.

The four tests with SEED = 6 (``make test-chain CHAIN_SEED=6``) also passed,
with a worst latency of 1,443 cycles on the full code in ``op``. Before the
reset synchronizer took the level of ``rst_n``, the first 200 cycles of
``strong`` with the start states of seeds 1 to 13 failed on seeds 3, 8, 10
and 13 in the first cycle, while ``rst_n`` was low: the decoder's
``m_axis_tvalid`` was high at time zero (seeds 8 and 10), and checkers of
the sequencer, the termination unit and the demodulator's correlator fired
at the first edge on the start state. ``powerup`` keeps the start state of
seed 8 and passes since that change.

Two longer runs of ``op`` with twelve bursts of the small code each
(``make test-chain TESTS=op:+SMALL_BURSTS=12+FULL_BURSTS=0`` with
``CHAIN_SEED=5`` and ``7``) passed with no mismatch and no marker error in 24
bursts, at 170 to 180 s of CPU time each. With SEED = 5 one burst was missed
after two detections that ended false, in the RTL and the model alike, and
one of the 11 frames received was in error.

In ``strong``, with SEED = 11 and 6, and in ``reset`` with SEED = 6, a
detection ended false, in the RTL and the model alike. Runs of the model
alone, outside the make targets, on streams of three bursts at +10 dB with
3,000 samples of noise before the second showed such a detection 700 to
1,000 samples after the last chip of the first burst, in two of eight
seeds. The signal test rejects it, but the block is busy for about
2,200 samples, during which a following preamble is not acted on. Whether a
burst is lost this way has not been tried.

The test ``fer`` was added after that run. In a later ``make test-chain``
with SEED = 11 all six tests passed, ``fer`` with both of its bursts decoded
to the codeword sent, in 106 s of CPU time.

These tests run a few bursts each, so they show that the RTL matches the
models on them and do not measure rates. The rates of marker errors, frame
errors and missed bursts are measured on the models with ``make dmfer``, with
fewer bursts a point than the 20,000 that the targets ask for (burst
demodulator algorithm chapter, section Measured performance).

Error rate through the chain
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The test ``fer`` sends ``+FRAMES`` bursts of the full code (default 6), all
from decoder slot 1, at one Eb/N0 (``+EBN0`` in dB, default 1.6) through the
chain. The bursts are drawn as ``make dmfer`` draws them, by the same
waveform generator and channel of the demodulator model, called through the
chain's DPI source: a random codeword, carrier phase and level, the first
chip anywhere within one symbol of samples, a frequency offset within
+/-0.4 % of the chip rate and a clock offset within +/-100 ppm, at R = 32.
The first burst follows 1,600 samples of noise. Each later burst starts 64
samples plus its random timing after the stretch of the burst before, which
ends 200 samples after the centre of its last chip. The bursts of a point
are drawn from SEED and the Eb/N0, so every point has its own, and a seed
does not give the bursts of ``make dmfer`` with that seed. Unlike that
program in its default mode, which restarts the model for every burst after
1,600 samples of noise, the test sends its bursts in one stream with no
restart.

Every check of the other chain tests applies, and a mismatch on the link or
at the decoder's output, or the cycle watchdog, fails the test. Missed
bursts and frames in error are figures, not failures. Because noise alone
can cause them, a payload started at the wrong repetition and a second frame
from one burst are counted as well instead of failing the test. The test
ends with one line of figures:

.. list-table:: Figures of the test ``fer`` (line ``RESULT fer ebn0=...``)
   :header-rows: 1

   * - Field
     - Meaning
   * - ``sent``, ``detected``, ``missed``
     - Bursts sent, bursts that gave a frame, and the others
   * - ``frames``, ``decoded``
     - Frames out of the decoder, and those of the burst length that were
       decoded
   * - ``frame_errors``
     - Frames whose decisions differ from the codeword sent in their burst,
       and frames not decoded
   * - ``fer``
     - Bursts with no frame equal to the codeword sent, missed ones
       included, over bursts sent, as ``make dmfer`` counts
   * - ``demod_mismatches``
     - Link beats that differ from the demodulator model or have no model
       beat, and link ``tlast`` beats with no model frame. Must be 0
   * - ``decoder_mismatches``
     - Decision and status beats that differ from the decoder model, and
       output beats with no frame. Must be 0
   * - ``iterations_per_frame``
     - Mean ITERS of the decoded frames
   * - ``worst_latency``
     - Cycles from the link's ``tlast`` to the first output beat, worst frame
   * - ``marker_errors``, ``extra_frames``
     - Frames whose payload starts more than 4 samples from the one sent, and
       frames beyond the first of a burst

``make dmrtlfer EBN0=a,b,c FRAMES=n`` runs the test once per Eb/N0, up to
CHAIN_JOBS (2) at a time, with SEED = 11 and the logs in
``build/chain/fer/``. The defaults are 1.4, 1.6 and 1.8 dB, around the point
where the chain model reaches FER 1e-2 (1.60 dB), and 6 bursts a point, so
that a point takes about five minutes. The whole stream of a run is made
before it starts, about 0.5 MB a burst, and ``+FRAMES`` is at most 4,096.
The target does not run the syndrome script.

The figures below come from ``make dmrtlfer`` at its defaults (SEED = 11,
6 bursts a point) on a shared machine. Every point passed, with no mismatch
against either model, no missed burst, no marker error and no second frame.
Each of the 6,048 link beats of a point was valid exactly 57 cycles after its
last sample, with the output buffer empty.

.. list-table:: Chain error rate, SEED = 11 (``make dmrtlfer``)
   :header-rows: 1

   * - Eb/N0
     - Chip Ec/N0
     - Bursts sent, detected
     - Frame errors
     - Mismatches, demodulator / decoder
     - Iterations a frame
     - Worst latency
     - Cycles
     - CPU time
   * - 1.4 dB
     - -10.09 dB
     - 6, 6
     - 1
     - 0 / 0
     - 7.00
     - 2,151
     - 811,218
     - 310 s
   * - 1.6 dB
     - -9.89 dB
     - 6, 6
     - 1
     - 0 / 0
     - 4.67
     - 2,151
     - 810,219
     - 304 s
   * - 1.8 dB
     - -9.69 dB
     - 6, 6
     - 0
     - 0 / 0
     - 3.50
     - 1,214
     - 810,107
     - 329 s

A burst takes about 135,000 cycles and 50 to 55 s of CPU time, and the
target took 10.7 minutes with two runs at a time. The syndrome script, run
by hand on the three decision files, found no converged frame with a nonzero
syndrome. Both frame errors ran all eight iterations without converging. The
one at 1.4 dB ended with 58 wrong decisions. The one at 1.6 dB (burst 3)
ended with every one of its 1,008 decisions wrong, 252 of them 0, although
the largest metric of the demodulator model's beats was the sent symbol for
851 of them. A run of the models alone on the same stream, outside the make
targets, gave the same decisions. With six bursts a point these runs show
that the RTL matches the models on noisy bursts at random offsets, and do not
measure rates, which come from ``make dmfer``.


Coverage
--------

The testbench binaries of both builds are compiled with line, branch and cover
property points, so the runs of ``make test`` write the coverage data and
``make coverage`` reads it without a further build. A top-level test writes
``<test>.dat`` beside its log in ``build/tb/<variant>/logs/``, and the unit
test writes ``coverage.dat`` in ``build/cn/<variant>/``. The target fails when
a test of either list has no data newer than its binary, so ``make test``
must have run on both builds first.

Only the design's files are counted, that is ``rtl/`` without
``rtl/check/``. A point is one source position, hit when any instance hit it.
Line points are the simulator's statement blocks, case items and the arms of
if-else-if chains. Branch points are both arms of every other ``if`` and of
every conditional operator. Both figures must reach 90 % on each build and on
the two merged, and the target also fails on a line of data or of the
simulator's summary that it cannot parse. The annotated sources are written
to ``build/coverage/annotated/`` and the report to
``build/coverage/report.txt``.

Exclusions are listed in ``dv/coverage/exclusions.txt``, each with its
reason. An entry names its source line by text, and a line that opens a
function excludes the function. An entry that matches no point fails the
target.

The table below comes from a run of ``make coverage`` with SEED = 11 when
each list held the 19 tests from ``smoke`` to ``samecycle``, before the tests
from ``tausmall`` to ``midsize`` were added. The counts of the last run on the
present lists were not recorded. Its percentages were 98.6 % of lines and
99.3 % of branches on gf32, and 98.6 % and 98.6 % on gf64.

.. list-table:: Coverage from ``make coverage``, SEED = 11, 19 tests a build
   :header-rows: 1

   * - Build
     - Line
     - Branch
   * - gf32
     - 98.6 % (284 of 288)
     - 99.6 % (271 of 272)
   * - gf64
     - 98.6 % (280 of 284)
     - 98.9 % (281 of 284)
   * - Merged
     - 98.7 % (309 of 313)
     - 99.0 % (303 of 306)

In that run the lines left were the pair tests of the compressor's constant
function ``may_repeat``, which runs only at elaboration. The branches left
were the zero read of an address past the end in ``fk_ram_1r1w`` and
``fk_ram_1p``, which no unit issues, and the else arm of the column check in
``fk_ingest_metric_store``.

Cover points
------------

The cover points of the test plan are ``cover property`` statements in
``rtl/check/fk_nbldpc_cover.sv``, ``fk_term_valid_cover.sv`` and
``fk_cn_unit_cover.sv``. They observe the ports, the unit interfaces of the
top level and the ports of the compressor, so that stage changes inside the
units leave them in place. The two points of the update's S8 are the
exception. They read the update's delay line, write enables and sums by
name. The hits are read from the coverage data, because
the simulator's ``get_coverage()`` returns zero. ``make coverage``
prints the hits of each point per build and merged, and fails on a point
without hits that ``dv/coverage/cover_points.txt`` does not list as a known
gap with its reason, or on a point that is missing from the data or from the
list.

.. list-table:: Cover points
   :header-rows: 1

   * - Points
     - Case
   * - ``c_m1_tie_inside``, ``c_m1_tie_boundary``
     - Equal m1 values among the L symbols chosen, and between the L-th
       symbol and one left out.
   * - ``c_pair_one_column``, ``c_duplicate_skipped``
     - A two-deviation candidate whose two m1 minima are in one column, and a
       candidate skipped as a repeat of an earlier symbol.
   * - ``c_entry<e>_c<c>``
     - Entry e of the compressed message taken from candidate c of the
       priority list, for every pair that the list allows (6 for L = 4, 22
       for L = 8).
   * - ``c_theta0_stop_iteration_one``
     - A frame with theta = 0 on every layer that converges in iteration one.
   * - ``c_counter_reset_last_layer``
     - The valid-layer counter, running, reset by the last layer at Imax.
   * - ``c_saturated_zero_word``, ``c_saturated_mixed``
     - A decoded frame with every channel value at a rail, all toward the
       all-zero word or mixed.
   * - ``c_switch_under_backpressure``
     - Frames of both code slots in the block while the output is held.
   * - ``c_stall_0`` to ``c_stall_6``
     - Issue stall of each length before the first layer of a block row.
   * - ``c_error_early_tlast``, ``c_error_late_tlast``,
       ``c_error_invalid_slot``, ``c_error_slot_and_length``
     - Each kind of frame that is not decoded.
   * - ``c_ctrl_write_first_beat``, ``c_slot_write_last_status``,
       ``c_limit_write_tlast``, ``c_error_clear_as_set``,
       ``c_read_frames_*_counting``
     - The same-cycle cases of the interface specification, one point for
       each of the four counters.
   * - ``c_vn_clip_63``, ``c_update_q_above_63``, ``c_update_clamp``
     - A Q' above 63 at the output of an enabled VN lane, where the check
       node's input clips it, a written lane whose Q' in S8 has an entry
       above 63, and an S8 sum above 127, which the write clamps.

A point passes on its hits over both builds. The entries ``c_entry3_c6`` to
``c_entry7_c10`` exist in gf64 alone. The report of ``make coverage`` with
SEED = 11 shows every point hit on each build it exists in. Two of the hits
are narrow:

* Every stall point is hit on both builds. The two-cycle stall
  ``c_stall_2`` is hit on gf64 by the mid-size codes of the test
  ``midsize``, and on gf32 only by the test ``unwritten``, whose unwritten
  shifts come from the random start state, so the gf32 hit depends on the
  seed.
* ``c_read_frames_conv_counting`` and ``c_read_frames_err_counting`` are hit
  once on each build, by the test ``countread``.

Q' of 7 bits
~~~~~~~~~~~~

The update adds the unclipped 7-bit Q' of each lane, and only the check
node's input is clipped at 63. A copy of the design that clips Q' at 63 on its
way to the update as well keeps every bound of the update's checker, because
Q' and the write are then clipped alike. The two points of S8 and two
assertions show the 7-bit path in runs without the model. With Q' clipped at 63 the S8
sum is at most 63 + 47 + 7 = 117, so ``c_update_clamp`` cannot be hit in such
a copy.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Property
   * - ``a_q_from_llr`` (``fk_vn_lane_check.sv``)
     - With L the lane's LLR input in S2, Lmin its least entry and r the
       bound on the old C2V value (0 in iteration 0, 47 + c after it), every
       Q'(a) at the lane output lies between min(127, L(a) - Lmin - r) and
       min(127, L(a) - Lmin + r). In iteration 0 the bounds meet.
   * - ``a_write_from_lane`` (``fk_llr_update_check.sv``)
     - Every written L_new(a) lies between Q'(a) and min(127, Q'(a) + 47 +
       c), with Q' taken from the lane output four cycles before the write.

Both follow from the variable-node step and the C2V recovery of the decoding
algorithm chapter. ``a_write_range`` states the second with the Q' of the
update's own delay line, which a clip inside the update changes too.

In the data of ``make test VARIANT=gf32`` with SEED = 11, every one of the 30
tests hit ``c_vn_clip_63`` and ``c_update_q_above_63``, and every test but
``lastlayer`` hit ``c_update_clamp`` (110,007, 109,662 and 58,902 hits in
all). In the data of ``make test-top VARIANT=gf64`` with SEED = 11, every
test passed. ``c_vn_clip_63`` was hit by 27 of the 30 tests, all but ``dr4``,
``geomlate`` and ``lastlayer``, ``c_update_q_above_63`` by 26, not by ``dr1``
either, and ``c_update_clamp`` by 24, not by ``full8`` and ``tausmall``
either (43,655, 43,142 and 10,934 hits in all).

The two assertions were run on two deliberate test bugs, each applied to a
copy of the design in a build folder and never to the product. Both copies
ran the 30 gf32 tests with SEED = 11. A test stops at its first failed
assertion, so the runs to the end raised the simulator's error limit.

.. list-table:: Deliberate test bugs of the 7-bit Q'
   :header-rows: 1

   * - Copy
     - Result
   * - Q' clipped at 63 at the VN lane output (``vn_llr_v2c_s4``)
     - ``a_q_from_llr`` failed in all 30 tests, in 29 of them before the
       first mismatch with the model. In ``lastlayer`` the model's mismatch
       came first, on a layer after iteration 0, where the assertion allows
       47 + c either way. ``smoke``, run to its end, failed no other
       assertion. The other tests were not run to their ends.
   * - Q' clipped at 63 where the update's delay line takes it in S4
     - ``a_write_from_lane`` failed in all 30 tests, in the cycle of the first
       mismatch of the write-back with the model. Run to their ends, the 30
       tests failed no other assertion.

Run time
--------

The coverage points slow the simulation about twofold. The 14 gf32 tests
that the list held when this was measured, run by ``make test-top`` three at a
time, took 31 s of wall time and 40 s of CPU
time without the points, and 64 s and 84 s with them, on a shared machine.
The gf32 build took 15 minutes without them and 16 with them, with three
jobs, and 40 % more CPU time. The branch points of the conditional assigns in
``fk_xor_permute`` had turned its stage array into a combinational loop and
the tests' CPU time to 103 s, so ``dv/coverage/coverage.vlt`` has the
simulator split that array.

Formal proofs
-------------

``make formal`` proves properties of both blocks with SymbiYosys, each at one
small size. Each property but the two rows marked harness only is also a
concurrent assertion in a bound checker, which the Verilator tests run.
``make sim-event`` runs the decoder's checkers in the event-driven simulator
and ``make sim-event-dm`` those of the demodulator's output and control
units.

The decoder's proofs use ``formal/fk_cfg_formal_pkg.sv``: GF(8), Z = 5, four
lanes, two block rows and the gf32 stage constants. The input buffer takes the
metric input only at q = 64, so its gf64 proof has a configuration of its own,
``formal/fk_cfg_formal_metric_pkg.sv``: GF(64) with the block's polynomial,
Z = 3, Nb from 2 to 3, one symbol of 64 metrics a beat and the gf64 start
delay of 4.

.. list-table::
   :header-rows: 1

   * - Property
     - Harness and checker
     - Proof
   * - No layer reads an a posteriori word or a decision while an earlier
       layer of its frame that writes it is still before its write edge
     - ``formal/hazard.sby``, ``fk_hazard_order_check.sv``
     - k-induction, depth 12
   * - The input buffer starts one frame a tlast, in order and in alternating
       slots, writes every symbol of a good frame once and only into its own
       slot, and keeps a stored symbol until the slot is released
     - ``formal/ingest.sby``, ``fk_ingest_order_check.sv``
     - k-induction, depth 4
   * - gf32 build: the bits of a symbol as they came in at ``s_axis_tdata``
       are written to its slot and held there, and a first-touch read of that
       symbol gives its lane the channel LLR of the decoding-algorithm chapter
       formed from those bit LLRs (-32 taken as -31), multiplied by the
       symbol's multiplier h
     - ``formal/ingest.sby``, harness only
     - k-induction, depth 4
   * - gf64 build: the metrics of a symbol as they came in, in the
       interface's layout, are those that W1 and W2 hold, W1 looks up the h
       of the symbol's column in its frame's code slot, and the row that W3
       writes for the symbol is held in its slot memory and reaches the lane
       unchanged at a first-touch read
     - ``formal/ingest_metric.sby``, harness only
     - k-induction, depth 6
   * - Status beats leave in start order with their own frame's fields, after
       exactly ceil(Nb x Z / D) data beats (none for a frame not decoded),
       and the first beat comes by the latency formula's bound on the output
       side
     - ``formal/output.sby``, ``fk_out_order_check.sv``
     - abc pdr, unbounded

The ingest harness follows one symbol, whose block and column are a constant
that the solver chooses, and records its bits from ``s_axis_tdata`` on the
beat that carries it. The sequencer's side is free but for what the sequencer
guarantees: it frees only a slot that holds a decoded frame, the code slots
hold legal sizes, and the MULT entry of the followed column keeps its value
from the first beat of a frame that found its code slot VALID to the cycle
after that frame's input slot is freed, which the slot-write rules of the
interface chapter imply. On gf64 the harness also assumes that no lane
address of Z or more is issued, because the memory wrapper asserts it. A read
is checked when it is a first-touch read of the symbol's lane and address,
from START_DELAY cycles after tlast on (the interface's A), with the frame's
code slot in its descriptor and h not 0.

The checks are split at the store's stages, because the solver did not finish
when one assertion held both the LLR forming and the multiply. On gf32, S1
holds the stored bits and forms their channel LLR, and S2 holds the vector
formed in S1 multiplied by h, so the three assertions together give the
end-to-end statement. The gf64 job cuts the W2 row free (a cut point on
``llr_y_w2``), so it shows that whatever row W2 forms for the symbol is the
one that reaches the lane, and not that this row is the channel LLR
multiplied by h. That arithmetic of the metric store (the compare levels of
W1 and W2, the subtraction and the multiply) has no proof: a job that
checked it on the store alone, with one assertion for each h, passed its
base case but had not finished its induction after 5 minutes with bitwuzla
or 3 minutes with yices, and is not in the target. The
multiply module, ``fk_ingest_gf_scale``, is proved at GF(8) through the gf32
job only. The gf64 job maps the slot memories to flops and runs bitwuzla,
because yices had not finished its induction after 400 s.

Both ingest jobs cover a first-touch read of a symbol of the last beat of a
whole frame (step 10 on gf32, step 13 on gf64), besides a whole good frame
and a slot used again. At the formal sizes every bit of ``s_axis_tdata``
carries a symbol, so the ignored bits of the gf32 stream are not exercised,
and the unused symbol positions of a last beat are written to the slot but
not checked.

The demodulator's proofs use a copy of ``rtl/fk_dm_pkg.sv`` that
``formal/formal.mk`` writes into the build folder with these values changed:

.. list-table::
   :header-rows: 1

   * - Constant
     - Value in the block
     - Formal size
   * - ROWS (beats of 3 words)
     - 64
     - 16
   * - BUFFER_BEATS, SLOT_WORDS
     - 16, 16
     - 4, 4
   * - CHIPS
     - 64
     - 4
   * - BURST_SYMS_MAX, BURST_SYMS_W
     - 1008, 10
     - 6, 3
   * - REPS_SLACK
     - 10
     - 1
   * - Reset values of PRE_REPS, DET_REPS, PULL_REPS, AMP_REPS
     - 32, 8, 6, 8
     - 5, 1, 1, 1

The output harness gives the unit a symbol's c7 at least 22 cycles after the
previous one (c16 and two beat writes, where the block's schedule gives 127),
payload symbols 0 to N - 1 of a burst with one code slot, no other symbol
while a burst is open, and a sink with any ready pattern. The harness keeps
its own pending count from the commits at c16, the stand-in writes and the
accepted beats. The interface chapter counts a beat from the start of its
write, which differs only for a beat waiting behind a stand-in write, for at
most BEAT_WORDS cycles, and no later symbol reaches c16 in that time. The control harness drives APB by its
protocol, chip strobes only outside IDLE and SEARCH with the chips in turn
from 0 at the detection, and one marker test result for each symbol handed
over with the test, before the next symbol's last chip. The signal test result may come at any time.

.. list-table::
   :header-rows: 1

   * - Property
     - Harness and checker
     - Proof
   * - A written beat picked at random leaves after exactly the beats written
       before it, with the data, tlast and tuser it was written with, at its
       symbol index in the frame. tlast is set on symbol N - 1 and on the
       stand-in, so every frame ends after N beats or, after an overflow of
       symbol a > 0, after a + 1
     - ``formal/dm_out.sby``, ``fk_dm_out_check.sv``
     - k-induction, depth 8
   * - A symbol overflows exactly when the truncation rule says so (16
       pending, here 4, or a stand-in owed, and not already dropping), once a
       burst. The stand-in (metrics 20, tlast, the burst's code slot) is
       written only when owed and at most BEAT_WORDS + 1 cycles after fewer
       than BUFFER_BEATS beats are pending, including for an overflow on the
       last symbol
     - ``formal/dm_out.sby``, ``fk_dm_out_check.sv``
     - k-induction, depth 8
   * - No beat is accepted unless one is pending, ``m_axis_tvalid`` stays high
       and the beat unchanged while refused, and no beat is offered while the
       ports are closed
     - ``formal/dm_out.sby``, ``fk_dm_out_check.sv``
     - k-induction, depth 8
   * - Outside IDLE and SEARCH the block has seen fewer than CHIPS x (R + 2 +
       N) chip strobes since the detection, and fewer than CHIPS x (R + 3)
       unless it is in PAYLOAD. A false detection ends within CHIPS strobes
       of the decision. The checker counts the same bounds in repetitions
     - ``formal/dm_ctrl.sby``, ``fk_dm_ctrl_check.sv``
     - k-induction, depth 6
   * - The configuration of a burst is the register values of the detection
       cycle, held to the end of the burst
     - ``formal/dm_ctrl.sby``, ``fk_dm_ctrl_check.sv``
     - k-induction, depth 6

Both demodulator proofs are closed by invariants in their harnesses (the
buffer's occupancy and slot order, the place of every beat's tlast and
tuser, the words of the picked beat in the RAM, and the repetition counts of
each control state), which are proved with them. Each job also has covers: a
full buffer draining, a stand-in for a burst's last symbol and one that cuts
a burst short, and a burst that ends after its payload, by the marker
time-out and by the signal test. The output covers run with zero
correlations and symbols at the fastest pace, and the control covers with
only CTRL.ENABLE written.

The target fails on any result other than a pass, including an undecided
proof, and on a cover that is not reached. The ingest proofs cover no reset
after the first cycle, and the gf64 one not the metric arithmetic (see
above). The latency proof covers the output side
from the terminating layer. The demodulator's output proof does not show
that a pending beat is ever offered (no liveness), covers no reset after the
first cycle, and takes the symbol information from the harness, not from the
control. The metric scaling in front of the buffer is compared with the
model by the unit testbench only.

One ``make formal`` run on one core, on a shared machine, took 446 s: 149 s
for the decoder's output proof, 55 s for the gf32 ingest proof and 3 s for
its covers, 125 s for the gf64 ingest proof and 33 s for its covers, 4 s for
the scoreboard runs and the output covers, and 66 s for the demodulator's
(output proof 14 s and covers 17 s, control proof 2 s and covers 33 s).

``make sim-event-dm`` with SEED = 11 passed both testbenches with every
checker assertion held: the output unit's 1,448 checks (658 beats, 13
overflows, 8 stand-ins) and the control unit's 810 checks.

Mutants
-------

``make mutants`` plants the faults of ``dv/mutants/table.rst`` in one copy of
the design, behind a run-time selector, and runs each against its test. The
decoder's thirty rows run on the check-node unit testbench and the top-level
testbench of each variant. The demodulator's thirty-one rows, m40 to m70, run
on the unit testbench of their own unit, which compares the unit with the C
model. Row m39 went with the control unit's marker test when the test moved
to the correlator, and rows m69 and m70 were drawn from the correlator.
The table gives each row's result, the two decoder rows proved
equivalent with eqy, and the waived rows with their reasons, two of each
block.

Of the demodulator's rows, 23 failed their unit test as it stood. Five more
failed after checks were added for them: idle outputs in and after reset in
the timing, decision and control units, changing fields on the carrier loop
error while it is not valid, and timing starts right after a restart, whose
first strobes read interpolator samples from before it. Rows m49 and m62 are
waived. Each changes the reset value of a register that, by reading of the
code, no port shows before it is written. No equivalence proof was tried for
them.

With two jobs, the demodulator's seven builds took 5 to 7.5 minutes one
after the other and its 37 runs 40 seconds (``make mutants`` with
``MUT_BUILDS`` naming the seven builds, ``MUT_JOBS=2`` and ``TB_JOBS=2``). In
a full run they are built beside the decoder's builds. The full run has not
been timed with them.

Netlists
--------

``make pnr`` proves each routed netlist equal to the RTL of its layout top,
the reduced gf32 top or a gf64 unit of the reduced build, with the
equivalence checker. The SRAM macros are compared at their pins, the
registers need not pair one to one, and a proof that ends without an answer
fails the target. It then runs the test ``smoke`` on the synthesized netlist
of the full build of each variant in the event-driven simulator
(``make gls``), with the PDK's cell and SRAM models and no timing. Every
register and memory word starts at X, ``rst_n`` is low from time 0, and the
testbench compares the ports alone, with the port checker bound to the
netlist. In every test the testbench also
requires ``s_axis_tready``, ``m_axis_tvalid``, ``m_axis_tlast``, ``pready``
and ``pslverr`` to be known at each clock edge from the first one to the
first handshake, and to have been seen both in reset and after it.

The demodulator is laid out whole, and its routed netlist is checked in the
same way. ``make gls-dm`` runs its top-level test ``random`` on its
synthesized netlist, also from X with the PDK's cell models and the SRAM
models in their functional form. In this mode, set by the define
``FK_DEMOD_TB_NETLIST``, the testbench compares the output beats (data,
``tuser`` and ``tlast``), the write response of every register write, the
register reads and the detection count with the model, and keeps the port
checker. The per-symbol and per-burst records and STATUS against the control
state are not compared, because they read signals inside the block, and the
tests that need them (``back_to_back``, ``requests`` and ``enable_at_end``)
stop with a message in this mode. The run requires ``s_axis_tready``,
``m_axis_tvalid``, ``m_axis_tlast``, ``m_axis_tuser``, ``pready`` and
``pslverr`` to be known at every edge from the first in reset to the first
handshake. Its first run found ``m_axis_tlast`` and ``m_axis_tuser``
unknown there (design-review row 38).

A gate changed at the APB error output of a copy of the reduced gf32 netlist
was reported as a difference. A gate changed in the CN unit's L-minimum stage
ended without an answer after 30 to 40 minutes, so the check fails on such a
fault but does not locate it. Faults have not been planted in a gf64
netlist.

Reset race of the code slot tables
----------------------------------

The interface specification (section Reset) lets ``rst_n`` fall at any
instant, also during a SHIFT or MULT write, and requires the entry to end
with the old value or the value written. A zero-delay run cannot show a
fault there, so ``make gls-race`` checks it on a netlist with delays. The
sequencer registers are synthesized with the reset synchronizer and port gate
(``fk_seq_regs_unit``, gf32, slow corner, registers kept by name), and the
static timing tool times the unit with no false path on ``rst_n`` and with
paths through asynchronous clears counted. It reports every path from
``rst_n`` to a data pin of a table register and writes the SDF. The testbench
``fk_seq_race_tb`` then runs on the netlist with those delays and the cell
models' setup, hold, recovery and removal checks, and a register that
violates one goes to X.

The testbench loads every SHIFT and MULT entry of both slots. For each
offset of the sweep it races one SHIFT and one MULT entry of a random idle
slot and index. The entry is written with a value v from 1 to 30 and then
with 31 - v, so that every bit changes, and ``rst_n`` falls at the offset
from the edge that ends the second write's access phase. It is held low for
about four cycles and released away from a clock edge. Every entry of both
tables is then compared at the unit's outputs, and the raced entry is
written back. A violation on the posted write ``table_write_q`` is
expected. The cell model leaves it X, where the register settles to 0 or 1
within the cycle, so the testbench forces it to a random value until the
next clock edge and requires the entry to end old for 0 and new for 1.

The target fails on any of these:

- a path from ``rst_n`` to a data pin of a table register
- a raced entry that ends neither old nor new, or unknown, or another entry
  that changed
- a violation on any register but the posted write, the synchronizer and
  the access flag ``access_q``, both of which the same fall clears
- a sweep in which no offset meets the setup or hold window of a table
  register or of the posted write

The RTL before the posted write was run on a copy of the tree that holds the
sequencer registers' file of the commit before it. Both runs used the
defaults of the target (SEED = 11, -12 to 1 ns in steps of 20 ps).

.. list-table:: ``make gls-race``
   :header-rows: 1

   * - Figure
     - This tree
     - RTL before the posted write
   * - Cells of the unit netlist
     - 50,160
     - 50,326
   * - Table data pins reached from ``rst_n``
     - none of 10,500
     - 10,500 of 10,500
   * - Offsets, failed
     - 651, 0
     - 651, 17 (from -9.36 to -8.30 ns)
   * - Raced entries old, new, unknown
     - 446, 856, 0
     - 299, 981, 22
   * - Violations on table registers
     - 0
     - 56 (31 SHIFT, 25 MULT)
   * - Violations on the posted write, settled to 0 and to 1
     - 14, at the 7 offsets from -7.64 to -7.52 ns, 10 and 4
     -

On the first form of the posted write, which took the table address from the
request registers at the landing edge (design-review row 56), ``make
gls-race GLS_RACE_SEED=1 GLS_RACE_STEP_PS=10`` and the same with seeds 2 and
3 also passed, 1,301 offsets each, with 30 settled writes per run. Those
runs were not made again on this tree. On the RTL before the posted write a run with the cell
models' notifiers at rest instead of X left 10 entries neither old nor new.
Most read 31, which is Z for a shift, for example a shift of 3 written with
28.

The test has these limits:

- The netlist is not placed. Its delays are the cells' at their pin loads,
  without wires, and one gate drives the internal reset of every register
  (about 7.4 ns), so the race window lies 7.5 to 9.4 ns before the edge. In a
  laid-out top it lies elsewhere. The fan-in result does not depend on the
  delays.
- The settling time of a metastable ``table_write_q`` is not simulated. The
  forced value takes effect at once, and the settling time that the
  microarchitecture gives it is an argument, not a result of this test.
- Ten bits of ``table_rdata_q``, the read data of GEOM and RECOVER, which
  has no reset, have data pins reached from ``rst_n`` through the
  asynchronous clears of those registers. A read met by a fall of ``rst_n``
  gets no response, and the next read loads the register again. The sweep
  races writes only.
- The test runs on the gf32 build. The tables of gf64 are written by the same
  RTL and have not been run.

Burst demodulator top level
---------------------------

The demodulator's top-level testbench (``dv/tb/fk_demod_tb.sv``, with its
tests in ``dv/tb/fk_demod_tests.svh``) drives ``fk_demod`` at its ports and
runs the bit-exact C model of the demodulator over DPI on every sample that
the block accepts. ``make test-demod-top`` runs the tests of
``dv/tests/cases/tests_demod.txt``, one simulation each, with
``+verilator+seed+7`` and ``+verilator+rand+reset+2``, assertions on, and the
unit checkers and the port checker of ``rtl/fk_demod_check.f`` bound. A line
of the list that ends in ``known:`` and a reason marks a listed known issue:
the test runs and its result is printed, but its failure does not fail the
target. ``make test-demod-sweep`` runs the list on the seeds of
``DEMOD_SWEEP_SEEDS`` (1 to 20).

The model takes each accepted sample in the cycle in which the block tests
that sample's crossing, 15 cycles after the accept, and a register write that
the block takes reaches the model after that cycle's sample. A write in the
cycle of a detection is therefore seen by the model as the interface chapter
says the block sees it, and the configuration sampled at detection needs no
other alignment. A write that sets CTRL.ENABLE from clear restarts the model,
once the model has taken the samples accepted before the write if a burst is
still running on. Clearing ENABLE stops the model at once in
SEARCH, or at the end of the burst in progress.

The interface leaves free whether the samples accepted in the 15 cycles up
to a THRESH write's access phase are tested against the old or the new
value, and the model takes the new value from the sample accepted 14 cycles
before. ``thresh`` therefore places each write where a copy of the model
gives the same detections with the change at either end of that window.
``late_detect`` lowers THRESH while no sample is in flight and places the
write that sets it back in the same way.

.. list-table:: Compared with the model
   :header-rows: 1

   * - Record
     - Design signals
   * - Every repetition and payload symbol: symbol kind, payload index, last
       flag, code slot and the 64 correlations c(a), winner w, X, e_t and e_p
       with the gain set of each, and the timing NCO (tau, nu) and carrier NCO
       (phase, frequency) at the strobe of chip 0
     - ``corr_all_symbol_c7``, ``corr_all_rows_c7``,
       ``decide_corr_winner_c15``, ``decide_timing_product_c25`` (in c25),
       ``decide_timing_error_c26``, ``decide_carrier_error_c33``,
       ``timing_nco_*_s10``, ``carrier_nco_*_s10``
   * - Every detection (a crossing while ``ctrl_state`` is SEARCH): detection
       sample k_0, peak k* and quarter q,
       frequency estimate theta, M_S, initial phase and timing scale, Z,
       A_q, S_v, the signal test and G, the end cause, the marker repetition
       and the last strobe's sample
     - ``detect_ctrl_cross_s15`` in SEARCH, ``detect_all_peak_s15``,
       ``decide_all_acquire``, ``decide_ctrl_estimate``, ``ctrl_burst_end``
   * - Every beat: ``tdata``, ``tuser`` and ``tlast`` at its handshake
     - ``m_axis``
   * - The end of every test: DETECTS, FALSE_DETECTS, BURSTS, OVERFLOWS, and
       FREQ_EST, AMPLITUDE, NOISE_SUM and GAIN of the last burst that
       entered PAYLOAD
     - APB

A symbol whose results do not all come out by c34, or that starts before the
previous symbol's results are out, is an error. The expected beats come from
the model's symbols through the testbench's own model of the output buffer,
which applies the overflow rule of the interface chapter (section Output
buffer and truncation) in the cycle T - 26 of each symbol, with T taken from
the accept cycle of the symbol's last sample. It drops the symbols of a
truncated burst, writes the stand-in as soon as fewer than 16 beats are
pending and counts OVERFLOWS.

Every APB access is checked as it completes: PSLVERR against the register
rules of the interface chapter, with the registers and the state before the
write, every STATUS read against the state in its access cycle, and every
DETECTS read against the detections of earlier cycles.

Every state change is checked against the event cycles of the interface
chapter (section Burst sequence). The testbench numbers the accepted samples
from each restart and keeps their accept cycles. A crossing in SEARCH must
come 15 cycles after the accept of input sample k_0 + 7, and every chip
strobe 10 cycles after the accept of the input sample that completes the
chip, which is the strobe's sample number plus 7. The changes out of ACQUIRE,
PULL_IN and ESTIMATE must fall in the cycle of a strobe of chip 0, the end of
a burst or a false detection in the cycle of a strobe of chip 63, and the
change to PAYLOAD, with the load of the burst status registers, 16 cycles
after the accept of the sample that completes chip 63. The changes made by
CTRL.ENABLE must fall in the access phase of the write. The RESULT line of a
test gives the number of these checks, chip strobes included.

Port checker
~~~~~~~~~~~~

``rtl/check/fk_demod_check.sv`` is bound to ``fk_demod`` and sees its ports
only. It numbers the accepted samples from the write that sets CTRL.ENABLE
from clear, as it sees that write on APB, and keeps the accept cycle of each.
The testbench hands it, in beat order, the last input sample k_last of each
beat from the model, or none for a stand-in.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Property
   * - ``a_closed_in_reset``, ``a_closed_mid_cycle``
     - ``s_axis_tready``, ``m_axis_tvalid`` and ``pready`` low at every
       rising and falling clock edge at which ``rst_n`` is low, from time
       zero
   * - ``a_closed_after_release``, ``a_open_after_release``
     - The three low at the first three rising edges with ``rst_n`` high,
       and ``s_axis_tready`` high from the fourth
   * - ``a_pready_in_access``, ``a_read_error_zero``
     - ``pready`` high in every access phase while the ports are open, and
       ``prdata`` zero with PSLVERR
   * - ``u_m_axis.a_valid_held``, ``u_m_axis.a_data_stable``
     - ``m_axis_tvalid`` held until the beat is accepted, with ``tdata``,
       ``tuser`` and ``tlast`` unchanged, from ``fk_stream_check``, which
       the decoder's port checker also places on both of its streams
   * - ``a_beat_not_early``, ``a_beat_latency``
     - A beat first valid in cycle T has T >= T_in + 57, with T_in the
       accept cycle of its sample k_last, and T = T_in + 57 when every
       earlier beat was accepted before T - 26, that is when the buffer is
       empty as the beat's write starts

Tests
~~~~~

Bursts have the default repetitions (R = 32, K_det = 8, P = 6, K_a = 8) except
in ``extremes``, ``short_abut_reps`` and ``abut_det_reps``, the default gains
except in ``extremes``, and 63 or 126 payload symbols except where a test needs
another length. Waveform parameters are drawn from the seed.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
   * - ``random``
     - 24 bursts of 63 or 126 symbols over the whole impairment range:
       Ec/N0 from -10 to +10 dB, carrier offset within +/-0.4 % of the chip
       rate, clock offset within +/-100 ppm, any phase and timing, level from
       1/16 to 1/4, 200 to 1,700 noise samples apart. BURST_SYMS and
       CODE_SLOT are written while the burst before runs.
   * - ``back_to_back``
     - Three bursts with no gap, one sample a clock, clock offset +100 ppm.
       Every beat must come out and symbols must start 127 cycles or more
       apart.
   * - ``gaps``
     - Two bursts, the first with ``s_axis_tvalid`` high on 30 % of cycles,
       the second in runs of 1 to 200 cycles on and 1 to 400 off.
   * - ``noise``
     - 24,000 samples of noise alone at levels 1/4 and 1/16 at the default
       threshold, then THRESH = 300 on 30,000 samples of noise, which must
       give at least one false detection and no beat, then a burst, which
       must be received.
   * - ``backpressure``
     - The sink stalled through two bursts of 63 symbols (symbol 16 of the
       first overflows, and the second loses symbol 0 while the stand-in
       waits), then a burst of 17 symbols stalled so that its last symbol
       overflows, then a burst with the buffer empty and the sink ready, and
       ready on half the cycles in its second half. Three overflows and two
       stand-ins are required.
   * - ``strong``
     - Two bursts of 126 symbols at Ec/N0 +10 dB, at levels 1/4 and 1/16,
       3,000 samples apart. Both must be received.
   * - ``strong_step``
     - The same with the second burst 300 samples after the first one's last
       chip. Both must be received.
   * - ``follow``
     - Five trials of a burst of 16 symbols at the operating point (Ec/N0
       -9.89 dB, Eb/N0 1.6 dB), 0, 50, 100, 200 or 300 samples after the last
       chip of a burst of 16 symbols at the same Ec/N0 and a level 10 dB
       higher. The weaker burst's level is drawn log-uniform from 1/16 to
       1/4 less 10 dB, so that both stay within the input range. Its outcome
       and the preamble repetition of its first detection are read from a copy
       of the model and reported. BURSTS must count the model's bursts of each
       trial. A burst lost by the design and the model alike is not a failure.
   * - ``apb``
     - Reset values of every register, unmapped reads and writes, a write to
       every read-only register, each strobe low, each reserved bit of every
       writable register, the ranges of BURST_SYMS and of the three
       repetition counts, the sum rule from the reset values up and down and
       on 200 random writes of R, K_det, P and K_a, DET_REPS while ENABLE is
       set, and ENABLE written while set. Addresses carry random bits 1:0.
   * - ``requests``
     - BURST_SYMS written in the cycle of a detection (the burst keeps 63,
       the next one takes 126), PULL_REPS and CODE_SLOT written during a
       burst, ENABLE cleared during a burst (it runs on to its end over noise,
       setting ENABLE is refused meanwhile, DET_REPS is then accepted, and
       STATUS is read every third cycle), ENABLE cleared in the cycle of a
       detection (the burst is taken and ends in IDLE), and DETECTS read in
       the cycle after a detection.
   * - ``enable_at_end``
     - A burst with ENABLE cleared during it, to measure the cycle in which
       such a burst ends in IDLE, then a second one with a write that sets
       ENABLE in that cycle (refused) and the same write two cycles later
       (taken), then a third burst.
   * - ``reset``
     - ``rst_n`` falls between clock edges after the fifth beat of a burst,
       in the access phase of a write to BURST_SYMS, which must be lost. The
       ports must be closed 1 ns later, also with an access and a sample held
       against them. An access and a sample in the first open cycle
       must complete. Registers and counters read their reset values, no beat
       of the old burst leaves, and a new burst is received.
   * - ``power_up``
     - ``rst_n`` low from time zero with no edge on it, then one burst.
       Every other test starts its reset with a falling edge at 1 ns.
   * - ``thresh``
     - THRESH written while the detector runs. At noise it is lowered from
       2,800 to 700 in the cycle before the accept of a sample that crosses
       700, which must detect, and raised to 65,535 16 cycles after the
       accept of a sample that crosses 700 only, which must still detect.
       Both detections must come 15 cycles after their sample's accept in
       the design and in the model. THRESH is then set back to 2,800 at
       noise, lowered to 700 during the payload of a burst, raised to 65,535
       during the false detection that follows that burst, and set to 2,800
       12 repetitions into the preamble of a second burst. Both bursts must
       be received.
   * - ``status_load``
     - Eleven bursts of 4 symbols at levels 1/4 and 1/16 in turn. The first
       gives the cycle in which STATUS changes to PAYLOAD, counted from the
       accept of the sample that completes payload symbol 0, whose marker
       test finds the marker. In each later burst
       one of FREQ_EST, AMPLITUDE, NOISE_SUM, GAIN and STATUS is read twice
       back to back, in that cycle and 2 cycles later, or 1 cycle before and
       1 after it. A read in or before that cycle must return the value of
       the burst before (for STATUS, MARKER), and a read after it the new
       one, which must differ.
   * - ``long_bursts``
     - Two bursts of 1,008 symbols with no gap, one sample a clock, code
       slot 1, Ec/N0 from -5 to +10 dB. The first is at +100 ppm with the
       carrier offset at one end of +/-0.4 % of the chip rate, the second at
       -100 ppm and the other end. Both must be received, every beat must
       come out and symbols must start 127 cycles or more apart.
   * - ``extremes``
     - A burst of 8 symbols at +10 dB for each of eight settings, with
       ENABLE cleared between them. (R, K_det, P, K_a) is (13, 1, 1, 1),
       (63, 15, 15, 15), (27, 15, 1, 1) and (41, 1, 15, 15) with the default
       gains. With the default repetitions, the four gain registers are all
       0, all 0x1F0F1F0F (mantissas 15, shifts 31), all 0x000F000F
       (mantissas 15, shifts 0), and 0x1F0F000F for acquisition with
       0x000F1F0F for tracking. Whether each burst is received is reported,
       not required.
   * - ``late_detect``
     - Seventeen trials of bursts of 16 symbols at +10 dB. In the first five,
       THRESH is lowered to 700 while no sample is in flight, so that noise at
       level 1/8 gives a detection, which the signal test then rejects. THRESH
       is set back to 2,800 during that detection's ACQUIRE, where no crossing
       counts, at a sample where a copy of the model gives the same
       detections with the change at either end of the interface's window. A
       burst at level 1/16 then starts 100, 400, 700, 1,400 or 2,800 samples
       after the detection sample, so that all but the last start while the
       block is busy with the detection. In the other twelve, a burst at level 1/4 is
       followed by one at 1/16 that starts 0, 100, 200, 300, 400, 500, 600,
       800, 1,000, 1,200, 1,500 or 2,000 samples after its last chip. The
       outcome of the burst at 1/16 (received, taken with its marker early or
       late, or lost), the repetition of its preamble at which it is first
       detected and the detections between the two bursts are read from a
       copy of the model and reported. A burst that starts after a false
       detection has ended, and every burst after a stronger one, must be
       received, and BURSTS must count the model's bursts of each trial.
   * - ``counter_load``
     - Three bursts of 4 symbols, then noise at THRESH = 700. The first
       burst and the first false detection give the cycle in which STATUS
       returns to SEARCH, counted from the accept of the sample that ends
       them. DETECTS is read in the cycle of a detection and 2 cycles later,
       and 1 cycle before and 1 after it, and so are BURSTS and
       FALSE_DETECTS around the end of a burst and of a false detection.
       The reads up to the event's cycle must return the old count, the
       reads after it the count plus one.
   * - ``short_gap``
     - Three trials of two bursts of 4 symbols at the same level, the second
       50, 150 or 300 samples after the first one's last chip, with noise
       after them. The second burst's outcome is read from a copy of the
       model and reported, and BURSTS must count the model's bursts of each
       trial.
   * - ``short_bursts``
     - Nine bursts of one and two symbols in turn, each 3,000 samples after
       the one before, noiseless (Ec/N0 above 90 dB), at +10 dB and two at
       0 dB. BURST_SYMS and CODE_SLOT are written while the burst before
       runs. Every burst but those at 0 dB must be received, that is, the
       model must end a payload within 64 samples of its last chip, or of the
       end of the repetition after it for one symbol. No payload may end
       elsewhere, and the beats with ``tlast`` must equal the model's bursts.
   * - ``short_bursts_mixed``
     - The same checks on nine bursts of one and two symbols, three of them
       back to back after a burst of two symbols and the others 300 or 600
       samples after the one before.
   * - ``short_bursts_close``
     - The same checks on nine bursts, six of them back to back after a
       burst of one symbol, whose extra repetition runs 128 samples into the
       next preamble.
   * - ``short_abut``
     - Six groups of eight bursts back to back, all of N symbols, for N = 1
       to 6, at Ec/N0 +10 dB, one sample a clock and ``m_axis_tready`` high.
       Each burst has its own carrier offset, phase, clock offset and level,
       the level log-uniform from 1/16 to 1/4. The first chip of each burst
       comes one chip period and 0 to 1 sample after the last chip of the
       burst before. A group follows 1,200 samples of noise at 0.0255 of full
       scale, the noise of a burst at level 1/16, and is followed by 3,000
       more. BURST_SYMS and a random CODE_SLOT are written before each group
       with no sample in flight and STATUS reading SEARCH, so that no
       detection can take the values of another group. Every burst must be
       received whole. Its N beats must leave in order, beat j within 64
       cycles of T_in + 57 with T_in the accept cycle of the sample k_last of
       symbol j, each with its largest metric at the row of the symbol sent,
       ``tlast`` on beat N - 1 only and ``tuser`` equal to CODE_SLOT. No
       other beat may leave, and BURSTS must read the number of bursts sent.
   * - ``short_abut_reps``
     - The same checks on four groups, N = 1, 2, 3 and 6, with (R, K_det, P,
       K_a) = (33, 15, 4, 4), the least R that the sum rule allows with
       K_det = 15.
   * - ``abut_det_reps``
     - Groups of twelve bursts back to back, built as in ``short_abut``, at
       (K_det, N) = (2, 2), (4, 5), (5, 6) and (6, 7), with P = 6, K_a = 8
       and R = K_det + 24, the least that the sum rule allows. CTRL.ENABLE
       is cleared and set again for each K_det. Each of two passes runs
       eight groups at each of the first two settings, three at the third
       and two at the fourth, 504 bursts in all. The bursts are at Ec/N0
       +60 dB, so that nothing crosses on noise, and each has its own
       carrier offset, phase, timing, clock offset and level. A group
       follows 1,200 zero samples and is followed by 3,000 samples of noise
       at 1/512 of full scale. The checks are those of ``short_abut``, with
       BURSTS compared after each setting. The RESULT line gives the bursts
       received and lost and the beats at no burst for each setting, and
       each lost burst is printed with the detections around it.
   * - ``enable_inside_abut``
     - 120 trials with N = 1 to 4 in turn and a random CODE_SLOT, each
       started with CTRL.ENABLE clear and the block in IDLE. A trial sends
       600 zero samples, two bursts W and X of N symbols back to back as in
       ``short_abut``, and 3,000 samples of noise after X, and sets
       CTRL.ENABLE while W's preamble repetition 9 to 16 is received. W is
       then detected too late for its own marker. Its last beat, through
       T = T_in + 57 and one more repetition when N is 1, gives the
       repetition of X's preamble in which the block left W. When that
       repetition is below R - P - K_a - 4 (14 at the reset values), X must
       be received whole with the checks of ``short_abut``. Trials that left
       W later, or in which W gave no beat, are counted and printed. The
       test ends with the block in IDLE and every beat taken sorted into W's
       frame, X's frame or another one.
   * - ``freq_floor``
     - One noiseless burst of 63 symbols at level 1/4 with a carrier offset
       of -1/128 of the chip rate, no clock offset, phase 0 and its first
       chip at sample 300. The carrier turns exactly half a cycle a
       repetition, so S lies on the negative real axis and the CORDIC gives
       theta = -2^15, whose 4 theta is clamped to -(2^17 - 1). The burst
       must be detected and FREQ_EST must read -32,768. The offset is about
       twice the largest of the waveform.

Each test has a cycle watchdog that ends it as a failure.

The correlator's unit testbench (``dv/unit/dm/fk_dm_corr_tb.sv``, seed 11 in
``make test-demod``) ends its stimulus with a sweep of the marker test's
bounds. Each case is three MARKER repetitions whose on-time chips give set
correlations with p, the last one sent with the test, and A_q is chosen so
that v_r lies -2 to +2 from the bound of one inequality while the other two
hold by at least 300 steps of 2 K_a. Each inequality is swept at K_a = 1, 8
and 15 and at two magnitudes, the larger with v up to 600,000, which gives
90 cases. The case's result is taken from the rule of the algorithm chapter
(section Marker test), the model must give the same, and so must the
design at c1. A case that passes makes the repetition payload symbol 0, with
BURST_SYMS 1 and 2 in turn. ``make dm-model-test`` has the same cases for
each inequality at K_a = 8, one step below, at and one step above its bound.

Results
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Run
     - Result
   * - ``make test-demod-top`` (SEED = 7)
     - 21 of 21 passed in 26 s with one job, the lint included and the
       build apart. ``random``: 2,780 repetitions and symbols, 24 detections
       and 2,079 beats compared, each beat at exactly T_in + 57.
       ``backpressure``: 3 overflows and 2 stand-ins, 65 beats at exactly
       T_in + 57 with the buffer empty and 4 later behind pending beats.
       ``requests``: 5,978 STATUS reads, 2 of them in a cycle in which the
       state changed. ``noise``: no detection on noise at the default
       threshold, 14 false detections at THRESH = 300, no beat from them,
       and the burst after them received. ``status_load``: STATUS changes
       to PAYLOAD, and the four burst status registers are loaded, 16 cycles
       after the accept of the sample that completes payload symbol 0
       (measured with SEED = 7 on the look-ahead marker test).
       ``counter_load``: STATUS returns to SEARCH 10 cycles after the accept
       of the sample that ends a burst or a false detection.
       ``long_bursts``: 2,071 repetitions and symbols and 2,016 beats
       compared in 268,735 cycles. Shortest symbol 127 cycles at one sample a
       clock.
   * - ``make test-demod-top DEMOD_TB_TESTS=freq_floor`` and ``make
       test-demod-top`` (SEED = 7), with ``freq_floor`` in the list
     - 22 of 22 passed in 23 s with two jobs, the lint included and the
       build apart. ``freq_floor``: one detection with theta = -32,768 in the
       design and the model, 88 repetitions and symbols, one burst and 63
       beats compared, FREQ_EST read as -32,768.
   * - ``make test-demod-sweep`` (seeds 1 to 20, 28 tests each), with the
       hold after a burst
     - 560 of 560 passed, no listed known issue, in 5.4 minutes with five
       jobs. The runs compared 272,864 repetitions and symbols, 5,336
       detections (735 of them false) and 139,198 beats. 138,518 beats had
       their latency checked: 138,438 were valid at exactly T_in + 57 with
       the buffer empty and 80 later behind pending beats, none early.
       ``short_abut`` and ``short_abut_reps`` received every burst whole on
       every seed, with no beat at no burst and no symbol error.
       ``short_gap`` received the second burst at 50, 150 and 300 samples on
       every seed. In ``late_detect`` the weak burst after a strong one of 16
       symbols was first detected 6 or 7 repetitions into its preamble at 0
       and 100 samples and 2 or 3 from 1,200 samples on, as without the
       hold, and ``strong_step`` 5 or 6.
   * - ``make test-demod-sweep`` (seeds 1 to 20, 29 tests each), with the
       clear of the sum after a burst
     - 580 of 580 passed, no listed known issue. The runs compared 395,877
       repetitions and symbols, 10,152 detections (1,832 of them false)
       and 148,475 beats, 147,715 of them at exactly T_in + 57 with the
       buffer empty and 80 later behind pending beats, none early.
       ``enable_inside_abut`` received the second burst in all 1,533 trials
       that it checks. ``short_abut`` and ``short_abut_reps`` received
       every burst whole on every seed, with no beat at no burst and no
       symbol error. ``late_detect`` gave the first detections of the table
       below, and after a false detection the burst at 100 samples was
       first detected 17 or 18 repetitions in (its marker one repetition
       late on 7 seeds) and at 400 samples 14 or 15, as before.
   * - ``make test-demod-sweep`` (seeds 1 to 20, 30 tests each), with the
       clear after every received burst up to n_e + 251, or up to n_e after
       an end inside a preamble
     - 600 of 600 passed, no listed known issue. The runs compared 693,815
       repetitions and symbols, 20,195 detections (1,786 of them false) and
       190,731 beats, 189,971 of them at exactly T_in + 57 with the buffer
       empty and 80 later behind pending beats, none early.
       ``abut_det_reps`` received all 504 of its bursts on every seed, with
       BURSTS 504 and no beat at no burst. ``short_abut`` and
       ``short_abut_reps`` received every burst whole on every seed.
       ``enable_inside_abut`` gave the same counts as with the clear of the
       row above: the second burst received in all 1,533 checked trials, in
       7 of the 119 that left the first later, and in 532 of the 748 whose
       first gave no beat. ``late_detect`` gave the first detections of the
       table below, every weak burst received; after a false detection the
       figures are those of the row above. ``short_gap`` received the second
       burst at 50, 150 and 300 samples on every seed.
   * - ``make test-demod-sweep DEMOD_TB_TESTS=abut_det_reps`` (seeds 1 to
       20), with the clear of the row before the last, the test listed as a
       known issue
     - Failed on all 20 seeds, with the design equal to the model on every
       record: 5 to 13 of the 504 bursts lost a seed, 184 in all, with 231
       beats at no burst. Of the bursts that followed another at once, 86 of
       3,520 were lost at (K_det, N) = (2, 2), 88 of 3,520 at (4, 5), 9 of
       1,320 at (5, 6) and 1 of 880 at (6, 7). 160 losses began with a
       crossing in the burst's own preamble repetition 0, 155 of them
       failing the signal test, and the next crossing came at repetition
       17 to 24; the other 24 followed a late detection of the burst before.
       Seed 1: at (2, 2), burst 9 of group 3 (symbols 17 and 17, frequency
       offset -5,660 in FREQ_EST units) was crossed at its repetition 0
       with FREQ_EST 3,995, failed the signal test, was crossed again at
       repetition 17 and took its payload in the next burst's repetition 6.
   * - ``make test-demod-sweep DEMOD_TB_TESTS=enable_inside_abut`` (seeds
       1 to 20), with the hold after a burst
     - Failed on all 20 seeds. The second burst was lost in 2 to 17 of the
       63 to 84 checked trials a seed, 205 of 1,533 in all, with the design
       equal to the model on every record. On seed 5, trial 20 (N = 1,
       ENABLE at the first burst's preamble repetition 14) the first burst's
       payload ended 11 repetitions into the second's preamble, the hold
       of 7 repetitions followed, and the second burst was first crossed 20
       repetitions in and lost.
   * - ``make test-demod-top DEMOD_TB_TESTS="short_abut short_abut_reps"``
       (seeds 1 to 5), before the hold after a burst
     - Both failed on every seed, with the design equal to the model on
       every record. ``short_abut`` lost 3 to 9 of its 48 bursts, with 10
       to 31 beats at no burst, and ``short_abut_reps`` 1 to 3 of 32, with
       22 to 40.
   * - ``make test-demod-top`` (SEED = 7) and ``make test-demod-sweep
       DEMOD_SWEEP_SEEDS="1 2 3 4"``, with the event cycle checks
     - 26 of 26 passed at SEED = 7. On the four seeds 99 passed, 0 failed,
       and 5 runs of ``short_bursts_mixed`` and ``short_bursts_close``
       failed as listed known issues, none of them on an event cycle. The
       130 runs made 3,780,373 event cycle checks.
   * - ``make test-demod-sweep`` (seeds 1 to 20, 22 tests each, with
       ``freq_floor``)
     - 440 of 440 passed, 0 failed, no listed known issue, in 8.8 minutes
       with two jobs. The 440 runs compared 208,178 repetitions and
       symbols, 3,406 detections (1,144 of them false) and 129,955 beats.
       129,195 beats were valid at exactly T_in + 57 with the buffer empty
       and 80 later behind pending beats. ``freq_floor`` gave theta =
       -32,768 on every seed.
   * - ``make test-demod-sweep`` (seeds 1 to 20, 21 tests each)
     - 420 of 420 passed, 0 failed, no listed known issue, in 18 minutes
       with two jobs on a loaded machine, with the held energy and the
       look-ahead marker test. The 420 runs compared 206,418 repetitions
       and symbols, 3,386 detections (1,144 of them false) and 128,695
       beats. 128,015 beats had their latency checked: 127,935 were valid
       at exactly T_in + 57 with the buffer empty and 80 later behind
       pending beats, none early. With the held
       energy and the marker test of one repetition at a time the sweep
       passed 420 of 420 with 206,323 repetitions and symbols. With the
       threshold test on
       E_n alone the sweep had passed 418 of 420, with ``strong_step`` failing
       as a listed known issue on seeds 11 and 15.
   * - ``make test-demod-sweep DEMOD_TB_TESTS="late_detect strong_step"``
       (seeds 1 to 20)
     - 40 of 40 passed in 78 s with one job. ``late_detect``: 26,810
       repetitions and symbols, 680 detections (101 of them false) and
       9,264 beats compared. ``strong_step``: 6,093 repetitions and symbols,
       40 detections and 5,040 beats.
   * - ``make test-demod-top DEMOD_TB_TESTS=follow`` (SEED = 7)
     - 1 of 1 passed, the lint included and the build apart. 400
       repetitions and symbols, 10 detections and 160 beats compared in
       81,925 cycles, no false detection. Every weaker burst was received.
   * - ``make test-demod-sweep DEMOD_TB_TESTS=follow`` (seeds 1 to 20)
     - 20 of 20 passed in 45 s with one job. 7,938 repetitions and symbols,
       200 detections (none false) and 3,200 beats compared. Every one of
       the 100 weaker bursts was received, with no detection between the two
       bursts.
   * - The same, tests ``thresh``, ``status_load``, ``long_bursts``,
       ``extremes``, ``late_detect``, ``counter_load`` and ``short_gap``
       (seeds 1 to 20)
     - 140 of 140 passed, with E_n alone and the earlier ``late_detect``.
       Run time a test and seed: ``thresh`` 0.4 s, ``status_load`` 0.4 s,
       ``long_bursts`` 2.5 s, ``extremes`` 0.6 s, ``late_detect`` 1.0 s,
       ``counter_load`` 0.3 s, ``short_gap`` 0.4 s. The ``late_detect`` of
       this tree runs 250,000 cycles, about 3 s.
   * - ``make test-demod`` (SEED = 7 at the top level), with the short-burst
       tests and the bound sweep
     - The model's self-test gave 41 passed, 0 failed and 1 listed known
       issue, and every unit testbench passed, the correlator's with 3,042
       checks. 24 of 24 top-level tests passed, ``short_bursts_mixed`` and
       ``short_bursts_close`` among them on this seed. ``short_bursts``
       compared 411 repetitions and symbols, 17 bursts and 13 beats. The
       target took 9 minutes with the builds.
   * - ``make test-demod-sweep DEMOD_TB_TESTS="short_bursts
       short_bursts_mixed short_bursts_close"`` (seeds 1 to 20), before the
       hold after a burst
     - 30 passed, 0 failed, 30 listed known issues. ``short_bursts`` passed
       on every seed with every burst received, the two at 0 dB included,
       and compared 8,220 repetitions and symbols, 360 detections (160 of
       them false) and 260 beats. ``short_bursts_mixed`` failed as a listed
       known issue on 13 seeds and ``short_bursts_close`` on 17. In all 60
       runs the design agreed with the model on every record and beat, and
       every error was a burst lost or a payload that ended at no burst's
       end.

Two tests found faults of the design, which are fixed and now pass on every
seed of the sweep. In ``enable_at_end``, a write that set ENABLE in the
cycles just after a burst that ran on had ended in IDLE restarted the
carrier unit while the burst's last chips were still in its pipeline, so the
last beat and its ``tlast`` never left (the design-review chapter gives the
case). In ``power_up``, where ``rst_n`` is low from time zero with no edge
on it, the ports and the internal reset followed the flops' random start
state until the first clock edge, so the port checker or a unit checker
failed at that edge on 6 of 20 seeds. The reset synchronizer now qualifies
both its internal reset and its port gate by the level of ``rst_n``.

With the threshold test on the held energy, ``strong_step`` passed on every
seed. The second burst was first detected 5 repetitions into its preamble on
14 seeds and 6 on the other six, found its marker at repetition 26 or 25, and
no other detection came. With E_n alone it was lost on seeds 11 and 15,
where it was detected 1 and 2.4 repetitions into its preamble and failed the
signal test.

In the twelve trials of ``late_detect`` after a stronger burst, every burst
at 1/16 was received on every seed (240 trials), with no detection between
the two bursts. The repetition of its first detection falls from 6 or 7
next to the stronger burst to 2 at 1,500 samples, as the stronger burst's
energy leaves E_n and H. The table is of the clear after every received
burst. With the earlier clear, which left the sum of the 16-symbol burst
uncleared, the first detections at 0, 100 and 200 samples were 6 (8) and
7 (12), 6 (10) and 7 (10), and 5 (3) and 6 (17), and the others the same.

.. list-table:: First detection of the weaker burst, ``late_detect``, seeds 1 to 20
   :header-rows: 1

   * - Offset from the stronger burst's last chip (samples)
     - Preamble repetition of the first detection (seeds)
   * - 0
     - 6 (5), 7 (15)
   * - 100
     - 6 (13), 7 (7)
   * - 200
     - 5 (1), 6 (18), 7 (1)
   * - 300
     - 5 (14), 6 (6)
   * - 400
     - 5 (17), 6 (3)
   * - 500
     - 4 (2), 5 (18)
   * - 600
     - 4 (12), 5 (8)
   * - 800
     - 4 (20)
   * - 1,000
     - 3 (20)
   * - 1,200
     - 2 (14), 3 (6)
   * - 1,500
     - 2 (20)
   * - 2,000
     - 1 (1), 2 (19)

In the five trials after a detection on noise at THRESH = 700, every such
detection failed the signal test and kept the block busy for 2,178 to 2,306
samples. A burst whose preamble began 100 samples after the detection was
first detected 17 or 18 repetitions into its preamble, once the block was
back in SEARCH. With the look-ahead marker test it was received on 13 seeds
and taken with its marker one repetition late on 7. With the marker test of
one repetition at a time it had been taken 1 to 11 repetitions late on 19
seeds and lost on seed 11, because, counted from the repetitions (not
traced), its ESTIMATE repetitions reach repetition 32 or 33, where the marker
is. Bursts at 400, 700, 1,400 and 2,800 samples were received
on every seed, first detected 14 or 15, 12 or 13, 7 or 8 and 2 repetitions
into their preambles. The model and the design agree on every record, so
these are figures of the algorithm (design-review row 39), and the test
reports them without failing. In a sweep of the same trials with other
random draws, the detection on noise passed the signal test on two seeds of
20 at 100 samples, because the burst's preamble filled its ESTIMATE
repetitions. On one it received the burst, and on the other it found a
marker about 14 repetitions early, so that 16 beats were emitted from the
wrong repetitions and BURSTS counted them.

Bursts of 4 symbols were followed by a false detection 124 or 125 samples
after their last chip (``counter_load``, the first two bursts on every seed).
The marker and payload of such a burst take six repetitions, so the
detector's sum over K_det = 8 repetitions still holds two of its preamble
repetitions then. That this causes the detection is inferred and has not
been checked. In ``short_gap`` with the look-ahead marker test a second burst
50 samples after the first was taken with its marker one repetition late on
every seed, and at 150 and 300 samples it was received on every seed. With
the marker test of one repetition at a time, one 150 samples after the first
was taken 1 to 13 repetitions late on every seed, and one 50 samples after it
2 to 14 repetitions late on 18 seeds and lost on the other two. The model and the design
agree on these as well.

In ``short_bursts`` a detection came 124 or 125 samples after the end of every
burst but the last, as after the bursts of 4 symbols, and failed the signal
test (seeds 1, 5 and 12 read), and the next burst 3,000 samples later was
received. A burst that follows one of one or two symbols at once,
which the interface chapter allows, is lost on some seeds, also when it is
noiseless, and the same holds in the model. In ``short_bursts_mixed`` the three
bursts back to back after a burst of two symbols were lost on 6, 5 and 7 of the
20 seeds, and the burst 600 samples after the last of them on 2, both times
after that one was lost. In ``short_bursts_close`` the six bursts back to back
after a burst of one symbol were lost on 6, 2, 2, 7, 5 and 0 seeds, and the two
bursts 600 samples after a lost one on 2 and 3. The two tests gave 25 and 35
payloads that ended at no burst's end, each with the beats of a whole burst.
On seed 1 of ``short_bursts_close`` the noiseless burst 1 followed burst 0,
whose extra repetition ended at sample 4,908. It was detected at sample 5,033,
two repetitions into its own preamble, and its payload ended at sample 7,597,
14 repetitions before the end expected at sample 9,388. The detection that
followed failed the signal test, and the burst was lost. That the detector's sums and the
acquisition still held the preamble of the burst before is inferred from the
samples and has not been traced.

In ``extremes`` the burst was received on every seed at (R, K_det, P, K_a) =
(13, 1, 1, 1), (63, 15, 15, 15) and (27, 15, 1, 1), and with all gains 0 or
at their smallest nonzero value. At (41, 1, 15, 15) it was received on 10 of
20 seeds. On the others the detector fired at filtered sample 258 to 288,
within the first repetition of a preamble that starts near sample 300, the
signal test failed, and the false detection lasted until about sample
4,600, past all but a few of the 41 preamble repetitions. With the largest
gains the burst was received on 15 seeds, and with the largest proportional
and smallest integral gains for acquisition and the reverse for tracking on
18. The model and the design agreed on every seed.

The two faults of design-review row 48 were placed in copies of the design
in a build folder, one line each, and one of them in a copy of the model. The
correlator's copy bounds v_r from below by 2 v_(r-2) - A_q alone, without the
second inequality. The correlator's unit testbench before the sweep passed it
with 2,412 checks, and with the sweep it failed 54 checks, the marker result,
the rows and the timing sum of each of the 18 cases in which the second
inequality decides alone 0 to 2 steps below its bound. The control unit's
copy leaves ``payload_done`` out of the level that ends the chip path, so a
burst of one symbol does not end with the repetition after it. The 21 tests
of the list before ``short_bursts`` passed it, and ``short_bursts`` failed on
the control checker's ``a_payload_bound`` in its first burst. The model's
copy drops the second inequality from ``fk_dm_marker_test``. In
``make dm-model-test`` the marker test on set values passed it, and the case
of the second inequality alone failed at one step below its bound. Copies of
the correlator without the first or the third inequality also failed the
sweep (62 and 54 failed checks).

The counters at 2^32 have no top-level test. They are read-only, reset to
zero and count only their events, and even at K_det = P = K_a = 1 a false
detection occupies the block for 642 samples or more (``extremes``), so
2^32 counts need more than 2.7e12 cycles, most of a year of this testbench
at about 1e5 cycles a second. The chain with the gf64 decoder has its own
testbench (see Chain test).

Bursts after a stronger burst
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A burst that starts soon after a stronger one is detected later, because the
held energy of the threshold test keeps the stronger burst's energy. In its
default mode ``make dmfer`` restarts the model before every burst, so it
measures bursts after noise only. With ``DMFER_ARGS="--follow DB:GAP"`` it
sends each measured burst GAP samples after a burst DB stronger, through the
same model with no restart, and counts the measured burst's misses by the
same causes as the default mode (burst demodulator algorithm chapter,
section Model programs). The stronger burst's own outcome is not counted.
The preamble of the measured burst and everything before it are the same
with and without ``--acquire 1``, and runs of both modes on seeds 61 to 67
gave the same counts, so the variants use ``--acquire 1`` alone.

At 1.6 dB, with the stronger burst 10 dB up, runs were made at GAP = 0, 500
and 1,500 samples with 2,000 bursts each in both modes, and at GAP = 0 with
20,000 bursts with ``--acquire 1``, at random and at the worst offsets. At
GAP = 0 the rate of missed bursts is within the target of 1e-3 at random
offsets, by a small margin, and does not meet it at the worst offsets (burst
demodulator algorithm chapter, section Measured performance). At GAP = 0
and random offsets the 20,000 bursts were also run through the chain, with
the same counts. At the worst offsets only acquisition-only runs were made.

The test ``follow`` sends the same case through the RTL, five bursts a seed
at up to 300 samples from the stronger burst, so it shows that the design
matches the model there and does not measure the rate. In the sweep every
weaker burst was received. Its first detection, read from the model as the
repetitions from its first chip to the crossing, was:

.. list-table:: First detection of the weaker burst, ``follow``, seeds 1 to 20
   :header-rows: 1

   * - Offset from the stronger burst's last chip (samples)
     - Preamble repetition of the first detection (seeds)
   * - 0
     - 11 (1), 12 (11), 13 (8)
   * - 50
     - 11 (4), 12 (16)
   * - 100
     - 11 (12), 12 (8)
   * - 200
     - 10 (9), 11 (11)
   * - 300
     - 9 (1), 10 (14), 11 (5)

Coverage
~~~~~~~~

The demodulator's testbench is compiled with the same line, branch and cover
property points as the decoder's (see Coverage), so every run of ``make
test-demod-top`` and ``make test-demod-sweep`` writes its data beside its log,
in ``build/demod_tb/logs/`` and ``build/demod_tb/sweep/<seed>/``. ``make
coverage`` reads the data of every test of the list from the top-level run and
from each seed of ``DEMOD_SWEEP_SEEDS``, each newer than the binary, and
reports the demodulator apart from the two decoder builds. A run that fails
ends before it writes its data, so a listed known issue that failed is named
in the report and left out. Any other test without data fails the target. The
unit testbenches in ``dv/unit/dm/`` are not counted.

The files counted are ``rtl/fk_demod.sv``, the units ``rtl/fk_dm_*.sv`` and
the shared modules that the block uses: the reset synchronizer, the RAM
wrapper and the event counter. Line and branch figures must each reach 90 %.
The demodulator's exclusions are of four kinds: the carrier unit's constant
function ``make_cos_table``, which runs at elaboration only, the RAM
wrapper's collision model, which exists in simulation only and which the
output buffer never meets because it reads only slots whose write has ended,
the write case of ``fk_dm_regs`` for a select that is not writable,
because a write to a read-only or unmapped word is refused in its setup phase,
and three saturations that no input at the block's ports can make act
(see Saturations below).
The annotated sources are written to ``build/coverage/annotated-demod/``.

The cover points are ``cover property`` statements in
``rtl/check/fk_demod_cover.sv``, bound to ``fk_demod``,
``rtl/check/fk_dm_decide_cover.sv``, bound to the decision unit, and
``rtl/check/fk_dm_detect_cover.sv``, bound to the detector, all listed in
``rtl/fk_demod_check.f``. The first sees the ports and the unit interfaces
of the top level. It decides the refusals from the APB port and from copies of
CTRL.ENABLE and the four repetition registers that it keeps from the writes
taken, and a refusal point is hit only by a write that breaks that rule alone.
The second sees the register that selects the job of the shared CORDIC,
and the third the received end and the detector's preamble verdict.

.. list-table:: Demodulator cover points
   :header-rows: 1

   * - Points
     - Case
   * - ``c_state_<state>``
     - Each of the seven control states.
   * - ``c_<state>_to_<state>``
     - Each transition of the control: IDLE to SEARCH, SEARCH to IDLE and to
       ACQUIRE, the steps from ACQUIRE to PAYLOAD, and the ends of a burst
       from ESTIMATE, MARKER and PAYLOAD, to SEARCH with ENABLE set and to
       IDLE with it clear.
   * - ``c_false_signal_test``, ``c_false_timeout``
     - A detection ended by a failed signal test and by the marker time-out.
   * - ``c_overflow_first``, ``c_overflow_mid_burst``, ``c_overflow_last``
     - Output overflow on symbol 0 (the burst is lost whole), on a symbol
       between the first and the last, and on the last symbol.
   * - ``c_interpolator_skip``, ``c_interpolator_repeat``
     - Strobes of consecutive chips of a burst three filtered samples apart,
       where the interpolator skips a sample, and one sample apart, where it
       repeats one.
   * - ``c_refuse_<rule>``
     - A write refused by each rule of the interface chapter: unmapped word,
       read-only register, strobes not all set, reserved bit set, BURST_SYMS of
       0 and above 1,008, DET_REPS, PULL_REPS and AMP_REPS of 0, the sum rule
       on a write to each of the four repetition registers, DET_REPS while
       ENABLE is set, and ENABLE set while a burst runs on.
   * - ``c_job_<job>``, ``c_<job>_to_<job>``
     - Each CORDIC job (none, the sum S, the peak correlation, the phase error,
       Z) and each change between them.
   * - ``c_end_cleared``, ``c_end_inside_preamble``
     - A received burst's end after which the detector clears its sum up to
       n_e + 251, and one that it finds inside the next preamble and clears
       up to n_e alone.

Two transitions are listed as gaps in ``dv/coverage/cover_points.txt``,
ESTIMATE to SEARCH and ESTIMATE to IDLE. A burst ends early at a last chip
after a failed signal test or a marker time-out. The signal test's result
comes after the last chip of the last ESTIMATE repetition, and the control
leaves ESTIMATE at the next chip, before any later last chip, whatever the
gaps in the input stream.

Two tests of the list were written for the points. ``marker_timeout`` makes a
burst with a preamble of 63 repetitions and then sets PRE_REPS to 32 before
the detection, so that the marker search ends by the time-out. At least one
false detection is required. ``full_scale`` sends a burst at full scale
(level 1) and one at level 1/2 with Ec/N0 +20 dB, clipped at the input, and
requires two detections. Both compare every record with the model as the other
tests do.

A run of ``make coverage`` on the data of ``make test-demod-top`` (SEED = 7)
and ``make test-demod-sweep`` (seeds 1 to 20), 29 tests each, in the
``.ci/run`` of this tree read 609 runs. With the exclusions of the next
section the demodulator reached 100.0 % of lines (358 of 358) and 99.8 % of
branches (497 of 498), and every cover
point was hit but the two gaps. The arm of ``fk_dm_ctrl`` that gives the
symbol kind MARKER once the payload count has reached BURST_SYMS is now
reached. The four saturations that no test had reached
are analysed in the next section: the lower bound of the carrier frequency
word is reached by ``freq_floor``, and the other three cannot act from the
block's ports and are excluded in ``dv/coverage/exclusions.txt``.

Saturations
~~~~~~~~~~~

Each bound below follows from the widths and ranges at the clamp's inputs.
Filtered samples have 10 bits, -512 to 511 at the ports of the detector and
the timing unit. The front end's own clamp keeps them to -511 to 511.

Interpolator output (sat_11 in ``fk_dm_timing``). On the middle interval the
cubic Lagrange weights of a, b, c and d are -mu(1 - mu)(2 - mu)/6,
(1 - mu^2)(2 - mu)/2, mu(1 + mu)(2 - mu)/2 and -mu(1 - mu^2)/6. Their
absolute values add up to 1 + mu(1 - mu), which is at most 1.25 at
mu = 1/2, so the exact interpolated value lies within +/-640. The three
truncations leave t less than 3 below its exact value, which is less than
1/8 after the scaling by 1/24. The factor 43691 / 2^20 exceeds 1/24 by 8
parts in 2^20, which adds less than 0.03 at the largest t of 2^16. With the
rounding the output therefore stays within +/-640, and the clamp at
+/-1,023 cannot act. The intermediate values do not wrap either: abs(d1) and
abs(d2) are at most 12 x 512, abs(d3) at most 8 x 512, and every t stays
within +/-2^16, inside its 17 or 18 bits.

Rounded correlation (sat_12 in ``fk_dm_detect``). C_n adds 64 filtered
samples, 28 of them negated because p has 28 chips of -1. C_n therefore
lies from -(36 x 512 + 28 x 511) = -32,740 to 36 x 511 + 28 x 512 = 32,732,
and (C_n + 8) >> 4 from -2,046 to 2,046, one step inside the clamp at
+/-2,047 at each end. The clamp cannot act. With the front end's range of
+/-511 the bound is +/-2,044. No group of eight taps of the first adder level is all -1, so
its 13-bit sums do not wrap.

Derotator output (sat_11 in ``fk_dm_carrier``). Each part is a sum of the
two parts of r times COS(i) and SIN(i), plus 1,024, shifted right by 11.
Over the table abs(COS(i)) + abs(SIN(i)) is at most 2,895. At the carrier
unit's port, where each part of r runs from -1,024 to 1,023, a derotated
part reaches 1,448 and -1,447, so the clamp can act. For example
r = (1,023, 1,023) at i = 128, where COS and SIN are both 1,447, gives
(2 x 1,023 x 1,447 + 1,024) >> 11 = 1,446. Within the block r comes from
the interpolator, whose parts are within +/-640, so a derotated part is at
most (640 x 2,895 + 1,024) >> 11 = 905, and the clamp cannot act from the
block's ports. The carrier unit testbench drives 256 chips at the four
corners of the 11-bit range over two turns of the NCO, at F = 131,071 and
F = -131,071, and compares both samples of every chip with the model's
derotation. Parts are clamped at both ends.

Carrier frequency word (lower bound of sat_18 of 4 theta in
``fk_dm_decide``). theta has 16 bits, so 4 theta runs from -131,072 to
131,068, and only theta = -32,768 falls outside +/-131,071. The design
therefore has no upper bound. The CORDIC gives -32,768 when S has a
negative real part and lies within about 8 x 2^-20 cycle of the negative
real axis, that is when the carrier turns half a cycle in 64 chips. This
is an offset of -1/128 of the chip rate (0.78 %), twice the largest of the
waveform but within what the input port takes, and ``freq_floor`` sends it.
The decision unit testbench drives 64 peaks with Re S from -(2^23 - 1) to
-128 and Im S from -3 to 3, and compares theta, M_S, F, phase_0 and U of
each with the model. 39 of them give the clamped F.
