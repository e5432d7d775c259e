Burst demodulator interface
===========================

The burst demodulator ``fk_demod`` takes complex baseband samples on an
AXI4-Stream slave, finds each burst by its preamble and delivers the gf64
decoder's input stream on an AXI4-Stream master, one beat of 64 symbol metrics
for every payload symbol, with ``tlast`` on the burst's last symbol. Its
``m_axis`` port connects directly to the ``s_axis`` port of ``fk_nbldpc`` built
for gf64. An APB4 slave holds the burst parameters, status and counters. The
waveform and every fixed-point rule are given in the burst demodulator
algorithm chapter, and the units in the burst demodulator microarchitecture
chapter.

The block has one clock and never stalls its input. It accepts one sample a
clock indefinitely, with bursts back to back and no gap between them.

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
     - Asynchronous reset, active low, released synchronously inside. Shared
       with the decoder (see Reset).
   * - ``paddr``
     - in
     - 12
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
     - Sample handshake. ``s_axis_tready`` is high whenever the ports are
       open.
   * - ``s_axis_tdata``
     - in
     - 32
     - One complex sample (see Input stream).
   * - ``m_axis_tvalid``, ``m_axis_tready``
     - out, in
     - 1
     - Metric handshake.
   * - ``m_axis_tdata``
     - out
     - 384
     - The 64 metrics of one symbol.
   * - ``m_axis_tuser``
     - out
     - 1
     - Code slot of the burst, the same on every beat of a burst.
   * - ``m_axis_tlast``
     - out
     - 1
     - Last beat of a burst.

No output depends combinationally on an input, so the block has no
port-to-port path.

Input stream
------------

A beat carries one sample. I is in ``s_axis_tdata`` bits 11:0 and Q in bits
27:16, both two's complement. Bits 15:12 and 31:28 are ignored. Every accepted
beat is one sample period of the waveform, whatever the gaps between beats. A
gap in ``s_axis_tvalid`` of any length changes no result and never times out.

Samples are numbered from 0 in the order they are accepted, starting with the
first sample accepted after the cycle in which CTRL.ENABLE is set. Samples
accepted before that are forgotten. The matched filter's output m is centred
on input sample m, so filtered samples, the detector's peak and the chip
instants of the algorithm chapter are all counted in these sample numbers.

The nominal rate is two samples a chip. The input level, the offsets and the
signal-to-noise range that the block handles are those of the waveform in the
algorithm chapter.

Output stream
-------------

Beat a of a burst carries the metrics of payload symbol a, for a = 0 to N - 1,
where N is the BURST_SYMS value sampled at detection. The metric mu(b) of
symbol value b is at bits 6b + 5 to 6b, as the decoder's interface specifies
for gf64. ``m_axis_tuser`` is the CODE_SLOT value sampled at detection, and
``m_axis_tlast`` is high on beat N - 1 only. A truncated burst ends earlier
(see Output buffer and truncation).

While ``m_axis_tvalid`` is high and ``m_axis_tready`` low, the beat is held
unchanged. Beats leave in the order their symbols were received, and the beats
of one burst are never interleaved with those of another.

Burst sequence
--------------

After reset the block is in IDLE. Setting CTRL.ENABLE starts the preamble
search. A burst then passes through these states, which STATUS.STATE shows:

.. list-table::
   :header-rows: 1

   * - Value
     - State
     - The block
   * - 0
     - IDLE
     - does not search.
   * - 1
     - SEARCH
     - tests every filtered sample against the threshold.
   * - 2
     - ACQUIRE
     - picks the peak over 128 samples from the detection and loads the
       carrier and timing recovery.
   * - 3
     - PULL_IN
     - runs both loops on P preamble repetitions at acquisition gains.
   * - 4
     - ESTIMATE
     - sums amplitude and noise over K_a repetitions and makes the signal
       test.
   * - 5
     - MARKER
     - waits for the start-of-frame marker at tracking gains.
   * - 6
     - PAYLOAD
     - demodulates N symbols at tracking gains and emits one beat for each.

A detection is the first sample in SEARCH that crosses the threshold. In the
cycle of the detection the block samples BURST_SYMS, CODE_SLOT, PRE_REPS,
PULL_REPS, AMP_REPS and the four gain registers, which the burst uses to its
end, and DETECTS counts. The correlator's repetitions are numbered from 0,
the first PULL_IN repetition. A burst whose signal test fails, or whose
marker test has not passed by the end of repetition R + 1, is a false
detection. Nothing is emitted, FALSE_DETECTS counts it, and the block leaves
the burst at the last chip of the repetition after the one that decided it.
The marker is found on the repetition after it, which is payload symbol 0,
and the block enters PAYLOAD when that repetition is complete. The burst
status registers are loaded then. The block leaves the burst at the last chip
of symbol N - 1, or when N is 1 at the last chip of the repetition after
symbol 0, and BURSTS counts it. The threshold is tested again from the
filtered sample after the one that completed that last chip. After a
received burst the detector's sum is cleared at the sample n_e that
completed that last chip: from then on it takes only products whose two
correlation windows lie after that chip, the first of them at n_e + 252. When a
product of the last repetition before the end shows both of its correlations
at the size of a preamble, the burst ended inside the preamble of the next,
and the sum takes the products from n_e + 1 on (see the algorithm chapter,
Burst sequence).
In every state but PAYLOAD the block emits nothing.

A preamble that starts directly after the previous burst's last chip is
received, whatever DET_REPS, PULL_REPS, AMP_REPS and BURST_SYMS, because the
detector runs on every sample in every state. It is detected once its own
products in the cleared sum reach the threshold, as after noise, at the end
of its second repetition at the earliest. A preamble that arrives while the block is busy with a
burst is not acted on.

A burst returns to IDLE instead of SEARCH when CTRL.ENABLE is clear at its
end.

Event cycles
~~~~~~~~~~~~

Every event of a burst falls a fixed number of cycles after the acceptance of
the input sample that decides it, whatever the gaps in the input, the timing
offset and the clock offset. Filtered sample n is complete with input sample
n + 7. A chip with on-time instant t is complete with input sample
floor(t) + 10, and a repetition or symbol is complete with its chip 63, that
is with its sample k_last (see Latency). The cycle of an event is the one in
which the state changes, the registers are loaded or the counter counts.
STATUS and the burst status registers show the new value from the next
cycle, as the counters do.

.. list-table::
   :header-rows: 1

   * - Event
     - Deciding input sample
     - Cycles after its acceptance
   * - Detection at filtered sample n_0, SEARCH to ACQUIRE. The
       configuration is sampled and DETECTS counts.
     - n_0 + 7
     - 15
   * - ACQUIRE to PULL_IN
     - The one that completes chip 0 of repetition 0
     - 10
   * - PULL_IN to ESTIMATE
     - The one that completes chip 0 of repetition P
     - 10
   * - ESTIMATE to MARKER
     - The one that completes chip 0 of repetition P + K_a
     - 10
   * - MARKER to PAYLOAD. FREQ_EST, AMPLITUDE, NOISE_SUM and GAIN are
       loaded.
     - k_last of payload symbol 0
     - 16
   * - End of a false detection, MARKER to SEARCH or IDLE. FALSE_DETECTS
       counts.
     - k_last of repetition P + K_a after a failed signal test, or of
       repetition R + 2 after the marker timeout
     - 10
   * - End of a burst, PAYLOAD to SEARCH or IDLE. BURSTS counts.
     - k_last of symbol N - 1, or when N is 1 of the repetition after
       symbol 0
     - 10

The state changes that CTRL.ENABLE makes are tied to the write. IDLE changes
to SEARCH in the access phase of the write that sets ENABLE, and SEARCH to
IDLE in the access phase of the write that clears it.

Registers
---------

All registers are 32 bits wide at word addresses. An access completes with no
wait state. PSLVERR is returned, and nothing changes, for an unmapped address,
a write to a read-only register, a write with a strobe low, a write with a
nonzero reserved bit and a write refused by the rules below. A read of an
unmapped address returns zero with PSLVERR. Bits outside a register's fields
read as zero.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ID
     - RO
     - 0x464B0240
     - Block identifier.
   * - 0x004
     - CTRL
     - RW
     - 0
     - Bit 0 ENABLE.
   * - 0x008
     - BURST_SYMS
     - RW
     - 1,008
     - Payload symbols N in bits 9:0, 1 to 1,008.
   * - 0x00C
     - CODE_SLOT
     - RW
     - 0
     - Code slot in bit 0, sent on ``m_axis_tuser``.
   * - 0x010
     - PRE_REPS
     - RW
     - 32
     - Preamble repetitions R in bits 5:0.
   * - 0x014
     - DET_REPS
     - RW
     - 8
     - Detection repetitions K_det in bits 3:0, 1 to 15.
   * - 0x018
     - PULL_REPS
     - RW
     - 6
     - Pull-in repetitions P in bits 3:0, 1 to 15.
   * - 0x01C
     - AMP_REPS
     - RW
     - 8
     - Estimation repetitions K_a in bits 3:0, 1 to 15.
   * - 0x020
     - THRESH
     - RW
     - 2,800
     - Detection threshold in bits 15:0, in units of 2^-16.
   * - 0x024
     - TIMING_ACQ
     - RW
     - 0x110A0407
     - Timing loop gains in PULL_IN and ESTIMATE (see below).
   * - 0x028
     - TIMING_TRK
     - RW
     - 0x110C0609
     - Timing loop gains in MARKER and PAYLOAD.
   * - 0x02C
     - CARRIER_ACQ
     - RW
     - 0x0E0D0405
     - Carrier loop gains in PULL_IN and ESTIMATE.
   * - 0x030
     - CARRIER_TRK
     - RW
     - 0x0F0A060D
     - Carrier loop gains in MARKER and PAYLOAD.
   * - 0x040
     - STATUS
     - RO
     - 0
     - STATE in bits 2:0 (see Burst sequence).
   * - 0x044
     - FREQ_EST
     - RO
     - 0
     - Frequency estimate of the last burst that entered PAYLOAD, two's
       complement in bits 15:0 and sign-extended to bit 31, in units of
       2^-22 cycles a chip.
   * - 0x048
     - AMPLITUDE
     - RO
     - 0
     - A_q of that burst, the magnitude of the sum of c(0) over its K_a
       repetitions, in bits 21:0.
   * - 0x04C
     - NOISE_SUM
     - RO
     - 0
     - S_v of that burst, the sum of Re c(a)^2 for a = 1 to 63 over its K_a
       repetitions, shifted right by 10.
   * - 0x050
     - GAIN
     - RO
     - 0
     - Metric gain G of that burst in bits 15:0, in units of 2^-20.
   * - 0x060
     - DETECTS
     - RO
     - 0
     - Detections.
   * - 0x064
     - FALSE_DETECTS
     - RO
     - 0
     - False detections.
   * - 0x068
     - BURSTS
     - RO
     - 0
     - Bursts that left PAYLOAD, truncated or not.
   * - 0x06C
     - OVERFLOWS
     - RO
     - 0
     - Bursts that lost a beat to a full output buffer, counted once each.

The four gain registers have the same fields. A gain is m / 2^s, and m = 0
turns its path off.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 3:0
     - KP_MANT
     - Proportional gain mantissa m.
   * - 12:8
     - KP_SHIFT
     - Proportional gain shift s.
   * - 19:16
     - KI_MANT
     - Integral gain mantissa m.
   * - 28:24
     - KI_SHIFT
     - Integral gain shift s.

The four counters wrap modulo 2^32. A counter shows its new value from the
cycle after its event. The events are the detection for DETECTS, the end of
the burst for FALSE_DETECTS and BURSTS (the cycle in which STATUS.STATE
changes), and cycle T - 26 of the overflowing symbol for OVERFLOWS (see Output
buffer and truncation). Between bursts DETECTS equals FALSE_DETECTS + BURSTS,
and during a burst it is one more. The mean amplitude and noise variance are
A = AMPLITUDE / K_a and sigma^2 = 1,024 NOISE_SUM / (63 K_a), which software
computes when it needs them.

Besides the general rules above, these writes are refused:

* BURST_SYMS of 0 or above 1,008.
* DET_REPS, PULL_REPS or AMP_REPS of 0.
* A write to PRE_REPS, DET_REPS, PULL_REPS or AMP_REPS that would leave
  R < K_det + P + K_a + 10, computed with the written value and the other
  three registers as they are. The reset values meet the rule exactly, so R
  must be raised before any of the other three.
* A write to DET_REPS while CTRL.ENABLE is set. The detector's repetition sum
  depends on K_det on every sample, so K_det changes only while the search is
  stopped.
* A write that sets CTRL.ENABLE while it is clear and the block is not in
  IDLE, which happens while a burst runs on after ENABLE was cleared.

CODE_SLOT has one bit, so a slot above 1 is refused as a nonzero reserved
bit. THRESH and the gain fields take any value. A low threshold makes the
detector fire on noise, which the signal test then rejects.

Setting CTRL.ENABLE restarts the block's signal processing from a clean
state. The matched filter and the detector forget every sample accepted up to
and including the cycle of the write. Samples still in the pipeline at the
write are dropped, so no filtered sample, energy, sum or crossing of theirs
comes out afterwards. Sample numbering restarts (see Input stream), and the
detector takes K_det from DET_REPS, which then stays fixed until ENABLE is
cleared. The timing scale of every burst until the next restart uses that
same K_det. No filtered sample comes out for the first 7 samples, and the
detector takes no detection before filtered sample 128 (K_det + 1).
The restart never reaches a burst that has already ended. When the write
follows a burst that ended in IDLE, that burst's last beat still leaves with
``tlast`` at its latency T (see Latency).
Writing 1 while ENABLE is set changes nothing. Clearing ENABLE in SEARCH
returns the block to IDLE at once, and a burst that was already detected runs
to its end.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Requests in the same cycle
     - Outcome
   * - A write to a register that is sampled at detection, and the detection
     - The burst uses the value before the write. The new value applies from
       the next detection.
   * - The same write during a burst
     - Accepted if valid. The burst keeps its sampled value.
   * - CTRL.ENABLE cleared, and the detection
     - The detection is taken, because it sees ENABLE as it was before the
       write. The burst runs to its end, and the block then goes to IDLE.
   * - CTRL.ENABLE cleared during a burst
     - The burst runs to its end, all its beats are emitted, and the block
       goes to IDLE.
   * - CTRL.ENABLE set while a burst runs on after it was cleared
     - Refused. The write can be repeated once STATUS.STATE reads IDLE.
   * - CTRL.ENABLE set after a burst ended in IDLE
     - Accepted from the cycle after the one in which the burst's last chip
       ended it, the first cycle in which STATUS.STATE reads IDLE. The block
       restarts at the end of the access phase, and the burst's last beat is
       emitted as if the write had not been made.
   * - DET_REPS written while CTRL.ENABLE is set
     - Refused, whatever the state.
   * - A write to PRE_REPS, DET_REPS, PULL_REPS or AMP_REPS
     - The sum rule is checked against the registers, not against the values
       a running burst sampled.
   * - THRESH written while the detector runs
     - Filtered sample n is tested against the old value when its input
       sample n + 7 was accepted 16 cycles or more before the write's access
       phase, and against the new value when n + 7 is accepted after it. The
       order is free for the samples in between.
   * - A read of STATUS in the cycle the state changes
     - Returns the old state.
   * - A read of FREQ_EST, AMPLITUDE, NOISE_SUM or GAIN in the cycle they
       are loaded
     - Returns the old value. The four are loaded in the same cycle, but
       separate reads around that cycle can mix two bursts.
   * - A counter read whose access phase is in the cycle of the counter's
       event
     - Returns the old value. A read one cycle later returns the new one.
   * - A register write in the cycle the state changes
     - Takes effect as in any other cycle. A write that sets CTRL.ENABLE is
       checked against the state before the change, so it is refused in the
       cycle in which a burst ends in IDLE.
   * - A detection and the end of a burst
     - Cannot meet. A crossing counts again at the earliest from the
       filtered sample after the burst's last chip, so DETECTS never counts
       in the cycle in which FALSE_DETECTS or BURSTS counts.
   * - A preamble detected during a burst
     - Ignored. Only a detection in SEARCH is taken.
   * - The end of a burst, and its last symbol's beat
     - The block is back in SEARCH while the last symbol is still processed.
       The beat keeps the burst's code slot and ``tlast``, and a later
       detection cannot change them.
   * - A beat's write to the output buffer, and an ``m_axis`` handshake
     - The handshake frees room from the next cycle (see Output buffer and
       truncation).
   * - ``rst_n`` falling during an APB access
     - The access is lost and every register takes its reset value.

Output buffer and truncation
----------------------------

The output buffer holds 16 beats. A beat is pending from the cycle its write
to the buffer starts until the cycle it is accepted on ``m_axis``. Let T be
the cycle in which a symbol's beat would first be valid on ``m_axis`` if the
buffer were empty (see Latency). The symbol's write starts in cycle T - 26.
If 16 beats are pending at the start of that cycle, counting a beat accepted in
cycle T - 27 or earlier as gone, the symbol overflows.

When symbol a of a burst overflows, the burst is truncated:

* Symbol a and every later symbol of the burst are dropped. The block still
  demodulates them and stays in PAYLOAD for all N symbols, so the payload is
  never taken for a preamble.
* If a > 0, a stand-in beat is written in place of symbol a as soon as fewer
  than 16 beats are pending. Every metric of the stand-in is 20, its ``tlast``
  is high and its ``tuser`` is the burst's code slot. The decoder then sees a
  frame of a + 1 beats, with an early ``tlast`` when a < N - 1, and reports
  ERR_LEN. When a = N - 1 the frame keeps its length and the last symbol
  arrives as an erasure, all metrics 20, which the decoder decodes like any
  other frame.
* If a = 0, nothing of the burst reaches ``m_axis``, so the decoder sees no
  frame for it.
* OVERFLOWS counts the burst once, in the cycle symbol a overflows.

While a stand-in is waiting, the beats of any later burst overflow, so each
frame seen by the decoder is closed before the next begins. A later burst
that loses its symbol 0 this way emits nothing and is counted in OVERFLOWS.

A gf64 frame decodes in about 2,100 cycles and a payload symbol arrives about
every 128 cycles, so a decoder with its output taken never fills the buffer.
Truncation needs the decoder's output to be held for a long time.

Errors and flow control
-----------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Behaviour
   * - Signal test failed, or no marker test passed by the end of repetition
       R + 1
     - False detection. Back to SEARCH, FALSE_DETECTS counts, nothing is
       emitted.
   * - Output buffer full when a symbol's beat is written
     - The burst is truncated as above, and OVERFLOWS counts.
   * - A preamble arriving during a burst
     - Not acted on. The burst runs its N symbols.
   * - Loss of signal during PAYLOAD
     - The burst runs its N symbols and emits N beats of whatever was received.
   * - ``s_axis_tvalid`` low for any time
     - The block waits. Nothing counts clocks, so nothing times out on missing
       samples.
   * - ``m_axis_tready`` low
     - The beat is held and later beats wait in the buffer.
   * - A refused APB write
     - PSLVERR, the register is unchanged.

Latency
-------

A chip is interpolated from the filtered samples around its on-time instant
t and its half-chip instant t + 1, and each filtered sample needs the input
samples up to 7 after it. The last input sample that a symbol needs is

    k_last = floor(t_63) + 10

where t_63 is the on-time instant of the symbol's chip 63 in sample numbers
(see Input stream). The look-ahead is thus 10 samples, 3 for the interpolators
and 7 for the matched filter.

Let T_in be the cycle in which sample k_last is accepted. With the output
buffer empty and ``m_axis_tready`` high, the symbol's beat is valid on
``m_axis`` in cycle

    T = T_in + 57

whatever the gaps in the input before and after T_in. The 57 cycles are made
up in the microarchitecture chapter (Latency). Beats follow in symbol order,
and when earlier beats are still pending a beat can leave later than T, never
earlier.

A frame scheduler that places the decoder's result adds the decoder's own
latency (the decoder's interface chapter, Latency) from the cycle its tlast
beat is accepted.

Reset
-----

While ``rst_n`` is low, in the cycle in which it rises and in the two cycles
after that, ``s_axis_tready``, ``m_axis_tvalid`` and ``pready`` are low. They
fall as soon as ``rst_n`` falls, whatever state the registers start in. The
release passes a two-stage synchronizer, and the ports open one cycle after
the internal reset ends, so no transfer meets logic that is still in reset.
These are the decoder's cycles, so both blocks open their ports in the same
cycle.

Reset drops the burst in progress and every beat in the output buffer, and
restores every register and counter to its reset value, which leaves the block
in IDLE with CTRL.ENABLE clear. Samples accepted before reset are forgotten.

Shared reset
~~~~~~~~~~~~

The demodulator and the gf64 decoder that takes its ``m_axis`` must share
``rst_n``. This is an integration rule of the block. A reset of the
demodulator alone in mid-burst would leave the decoder with an open frame, and
the next burst's beats would join that frame and be lost with it as ERR_LEN.
With a shared reset both blocks drop the burst, and neither emits a partial
frame afterwards.

Reset also clears the decoder's VALID flags. Software must set the decoder's
code slot VALID again before it sets CTRL.ENABLE, so that the first burst
after reset finds its slot valid.
