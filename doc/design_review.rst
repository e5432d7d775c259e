Design review
=============

The microarchitecture was reviewed before the RTL was written. Each row below
is a case in which the design as first drawn failed, with its severity, the
fix that the specification now holds, and the test or run that covers it.
Tests are named by make target and test name. A serious fault gives wrong
results, a hang or a missed clock, and a minor one a wrong figure in the
specification.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 1
     - Frames back to back, where frame k converges on its last layer at
       Imax and frame k + 1 issues at once. A stop that squashed every
       younger layer also dropped the first-touch writes of k + 1, and a
       counter shared by both frames carried the theta values of k into
       k + 1.
     - Serious
     - The valid-layer counter, the stop and the squash are qualified by the
       frame tag.
     - ``make test``, test ``dr1``: back-to-back frames with frame k
       converging on its last layer at Imax and frame k + 1 following at
       once, both compared layer by layer. Test ``lastlayer`` covers the
       counter reaching tau, and resetting, on the last layer.
   * - 2
     - Two error frames with an early tlast took both input slots, and the
       input hung. Under a stalled output sink, status beats of error frames
       overtook good frames.
     - Serious
     - An error frame frees its input slot at tlast and passes through the
       frame ring and decision arrays as a frame with no layers. Its tlast
       beat waits for the same start condition as a good frame.
     - ``make test``, test ``errframes``: early-tlast, late-tlast and
       invalid-slot frames mixed with good frames under backpressure, two
       error frames in a row holding both input slots, sequence numbers
       checked in order.
   * - 3
     - A write clearing VALID of an idle slot that was VALID was refused, so
       only reset could reload the slot.
     - Serious
     - A write that clears VALID alone is accepted at any time. Table writes
       and setting VALID are accepted only while the slot is neither VALID
       nor busy. VALID is sampled on the first beat of a frame.
     - ``make test``, test ``apb``: VALID cleared while the slot is idle
       and while it is busy, tables reloaded, frames decoded, and every
       refused write read back unchanged.
   * - 4
     - At tau = M, a layer counted as valid could have its check broken by a
       later change of decision, and the frame still reported convergence.
     - Serious
     - A layer is valid only if every z_j equals the current hard decision
       of its symbol, and a tie in the hard decision goes to z_j.
     - ``make test``, test ``dr4``: frames for which a counter of theta
       alone would stop earlier than the specified rule, decoded by the RTL
       and compared with the model. The decisions of every frame converged
       at tau = M are checked with galois (``model/syndrome.py``).
   * - 5
     - Only the scaled V2C message was kept for the update, which made
       L_new equal to 0.75 Q' + R.
     - Serious
     - N2D takes the unscaled Q', and the delay line carries it to the
       update. Only the copy for the check node is scaled.
     - ``make test``, tests ``smoke``, ``random``, ``full8``, ``stall`` and
       ``busyout``: every CN store write and a posteriori write-back
       compared with the C model layer by layer.
   * - 6
     - At the slow corner the gf64 L-minimum finder took about 11 ns alone,
       and the path from a posteriori read to write held about 54 ns of
       logic in six stages.
     - Serious
     - The L-minimum finder has its own stage and there are seven edges from
       read to write. The a posteriori memory is a flop array whose read
       sees a write on the same edge, which keeps the stall at 6 cycles or
       fewer.
     - ``make synth`` at 96 MHz, both variants: met by the synthesis tool's
       layout estimate, missed by the netlist before repair (see the known
       issues in the README).
   * - 7
     - With s[1][0] = s[0][0] - 1, the stall was 7 cycles because the
       scoreboard covered S1 to S7.
     - Serious
     - The scoreboard compares against S1 to S6.
     - ``make test``, test ``stall``: a code with this shift pattern, the
       spacing of layers Z - 1 and Z checked against the latency formula.
       Scoreboard assertions in the sequencer's bound checker.
   * - 8
     - The gf64 ingest path has two register stages, so the last symbol
       reached its bank on the read edge of layer 0.
     - Serious
     - The first layer issues no earlier than the ingest depth plus one
       cycle after the last beat, 4 cycles at most.
     - ``make test VARIANT=gf64``, test ``dr8``: a code with
       s[0][Nb - 1] = Z - 1, so layer 0 reads the last symbol of the
       frame.
   * - 9
     - The latency formula was 6 cycles early when the previous frame was
       still sending.
     - Minor
     - The first output beat is taken as the later of the decoding result
       and the cycle after the previous status beat.
     - ``make test``, test ``busyout``: short frames behind long ones with a
       slow sink. Every test checks the first output beat of every frame
       against the latency formula.
   * - 10
     - Budget figures were off. The gf64 hard decision needs two stages, a
       gf64 code of 16 x 2 blocks is bound by decoding at about 1,100 cycles
       a frame, and the decision arrays and code slots hold more than 4,096
       bits each.
     - Minor
     - The figures are corrected, the decision arrays are banked by lane and
       the code slots are register tables.
     - ``make synth``, both variants. Throughput measured by ``make test``,
       test ``full8``.

Later changes
-------------

The pipeline was rebalanced for the clock: the hard decision takes S9 and S10
on both builds, the valid-layer counter and stop moved to S5, a register slice
drives the output stream, the gf32 input beat is registered before its slot
write, and the sequencer's frame counters and ring count take their port
events through registered steps. The fixed-point choices were swept against
the error-rate target and the gf32 channel scale changed. Each change was
reviewed by working cases through the specification and the RTL, and the rows
below are what that found.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 11
     - With the status beat in the output slice, ``m_axis_tready`` rising in
       cycle n still reached the 32-bit frame counters, the busy counts and
       the ring count through ``term_seq_done`` in the same cycle. The same
       held for ``s_axis_tvalid`` and ``s_axis_tlast`` into FRAMES_IN.
     - Minor
     - The counters keep their value and their value plus one in registers,
       and the port events only select between them one cycle later. What
       is seen over APB in every cycle is unchanged.
     - ``make synth``, the paths from the stream ports. ``make test``, tests
       ``apb``, ``samecycle`` and ``apbquiet`` read the counters and BUSY in
       the cycles around a status beat.
   * - 12
     - The microarchitecture said that the next frame can issue in the cycle
       the stop is seen. A tlast beat that is waiting is accepted one cycle
       later, at c_t + 7, and the first layer issues A cycles after that.
     - Minor
     - The text gives the cycle the RTL has.
     - ``make test``, tests ``dr1`` and ``busyout``: the latency formula is
       checked on every frame.
   * - 13
     - The testbench read A and X of the latency formula from the design's
       package, so an extra output stage with a matching constant passed
       every check while the specification said otherwise.
     - Minor
     - The testbench holds its own A and X, as the interface specification
       gives them.
     - ``make test``, both builds: the first output beat of every frame
       against the formula.
   * - 14
     - No gf32 code made layer 0 read a symbol of the tlast beat, so the one
       cycle between the gf32 beat register's slot write and the first
       first-touch read was never exercised.
     - Minor
     - A gf32 code with s[0][3] = Z - 1 (``dv/tests/cases/gf32/last.json``).
     - ``make test VARIANT=gf32``, test ``dr8``.
   * - 15
     - The termination unit's comment, the README's gf32 latency figure and
       its known issue still described the decision write in S9.
     - Minor
     - Corrected.
     - None needed.
   * - 16
     - A write-back is at most 63 + 47 = 110, so the clamp at 127 in the
       LLR update never acts, and a mutant that removes it is equivalent.
     - Minor
     - The decoding-algorithm chapter gives the bound.
     - ``make test``: every write-back compared with the model.
   * - 17
     - E of a two-deviation entry is m1 of its symbol even when that minimum
       comes from lane pa or pb, which then receives its own input.
     - Minor
     - Kept, as the reference paper defines E for a two-deviation source.
       A model trial with m2 in that case decoded the same within the noise
       of 2,000 frames a point. The chapter states the rule.
     - The trial is a row of the fixed-point choices table.
   * - 18
     - With TAU below M, CONVERGED can be set on decisions that fail a check
       (300 gf32 frames at 4.375 dB and tau = 31 gave five).
     - Minor
     - The interface specification says that a zero syndrome follows only
       when the effective tau is M.
     - ``make test``, test ``tausmall``: noisy frames at TAU below M whose
       decisions fail a check, on both builds.
   * - 19
     - The fixed-point chapter said the error rate rises with the offset c
       in both directions, against its own table for gf32 at scale 3.
     - Minor
     - The sentence is limited to what was run.
     - None needed.
   * - 20
     - The interface specification closed the ports in reset and in the first
       cycle after ``rst_n`` rises. The design keeps them closed two cycles
       longer, because the ports open one cycle after the two-stage
       synchronizer releases the internal reset, so an access set up as the
       specification allowed took two wait states.
     - Minor
     - The specification gives the design's three closed cycles. Shortening
       them would open the ports to logic still in reset.
     - ``make test``, test ``resetwait``: the wait states of an access set up
       in the cycle in which ``rst_n`` rises and in the last closed cycle, and
       the closed ports after every reset in every test.

Recovery outside S_L and the VN lane rebuild
--------------------------------------------

The value of the symbols outside S_L became I_L plus a build offset, lowered
to E_L at lanes pa_L and pb_L. The a posteriori read moved to S1, the 1-MF
select to S2, the D2N of the update to S4 ahead of the delay line, and the
hard decision's argmin onto the shared minimum selector. Both changes were
worked through against the decoding-algorithm, microarchitecture and
interface chapters, the RTL and the C model, and the rows below are what that
found. The model runs named here were made with the ``fer`` program and a
probe program linked to the model, which is not kept. The top-level testbench
was not run.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 21
     - A write-back now reaches 63 + 49 = 112 on gf32 and 63 + 48 = 111 on
       gf64, because I_L is 47 wherever every lane holds Q' = 63 outside a
       few symbols, which is the usual state of a confident frame. The LLR
       update's bound checker still allows 110 at most (``a_write_range``,
       WRITE_MAX = MSG_MAX + 47 in ``rtl/check/fk_llr_update_check.sv``),
       and row 16 gives the same bound. In the model, a noiseless frame of
       a random codeword on the gf32 test code ``small`` writes 112 at
       layer 62, lane 1, symbol 0, and one on the gf64 test code ``full``
       writes 111 at layer 0, lane 1. All 20 gf32 frames at 4.5 dB on
       ``full`` had such write-backs. The testbench compares every
       write-back of the RTL with the model, so the assertion must fail on
       such frames, which ``smoke`` sends on both codes.
     - Serious, as it stops ``make test`` on a correct design
     - The offset rule is not used (row 26), so the bound of 110 in row 16
       and in the checker stands.
     - ``make test``, test ``smoke``: noiseless frames of both codes reach
       the new bound. The failure of the present checker was found from the
       model's write-backs and the checker's text, not from a run of the
       testbench.
   * - 22
     - The error-rate figures of the chosen rule (the table "Error rate of
       the chosen rule" in the decoding-algorithm chapter, and the README's
       error-rate rows and first known issue) were measured with the
       previous recovery, and the README still says that entry L's per-lane
       value was kept. The fixed-point model now gives, with the 2,000-frame run of that table
       (codes/r087.json, 4.0 to 4.5 dB in steps of 0.125, seed 1), FER
       0.3175, 0.1115, 0.026, 0.0055 and 0.0005, a crossing of FER 1e-2 at
       4.33 dB against the 4.40 dB given. The gf64 run of 1,000 frames at
       1.0, 1.25 and 1.5 dB gives 0.661, 0.047 and 0.003, 1.39 dB against
       1.47 dB. The gaps to the floating-point crossings in the same table
       would be 0.18 and 0.29 dB, so the gf32 statement that the target is
       missed may no longer hold.
     - Minor
     - The offset rule is not used (row 26), so the table and the README
       give the figures of the recovery in use again, measured by the
       ``make fer`` runs they name.
     - The ``make fer`` runs of that table. Only their fixed-point column
       was rerun here (``fer`` with ``--float 0``), and the 20,000-frame
       runs were not.
   * - 23
     - The table of decoders compared in the section on the sources of the
       error-rate loss names ``make fer`` settings for rows 2 and 4 (the
       defaults and ``FER_FLOAT_CN=short``), but those settings now run the
       new recovery, so no target of the tree gives the figures of those
       rows. Row 5 is listed with no results, and the gf64 points are named
       with no gf64 table. In the fixed-point choices, the sentence that on
       gf64 the error rate rises steeply with c in both directions holds
       for the first sweep only. In the second sweep c = 1 gave 0.0465 and
       0.0005 against 0.1275 and 0.0425 for c = 0, and c = 1 is the chosen
       value.
     - Minor
     - Rows 2 and 4 are the recovery in use again, so their settings
       reproduce them. Row 6 is marked as a rule that is not in the tree.
       Row 5 and the gf64 rows are given with their frame counts, and the
       sentence is limited to the first sweep.
     - None needed.
   * - 24
     - No fault was found in the recovery rule of the model
       (``fk_c2v_core``) and the RTL (``fk_c2v_recover``), which were
       compared by reading at these cases: E_L = I_L (pa_L and pb_L take
       I_L, other lanes I_L + c), E_L = I_L + 1 on gf32 (I_L + 1 at pa_L
       and pb_L), E_L at I_L + c or more (one value on every lane), I_L = 0
       (c, or min(E_L, c) at pa_L and pb_L), and I_L = 47 (49 or 48 with no
       clamp, since the sum is one bit wider than a message). The L-th
       entry always exists, because the L one-deviation candidates are
       always valid or repeat an earlier entry, and every entry has E at
       least I, so a two-deviation entry in place L follows the same rule.
       The chapter's claims that the clamp at 63 never acts and that the
       value differs between lanes only where E_L is below I_L + c hold.
       The hard decision and the valid-layer rule are unchanged, because
       every recovered value is at least 0 and R(z*) is 0, so the decision
       at theta = 0 is still z_j. The Q total of the VN lane (8 bits, at
       most 127 + 63) and the write-back sum (7 bits) keep their range.
     - None
     - None
     - A model and RTL comparison at these boundaries is reached only by
       the top-level tests, which were not run in this review.
   * - 25
     - No fault was found in the rebuilt pipeline for these cases: a writer
       issued in cycle c and a reader of the same address issued in
       c + 7 (the read register takes the write data at the end of c + 7,
       as the registered address did before), in c + 6 (held by the
       scoreboard over S1 to S6) and in c + 8 (read from the entry); a
       squashed writer (no write enable, so nothing is forwarded); a first
       touch layer (reads the bank, then takes the ingest data in S2);
       frame k + 1 behind a frame k that stops on its last layer (the
       read, write and forwarding use the lane write enables, which carry
       the stop by frame tag as before). The read edge, the write edge and
       the decision write stay at the ends of S1, S8 and S10, so the
       latency formula and its constants A and X are unchanged. The new
       C2V offset theta + z_j of S8 equals the stored z*_j of an enabled
       lane, and the D2N in S4 undoes the N2D of S3, so the delay line
       carries Q' in symbol order. In the argmin each key has the
       reference bit as its lowest bit, the minimum selector keeps the
       first of equal keys, and the groups are contiguous and ascending
       (gf32: eight quarters, then four pairs, then four; gf64: sixteen
       quarters, then four of four, then four), so a tie goes to z_j and
       then to the lowest symbol. The chapter's stage table matches the
       RTL.
     - None
     - None
     - Worked by reading. ``make test`` (tests ``stall``, ``dr1``, ``dr4``,
       ``ties``) reaches these cases but was not run in this review.
   * - 26
     - The offset rule, chosen on the full codes, decodes far worse on codes
       of four column blocks. With ``dv/tests/cases/gf64/small.json`` at
       2.0 dB (200 frames, Imax = 15, tau = M, seed 3) the fixed-point FER
       was 0.535 against 0.065 with entry L's per-lane value, and no frame
       converged, and with ``dv/tests/cases/gf32/small.json`` at 3.5 dB
       0.60 against 0.245. The test ``dr4`` on gf64 found no converged frame
       at tau = M and failed.
     - Serious
     - The rule is not used. The recovery is entry L's per-lane value again,
       in the chapter, the model and the RTL. An offset chosen by the
       code's degree has not been tried.
     - ``make test VARIANT=gf64``, test ``dr4``, which failed with the rule
       in a CI run, and the ``fer`` runs named here.

Burst demodulator plan
----------------------

The demodulator's plan was reviewed before its RTL was written, by working
bursts through it at the operating point (chip Ec/N0 about -10 dB) with
closed forms and Monte Carlo runs. The rows keep the plan's numbering. The
model runs use ``make dmfer`` with ``--acquire 1`` where they count detection
and marker outcomes alone (see the demodulator algorithm chapter, section
Measured performance).

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - DM1
     - The carrier NCO was loaded with the frequency alone, so tracking
       started at any phase. At 150 degrees two repetitions correlate
       negative and the marker is taken 14 repetitions early, so the cover
       restarts early and every beat of the burst is wrong (45 % of bursts
       at the operating point).
     - Serious
     - ACQUIRE also loads the initial phase, and the marker test is armed
       only after PULL-IN and ESTIMATE.
     - ``make test-chain``, test ``op``: no marker at a wrong repetition in
       3 bursts, and none in 24 more bursts of two longer runs
       (``TESTS=op:+SMALL_BURSTS=12+FULL_BURSTS=0``, seeds 5 and 7), with
       the RTL equal to the model. With the marker test of one repetition
       at a time, ``make dmfer EBN0=1.4 FRAMES=20000 DMFER_SEED=33
       DMFER_ARGS="--acquire 1"`` gave 22 markers at a wrong repetition in
       20,000 bursts (8 at 1.6 dB with random offsets, 22 at the worst
       offsets). With the look-ahead test of row 47 the same runs give 4, 0
       and 6. The 150-degree case is gone, but the row's criterion of none
       is not met (a listed known issue).
   * - DM2
     - After a false detection on noise each repetition is negative with
       probability 1/2, so a marker comes before the timeout in 99.5 % of
       cases, a phantom frame of 1,008 beats is sent and the block is busy
       for about 131,000 clocks.
     - Serious
     - A signal test after ESTIMATE (A at least S x sigma). A failed test is
       a false detection and emits nothing.
     - ``make test-demod-top``, test ``noise``: no detection on 24,000 noise
       samples at the default threshold, 14 false detections at
       THRESH = 300 with FALSE_DETECTS equal to the model's count and no
       beat, and the burst after them received with its 63 beats equal to
       the model's. Passed on seeds 1 to 20 (``make test-demod-sweep``).
   * - DM3
     - G = A / sigma^2 had no cap. At chip Ec/N0 +10 dB the winning row and
       about 7 noise rows a symbol clamp at 63, so strong bursts fail to
       decode.
     - Serious
     - G = min(A / sigma^2, 43 / A).
     - ``make test-chain``, test ``strong``: two bursts at +10 dB with input
       gaps and output backpressure, both decoded and converged with the
       decisions equal to the codeword (seeds 11 and 6). The full code at
       +10 dB was not run on the RTL.
   * - DM4
     - Two strobes a chip at one sample a clock and a chip clock 100 ppm fast
       need 1.0001 strobes a clock, so the backlog grows or half-chips slip.
     - Serious
     - One strobe a chip carries the on-time and the half-chip sample, and
       the symbol-rate units finish within 127 clocks.
     - ``make test-demod-top``, test ``back_to_back``: three bursts of 63
       symbols with no gap at one sample a clock and +100 ppm, all 189 beats
       at exactly T_in + 57, every symbol's results out by c34 and symbol
       starts at least 127 cycles apart. Passed on seeds 1 to 20. The busy
       cycles of each unit are not measured on their own.
   * - DM5
     - R = 32 left no repetitions for late detection, so pull-in could be
       cut short in 2.3e-2 of bursts at the worst offsets.
     - Serious
     - The detector's complex differential sum per phase gives the
       frequency from its angle at the peak, so no repetitions are spent on
       a separate estimate and 8 of 32 are left for late detection.
     - ``make dmfer EBN0=1.6 FRAMES=20000 DMFER_SEED=31
       DMFER_ARGS="--acquire 1"``: 2.5e-4 of bursts missed at random
       offsets, and with ``--corners 1`` (seed 32) 5.5e-4 at the worst
       offsets, against 1e-3.
   * - DM6
     - A reset of the demodulator alone in mid-burst leaves the decoder with
       an open frame, which the next burst's beats join, so that burst is
       lost as ERR_LEN.
     - Serious
     - The demodulator and the gf64 decoder share ``rst_n``, an integration
       rule of the specification.
     - ``make test-chain``, test ``reset``: a shared reset after the
       decoder took 100 beats of a burst. The next burst decodes as the
       first frame after the reset with SEQ 0 and no ERR_LEN, the counters
       agree, and no beat appears other than the model's (seeds 11 and 6).
   * - DM7
     - R was checked only on writes to R, so DET_REPS = 16 with R = 32 was
       accepted and every marker fell inside acquisition.
     - Minor
     - The repetition-sum rule is checked on every write to R, K_det, P or
       K_a.
     - ``make test-demod-top``, test ``apb``: writes to each of the four
       registers up and down from the reset values and 200 random writes,
       every PSLVERR equal to the rule. Passed on seeds 1 to 20.
   * - DM8
     - Overflow on the last symbol puts the stand-in at beat N - 1, so the
       decoder gets a full frame with an erased symbol rather than ERR_LEN,
       and the latency was defined with the sink ready but not with the
       buffer empty.
     - Minor
     - The specification states both.
     - ``make test-demod-top``, test ``backpressure``: a burst that
       overflows at symbol 16 (16 beats and a stand-in), the next one
       losing symbol 0 while the stand-in waits, and a burst of 17 symbols
       that overflows on its last symbol and gets the erasure with ``tlast``
       at beat 16, OVERFLOWS = 3. Beats that found the buffer empty were
       valid at exactly T_in + 57. Passed on seeds 1 to 20.

Demodulator findings after its RTL
----------------------------------

The demodulator's chapters were read against its RTL and model, and its
top-level and chain testbenches were run from a random start state. The
rows below are the faults that this found.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 27
     - ENABLE is cleared during a burst, which runs on and ends in IDLE. A
       write that sets ENABLE with its access phase one to three cycles
       later restarts the block while the burst's last chip is still in the
       carrier unit's stages 11 to 14. The correlator never completes the
       last symbol, so its beat and ``tlast`` never leave, and the next
       burst's beats join the open frame.
     - Serious
     - The carrier unit's pipeline no longer takes the restart, and its
       checker asserts that no strobe enters with a restart. The interface
       chapter states that the last beat leaves at its latency.
     - ``make test-demod-top``, test ``enable_at_end``, which failed on
       every seed before the fix and passes on seeds 1 to 20 after it.
   * - 28
     - ``rst_n`` low from time zero with no edge on it, as at power-up. The
       reset synchronizer's flops and the port gate keep their start
       values until the first clock edge, so the ports can be open and the
       internal reset high while ``rst_n`` is low, and checkers fire at that
       edge on the start state. The same happened with a falling edge on
       ``rst_n`` when the synchronizer's last stage started low, because the
       port gate then saw no edge (the decoder's ``smoke`` with SEED = 3 or
       6 on gf32).
     - Serious
     - The synchronizer's internal reset and its port gate are both
       qualified by the level of ``rst_n``, and the decoder's
       ``m_axis_tvalid`` by the port gate.
     - ``make test-demod-top``, test ``power_up`` (passes on seeds 1 to 20
       with ``make test-demod-sweep``), ``make test-chain``, test
       ``powerup``, and ``smoke``, ``reset`` and ``resetwait`` on both
       decoder builds on seeds 1 to 20.

Recovery offset per code slot
-----------------------------

The value of the symbols outside S_L became min(63, I_L + c), lowered to E_L
at lanes pa_L and pb_L, for a code slot whose RECOVER register holds c of 1
to 7, and entry L's per-lane value for c = 0. The change was worked through
against the decoding-algorithm, interface and microarchitecture chapters, the
RTL, the model, the testbench and the code tables, with ``make model-test``,
a lint of the gf32 build and eleven rows of the sweep run again with
``make fer``. No RTL testbench was run in that review. It found no fault in
the recovery's arithmetic, in the choice of the slot in S1 and S8, or in the
register's guard: a RECOVER write to a busy slot is refused up to the cycle
after the frame's status beat, by which time every live layer of the frame
has passed S8, so a layer's S1 and S8 see the same value. The rows below are
what it found, and the last row what the demodulator model's self-test found
after it.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 29
     - The chain testbench imported the decoder testbench's model call with
       its old two arguments, so it no longer compiled, and it never wrote
       RECOVER.
     - Serious
     - The chain testbench writes RECOVER from the code table and passes the
       same value to the model.
     - ``make test-chain``, in CI.
   * - 30
     - The demodulator's model programs decoded with offset 0 whatever the
       code table held.
     - Minor
     - ``make dmfer`` and ``make dm-model-test`` decode with the table's
       offset.
     - ``make dm-model-test``. The chain figures of the demodulator
       algorithm chapter were made at offset 0, which ``codes/r075.json``
       holds.
   * - 31
     - The README still called the offset rule unused, and its error-rate
       rows named ``make fer`` runs that now decode with the tables' offsets.
     - Minor
     - The rows name ``FER_RECOVER=0`` where they give the rule without the
       offset, and the features and known issues give the offsets.
     - Read.
   * - 32
     - The chapter gave c = 1 for every gf64 code of 16 x 4 blocks, though
       ``dv/tests/cases/gf64/stall.json`` keeps 0, and said every offset lost
       more frames on ``dv/tests/cases/gf64/mid2.json``, where c = 1 lost 234
       frames against 236.
     - Minor
     - Both sentences give the sweep as it ran.
     - Read.
   * - 33
     - The chapter said the floating-point decoder does not use the offset,
       but its compressed variant (``FER_FLOAT_CN=short``) does.
     - Minor
     - The sentence names the exact decoder.
     - Read.
   * - 34
     - The add, the bound and the compare with E_L sit ahead of the
       per-symbol select in S1 and in S8, on paths that were near the clock,
       and were not synthesized.
     - Minor
     - Synthesis of both builds on the changed RTL.
     - ``make synth``: gf32 keeps the 1 ns margin with +1.008 ns against
       the clock after repair. The gf64 figure is in the README.
   * - 35
     - I_L is at most 47, so the bound at 63 never acts, and its arm can
       never be covered.
     - Minor
     - The chapter says so, and the coverage exclusions list the arm with
       that reason.
     - ``make coverage``.
   * - 36
     - The verification chapter's ``apb`` and ``apbquiet`` rows did not
       name the RECOVER checks, and the register header's lint did not
       expand the new macros.
     - Minor
     - Both are updated.
     - ``make lint``.
   * - 37
     - With c = 1, the offset the sweep chose for ``codes/r075.json``, the
       second burst at 1.4 dB of the demodulator model's self-test ends its
       eight iterations with all 1,008 decisions wrong, where c = 0
       converges in five iterations.
     - Serious
     - The gf64 tables kept c = 0 until Q' of 7 bits for the update
       (row 43) ended the runaway. The sweep with that rule gives
       ``codes/r075.json`` and the gf64 test codes ``full``, ``stall`` and
       ``mid`` c = 1. The burst now ends with 1 of 1,008 decisions wrong at
       c = 1 and decodes at c = 0.
     - ``make dm-model-test``: this burst is a listed known issue, every
       other case passes.
   * - 38
     - In the demodulator's netlist started from X, ``m_axis_tlast`` and
       ``m_axis_tuser`` were unknown on every edge from the first in reset
       to the first beat, because the output register that holds them had
       no reset. ``m_axis_tvalid`` was low, but in a chained gate-level run
       the unknowns reach the decoder's stream.
     - Minor
     - Both are reset with the output valid and loaded in its block.
     - ``make gls-dm``: control outputs known at 4 edges in reset and 7
       after release.
   * - 39
     - After a strong burst followed by noise the detector fires 406 to 995
       samples later, and the block is busy for about 2,200 samples until
       the signal test rejects the detection. A weak burst starting 100
       samples after that detection is found 17 repetitions into its
       preamble on seed 3, its marker passes while the block is still in
       ESTIMATE, and two negative payload repetitions are taken for the
       marker: the marker is 1 to 14 repetitions late on 19 seeds and the
       burst is lost on one. The model does the same.
     - Serious
     - The late detection after a strong burst is gone with the held energy
       (row 45), so ``late_detect`` now makes its false detection on noise
       at THRESH = 700. With the look-ahead marker test (row 47) a burst 100
       samples after it is received on 13 seeds and takes its marker one
       repetition late on 7. Still listed as a known issue.
     - ``make test-demod-sweep``, test ``late_detect``, seeds 1 to 20: the
       design equal to the model on every record, bursts from 400 samples
       after the detection received on every seed.
   * - 40
     - A burst of 4 symbols is followed by a false detection 124 or 125
       samples after its last chip, and a second burst 50 to 150 samples
       after the first takes its marker 1 to 14 repetitions late, or is
       lost. The model does the same.
     - Serious
     - The false detection came from the first burst's marker, still in the
       detector's sums. The sum is now cleared at the end of such a burst
       (rows 53 and 60), and the second burst is received at 50, 150 and
       300 samples.
     - ``make test-demod-sweep``, test ``short_gap``: received on all 20
       seeds at 50, 150 and 300 samples (with the look-ahead marker test of
       row 47 and no hold, one repetition late on all 20 seeds at 50
       samples).
   * - 41
     - At K_det = 1 and the default THRESH the detector can fire inside the
       first preamble repetition. The signal test then fails, and the false
       detection lasts past most of the preamble, so the burst is lost. The
       model does the same.
     - Minor
     - Not fixed. The interface gives no threshold for each K_det. Listed
       as a known issue.
     - ``make test-demod-sweep``, test ``extremes``: at (R, K_det, P, K_a)
       = (41, 1, 15, 15) the burst was received on 10 of 20 seeds.
   * - 42
     - The gf64 input buffer, laid out at 30 % utilization, overflowed in
       global routing near its ports once the code slots grew by the
       recovery offset.
     - Minor
     - ``syn/config.mk`` lays it out at 25 %.
     - ``make pnr``: the input buffer routed with no violation, setup
       +0.77 ns and hold +0.13 ns at the worst corners, and its routed
       netlist proved equal to its RTL.
   * - 43
     - A frame that fails ends with every decision wrong, far more than the
       channel gave: a frame of ``make dmrtlfer`` at 1.6 dB (SEED = 11,
       burst 3, c = 0) with every decision right after iteration 5, block
       row 0, and the second burst at 1.4 dB of ``make dm-model-test`` at
       c = 1. Q' is clipped at 63, so a saturated a posteriori value lacks
       the channel value, and at layer 1,325 of the first frame a layer's
       subtraction of its own old message (26, against L = 22) turned the
       decision, after which the turns spread.
     - Serious
     - The update adds Q' saturated at 127, and the check node takes
       min(63, Q') scaled by 0.75, in the decoding-algorithm chapter, the
       model and the RTL. The VN lane makes one 7-bit permutation and clips
       its output toward the check node, the LLR update's D2N and delay
       line carry 7 bits, and its S8 sum is clamped at 127. The bound
       checkers state both relations. The bounds of rows 16 and 24 (a
       write-back of at most 110, a sum of 7 bits) no longer hold.
     - ``make fer VARIANT=gf64 EBN0=1.0,1.25,1.5 FRAMES=2000 FER_FLOAT=0
       FER_RUNAWAY=1``, c = 0 and 1: no failed frame with over half of its
       decisions wrong (1,856 and 1,311 failed frames). ``make test``, tests
       ``runaway`` (error-rate frames that ran away before, each now
       decoded) and every write-back compared with the model. On
       ``dv/tests/cases/gf32/mid2.json`` failed frames still end with every
       decision wrong at offsets 1, 2 and 4 (not at its table's 3), a
       listed known issue.
   * - 44
     - The equivalence check of the demodulator's routed netlist, built
       flat, ended without an answer after 3,600 s, with 314 compare points
       of the gain, CORDIC and noise-sum products undecided, so ``make pnr``
       failed on it.
     - Minor
     - The layout's synthesis keeps the decision and output units apart,
       and the check runs in two steps: the synthesized netlist against the
       RTL, then the routed netlist against the synthesized one.
     - ``make pnr``: both steps proved, 6,582 and 62,652 compare points.

Held energy, look-ahead marker test and Q' of 7 bits
----------------------------------------------------

Three changes followed release 1.1: the detector's threshold test on the
energy held from four blocks back, the marker test with a look-ahead of one
repetition, and Q' of 7 bits for the decoder's update. Each was reviewed
against its chapters, the RTL and the model, with planted faults on copies
and probes of the model that are not kept. The rows below are what that
found, with row 52 from the synthesis runs on the changed RTL. Rows 53 to
61 are faults that later tests found, with their fixes and the reviews of
those fixes.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 45
     - After a strong burst the detector's repetition sum keeps the burst's
       last products one repetition longer than the energy does, so the
       ratio crossed the threshold at a random phase 406 to 995 samples
       after the burst. A weaker burst starting then was taken 58 and 6
       samples off its peak (seeds 11 and 15 of ``strong_step``), with
       A / sigma of 0.16 and 0.13, failed the signal test and was lost.
     - Serious
     - The threshold test takes H = max(E_n, E_m), the energy of the same
       parity at the start of the block of 128 samples four blocks back.
       ``late_detect`` lost its late detection with it and now provokes
       the false detection with a lowered THRESH.
     - ``make test-demod-sweep``, tests ``strong_step`` and ``late_detect``
       (240 weak bursts 0 to 2,000 samples after one 12 dB stronger, all
       received), seeds 1 to 20. ``make test-demod``, detector unit
       testbench: H compared on every sample, 211 tests decided by it.
   * - 46
     - A burst at 1.6 dB that starts right after one 10 dB stronger is
       first detected 10 to 12 repetitions into its preamble, because the
       threshold test's held energy still holds the stronger burst's. The
       ``dmfer`` runs restarted the model before every burst, so they
       measured bursts after noise only. An early probe of the model gave
       about 4e-3 missed, which later runs did not reproduce.
     - Serious
     - ``make dmfer`` takes ``--follow DB:GAP`` (a burst DB stronger before
       each measured burst, through the same model), and the top-level test
       ``follow`` runs five such pairs compared with the model. At random
       offsets 11 of 20,000 bursts are missed (5.5e-4), within the target
       of 1e-3. At the worst offsets 65 of 20,000 are missed (3.25e-3),
       first detected 17 to 25 repetitions in, too late for the marker. That
       miss is not fixed and is listed as a known issue.
     - ``make dmfer EBN0=1.6 FRAMES=5000 DMFER_SEED=s DMFER_ARGS="--follow
       10:0"``, seeds 64 to 67, and with ``--acquire 1 --corners 1``, seeds
       74 to 77. ``make test-demod-sweep``, test ``follow``, seeds 1 to 20.
   * - 47
     - A marker was found at a wrong repetition in 8 to 22 of 20,000 bursts
       (row DM1), because one repetition at a time cannot tell the last
       preamble repetition from the first marker repetition.
     - Serious
     - The correlator tests each MARKER repetition r with the likelihood
       rule over v_(r-2), v_(r-1) and v_r of the demodulator algorithm
       chapter (section Marker test), and r is
       payload symbol 0. Every beat keeps its latency. Still 0 to 6 wrong
       markers in 20,000, so row DM1 stays unmet.
     - ``make dmfer EBN0=x FRAMES=20000 DMFER_SEED=s DMFER_ARGS="--acquire
       1"``, seeds 31, 32 (worst offsets), 33 and 1: 0, 6, 4, 3 and 4 wrong
       markers, no marker timeout. ``make test-demod``, correlator unit
       testbench against the model's marker test.
   * - 48
     - A copy that drops the second inequality of the marker test passed
       the correlator's unit testbench (killed by ``extremes`` at the top
       level), and a copy that drops the extra repetition after a burst of
       one symbol passed ``make test-demod-top`` (killed by the control
       unit's testbench). No top-level test ran BURST_SYMS = 1 or 2.
     - Minor
     - The correlator's testbench sweeps each inequality alone from two
       steps below to two above its bound (90 cases at K_a = 1, 8 and 15),
       the model's self-test has a case at each bound, and the top-level
       test ``short_bursts`` runs bursts of one and two symbols. The chain
       has no such case, because its bursts are codewords.
     - ``make test-demod``: the copy without the second inequality fails 54
       checks of the correlator's sweep, and copies without the first or
       third fail 62 and 54. ``make test-demod-sweep``, ``short_bursts``:
       the copy without the extra repetition fails the control checker's
       payload bound in its first burst. ``make dm-model-test``: a model
       without the second inequality fails its case one step below the
       bound.
   * - 49
     - The look-ahead rule takes payload symbol 0 despread by p as zero on
       average, but its correlation with p ranges from -24/64 to +16/64 of
       A, so the wrong-marker rate depends on the symbol: 1.2e-3 at symbol
       36 against 2.7e-4 at symbol 0 in an idealised probe.
     - Minor
     - Not fixed. Stated in the chapter's limits and listed.
     - None. No ``dmfer`` run fixes symbol 0.

   * - 50
     - With Q' of 7 bits for the update, rows 16, 21 and 24 no longer hold:
       a write-back reaches 127 + 54 before the clamp, which now acts, and
       the sum takes 8 bits. Every gf32 test but ``lastlayer`` reaches the
       S8 clamp, and every gf32 test writes back a Q' above 63 (a counter in
       a copy of the design).
     - Minor
     - The chapter gives Q' of at most 127 and R of at most 47 + c, the S8
       sum is clamped, and the update's checker states Q' <= L_new <=
       min(127, Q' + 47 + c) with the reference entry zero.
     - ``make test``, both builds: every write-back compared with the model.
       Copies with the S8 sum taken modulo 128, and with the clip toward the
       check node decided before the permutation, failed 29 and 30 of 30
       gf32 tests and ``smoke`` on gf64.
   * - 51
     - A copy of the design whose update path clips Q' at 63 again breaks no
       bound checker, because both units' relations still hold with a
       consistently clipped Q'. Only the comparison with the model kills it
       (every gf32 test, and ``runaway`` ends with every decision wrong).
     - Minor
     - Cover points of the clip toward the check node, of a Q' above 63 at
       S8 and of the S8 clamp, and two checkers: the lane's Q' lies within
       47 + c of L(a) - Lmin of its S2 input (exact in iteration 0), and
       every write-back lies between the lane's Q' and min(127, Q' + 47 +
       c). A clip at the lane's output is seen by the first only after
       iteration 0 where L(a) - Lmin exceeds 63 + 47 + c.
     - ``make test``, both builds: the three points hit (gf32 in every test,
       the clamp in all but ``lastlayer``). Copies clipping Q' at 63 at the
       lane's output and at the update's input failed the new checkers in
       30 of 30 gf32 tests.
   * - 52
     - ``make synth`` on the RTL with Q' of 7 bits ended 0.02 ns (gf32) and
       0.01 ns (gf64) short of the 1 ns margin for layout, on the CN
       store's read into the VN lane's S1 recovery, which the change did not
       touch. Release 1.1 kept the margin by 0.008 and 0.007 ns. The path
       held two fan-outs to every symbol in series: entry L's value was
       selected by the lane compare and then chosen as the rest value for
       an offset of zero.
     - Minor
     - The rest value is formed from the stored fields, E_L or the bounded
       I_L + c, with I_L + c > E_L decided beside the adder as I_L + c +
       (63 - E_L) > 63, and a hit needs a nonzero stored symbol, so the
       rest value enters each symbol's select last. On gf32 the input
       slots' first-touch read selects its bank entry from a one-hot
       register loaded in S0. No cycle changes. Old and new recovery were
       found equal for every input by a combinational equivalence check on
       both builds, outside the make targets.
     - ``make synth``: +1.020 ns (gf32) and +1.110 ns (gf64) against the
       clock. ``make test`` (gf32), ``make test-top`` (gf64, tests
       ``smoke``, ``full8``, ``runaway``, ``offsets``), ``make pnr`` of the
       gf64 VN lane and ``make gls VARIANT=gf32``.
   * - 53
     - A burst that starts right after a burst of one or two symbols (back
       to back, as the interface allows) is detected two repetitions into
       its preamble but its payload ends 14 repetitions early, one beat goes
       out from the wrong repetition, and the next detection fails the
       signal test, so the burst is lost. Over seeds 1 to 20 this happened
       at up to 7 of 20 seeds at one position (20 bursts lost of the
       ``short_bursts_mixed`` runs, 27 of the ``short_bursts_close`` runs),
       in the model as in the RTL. Bursts of up to six symbols sent back to
       back, each with its own carrier offset, are lost in the same way,
       and payloads end at no burst's end.
     - Serious
     - When a short burst ends, the detector's sums still hold its marker,
       whose products are full-size terms at that burst's carrier offset.
       The next preamble crossed about one repetition in, with theta pulled
       toward the old offset, and its marker was taken at a wrong
       repetition. After a received burst whose marker is still in the sums
       (M <= K_det, with M = N, or 2 when N is 1) the detector's sum is
       cleared at the burst's end, so that it holds only products of later
       samples (algorithm chapter, Burst sequence, and row 60, which
       replaced an earlier hold of the search). A burst with M > K_det
       clears nothing. The model, the control unit's pulse and the
       detector's repetition sum carry the rule.
     - ``make test-demod-sweep``, all 29 tests on seeds 1 to 20 with the
       clear of the sum (580 passed), with ``short_bursts_mixed`` and
       ``short_bursts_close`` no longer listed,
       and the new tests ``short_abut`` (eight bursts of each length from 1
       to 6 symbols back to back at the reset values, each with its own
       carrier offset, clock offset and level, every beat checked against
       the symbols sent) and ``short_abut_reps`` (lengths 1, 2, 3 and 6 at
       PRE_REPS 33, DET_REPS 15, PULL_REPS 4, AMP_REPS 4). Before the fix
       ``make test-demod-top`` with the two new tests failed on seeds 1 to
       5: ``short_abut`` lost 3 to 9 of 48 bursts with 10 to 31 beats at no
       burst, ``short_abut_reps`` 1 to 3 of 32 with 22 to 40. The control
       unit's testbench checks the clear after bursts of one, two, three
       and eight symbols at K_det 2, 8 and 15, and the detector's testbench compares
       cleared sums with the model.
   * - 54
     - Review of the timing change of row 52. The old and new recovery
       agree on every two-valued input (a combinational miter proved equal
       at both builds' parameters, and copies with a planted difference
       were found different), but with X on some inputs they spread X
       differently, so a run from X can differ between them. The input
       slots' one-hot register is loaded under the same enable as the
       address register, so it always holds the one-hot of the address
       that S1 uses, and an address of Z or more selects nothing and reads
       zero as before. A k-induction over a miter of old and new bit store
       passed at the formal size (Z = 5, four lanes) and was stopped
       undecided at the gf32 size after 13 minutes. The proof assumes a
       reset in the first cycle, as the block requires.
     - Minor
     - No change. The rewrite of I_L + c > E_L as I_L + c + (63 - E_L) >
       63 takes 63 - E_L as the inverse of E_L, which holds because the
       package defines MSG_MAX as 2^MSG_W - 1. The one-hot select adds 929
       registers on gf32 and 0.29 mm² (README, synthesis table).
     - ``make gls`` on both builds from X (``smoke`` passed), ``make test``
       (gf32) and ``make test-top`` (gf64). The miters were run outside the
       make targets and are not part of the project.
   * - 55
     - A SHIFT or MULT write whose access phase ends as ``rst_n`` falls. The
       tables have no reset and keep their contents through it, but their
       write enable was formed from ``pready``, which takes ``ports_open``
       and so the ``rst_n`` level, and from the access flag and slot locks,
       which reset clears. The fall reached the enable of every table flop
       within its setup window on a path cut from timing, so each bit of the
       entry took its old or new value or went metastable, and a shift could
       end as Z. Software has no reason to reload the tables after a reset,
       so every later frame on that slot would decode against a wrong code.
     - Serious
     - An accepted table write is posted to a flop without reset and lands
       at the next edge from copies of the request's address and data, none
       of which has a reset or takes an input that reset changes. A read set
       up in the cycle after the write returns the posted value. The interface chapter (section Reset) gives the
       outcome, old value or value written, and tells software to write such
       an entry again when it saw no response.
     - ``make gls-race``: on the sequencer registers' netlist with delays,
       no path from ``rst_n`` reaches a table register's data pin (all 10,500
       did before), and a fall swept across the write's last edge leaves
       every entry old or new (17 of 651 offsets failed before). ``make
       test`` on both builds, tests ``apb`` and ``apbquiet`` for reads right
       after writes.
   * - 56
     - Review of row 55. The first form of the posted write took its address
       from the request registers at the landing edge. Those registers load
       while ``psel`` is high, also at the accepting edge, so an APB master
       reset by the same ``rst_n`` whose address moved in that edge's window
       sent the write to another entry (a unit bench of the sequencer
       registers, in RTL and on their netlist: SHIFT b1 j5 written with 30
       landed in b1 j0). A write data register loaded at that edge had the
       same fault, which the design before row 55 also had, as it wrote
       ``pwdata`` straight into the table.
     - Serious
     - The accepting edge copies the request registers' address and write
       data into registers loaded at every edge, which take the values held
       since the setup phase, and the entry is written from the copies. The
       same bench passed on this form (16 combinations of address, data,
       control and slave reset skew, the reset sweep and power-up), and the chapter's text was
       made exact on where the reset reaches the posted flop and on its
       settling time.
     - ``make gls-race`` on this form. The skew bench was run outside the
       make targets and is not part of the project.
   * - 57
     - With the table write posted, ``make synth`` on gf64 leaves 0.997 ns of
       setup slack against the clock after repair, 0.003 ns short of the
       1 ns layout margin, on the CN store's read into the VN lanes'
       recovery (``c2v_rest_s2``). The tree before gave 1.110 ns on the same
       path, so the change elsewhere moved the tool's result and not the
       path. The macro wrapper gates every read data bit with a registered
       range flag, so that an address past the end reads zero.
     - Minor
     - Fixed by the CN store's read ahead (row 62), which puts a register
       between the macros and the recovery. Two earlier attempts were taken
       back. Sizing the
       CN store to its whole row address gave 1.040 ns on the full build,
       but a synthesis of the store alone showed the flag kept as a
       register loaded with a constant and the gate still on every bit, so
       the gain was the tool's variation. Building the flag only where an
       address can pass the end did remove the gate (gf32 1.090 ns), but on
       gf64 the estimate then scheduled the macros' clock 0.83 ns late and
       the path ended at 0.710 ns.
     - ``make synth`` on each of the three states, on both builds, and the
       unit synthesis of the CN store outside the make targets. With the
       read ahead, ``make synth`` leaves +1.031 ns (gf32) and +1.023 ns
       (gf64) against the clock, on the VN lane's S2.
   * - 58
     - A never-written SHIFT entry that holds Z and is used at a block-row
       boundary where its column meets a pending write (gf32 slot 0 with
       s[3][0] = 31 and s[2][0] = 1). The sequencer takes the shift modulo Z
       and stalls, as the latency formula requires, but the sequencer's bound
       checker formed the next layer's lane address from the raw value, saw
       no hazard and failed ``a_stall_on_hazard`` on legal input.
     - Minor
     - The checker takes the shift modulo Z at the wrap. No other checker,
       cover point, formal harness or testbench routine takes a raw shift as
       an address.
     - ``make test`` on both builds, test ``shiftwrap``, which puts Z into
       the entry from the testbench after reset and failed on seeds 1 to 3
       (gf32) and 1 and 2 (gf64) before the mend.
   * - 59
     - Review of the hold of the search after a burst, the first fix of row
       53, which row 60 replaced by the clear of the sum. Its first form held the
       search for 128 (K_det + 1) samples after every received burst. A
       review found it correct and the model equal to the RTL to the
       sample, across the wrap of the sample numbers and with input gaps,
       at K_det 1, 8 and 15. It also found that every burst after a long
       one was detected later (10 repetitions into its preamble instead of
       3 to 7 after one 12 dB stronger in ``late_detect``) for no gain,
       because the fault needs the marker in the sums, that the repetition
       counts in the algorithm chapter were one off, that nothing checked
       the hold's dependence on K_det (a copy with the hold fixed at 9
       repetitions passed the control unit's testbench and the ten top-level
       tests it was run on), and that a payload ended at a wrong place
       also holds the search.
     - Minor
     - The hold was cut to the marker's stay in the sums, 128 (K_det
       + 1 - M) samples with M = N, or 2 when N is 1, and none when
       M > K_det, so bursts after long ones were detected as before. A
       second review of that form found it correct, with no product in S
       taking a marker repetition when the hold ends and the model equal to
       the RTL at K_det 1, 8 and 15 for N up to K_det + 3. It found the
       chapter's detection figures one off again, which were mended, and
       that the hold was a few samples longer than the marker needs, which
       cost one repetition. The hold after a wrong payload end was the
       fault of row 60.
     - ``make test-demod-sweep``: ``late_detect`` first detections 6 or 7
       repetitions in at 0 and 100 samples, and ``short_abut_reps`` at
       K_det 15. The reviews' model probes and testbench copies were run
       outside the make targets and are not part of the project.
   * - 60
     - The block enabled while a short burst's preamble is under way, with a
       second burst directly after it. The first burst is detected too late
       for its own marker, its marker test fires on the second burst's
       preamble, and its payload ends inside that preamble (8 to 14
       repetitions in, where the hold lost the burst). The hold of the search after a burst of row 53 then
       counted no crossing for 128 (K_det + 1 - M) samples, the second
       burst was first crossed 17 to 20 repetitions into its preamble, and
       it was lost with N beats of other symbols.
     - Serious
     - The hold is gone. After a received burst with M <= K_det the
       detector's sum is cleared at the burst's end, so that it holds only
       products of later samples, and crossings count from the next sample
       (algorithm chapter, Burst sequence). A preamble under way is crossed
       once its own products refill the sum. The control raises a one-cycle
       pulse at the end, and the detector reads the sum one repetition back
       and the leaving product as zero for 128 and 128 K_det samples after
       it.
     - ``make test-demod-sweep``, test ``enable_inside_abut`` (120 trials
       a seed, N = 1 to 4, ENABLE set inside the first burst's preamble
       repetition 9 to 16; the second burst must be received whenever the
       block left the first before repetition R - P - K_a - 4). With the
       hold it failed on seeds 1 to 20, losing 205 of the 1,533 second
       bursts that it checks. ``short_abut`` and ``short_abut_reps`` pass
       as before. The control unit's testbench checks the pulse's cycle
       and its absence after false detections, timeouts and bursts with
       M = K_det + 1, and the detector's testbench compares cleared sums,
       crossings and peaks with the model. The sixteen follow-on runs of
       the algorithm chapter (``make dmfer ... --follow``, acquisition
       mode) gave the same output as before the change.
   * - 61
     - Review of the clear of row 60. The review found the model and the
       RTL equal to the sample (a probe testbench against the chapter's
       formula over 8 seeds, with clears close together, restarts with a
       new K_det, about 220 restarts in the pulse's cycle, input gaps and
       the 16-bit wrap, and the end sample in the detector's cycle 11 on
       every pulse of the top-level tests), no product of a marker
       repetition in the cleared sum but through the pulse tails (below
       1e-3 of a product), and the cycle met (the cycle-11 adder at
       +0.22 ns with the layout margin held back, against +0.41 before).
       Planted faults on copies (pulse a cycle early or late, after false
       detections, wrong M compares, counts off by one, a missing gate)
       were caught by the unit testbenches, but for a leaving window wrong
       only above K_det 8, which ``short_abut_reps`` catches, and a
       restart that sets the count to zero, which changes nothing. It
       found that at K_det 2 a burst of 2 symbols followed at once loses
       the next burst in 6 of 300 noiseless trials in the model, against
       none with the hold, because the first products after the clear
       take their earlier window from the ended burst; that with M = K_det
       + 1 all forms lose following bursts at K_det 2 to 6; and text that
       still described the hold.
     - Serious
     - Fixed by row 63. The stale text was mended at the time, and the
       losses at K_det 2 and at M = K_det + 1 were listed limits until
       row 63. A timeout after a missed marker ends falsely and can leave
       marker products in the sum, which was reasoned and not probed; after
       a received end row 63 drops every product with a window at or
       before the end.
     - ``make test-demod`` and ``make test-demod-sweep`` (580 passed). The
       review's probes and testbench copies were run outside the make
       targets and are not part of the project.
   * - 62
     - The CN store's read ahead, by which the store registers its read data
       at the end of S0 from a read made at the edge before, with the
       candidate's next state as address. A review worked stalls, stops in
       and after a stall, frames started at once, mid-frame resets and the
       write-to-read spacing through the RTL, and ran a probe testbench of
       the sequencer and the store against its own model of each layer's
       read (8 gf32 and 4 gf64 seeds, 288,607 checked reads on gf32, 91,789
       stall cycles, 628 stops, 48 resets): no wrong read. A used read comes
       at least M - 8 edges after the write of its row. Planted faults on
       copies (read from the current candidate, a stalled read one row
       ahead, a wrong enable on the data register) failed ``stall``, and a
       missing read in a stall changed no result. The data register's fault
       escaped both assertions and ``smoke``, whose frames converge in
       iteration 0. The unit synthesis of the sequencer puts the stop input
       through ``issue`` into the read address as its worst path, +0.048 ns
       with the layout margin held back. The signal table said the read is
       valid only while a candidate is held.
     - Minor
     - An assertion now follows the row of the registered data beside the
       macro's address latch and compares it with the S1 layer's row. The
       signal table was mended, and the hazard proof's harness connects the
       new output. The stop was not taken out of the read address: the
       sequencer's layout meets with +2.7 ns of setup slack and the full
       builds' synthesis does not list the path among its latest, so the
       change was left for a later revision. It is a listed weakness.
     - ``make test`` (31 of 31 on each build), ``make gls`` on both full
       netlists, ``make synth`` and the hazard proof. The review's probes
       and testbench copies were run outside the make targets and are not
       part of the project.
   * - 63
     - Bursts back to back at DET_REPS 2 to 6. After a received burst the
       clear of row 60 still let through the products Dq_m with n_e < m <=
       n_e + 251, which pair the next preamble's first repetition with the
       ended burst's last one, and with M > K_det nothing was cleared at all.
       At K_det 2 with N = 2, near-noiseless bursts at the reset THRESH and
       the least R, such products crossed in the next burst's first
       repetition with a wrong theta: the burst failed the signal test, was
       crossed again about 17 repetitions in, too late for its marker, and
       beats of symbols never sent came out. ``abut_det_reps`` lost 5 to
       13 of its 504 bursts on every seed of ``make test-demod-sweep``
       (184 in all, 231 beats at no burst), most at (K_det, N) = (2, 2) and
       (4, 5). The algorithm chapter and the model had the same fault.
       A review of the first form of the mend, which kept the whole sum
       after an end inside a preamble and cleared to n_e + 254 otherwise,
       found that keeping the sum lost the next burst when the end lay in
       one of its first repetitions (``enable_inside_abut``, seed 5), that
       ``late_detect``'s weak burst came up to a repetition later after the
       16-symbol burst that is now cleared, that the control's formal
       harness still named the old port, that the preamble test has no
       margin below about -5 dB, that at K_det 1 a right end can pass the
       test, that the detector's testbench did not compare the aligned flag
       (a factor of 8 for 16, a window one sample short and the end
       sample's flag left out survived on copies), four mutant rows that
       had moved, and stale text and figures. The bound at n_e + 254 also
       dropped the first product of a preamble that follows at once, which
       peaks at about n_e + 253, because n_e comes three samples after the
       last chip's on-time point.
     - Serious
     - After every received burst the sum takes only the products whose two
       windows lie after the on-time point of the burst's last chip (m >
       n_e + 251), so that a preamble that follows at once enters with its
       first product. ``late_detect`` then gave 6 or 7 repetitions at 0 and
       100 samples, as before, and 5 to 7 at 200, one repetition later than
       before on one seed. When a product of the last repetition up to n_e has both
       correlations above half a preamble's at the sample's energy, the end
       lay inside the next preamble, and the sum takes the products from
       n_e + 1 on. The control sends every received end; the detector
       decides the span. The harness, the mutant rows, the text and the
       figures were mended, and the detector's testbench compares the
       aligned flag of every sample and the span of every end. Not mended:
       the preamble test's loss of margin in noise, by which an end inside
       a preamble at -10 dB is taken for a right one and the next burst is
       crossed about two repetitions later (a model probe received 26 of
       58 such bursts against 35 with the earlier rule), and the window's
       edges, which no test reaches. Both are listed limits.
     - ``make test-demod-sweep`` with ``abut_det_reps``, ``short_abut``,
       ``short_abut_reps``, ``enable_inside_abut`` and ``late_detect``,
       ``make dm-test-detect``, ``make dm-test-ctrl``, the control's proof
       and cover of ``make formal``, the
       sixteen follow-on runs of ``make dmfer`` with ``--acquire 1``, and
       the demodulator's targets of ``make pnr``. The review's probes and
       testbench copies, and the model probes of the limits, were run
       outside the make targets and are not part of the project.
