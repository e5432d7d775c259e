Microarchitecture
=================

The decoder processes one layer a clock. A layer touches one symbol in every
column block, so each column block has its own variable-node lane and all lanes
work on the same layer in the same cycle. Within a block row the circulants are
permutations, so the Z layers of a block row touch disjoint symbols and issue
back to back. Read-after-write hazards arise only at block-row boundaries,
where the sequencer stalls for at most D = 6 cycles.

Both variants are built from one source. The package ``fk_cfg_pkg`` has one
file per variant, and the file lists ``rtl/fk_gf32.f`` and ``rtl/fk_gf64.f``
select it. ``fk_pkg`` holds the widths, the packed structs shared between
units and the field tables, which are computed at elaboration from the
primitive polynomial.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Contents
   * - Reset
     - ``fk_reset_sync``
     - Asynchronous assertion, synchronous release, and ``ports_open``, which
       rises one cycle after the internal reset is released.
   * - Ingest
     - ``fk_ingest``
     - AXI4-Stream slave, frame length check, beat register, two input slots
       banked by column block, first-touch read port delivering Nb LLR vectors
       a layer, formed and multiplied by h.
   * - Sequencer
     - ``fk_seq``
     - APB4 slave and registers, two code slots, frame ring, layer issue,
       per-lane addresses, hazard scoreboard.
   * - Descriptor pipeline
     - ``fk_desc_pipe``
     - Registers that carry the layer descriptor from S0 to the later stages.
   * - Variable-node lane
     - ``fk_vn_lane`` (Nb max)
     - Old C2V recovery, subtraction, 1-MF, normalization, N2D, clip and
       0.75 scale.
   * - C2V recovery
     - ``fk_c2v_recover``
     - The recovery rule of the decoding-algorithm chapter, with the code
       slot's RECOVER offset, shared by the lanes and the update so both sides
       use the same arithmetic.
   * - Check node
     - ``fk_cn_unit``
     - theta, two-stage 2-MF, L-MF, compressor, z*.
   * - CN message store
     - ``fk_cn_store``
     - One CN message per row of H, two-port memory.
   * - LLR update
     - ``fk_llr_update``
     - D2N, V2C delay line, update units, banked a posteriori memory.
   * - Termination and output
     - ``fk_term_out``
     - Valid-layer counter, stop and squash, hard decisions, two decision
       arrays, inverse multiply, output packing, status beat, output register
       slice.

Wrappers ``fk_ram_1r1w`` and ``fk_ram_1p`` hide the SRAM macros of the CN
store and the gf64 input slots. The other arrays are flops by choice: the a
posteriori memory because its read register must take a write made at the same
edge, which the seven-edge hazard spacing relies on, and the decision arrays,
gf32 input slots and code slots because several units read them in parallel.

Layer pipeline
--------------

The sequencer issues a descriptor (``layer_desc_t``) in S0. The pipeline after
S0 never stalls. Signal names end in the stage in which they are valid.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - S0
     - Issue after the scoreboard check. CN store read data registered at
       the end of S0. First-touch and a posteriori read addresses registered
       at the end of S0, the first-touch bank entry also as a one-hot select.
   * - S1
     - Old C2V recovery per lane. First-touch LLRs formed and
       multiplied by h. A posteriori read, registered at the end of S1 with the
       write of that edge forwarded.
   * - S2
     - A posteriori data, or first-touch data on a first-touch layer.
       Subtraction, 1-MF compares and select.
   * - S3
     - Normalization, saturation at 127, N2D, clip at 63 and 0.75 scale.
       Lane outputs registered at the end of S3.
   * - S4
     - theta, 2-MF first stage. Decision array read and comparison with the
       reference symbols for the layer validity. D2N of the unscaled V2C for
       the update.
   * - S5
     - 2-MF second stage. L-MF ranking: pairwise compares of the m1 values
       and partial counts of the symbols ahead of each. Valid-layer counter
       and stop.
   * - S6
     - L-MF ranks and selection of the L symbols of rank 0 to L - 1.
       Compressor candidates: pair symbols, legality and duplicate tests.
   * - S7
     - Compressor entry slots and m1 look-up, z*. CN store write and the
       observation point.
   * - S8
     - New C2V, recovered with z* = z_j + theta of each lane and so already
       in the normal domain, and update clamped at 127. A posteriori write at
       the end of S8 and the observation point.
   * - S9
     - Hard decision, first half of the argmin.
   * - S10
     - Hard decision, second half of the argmin. Decision array write at the
       end of S10.

Variable-node lane
------------------

The recovery offset of the old message is RECOVER of the slot named by the S1
descriptor's ``code_slot``, and the update takes it from the S8 descriptor in
the same way. Both read the slot register itself and no copy travels with the
descriptor. RECOVER can be written only while its slot is neither VALID nor
busy, so it holds still from a frame's first beat to its status beat, and
every layer of the frame sees the value the frame started with. A nonzero
offset puts an adder with its saturation and a compare with E_L ahead of the
per-symbol select in S1 and S8. The compare is made on I_L + c + (63 - E_L)
and so runs beside the adder. The value outside the entries is formed from the
stored fields and not from entry L's value, and it is the last input of the
per-symbol select.

The lane carries Q(a) as L(a) + (MSG_MAX - R_old(a)), which is never negative
and orders the symbols as Q does. The old message term MSG_MAX - R_old is
registered at the end of S1, together with the lane's own copy of the
first-touch flag. The flag chooses the LLR source in S2, and the copy keeps
that select off the shared descriptor pipe, which fans out to every lane.

The 1-MF splits the q symbols into groups of eight. In S2 each group compares
all pairs of its members at once and selects its minimum one-hot, and the
group minima are then compared in the same way. The winner among the groups
selects the least group minimum and the reference symbol, which are registered
at the end of S2 with the q values of Q. In every compare a tie goes to the
lower index, so the reference symbol is the smallest symbol at the minimum.

S3 subtracts the least value from each of the q values, saturates the result
at LLR_MAX (127) and permutes the 7-bit values Q' into the delta domain. The
permuted vector is registered as the update's V2C (``vn_llr_v2c_s4``). The
check node's input saturates each permuted value at MSG_MAX (63) and scales it
by 0.75, rounded half up, to at most 47 (``vn_cn_v2c_s4``). A saturation acts
on each value alone, so it gives the same result before or after the
permutation, and one 7-bit permutation serves both outputs. A second 6-bit
permutation of values clipped before it would leave one OR gate out of the
path to the scale's adder, at the cost of 6 q log2(q) more 2:1 multiplexers a
lane, against q log2(q) multiplexers and 6 q OR gates for the single 7-bit
permutation. The lane's critical stage is S2, not S3, so S3 takes the single
permutation.

Check-node unit
---------------

The 2-MF finds, for each nonzero symbol, the least V2C value over the enabled
lanes (m1), its lane and the second least value (m2). S4 runs a tree of
matches over the lanes: four-way matches, and an eight-way match at the top
where the lane index has an odd number of bits (gf32). Every match compares
all pairs of its inputs at once and passes on its winner, together with the
runner-up of every match on the winner's path. A smaller value ranks ahead,
and a tie goes to the lower lane. The
enabled lanes are always the lowest ones, so a group of lanes is live exactly
when its first lane is enabled, and the enables enter each compare at its
output. S5 takes the least runner-up on the winner's path as m2.

The L-MF ranks a symbol by the number of symbols ahead of it by (m1, symbol),
saturated at L. S5 compares all pairs and counts the symbols ahead in four
ranges of the field, each count saturated at L. S6 adds the four counts and
selects the symbols of rank 0 to L - 1.

The compressor builds its candidate list in S6 from the selected symbols: the
pair symbols, their legality (distinct lanes) and the tests against earlier
candidates, registered as one valid flag per candidate. Because the L-MF
symbols are distinct and nonzero, two single symbols never repeat each other,
nor do two pairs with a common member, nor a pair and one of its members, and
those tests are not built. S7 counts the entry slot
of each valid candidate, looks up m1 of the pair symbols and drives the store
write.

LLR update
----------

In S4 each lane's V2C is permuted back to the normal domain (D2N), so that
the delay line carries Q'_j(a) in the order of the memory. The delay line
registers the 7-bit vector and the reference symbol of every lane at the ends
of S4 to S7, each stage enabled by the lane's own enable, and S8 reads the
last stage. It holds 4 x Nb max x q x 7 bits. Q' of 7 bits adds 4 x Nb max x q
registers to what a 6-bit Q' needed, and the lane outputs another Nb max x q:

.. list-table::
   :header-rows: 1

   * - Registers added by the 7-bit Q'
     - gf32
     - gf64
   * - Delay line, 4 x Nb max x q
     - 3,840
     - 4,096
   * - Lane output ``vn_llr_v2c_s4``, Nb max x q
     - 960
     - 1,024

S8 recovers the new C2V of each lane, at most 47 + c for a recovery offset c,
and adds Q'. The sum is 8 bits wide and is saturated at LLR_MAX (127) before
the write, because Q' of a symbol far from the reference can be 127 itself.
The observation point ``llr_term_write_s8`` carries the written 7-bit values.

Inter-unit signals
------------------

The top ``fk_nbldpc`` connects the units by name. The signals and the stage in
which each is valid:

.. list-table::
   :header-rows: 1

   * - Signal
     - Type
     - From, to
     - Meaning
   * - ``seq_all_code_slots``
     - ``code_slot_t [1:0]``
     - seq, all
     - Code slot tables, read by every unit for its own frame.
   * - ``seq_all_recover``
     - ``recover_t [1:0]``
     - seq, VN lanes and LLR update
     - RECOVER of both code slots, selected by the descriptor's
       ``code_slot`` in S1 and S8.
   * - ``ingest_seq_start``
     - ``frame_start_t``
     - ingest, seq
     - Valid in the cycle a tlast beat is accepted.
   * - ``seq_ingest_start_ok``
     - logic
     - seq, ingest
     - Registered. A tlast beat may be accepted in this cycle.
   * - ``ingest_seq_first_valid``, ``_slot``
     - logic
     - ingest, seq
     - A first beat was accepted for a VALID code slot, so that slot becomes
       busy.
   * - ``seq_ingest_release_valid``, ``_slot``
     - logic
     - seq, ingest
     - A decoded frame's input slot is free.
   * - ``seq_pipe_desc_s0``
     - ``layer_desc_t``
     - seq, all
     - Issued layer. ``valid`` low in a stall.
   * - ``seq_store_read_ahead``
     - ``store_read_t``
     - seq, store
     - CN store read for the next cycle's candidate, from the candidate's
       next state. ``valid`` whenever there is a candidate in the next cycle,
       in a stall too. The read is used only if that candidate issues.
   * - ``pipe_all_desc_sK``
     - ``layer_desc_t``
     - pipe, all
     - The descriptor K cycles after issue.
   * - ``store_vn_msg_s1``
     - ``cn_msg_t``
     - store, lanes
     - Old message. Not meaningful in iteration 0.
   * - ``ingest_vn_llr_s2``
     - ``llr_vec_t [Nb max]``
     - ingest, lanes
     - First-touch LLRs of y, for a first-touch layer.
   * - ``llr_vn_post_s2``
     - ``llr_vec_t [Nb max]``
     - update, lanes
     - Stored a posteriori LLRs.
   * - ``vn_all_zref_s4``
     - ``sym_t [Nb max]``
     - lanes, all
     - Reference symbols z_j.
   * - ``vn_cn_v2c_s4``
     - ``msg_vec_t [Nb max]``
     - lanes, CN
     - Delta-domain V2C clipped at 63 and scaled, entry 0 zero.
   * - ``vn_llr_v2c_s4``
     - ``llr_vec_t [Nb max]``
     - lanes, update
     - Delta-domain Q' of 7 bits, unscaled, saturated at 127, entry 0 zero.
   * - ``cn_term_theta_s4``
     - ``sym_t``
     - CN, term
     - theta of the layer in S4.
   * - ``cn_all_write_s7``
     - ``cn_write_t``
     - CN, store and update
     - New message and theta. ``valid`` only for a live layer.
   * - ``llr_term_write_s8``
     - ``llr_write_t``
     - update, term
     - Write-back. ``valid`` only for a live layer.
   * - ``term_all_stops``
     - ``stop_table_t``
     - term, all
     - Registered stop state per frame tag.
   * - ``seq_term_frame``
     - ``frame_info_t``
     - seq, term
     - Frame start, with the values sampled for it. ``tau`` is already
       min(TAU, M).
   * - ``term_seq_done``
     - ``frame_done_t``
     - term, seq
     - A status beat was accepted.

Values on disabled lanes (at and above the frame's Nb) are don't-care on every
lane vector, and every consumer masks them with ``lane_en``.

Hazards and scoreboard
----------------------

Lane j of layer (b, r) addresses symbol (r + s[b][j]) mod Z of column block j.
The a posteriori memory is a flop array. A lane's entry is read in S1, through
the address that the descriptor pipe registered at the end of S0, and
registered at the end of S1. A write to the same entry at that edge is taken
into the read register in place of the stored word, so the read register holds
what the entry holds after the edge. From a layer's read edge (end of S1) to its
write edge (end of S8) there are seven edges, so a layer issued seven cycles
after a writer takes the written value through the forwarding, and one issued
later reads it from the entry. The scoreboard keeps the lane addresses and
enables of the layers in S1 to S6 and holds the issue stage while any enabled
lane of the next layer matches one of them. First-touch layers read no stored
LLR and never stall. The same spacing covers the decision arrays. A
writer writes its decisions at the end of its S10, and a layer issued seven
cycles later reads them in its S4, which is the next cycle.

Frames, tags and the squash
---------------------------

Frames move in order through the two input slots, a two-entry frame ring in
the sequencer and the two decision arrays. The ring index is the frame tag,
which every descriptor carries. The termination unit compares a layer with
the decisions in S4, updates the valid-layer counter in S5 and decides there
whether the layer ends its frame. The decision is registered in
``term_all_stops`` and visible from S6 of that layer. A layer whose tag has
stopped at an earlier layer index is dead (``layer_live`` in ``fk_pkg``): it
writes neither the CN store, nor the a posteriori memory, nor the decision
arrays, and the counter ignores it. When the stop becomes visible, every
younger layer of the frame is in S5 or earlier, so the counter sees it before
the layer's update and the squash before the layer's CN store write in S7.
Let c_t be the cycle in which the terminating layer issues. The stop is
registered at the end of c_t + 5, and in c_t + 6 the sequencer sees it and
issues no further layer of the frame. Up to five layers issued after the
terminating layer are dead. ``seq_ingest_start_ok`` is registered and rises in
c_t + 7, so a tlast beat of the next frame that is already waiting is accepted
in c_t + 7 and that frame's first layer issues A cycles later (Latency, in
the interface chapter). A frame that is not decoded takes a ring entry and a
decision array with no layers, so its status beat keeps its place.

Stream ports
------------

The output stream reads one decision bank a cycle, divides by h and packs the
symbols into beats. A two-entry register slice drives ``m_axis_tvalid``,
``m_axis_tdata``, ``m_axis_tuser`` and ``m_axis_tlast`` from flops. Its main
register takes the packed beat directly when it is empty or taken, and a beat
that arrives while the port is held waits in the skid register. The stages
before the slice stop on the skid register being full and do not depend on
``m_axis_tready``.

The accepted status beat reaches the sequencer as ``term_seq_done`` in the
same cycle, because the slot release and the frame counters must take effect
in the next cycle. Outside the slice the handshake reaches only the registers
in the table below, each through an AND gate and a select, and no carry chain.
Each of FRAMES_IN, FRAMES_OUT, FRAMES_CONV and FRAMES_ERR is kept as a base
register and a base + 1 register, and a step register records the event. In
the next cycle the step selects base + 1 as the counter value, which is read
over APB and loaded into the base register while the value + 1 is loaded into
the other. The carry out of the low 16 bits is kept in a register as well, so
the longest carry chain has 16 bits. The busy count of a code slot is likewise kept one cycle behind,
and the registered first beat and status beat are applied to it before the
compare with zero.

.. list-table::
   :header-rows: 1

   * - Register
     - Unit
     - Changed by
   * - ``held``, ``complete``, ``issued``
     - termination and output
     - Status beat accepted, for its tag.
   * - ``count_step``
     - sequencer
     - Status beat accepted (FRAMES_OUT, FRAMES_CONV, FRAMES_ERR) or tlast beat
       accepted (FRAMES_IN).
   * - ``busy_up_q``, ``busy_down_q``
     - sequencer
     - First beat accepted, status beat accepted.
   * - ``error_flags``
     - sequencer
     - tlast beat accepted.
   * - ``ring_count``, ``seq_ingest_start_ok``
     - sequencer
     - tlast beat or status beat accepted, selecting among values prepared
       from the registers.

The input side keeps ``s_axis_tready`` combinational, because a beat with
``s_axis_tlast`` high is refused in the same cycle while the frame cannot
start. On gf32 an accepted beat is held in a register and written to its input
slot in the next cycle, well before the first-touch read in S1 of the first
layer, START_DELAY + 1 cycles after the tlast beat. On gf64 the beat enters the
metric pipeline of the input slots. The handshake thus enables only that
register, the frame state and the registers of the table above, not the slot
array.

Memories
--------

.. list-table::
   :header-rows: 1

   * - Memory
     - Organization
     - gf32
     - gf64
   * - Input slots
     - 2 slots x Nb max banks of Z entries. gf32 keeps the five bit LLRs,
       gf64 keeps 64 normalized metrics already multiplied by h.
     - flops, 2 x 30 x 31 x 30 bits
     - single-port macros, 2 x 16 x 63 x 384 bits
   * - A posteriori
     - Nb max banks of Z vectors of q 7-bit LLRs, one read and one write a
       cycle
     - flops, 30 x 31 x 224 bits
     - flops, 16 x 63 x 448 bits
   * - CN store
     - M max words of ``cn_msg_t``
     - two-port macros, 124 x 258 bits
     - two-port macros, 252 x 304 bits
   * - Decision arrays
     - 2 x Nb max banks of Z symbols
     - flops, 2 x 4,650 bits
     - flops, 2 x 6,048 bits
   * - Code slots
     - 2 x ``code_slot_t``, read by several units at once
     - flops, 2 x 5,262 bits
     - flops, 2 x 6,444 bits

The code slot tables SHIFT and MULT have no reset and keep their contents
through it, so their write enable and data come from flops without reset
alone. The sequencer accepts or refuses a table write at the end of its access
phase, as for every register, and posts an accepted one to ``table_write_q``.
At the same edge it copies the address and data of the request, as the
request registers held them since the setup phase, into ``table_slot_q``,
``table_brow_q``, ``table_lane_q``, ``table_index_q`` and ``table_data_q``,
and the entry is written from these at the next edge. A fall of ``rst_n``
at the accepting edge reaches ``table_write_q`` through ``pready`` and the
slot locks and can leave it metastable, but it reaches no table flop. The
flop has the cycle, less its path to the tables' enables, to settle. A
master whose address and data change with the same reset cannot disturb the
copies either, because they take the values from before that edge. A read
set up in the cycle after the write returns the posted value
(``table_forward_q``). No frame reads a table in that cycle, because a table
write is accepted only while its slot is neither VALID nor busy, and VALID is
set by a later transfer.

The CN store's macros take 5.3 ns from the clock to their read data at the
slow corner, which leaves too little of S1 for the old message's recovery in
the lanes. The store therefore reads one cycle ahead and registers the data at
the end of S0. The sequencer gives it the candidate's next state as the read
address, so the read made at the edge that starts S0 is that of the layer in
S0. A held candidate is read again in every cycle of the stall, and only the
read before the issuing cycle is used. Within a frame the store reads row m at
the edge before S0 and writes it at the end of S7 of the same layer one
iteration earlier, at least M - 8 cycles apart. The two ports can meet on one
address only when a new frame's iteration-0 read coincides with the previous
frame's last writes, and iteration 0 ignores what it reads.

Observation points
------------------

Two internal interfaces are documented for the testbench. Monitors bind to
them in ``fk_nbldpc``.

.. list-table::
   :header-rows: 1

   * - Point
     - Signal
     - Contents
   * - CN store write
     - ``cn_all_write_s7``
     - tag, layer index t, row, theta and the stored message, for every live
       layer
   * - A posteriori write-back
     - ``llr_term_write_s8``
     - tag, layer index t, lane enables, lane addresses, z_j and L_new,j for
       every lane, for every live layer
