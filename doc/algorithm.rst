Decoding algorithm
==================

This chapter defines the arithmetic of the decoder bit for bit. The C reference
model implements it directly, and the RTL must produce the same CN messages,
a posteriori write-backs, decisions and status for every frame. The algorithm
is the modified trellis min-max decoder of the modified trellis min-max decoder
paper (Sections II-B and III), with the choices that the paper leaves open
fixed here.

Field and code
--------------

Field elements are integers 0 to q-1 whose bits are the coefficients of a
polynomial over GF(2). Addition is bitwise XOR, written ``+`` below for field
symbols. The primitive element is alpha = x, and the primitive polynomials are
those of the galois package for each field.

.. list-table::
   :header-rows: 1

   * - Constant
     - gf32
     - gf64
   * - Field, primitive polynomial
     - GF(32), x^5 + x^2 + 1
     - GF(64), x^6 + x^4 + x^3 + x + 1
   * - Circulant size Z
     - 31
     - 63
   * - Column blocks Nb
     - 4 to 30
     - 4 to 16
   * - Block rows Mb
     - 3 or 4
     - 2, 3 or 4
   * - Compressed entries L
     - 4
     - 8

A code has N = Nb x Z columns and M = Mb x Z rows. Column n = j x Z + c
belongs to column block j. Every circulant is a shifted identity: row
m = b x Z + r of block row b connects to column j x Z + ((r + s[b][j]) mod Z)
in every column block j, where s[b][j] is the shift. Every column n has one
nonzero multiplier h_n, the same in every block row, so row m of H holds h_n at
its Nb connected columns. A codeword x satisfies, for every row m, the sum over
its connected columns of h_n x_n = 0.

The decoder works on y_n = h_n x_n, for which every check is a plain XOR of Nb
symbols. Multiplying an LLR vector by h moves the entry of symbol a to symbol
h a. The output multiplies each decision by h_n^-1.

Channel values
--------------

The a posteriori LLR of a symbol is a vector L(a), a = 0 to q-1, of 7-bit
unsigned values. Smaller means more likely.

gf32 takes five signed 6-bit bit LLRs per symbol, lambda_k for bit k of the
symbol value (k = 0 is the least significant bit), two's complement, positive
for a 0 bit. The value -32 is used as -31. With d_k = 1 where lambda_k < 0,
the channel LLR of x_n is

    L_x(a) = min(127, sum over k where bit k of a differs from d_k of abs(lambda_k))

gf64 takes 64 unsigned 6-bit metrics per symbol, mu(a) for symbol value a,
larger for a more likely symbol, as an orthogonal demodulator's correlator
magnitudes are. The channel LLR of x_n is L_x(a) = max over b of mu(b) - mu(a).

The channel LLR of y_n is L_y(h_n a) = L_x(a). Each symbol takes L_y on its
first touch, which is in block row 0 of iteration 0. The scale at which the
demodulator supplies lambda_k and mu(a) is given in the interface
specification, section Input stream. For gf32 it is three times the bit LLR.

Schedule
--------

A layer is one row of H. Layers are processed in the order iteration i
(0 to Imax - 1), block row b (0 to Mb - 1), row r (0 to Z - 1). The layer index
within a frame is t = i x M + b x Z + r. Lane j of layer (b, r) handles symbol
n_j = j x Z + ((r + s[b][j]) mod Z), for j = 0 to Nb - 1.

Each layer keeps one compressed CN message, written when the layer is processed
and read back as the old message when the same row is processed in the next
iteration. In iteration 0 the old message is empty: R_old is zero for every
lane and symbol.

Variable-node step
------------------

For every lane j, with L_j the current a posteriori LLR of n_j (its channel LLR
on first touch) and R_old,j the C2V message recovered from the old message:

1. Q_j(a) = L_j(a) - R_old,j(a), a signed value.
2. The reference symbol z_j is the smallest a at which Q_j(a) is minimal.
3. Q'_j(a) = min(127, Q_j(a) - Q_j(z_j)), 7 bits unsigned. Q'_j(z_j) is zero.
4. In the delta domain, Qd_j(e) = Q'_j(e + z_j). Qd_j(0) is zero.
5. The CN input is Qs_j(e) = (3 min(63, Qd_j(e)) + 2) >> 2, which clips the
   V2C value to a 6-bit message and applies the 0.75 scale rounded half up.
   Its largest value is 47.

Q'_j, unscaled and of 7 bits, is what the LLR update adds to. Only the CN
input is clipped to 6 bits and scaled. A Q' clipped at 63 for the update as
well would drop the channel value and the other block rows' messages from a
saturated a posteriori value, and a failed frame could then end with every
decision wrong (section Sources of the error-rate loss).

Check-node step
---------------

theta is the XOR of z_j over the Nb lanes.

Two-minimum finder. For every nonzero delta symbol e and over the Nb lanes,
m1(e) is the minimum of Qs_j(e), p(e) is the smallest lane index j that attains
it, and m2(e) is the minimum of Qs_j(e) over the lanes j other than p(e).

L-minimum finder. The q - 1 nonzero symbols are ordered by the key
(m1(e), e), ascending. The first L of them are beta_1 to beta_L, and
m1_k = m1(beta_k), p_k = p(beta_k).

Candidate table. Each candidate has a symbol, an intrinsic value I, an
extrinsic value E and two lane positions (pa, pb):

* the one-deviation candidate k has symbol beta_k, I = m1_k, E = m2(beta_k)
  and pa = pb = p_k. It is always legal.
* the two-deviation candidate (k, l), k > l, has symbol beta_k + beta_l,
  I = m1_k, E = m1(beta_k + beta_l), pa = p_k and pb = p_l. It is legal only
  if p_k differs from p_l. E follows the modified trellis min-max decoder
  paper (Section II-B) and is taken from m1 even where p(beta_k + beta_l) is
  p_k or p_l, so that lane then receives a value from its own input.

The candidates are listed in priority order:

.. list-table::
   :header-rows: 1

   * - L
     - Candidate list
   * - 4
     - 1, 2, (2, 1), 3, 4
   * - 8
     - 1, 2, (2, 1), 3, (3, 1), (3, 2), 4, 5, 6, 7, 8

A candidate is valid when it is legal and no earlier legal candidate in the
list has the same symbol. The compressed message holds the first L valid
candidates, in list order, as entries 1 to L with symbols e_1 to e_L. Because
the one-deviation candidates 1 to L have distinct symbols and are always legal,
there are always at least L valid candidates. An earlier legal candidate of the
same symbol is itself valid or repeats a valid one, so this test is the same as
comparing with the entries already chosen, and it needs no chain of decisions.
For every entry E is at least I.

For L = 4 this is the paper's rule: entry 3 is (2, 1) when p_1 differs from p_2
and candidate 3 otherwise, and entry 4 is candidate 3 unless it is already
used or repeats the symbol of (2, 1), and candidate 4 otherwise.

Stored message. The CN message of a layer holds, for i = 1 to L, the symbol
e_i, I_i, E_i, pa_i and pb_i, and for every lane j the inverse reference symbol
z*_j = z_j + theta. Lanes at and above Nb hold z* = 0. The transformed set
S_L = {e_i + theta} is what the delta-domain update compares against. theta
itself is not stored.

C2V recovery
------------

Both the old message (variable-node step) and the new message (LLR update) are
expanded by the same rule. For lane j and normal-domain symbol a:

* R_j(a) = 0 where a = z*_j;
* R_j(a) = E_i where a = e_i + z*_j and j is pa_i or pb_i;
* R_j(a) = I_i where a = e_i + z*_j and j is neither;
* for every other a, R_j(a) = V_j, the value of the symbols outside S_L.

The symbols e_i are nonzero and distinct, so exactly one case applies. In the
delta domain of lane j's V2C message, the same rule reads: zero at theta, I or
E at e_i + theta, and V_j elsewhere, which is the same selection for every
lane.

V_j depends on the recovery offset c of the frame's code slot (register
RECOVER, 0 to 7):

* c = 0: V_j is the value that entry L gives lane j, E_L where j is pa_L or
  pb_L, and I_L otherwise.
* c from 1 to 7: V_j = min(63, I_L + c), lowered to E_L where j is pa_L or
  pb_L and E_L is smaller. I_L is a scaled V2C value and so at most 47, so
  the bound at 63 never acts.

The offset belongs to the code and is written with its tables. The code tables
carry it as ``recover_offset``, and a table without the key has c = 0.

.. list-table:: Recovery offset of each code
   :header-rows: 1

   * - Code table
     - q
     - Nb x Mb
     - c
   * - ``codes/r087.json``
     - 32
     - 30 x 4
     - 2
   * - ``codes/r090.json``
     - 32
     - 30 x 3
     - 3
   * - ``codes/small32.json``
     - 32
     - 4 x 3
     - 0
   * - ``codes/r075.json``
     - 64
     - 16 x 4
     - 1
   * - ``codes/r087q64.json``
     - 64
     - 16 x 2
     - 0
   * - ``codes/small64.json``
     - 64
     - 4 x 2
     - 3
   * - ``dv/tests/cases/gf32/full.json``
     - 32
     - 30 x 4
     - 2
   * - ``dv/tests/cases/gf32/stall.json``
     - 32
     - 30 x 4
     - 2
   * - ``dv/tests/cases/gf32/mid.json``
     - 32
     - 17 x 3
     - 4
   * - ``dv/tests/cases/gf32/mid2.json``
     - 32
     - 11 x 4
     - 3
   * - ``dv/tests/cases/gf32/small.json``
     - 32
     - 4 x 3
     - 0
   * - ``dv/tests/cases/gf32/last.json``
     - 32
     - 4 x 3
     - 0
   * - ``dv/tests/cases/hazard32.json``
     - 32
     - 4 x 3
     - 0
   * - ``dv/tests/cases/gf64/full.json``
     - 64
     - 16 x 4
     - 1
   * - ``dv/tests/cases/gf64/stall.json``
     - 64
     - 16 x 4
     - 1
   * - ``dv/tests/cases/gf64/m2/full.json``
     - 64
     - 16 x 2
     - 0
   * - ``dv/tests/cases/gf64/mid.json``
     - 64
     - 9 x 4
     - 1
   * - ``dv/tests/cases/gf64/mid2.json``
     - 64
     - 9 x 3
     - 0
   * - ``dv/tests/cases/gf64/small.json``
     - 64
     - 4 x 2
     - 3
   * - ``dv/tests/cases/gf64/last.json``
     - 64
     - 4 x 2
     - 3

The modified trellis min-max decoder paper leaves the value outside S_L open
apart from a constant K, which it sets to E_L. One value for every lane (E_L
or I_L) decoded worse than entry L's per-lane value in the error-rate runs,
and I_L alone left an error floor on gf64. A constant added to the per-lane
value also decoded worse. These runs were made with Q' clipped at 63 for the
update as well (section Fixed-point choices).

The offset rule comes from the exact min-max value of the symbols outside
S_L, computed from the same scaled inputs and logged against I_L and E_L on
every layer after the first iteration of 500 frames, at 4.25 dB (gf32) and
1.25 dB (gf64). The logging was a temporary build of the model, with Q'
clipped at 63 for the update as well, and is not kept. Outside S_L the exact value exceeds I_L by 2.0 (gf32) and 0.5 (gf64) on
average at lanes other than pa_L and pb_L, and E_L exceeds it by 5.9 and 2.2 at
those lanes. With Q' of 7 bits for the update the rule decodes better than
entry L's value (c = 0) on most codes of three and four block rows, and worse
on the gf32 codes of four column blocks and the gf64 code of 16 x 2 blocks,
so the best offset depends on the code (section Recovery offset per code).

LLR update and hard decision
----------------------------

For every lane j, with R_new,j the recovery of the new message:

    L_new,j(a) = min(127, Q'_j(a) + R_new,j(a))

Q'_j is at most 127 and R_new,j at most 47 + c, so the clamp at 127 acts
where a symbol far from the reference meets a large message.

L_new,j is written back as the a posteriori LLR of n_j. The hard decision of
n_j is z_j if L_new,j(z_j) is minimal, and otherwise the smallest a at which
L_new,j(a) is minimal. Where theta is zero, R_new,j(z_j) = 0, so the decision
is z_j.

Termination
-----------

A layer is valid when theta = 0 and, for every lane j, z_j equals the hard
decision of n_j left by the layers before it. Layers in block row 0 of
iteration 0 pass the second test. The valid-layer counter starts at zero for
every frame:

    c_t = min(c_(t-1) + 1, tau) if layer t is valid, and 0 otherwise

where tau = min(TAU, M), sampled when the frame starts. Decoding stops after
layer t when c_t = tau and t >= Z - 1 (the frame converged), or when
t = Imax x M - 1. Layers after the terminating layer have no effect, so the
result equals sequential decoding stopped after it.

When a frame converges with tau = M, the last M layers were all valid and no
decision changed after its check was found satisfied, so every check holds
for the final decisions and the syndrome is zero.

Output
------

The decision for x_n is h_n^-1 times the hard decision of y_n. The status of
the frame gives the terminating layer t, the iterations started
floor(t / M) + 1, and whether it converged.

Floating-point reference decoder
--------------------------------

The error-rate runs compare the fixed-point decoder with a floating-point
min-max decoder that uses the same schedule, the same channel LLRs before
scaling and quantization, the 0.75 scale and uncompressed messages. Min-max
arithmetic is unchanged by a common scale, so the gf32 input scale of 3 does
not apply to it. For every lane, R_j(e)
is the exact minimum over all paths of Nb - 1 other lanes whose delta symbols
sum to e, of the largest scaled V2C value on the path. Its decision is the
argmin of the a posteriori LLR. It stops after the first iteration at whose
end these decisions satisfy every check, or after Imax iterations.

Sources of the error-rate loss
------------------------------

The loss against the floating-point decoder was split between the compression
of the CN message and the fixed-point arithmetic with the decoder variants of
the ``fer`` program (model README, section Decoder variants). Every variant
decodes the same frames, with codes ``codes/r087.json`` (gf32) and
``codes/r075.json`` (gf64), Imax = 8 and seed 1. The fixed-point runs of this
section were made with the old rule of the variable-node step, under which Q'
was clipped at 63 for the LLR update as well as toward the check node. The
floating-point runs do not depend on it.

.. list-table:: Decoders compared
   :header-rows: 1

   * - Row
     - Decoder
     - ``make fer`` variables
   * - 1
     - Floating point, exact messages, stopped on a zero syndrome
     - defaults, floating-point column
   * - 2
     - Floating point, compressed to L entries and recovered as in row 4
     - ``FER_FLOAT_CN=short FER_RECOVER=0``, floating-point column
   * - 3
     - Fixed point, exact messages over every symbol
     - ``FER_FIXED_CN=exact``, fixed-point column
   * - 4
     - Fixed point with entry L's per-lane value outside S_L (c = 0)
     - ``FER_RECOVER=0``, fixed-point column
   * - 5
     - Row 1 stopped by the valid-layer counter with tau = M
     - ``FER_FIXED_CN=none FER_FLOAT_TAU=124`` (gf32)
   * - 6
     - Fixed point with the offset rule of section C2V recovery, c = 2 (gf32)
       and c = 1 (gf64)
     - ``FER_RECOVER=2`` (gf32), ``FER_RECOVER=1`` (gf64)

Rows 2 and 4 use entry L's per-lane value outside S_L. Row 6 ran a build of
the model with the offset rule before it took an offset per code, which
decodes as ``FER_RECOVER`` does now. Rows 1 to 4 used ``--ebn0 4.0,4.25,4.5``
(gf32) and ``--ebn0 1.0,1.25,1.5`` (gf64), row 5 ``--ebn0 4.25`` and row 6
``--ebn0 4.25,4.5`` with ``--float 0``. The frames of a point depend on its place in the list, so
rows 5 and 6 decode other frames than rows 1 to 4 at the same Eb/N0.

.. list-table:: gf32, 20,000 frames a point
   :header-rows: 1

   * - Row
     - FER at 4.0, 4.25, 4.5 dB
     - FER 1e-2
     - Iterations a frame at 4.0, 4.25, 4.5 dB
   * - 1
     - 0.0773, 0.0020, 0
     - 4.14 dB
     - 4.00, 2.51, 2.01
   * - 2
     - 0.515, 0.0756, 0.00145
     - 4.38 dB
     - 6.71, 4.25, 2.68
   * - 3
     - 0.0877, 0.00255, 0.00015
     - 4.15 dB
     - 5.06, 3.61, 3.06
   * - 4
     - 0.543, 0.0808, 0.0016
     - 4.38 dB
     - 7.22, 5.23, 3.72
   * - 5
     - not run, 0.00155, not run
     - not run
     - not run, 3.57, not run
   * - 6
     - not run, 0.0230, 0.00105
     - 4.32 dB
     - not run, 4.34, 3.33

On gf32 the compression accounts for the whole loss. The fixed-point choices
without compression (row 3) cross FER 1e-2 0.01 dB after floating point, and
the compressed floating-point decoder (row 2) as late as the specified one
(row 4). At 4.25 dB the valid-layer stop with tau = M adds 1.06 iterations
to the floating-point decoder (row 5 against row 1), the fixed-point
arithmetic 0.04 more (row 3 against row 5) and the compression 1.6 (row 4
against row 3). The offset
rule removed 0.9 of those 1.6 iterations and 0.06 dB of the 0.23 dB that the
compression lost (row 6 against row 4).

.. list-table:: gf64, frames a point as given
   :header-rows: 1

   * - Row
     - FER at 1.0, 1.25, 1.5 dB
     - FER 1e-2
     - Iterations a frame at 1.0, 1.25, 1.5 dB
   * - 1
     - 20,000 frames (``make fer``): not kept
     - 1.08 dB
     - not kept
   * - 2
     - 1,000 frames: 0.573, 0.026, 0
     - between 1.25 and 1.5 dB
     - 7.27, 4.48, 2.88
   * - 3
     - 1,000 frames: 0.310, 0.007, 0
     - 1.23 dB
     - 6.88, 4.55, 3.46
   * - 4
     - 20,000 frames (``make fer``): not kept
     - 1.43 dB
     - not kept
   * - 6
     - 10,000 frames: not run, 0.0461, 0.0019
     - 1.37 dB
     - not run, 5.13, 3.70

On gf64 both parts lose. The fixed-point choices without compression (row 3)
cross FER 1e-2 about 0.15 dB after floating point, and the compression with
entry L's per-lane value 0.20 dB more (row 4 against row 3). The offset rule
left 0.14 dB (row 6 against row 3). Rows 1 and 4 come from a ``make fer`` run
whose per-point figures were not kept,
and rows 2 and 3 rest on 1,000 frames a point, so the gf64 split is coarser
than the gf32 one. Row 5 was not run for gf64. The crossings of the
fixed-point decoder with the current rule are given in section Recovery
offset per code.

The compression loses through the value of the symbols outside S_L. A probe
build of the model that used the exact min-max value outside S_L and the
recovered values inside it lost 4 of 2,000 frames at 4.25 dB, against 147
with the recovered values everywhere (fixed point). At 4.5 dB both lost 3.
This led to the offset rule of section C2V recovery.

Under the old rule a failed frame could end with far more decisions wrong
than the channel gave, up to every one. Once a frame is nearly decoded almost
every Q' is clipped, so an a posteriori value held 63 and the last layer's
message, and no longer the channel value or the other block rows' messages.
When a layer then subtracted its own old message, a competitor could fall
below the decided symbol, the decision and reference symbol turned, and the
wrong symbol weakened its checks, which turned more symbols in the following
layers. In a frame of the chain testbench at 1.6 dB every decision was right
after iteration 5, block row 0, and the first turn came at layer 1,325
(L(9) = 22 against the layer's own R(9) = 26). The second burst at 1.4 dB of
the demodulator model's self-test (``make dm-model-test``) ended with all
1,008 decisions wrong at c = 1. Of the gf64 frames that failed in
``make fer VARIANT=gf64 EBN0=1.0,1.25,1.5 FRAMES=2000 FER_FLOAT=0
FER_RUNAWAY=1`` at c = 0, 0 of 1,660 at 1.0 dB, 8 of 304 at 1.25 dB and 8 of
11 at 1.5 dB ended with every decision wrong, against 2, 11 and 5 at c = 1,
and gf32 ran away on one failed frame at each of 4.25 and 4.5 dB. The counts
of frames with over half of the decisions wrong and with more wrong than the
channel were not recorded for the old rule.

With Q' of 7 bits for the update the same counts were made again, at c = 0
and c = 1 on gf64 and at c = 2 and c = 0 on gf32. No failed frame ended with
every decision wrong or with more than half of them wrong. A frame is worse
than the channel when it has more wrong decisions than the hard decisions of
its channel values alone.

.. list-table:: Failed frames with Q' of 7 bits for the update, 2,000 frames a point
   :header-rows: 1

   * - Build, offset
     - Eb/N0
     - Failed
     - All wrong
     - Over half wrong
     - Worse than the channel
     - All wrong, old rule
   * - gf64, c = 0
     - 1.0, 1.25, 1.5 dB
     - 1,625, 230, 1
     - 0, 0, 0
     - 0, 0, 0
     - 152, 2, 0
     - 0, 8, 8
   * - gf64, c = 1
     - 1.0, 1.25, 1.5 dB
     - 1,266, 45, 0
     - 0, 0, 0
     - 0, 0, 0
     - 316, 1, 0
     - 2, 11, 5
   * - gf32, c = 2
     - 4.25, 4.5 dB
     - 34, 2
     - 0, 0
     - 0, 0
     - 0, 0
     - 1, 1 (offset not recorded)
   * - gf32, c = 0
     - 4.25, 4.5 dB
     - 146, 3
     - 0, 0
     - 0, 0
     - 3, 0
     - as above
   * - gf64, floating point
     - 1.0 dB
     - 96
     - 0
     - 0
     - 0
     - 0

The runs were ``make fer VARIANT=gf64 EBN0=1.0,1.25,1.5 FRAMES=2000
FER_FLOAT=0 FER_RUNAWAY=1 FER_RECOVER=c``, ``make fer VARIANT=gf32
EBN0=4.25,4.5 FRAMES=2000 FER_FLOAT=0 FER_RUNAWAY=1 FER_RECOVER=c`` and, for
the floating-point decoder, ``make fer VARIANT=gf64 EBN0=1.0 FRAMES=2000
FER_FIXED_CN=none FER_RUNAWAY=1``, which decodes the same frames at 1.0 dB.
The old rule's gf64 runs decoded the same frames too. At 1.0 dB the
fixed-point decoder still ends many failed frames with more wrong decisions
than the channel gave (152 at c = 0 and 316 at c = 1), where the
floating-point decoder ends none.

Fixed-point choices
-------------------

The message width, the 0.75 scale, L, the candidate list and the recovery of
the remaining symbols from entry L are fixed by the requirements. The other
choices were swept against the error rate, with codes ``codes/r087.json``
(gf32) and ``codes/r075.json`` (gf64), Imax = 8 and tau = M. Each setting was
built into the ``fer`` program of ``make fer`` and run on the fixed-point
decoder alone (``fer --code CODE --ebn0 POINTS --frames 1000 --float 0``), at
4.25 and 4.5 dB (gf32) and 1.25 and 1.5 dB (gf64) unless a row gives other
points. Entries are the FER at those points, or the Eb/N0 at FER 1e-2
interpolated between them. Choices that a row does not name are as specified
above, with the gf32 input at a scale of 1. Every row except the second sweep
of the value outside S_L ran with entry L's per-lane value there. Every row
ran with the old rule, Q' clipped at 63 for the update as well, except where
the row says otherwise.

.. list-table::
   :header-rows: 1

   * - Choice
     - Settings and results
     - Chosen
   * - Value outside S_L, first sweep: entry L's per-lane value (E_L at
       pa_L and pb_L, I_L elsewhere) plus a constant c, saturated at 63
     - gf32, scale 1: c = 0 gives 0.111 and 0.005, c = 1 gives 0.225 and
       0.013, c = 4 gives 1.0 and 1.0 (2,000 frames). gf32, scale 3, four
       points 4.125 to 4.5 dB: 4.38 dB with c = 1 and 4.39 dB with c = 0.
       gf64: c = 0 gives 0.139 and 0.004, c = 1 gives 0.521 and 0.023,
       c = 2 gives 0.999 and 0.740, and c = -1 (saturated at 0) gives 0.790
       and 0.105.
     - c = 0
   * - Value outside S_L, second sweep: I_L + c on every lane, lowered to E_L
       at pa_L and pb_L where E_L is smaller, unless the setting says
       otherwise (2,000 frames)
     - gf32, scale 3: entry L's per-lane value gives 0.0735 and 0.0015,
       c = 0 gives 0.082 and 0.006, c = 1 gives 0.0335 and 0.002, c = 2
       gives 0.0175 and 0.001, c = 3 gives 0.021 and 0.0005, c = 4 gives
       0.0465 and 0.0025. min(E_L, I_L + 3) on every lane gives 0.019 and
       0.001, and (I_L + E_L + 1) >> 1 on every lane 0.567 and 0.0735.
       c = 1 with min(E_L, I_L + 3) at pa_L and pb_L gives 0.024 and 0.001.
       gf64: entry L's per-lane value gives 0.1415 and 0.004, c = 0 gives
       0.1275 and 0.0425, c = 1 gives 0.0465 and 0.0005, c = 2 gives 0.846
       and 0.0655, and c = 0 with min(E_L, I_L + 1) at pa_L and pb_L gives
       0.0365 and 0.0025.
     - The rule with an offset per code (section Recovery offset per code)
   * - E of the entries at pa_i and pb_i capped at I_L + 2 (I_L + 3 with
       c = 1), with E never below I_i
     - gf32, scale 3, c = 0: 0.308 and 0.0625. c = 1: 0.0925 and 0.017.
     - No cap
   * - gf32 input scale, times the bit LLR, clamped to -31 to 31
     - 1: 4.44 dB, 1.5: 4.44 dB, 2: 4.41 dB, 3: 4.36 dB, 4: 4.40 dB,
       6: 4.47 dB. Scale 3 at four points 4.125 to 4.5 dB: 4.39 dB.
     - 3
   * - gf64 metric scale and offset
     - (1, 20): 1.44 dB, (2, 15): 1.46 dB, (2, 5): 1.47 dB, (3, 0): above
       1.5 dB
     - (1, 20), as before
   * - Width of Q' and of the a posteriori LLR
     - Q' of 7 bits with the CN input min(63, (3 Q' + 2) >> 2). gf32: FER
       equal to the frame at scale 1 with 7-bit and with 8-bit a posteriori
       LLRs, and at scale 3 with 8-bit a posteriori LLRs. gf64 with Q' of
       7 bits, the CN input clipped at 95 (wider than a message, as a bound)
       and 8-bit a posteriori LLRs: 1.40 dB against 1.44 dB.
     - Q' of 6 bits, a posteriori of 7 bits, as before. Q' later took 7 bits
       for the update alone, with the CN input as before (section
       Variable-node step), to stop the runaway of failed frames.
   * - Rounding of the 0.75 scale
     - (3 Q') >> 2, (3 Q' + 2) >> 2 and (3 Q' + 3) >> 2. gf32,
       scale 1: 0.284 and 0.014, 0.111 and 0.005, 0.097 and 0.005. gf64:
       0.150 and 0.004, 0.139 and 0.004, 0.119 and 0.003.
     - (3 Q' + 2) >> 2, as before
   * - E of a two-deviation entry taken from m2 where p(beta_k + beta_l) is
       p_k or p_l
     - gf32, scale 3, 4.125 to 4.5 dB: 0.260, 0.091, 0.018 and 0.0035
       against 0.274, 0.088, 0.0165 and 0.0015 (2,000 frames). gf64 at
       1.25 dB: 0.145 against 0.157 (1,000 frames).
     - m1, as the paper gives it

The constant c of the first sweep moves every symbol outside S_L at once. At
a gf32 input scale of 1, and on gf64 in both directions, the error rate rises
steeply with it.
Q' above 63 does not change gf32 decoding in these runs, because the check
node keeps the minimum over 29 lanes. The gf32 input scale matters for the same reason: the small values that
the minimum selects need a fine step, and above a scale of 4 the clamp at 31
costs more than the finer step gains.

Recovery offset per code
------------------------

The offset of each code was chosen from a sweep of the fixed-point decoder
alone, with Q' of 7 bits for the update, c = 0 to 4 on gf32 and 0 to 3 on
gf64, at two points near FER 1e-2 for each code, Imax = 8, tau = M, seed 1
and 4,000 frames a point. Every value of c decodes the same frames of a code
at a point. Each run was ``make fer FER_CODE=CODE EBN0=P1,P2 FRAMES=4000
FER_RECOVER=c FER_FLOAT=0 FER_RUNAWAY=1``. A code keeps c = 0 unless another
offset lost clearly fewer frames over both points, by more than twice the
square root of the sum of the two counts, and no more frames at the higher
point. Of the offsets that pass, it takes the one that lost the fewest
frames. The test cases' codes ``gf32/full.json`` and ``gf64/m2/full.json``
are the same codes as ``codes/r087.json`` and ``codes/r087q64.json`` and take
their offsets. Offsets that a table marks as not run were left out for time,
after c = 2 had failed on most frames at the lower point. On the gf64 codes
of 4 x 2 blocks c = 3 won after c = 1 and c = 2 had lost, so the values left
out are not known to lose.

.. list-table:: Recovery offset sweep, gf32, fixed-point FER at the two points
   :header-rows: 1

   * - Code table
     - Points, frames a point
     - c = 0
     - c = 1
     - c = 2
     - c = 3
     - c = 4
     - Chosen
   * - ``codes/r087.json``
     - 4.25 and 4.5 dB, 4,000
     - 0.071, 0.00175
     - 0.03475, 0.00075
     - 0.021, 0.0005
     - 0.026, 0.00025
     - 0.04875, 0.0015
     - 2
   * - ``dv/tests/cases/gf32/stall.json``
     - 4.25 and 4.5 dB, 4,000
     - 0.0765, 0.00275
     - 0.0355, 0.00125
     - 0.02225, 0.0005
     - 0.02625, 0.0005
     - 0.0525, 0.00075
     - 2
   * - ``codes/r090.json``
     - 4.25 and 4.5 dB, 4,000
     - 0.218, 0.012
     - 0.1625, 0.0075
     - 0.101, 0.00375
     - 0.08, 0.00175
     - 0.08275, 0.00175
     - 3
   * - ``dv/tests/cases/gf32/mid.json``
     - 3.75 and 4.0 dB, 4,000
     - 0.076, 0.0035
     - 0.0565, 0.00475
     - 0.0265, 0.00125
     - 0.015, 0.00125
     - 0.01425, 0.00025
     - 4
   * - ``dv/tests/cases/gf32/mid2.json``
     - 3.5 and 3.75 dB, 4,000
     - 0.10225, 0.008
     - 0.0365, 0.007
     - 0.0155, 0.0025
     - 0.01125, 0.001
     - 0.02175, 0.001
     - 3
   * - ``codes/small32.json``
     - 4.0 and 4.5 dB, 4,000
     - 0.11625, 0.0065
     - 0.6065, 0.369
     - 0.28475, 0.16375
     - 0.11, 0.054
     - 0.03375, 0.017
     - 0
   * - ``dv/tests/cases/gf32/small.json``
     - 4.0 and 4.5 dB, 4,000
     - 0.1055, 0.00925
     - 0.61525, 0.381
     - 0.30175, 0.1665
     - 0.101, 0.05825
     - 0.03375, 0.0175
     - 0
   * - ``dv/tests/cases/gf32/last.json``
     - 3.5 and 4.0 dB, 4,000
     - 0.067, 0.004
     - 0.56375, 0.33675
     - 0.26575, 0.156
     - 0.0985, 0.05775
     - 0.03575, 0.019
     - 0
   * - ``dv/tests/cases/hazard32.json``
     - 6.0 and 7.0 dB, 4,000
     - 0, 0
     - 0.08775, 0.0245
     - 0.04175, 0.00925
     - 0.01975, 0.00325
     - 0.00675, 0.001
     - 0

.. list-table:: Recovery offset sweep, gf64, fixed-point FER at the two points
   :header-rows: 1

   * - Code table
     - Points, frames a point
     - c = 0
     - c = 1
     - c = 2
     - c = 3
     - Chosen
   * - ``codes/r075.json``
     - 1.25 and 1.5 dB, 4,000
     - 0.10475, 0.00075
     - 0.0285, 0.0005
     - 0.805, 0.0395
     - 0.99975, 0.95425
     - 1
   * - ``dv/tests/cases/gf64/full.json``
     - 1.25 and 1.5 dB, 4,000
     - 0.12325, 0.00075
     - 0.03525, 0
     - 0.856, 0.0745
     - not run
     - 1
   * - ``dv/tests/cases/gf64/stall.json``
     - 1.25 and 1.5 dB, 4,000
     - 0.14575, 0.0015
     - 0.04475, 0.0005
     - 0.87175, 0.08075
     - not run
     - 1
   * - ``codes/r087q64.json``
     - 2.0 and 2.25 dB, 4,000
     - 0.02075, 0.004
     - 0.15175, 0.07
     - 0.03975, 0.0155
     - not run
     - 0
   * - ``dv/tests/cases/gf64/mid.json``
     - 1.25 and 1.5 dB, 4,000
     - 0.258, 0.011
     - 0.08925, 0.0005
     - 0.9065, 0.29125
     - not run
     - 1
   * - ``dv/tests/cases/gf64/mid2.json``
     - 1.0 and 1.25 dB, 4,000
     - 0.0735, 0.0015
     - 0.024, 0.011
     - 0.08, 0.00075
     - 0.902, 0.226
     - 0
   * - ``codes/small64.json``
     - 2.0 and 2.5 dB, 4,000
     - 0.15325, 0.02825
     - 0.50425, 0.25675
     - 0.19175, 0.063
     - 0.08775, 0.0225
     - 3
   * - ``dv/tests/cases/gf64/small.json``
     - 2.0 and 2.5 dB, 4,000
     - 0.1045, 0.01925
     - 0.56725, 0.29
     - 0.18525, 0.0755
     - 0.06825, 0.01925
     - 3
   * - ``dv/tests/cases/gf64/last.json``
     - 1.5 and 2.0 dB, 4,000
     - 0.27125, 0.03375
     - 0.82125, 0.54825
     - 0.354, 0.1595
     - 0.11, 0.0305
     - 3

The best offset depends on the code. On gf32 every code of three or four
block rows and more than four column blocks gains from an offset: c = 2 on
the codes of 30 x 4 blocks, c = 3 on those of 30 x 3 and 11 x 4 blocks, and
c = 4 on the code of 17 x 3 blocks, where c = 3 lost about as few frames.
On gf64 the codes of 16 x 4 and 9 x 4 blocks take c = 1, and c = 2 already
fails on most of their frames at the lower point. The gf64 code of
9 x 3 blocks (``dv/tests/cases/gf64/mid2.json``) keeps c = 0, because c = 1
halves its failures at 1.0 dB but leaves an error floor at 1.25 dB (44 frames
against 6), and c = 2 lost about as many frames as c = 0. The gf64 codes of
4 x 2 blocks lose far more frames at c = 1 and c = 2 than at c = 0, but
fewer at c = 3 (on ``dv/tests/cases/gf64/last.json`` 562 against 1,220 over
both points), and take c = 3. The offsets above 3 were not swept on gf64. The
gf64 code of 16 x 2 blocks (``codes/r087q64.json``) keeps c = 0, because
every offset lost more frames on it (more than seven times as many at 2.0 dB
with c = 1). The gf32 codes of 4 x 3 blocks keep c = 0 too. Offsets 1 to 3
lost more frames on them, and c = 4 lost fewer over both points on the three
codes other than ``hazard32.json`` but more at the higher point (68 against
26 on ``codes/small32.json``). ``dv/tests/cases/hazard32.json`` lost no
frame at either point with c = 0, so its points are no longer near FER 1e-2 with the
current rule, and it keeps c = 0. With the chosen offsets no code of the test
cases decodes worse than with c = 0 at the points swept.

Failed frames of ``dv/tests/cases/gf32/mid2.json`` can still run away at
offsets other than the chosen one. At c = 1, 5 of its 146 failed frames at
3.5 dB and 7 of 28 at 3.75 dB ended with every decision wrong, at c = 2 3 of
62 and 3 of 10, and at c = 4 1 of 87 at 3.5 dB. At c = 0 and c = 3 none did,
and no other code of the sweep ended a failed frame with every decision wrong
at any offset. More than half of the decisions were wrong in one failed frame of
``dv/tests/cases/gf64/stall.json`` at 1.25 dB and c = 1, and in two of
``dv/tests/cases/gf64/mid.json`` at 1.25 dB and c = 2. On the gf32 codes of
4 x 3 blocks, of rate 0.27 to 0.31, failed frames with more than half of the
decisions wrong occur at every offset, c = 0 included (up to 13 of 4,000 at
the lower point).

The sweep made with the old rule, at 2,000 to 4,000 frames a point, chose
c = 2 for the gf32 codes of 30 x 4 blocks, c = 3 for ``codes/r090.json`` and
c = 0 for the other codes. It found c = 1 best on ``codes/r075.json``, but the
gf64 tables kept c = 0 because at c = 1 the second burst at 1.4 dB of the
demodulator model's self-test ran away (section Sources of the error-rate
loss). That reason no longer holds with Q' of 7 bits for the update. The
same burst now ends with 1 of its 1,008 decisions wrong at c = 1, so that
case of ``make dm-model-test`` fails (35 of 36 pass), and it decodes at
c = 0 (36 of 36 with a copy of the table at c = 0).

.. list-table:: Error rate with the offsets of the code tables (Imax = 8, tau = M, 20,000 frames a point)
   :header-rows: 1

   * - Build, code, offset
     - FER 1e-2, fixed point
     - FER 1e-2, floating point
     - Gap
     - Required gap
   * - gf32, ``codes/r087.json``, c = 2
     - 4.31 dB (``make fer VARIANT=gf32 EBN0=4.25,4.5 FRAMES=20000
       FER_FLOAT=0``: 0.0224 and 0.0006)
     - 4.14 dB
     - 0.17 dB
     - 0.2 dB
   * - gf64, ``codes/r075.json``, c = 1
     - 1.29 dB (``make fer VARIANT=gf64 EBN0=1.25,1.375,1.5 FRAMES=20000
       FER_FLOAT=0``: 0.02745, 0.00145 and 0.00025)
     - 1.08 dB
     - 0.21 dB
     - 0.2 dB
   * - Old rule: gf32, ``codes/r087.json``, c = 2
     - 4.32 dB (``make fer VARIANT=gf32 EBN0=4.25,4.5 FRAMES=20000
       FER_FLOAT=0``: 0.02295 and 0.00105)
     - 4.14 dB
     - 0.18 dB
     - 0.2 dB
   * - Old rule: gf64, ``codes/r075.json``, c = 1
     - 1.37 dB (``make fer VARIANT=gf64 EBN0=1.25,1.5 FRAMES=20000
       FER_FLOAT=0 FER_RECOVER=1``: 0.04645 and 0.00165)
     - 1.08 dB
     - 0.29 dB
     - 0.2 dB
   * - Old rule: gf32, ``codes/r087.json``, c = 0
     - 4.39 dB (``make fer VARIANT=gf32 EBN0=3.0:0.25:4.5 FRAMES=20000
       FER_RECOVER=0``)
     - 4.14 dB
     - 0.25 dB
     - 0.2 dB
   * - Old rule: gf64, ``codes/r075.json``, c = 0
     - 1.43 dB (``make fer VARIANT=gf64 EBN0=1.0:0.25:1.5 FRAMES=20000
       FER_RECOVER=0``)
     - 1.08 dB
     - 0.35 dB
     - 0.2 dB

The crossings are interpolated on the logarithm of the FER between the two
points around FER 1e-2. The floating-point crossings come from the runs of
the last two rows, whose floating-point decoder depends neither on the offset
nor on the width of Q'. The floating-point decoder was not run again with the
runs of the first two rows for want of time (a gf64 point of 20,000 frames
takes it about 50 minutes of one core near 1.0 dB), so those runs decode
other frames than the floating-point figures, because a point's frames depend
on its place in the list.

With the offsets of its code tables gf32 meets the 0.2 dB target with 0.03 dB
to spare. gf64 misses it by 0.01 dB (a gap of 0.213 dB before rounding). The
frame counts of its two points (549 and 29) move the fixed-point crossing by
about 0.003 dB at one standard deviation, and the floating-point figure was
measured on other frames. The fixed-point decoder of the old rule missed the
target by 0.09 dB at c = 1.
