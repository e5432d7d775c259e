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
