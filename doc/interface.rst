Interface
=========

The decoder ``fk_nbldpc`` has one clock, an APB4 slave for configuration, an
AXI4-Stream slave for channel values and an AXI4-Stream master for decisions.
Both variants have the same ports except the width of ``s_axis_tdata``. Every
input frame produces exactly one output frame, in input order.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock, 96 MHz. Every port is sampled and driven on its rising edge.
   * - ``rst_n``
     - in
     - 1
     - Asynchronous reset, active low, released synchronously inside.
   * - ``paddr``
     - in
     - 16
     - APB byte address. Bits 1:0 are ignored.
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1
     - APB4 control.
   * - ``pwdata``
     - in
     - 32
     - APB write data.
   * - ``pstrb``
     - in
     - 4
     - APB write strobes. A write with any strobe low returns PSLVERR.
   * - ``pprot``
     - in
     - 3
     - Ignored.
   * - ``prdata``
     - out
     - 32
     - APB read data, zero on an error.
   * - ``pready``
     - out
     - 1
     - High in every access phase except while reset holds the ports closed.
   * - ``pslverr``
     - out
     - 1
     - APB error.
   * - ``s_axis_tvalid``, ``s_axis_tready``
     - in, out
     - 1
     - Input handshake.
   * - ``s_axis_tdata``
     - in
     - 128 (gf32), 384 (gf64)
     - Channel values.
   * - ``s_axis_tuser``
     - in
     - 1
     - Code slot of the frame. Sampled on the first beat only.
   * - ``s_axis_tlast``
     - in
     - 1
     - Last beat of a frame.
   * - ``m_axis_tvalid``, ``m_axis_tready``
     - out, in
     - 1
     - Output handshake.
   * - ``m_axis_tdata``
     - out
     - 128
     - Decisions, or the status word.
   * - ``m_axis_tuser``
     - out
     - 1
     - High on the status beat.
   * - ``m_axis_tlast``
     - out
     - 1
     - High on the status beat, the last beat of every output frame.

``s_axis_tready`` depends on ``s_axis_tlast`` within the cycle (see Frame
start), so the path from ``s_axis_tlast`` to ``s_axis_tready`` is a
combinational port-to-port path. No other output depends combinationally on an
input.

Input stream
------------

Symbols arrive in natural order n = 0 to N - 1, where n = j x Z + c.

gf32 carries four symbols a beat. Symbol 4k + i of the frame is in beat k at
bits 30i + 29 to 30i, and its bit LLR lambda_b (see the decoding-algorithm
chapter) is at bits 30i + 6b + 5 to 30i + 6b. Bits 127 to 120 are ignored, and
so are the unused symbol positions of the last beat. A frame has ceil(N / 4)
beats (233 at Nb = 30).

gf64 carries one symbol a beat: the metric mu(a) of symbol value a is at bits
6a + 5 to 6a. A frame has N beats (1,008 at Nb = 16).

The demodulator must deliver the channel values at the following scale. The
error-rate figures of the decoding-algorithm chapter were measured with it.

.. list-table::
   :header-rows: 1

   * - Build
     - Channel value
     - Range
   * - gf32
     - lambda_b = round(3 x 2 y_b / sigma^2), three times the bit LLR of
       BPSK with noise variance sigma^2 and a 0 bit sent as +1
     - clamped to -31 to 31
   * - gf64
     - mu(a) = round(2 c(a) / N0) + 20, with c(a) the output of correlator a
       for unit symbol energy
     - clamped to 0 to 63

Output stream
-------------

An output frame is ceil(N / D) decision beats followed by one status beat,
where D is 25 (gf32) or 21 (gf64). Decision x_n is in beat floor(n / D) at
bits w(n mod D) + w - 1 to w(n mod D), with w the symbol width (5 or 6). Unused
bits are zero. A frame that is not decoded (see Errors) has the status beat
alone.

.. list-table:: Status word
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 15:0
     - SEQ
     - Frame sequence number: the count of input frames whose first beat was
       accepted since reset, modulo 2^16, starting at 0.
   * - 16
     - SLOT
     - Code slot taken from ``s_axis_tuser``.
   * - 17
     - CONVERGED
     - Decoding stopped by the valid-layer counter. The decisions satisfy
       every check when the effective tau is M. With a smaller TAU the
       counter can stop on decisions that still fail a check.
   * - 18
     - ERR_LEN
     - tlast came early or late against the code's beat count.
   * - 19
     - ERR_SLOT
     - The code slot was not VALID on the first beat.
   * - 23:20
     - ITERS
     - Iterations started, floor(t / M) + 1. Zero for a frame not decoded.
   * - 35:24
     - LAYER
     - Terminating layer index t within the frame. Zero for a frame not decoded.
   * - 127:36
     - 
     - Zero.

Registers
---------

All registers are 32 bits wide at word addresses. An access completes with no
wait state. PSLVERR is returned, and nothing changes, for an unmapped address,
a write to a read-only register, a write with a strobe low, a write with a
nonzero reserved bit, a value out of its field's range, and the slot writes
refused below. A read of an unmapped address returns zero with PSLVERR.

.. list-table:: Global registers
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Description
   * - 0x0000
     - ID
     - RO
     - 0x464B01qq
     - Bits 7:0 are q (0x20 or 0x40).
   * - 0x0004
     - PARAM
     - RO
     - 
     - Z in bits 7:0, Nb max in 15:8, L in 19:16, field width in 23:20,
       Mb max in 27:24.
   * - 0x0008
     - IMAX
     - RW
     - 8
     - Maximum iterations, 1 to 15.
   * - 0x000C
     - TAU
     - RW
     - M max
     - Valid layers needed to stop, 1 to M max (124 or 252).
   * - 0x0010
     - ERROR
     - W1C
     - 0
     - Sticky flags: bit 0 a frame with ERR_LEN, bit 1 a frame with ERR_SLOT,
       set when the frame's tlast is accepted.
   * - 0x0014
     - FRAMES_IN
     - RO
     - 0
     - Input frames whose tlast was accepted, modulo 2^32.
   * - 0x0018
     - FRAMES_OUT
     - RO
     - 0
     - Status beats accepted.
   * - 0x001C
     - FRAMES_CONV
     - RO
     - 0
     - Status beats accepted with CONVERGED.
   * - 0x0020
     - FRAMES_ERR
     - RO
     - 0
     - Status beats accepted with ERR_LEN or ERR_SLOT.

Each code slot s (0 or 1) occupies 8 KiB from base B = 0x2000 + s x 0x2000.

.. list-table:: Code slot registers
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Description
   * - B + 0x000
     - CTRL
     - RW
     - 0
     - Bit 0 VALID. Bit 8 BUSY, read-only: some frame in the block uses the
       slot. A write must have every bit but bit 0 clear.
   * - B + 0x004
     - GEOM
     - RW
     - Nb max, Mb max
     - Nb in bits 4:0 (4 to Nb max), Mb in bits 10:8 (Mb min to 4).
   * - B + 0x008
     - RECOVER
     - RW
     - 0
     - OFFSET in bits 2:0, the code's recovery offset c (0 to 7) of the
       symbols outside the compressed set. 0 is entry L's per-lane value.
       The value for each code is given with its table (decoding-algorithm
       chapter, section C2V recovery).
   * - B + 0x400 + 4 (32b + j)
     - SHIFT[b][j]
     - RW
     - none
     - Shift s[b][j], 0 to Z - 1, for b < 4 and j < Nb max.
   * - B + 0x1000 + 4n
     - MULT[n]
     - RW
     - none
     - Multiplier h_n, 1 to q - 1, for n < Nb max x Z.

SHIFT and MULT are not reset. An entry that was never written holds an unknown
value of its field's width, so a shift can be Z or more and a multiplier can
be 0. A frame decoded from a slot with such entries still runs its layers and
completes in order, with its status beat at the latency of the formula, a
shift of Z or more taken modulo Z, and the beat count of its GEOM. ITERS and
LAYER give the layers it ran. Its decisions and CONVERGED are undefined if an
entry it uses is out of range (a shift of Z or more or a multiplier of 0).
Never-written entries within range are used as they read back. No other frame
or slot is affected.

A slot is busy from the cycle its first beat is accepted, for a frame that
found the slot VALID, until that frame's status beat is accepted. Slot writes
follow these rules:

* A CTRL write of 0 clears VALID and is accepted at any time. Frames that
  already started keep the slot's tables and complete normally.
* A CTRL write of 1 sets VALID. It is accepted only while the slot is neither
  VALID nor busy.
* GEOM, RECOVER, SHIFT and MULT writes are accepted only while the slot is
  neither VALID nor busy.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Requests in the same cycle
     - Outcome
   * - A CTRL write and a first beat selecting that slot
     - The beat sees VALID as it was before the write.
   * - A GEOM write and a first beat selecting that slot
     - The beat sees GEOM as it was before the write. The write is accepted
       only on a slot that is not VALID, so the frame is not decoded
       (ERR_SLOT). Its beat count, and so its ERR_LEN, come from the old GEOM,
       and the write takes effect for later frames.
   * - A slot write and the status beat that ends the slot's last busy frame
     - The write sees the slot still busy and is refused.
   * - IMAX or TAU written while frames are in the block
     - A frame uses the values it sampled in the cycle its tlast beat was
       accepted. A write in that same cycle is not seen by that frame.
   * - ERROR cleared in the cycle a flag is set
     - The flag stays set.
   * - A read whose access phase is in the cycle in which a frame event
       changes the register (BUSY by a first beat or a status beat, ERROR by
       a tlast beat, a counter by its event)
     - The read returns the value from before the event. A read whose setup
       phase is in that cycle returns the new value.

Frame start
-----------

A frame needs a free input slot (the block has two) for its first beat.
``s_axis_tready`` is low for a first beat while both input slots are taken. A
good frame's slot is freed when its last layer of block row 0 of iteration 0
has read it, and a frame that is not decoded frees its slot when its tlast beat
is accepted.

A beat with ``s_axis_tlast`` high is accepted only when the decoder can start
the frame. A held tlast beat is accepted in the first cycle in which both
hold: there is no previous frame since reset, or the previous frame was not
decoded, or its last layer (layer Imax x M - 1, which can be one of the dead
layers after a stop) issued in an earlier cycle, or c_t + 7 has come for its
terminating layer t; and fewer than two frames wait for or are in output, a
frame leaving that count in the cycle after its status beat is accepted. In
other cycles such a beat is held with ``s_axis_tready`` low. This holds for
every frame, decoded or not.

A beat that is neither a first beat nor a tlast beat is accepted whenever the
ports are open.

Errors
------

A frame is not decoded when its code slot is not VALID on its first beat, or
when tlast comes on a beat other than beat number B - 1, where B is the beat
count of its code (early), or does not come on beat B - 1 (late). Beats up to
tlast are consumed. The frame produces a status beat alone, with ERR_SLOT or
ERR_LEN set, in its place in the output order. The beat count is taken from the
slot's GEOM as it is on the first beat, also for a slot that is not VALID, so
both flags can be set. The ERROR flag is set and
FRAMES_IN counts the frame when its tlast is accepted.

Reset
-----

While ``rst_n`` is low, in the cycle in which it rises and in the two cycles
after that, ``s_axis_tready``, ``m_axis_tvalid`` and ``pready`` are low. The
release passes a two-stage synchronizer, and the ports open one cycle after
the internal reset ends, so no transfer meets logic that is still in reset. An
APB access set up in the cycle in which ``rst_n`` rises therefore takes two
wait states, and a transfer can complete in the third cycle after that one at
the earliest.

Reset drops every frame in the block, clears VALID and BUSY of both slots,
restores GEOM, RECOVER, IMAX, TAU, ERROR and the counters to their reset
values and restarts the sequence number at 0. SHIFT and MULT keep their
contents, and ``rst_n`` may fall at any instant, also during a write. A SHIFT
or MULT write that ``rst_n`` meets in its access phase leaves its entry with
either the old value or the value written, and every other entry keeps its
value. This holds also for a write that the slot's VALID or BUSY would
refuse, because reset clears both. After a reset that may have met a SHIFT or MULT write, software
writes that entry again. An input frame whose beats were cut by reset must be sent
again from its first beat.

Latency
-------

Let T_L be the cycle in which a decoded frame's tlast beat is accepted. Its
first layer issues in cycle c_0 = T_L + A. Layer k issues in cycle
c_k = c_0 + d_k, where d_0 = 0 and

    d_k = max(d_(k-1) + 1, d_w + 7 for every earlier layer w of the frame that
    shares a symbol with layer k)

Layers of block row 0 of iteration 0 read no stored LLR and are exempt from the
second term. With t the terminating layer and S_p the cycle in which the
previous frame's status beat was accepted, the first output beat is valid in
cycle

    F = max(c_t + X, S_p + 1)

and the latency is F - T_L. Within a block row no two layers share a symbol, so
the second term acts only at block-row boundaries, where it adds at most 6
cycles.

.. list-table::
   :header-rows: 1

   * - Constant
     - gf32
     - gf64
   * - A, tlast beat to first issue
     - 2
     - 4
   * - X, terminating layer's issue to first output beat
     - 14
     - 14
   * - Worst case at Imax = 8, Nb = 30 or 16, Mb = 4, from the formula
     - 2 + 991 + 186 + 14 = 1,193
     - 4 + 2,015 + 186 + 14 = 2,219
   * - Target
     - 1,300
     - 2,400

A frame that is not decoded has its status beat valid in cycle
max(T_L + 5, S_p + 1), with T_L the cycle its tlast beat is accepted. The
output frame's later beats follow one a cycle while ``m_axis_tready`` is
high.
