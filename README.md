# Fukui-NBLDPC

Fukui-NBLDPC is a row-parallel layered decoder for quasi-cyclic non-binary LDPC
codes over GF(32) and GF(64). It uses the modified trellis min-max algorithm
with check-node messages compressed to their L most reliable entries,
delta-domain a posteriori updates and layer-level early termination. It
decodes one layer a clock at 96 MHz on IHP SG13G2, and its latency from the
last input beat to the first output beat is a fixed function of the code and
the terminating layer.

```
            APB4                                   
              |                                    
        +-----v------+  code slots, frame ring     
        |  fk_seq    |--------------------------+  
        | registers  |  layer descriptors (S0)  |  
        | issue,     |-----------+              |  
        | scoreboard |           |              |  
        +-----^------+           v              v  
 s_axis  +----+------+   +---------------+  +------------+
 ------->| fk_ingest |-->| fk_vn_lane x Nb|->| fk_cn_unit |
 channel | 2 slots   |S2 | recover, 1-MF, |S4| 2-MF, L-MF,|
 values  +-----------+   | N2D, scale     |  | compressor |
                         +-------^-------+  +-----+------+
                                 | S2             | S7
                         +-------+--------+  +----v--------+
                         | fk_llr_update  |<-| fk_cn_store |
                         | a posteriori   |S7+-------------+
                         | memory, update |
                         +-------+--------+
                                 | S8
                         +-------v--------+       m_axis
                         | fk_term_out    |------------->
                         | stop, decisions|  decisions,
                         | output, status |  status beat
                         +----------------+
```

The repository also holds the decoder's first companion block, the burst
demodulator `fk_demod`. It finds bursts of 64-ary orthogonal symbols by their
preamble, recovers carrier and timing, and delivers the gf64 decoder's input
stream, one beat of 64 symbol metrics a symbol. Its `m_axis` connects straight
to the gf64 decoder's `s_axis`, and the two share `rst_n`.

```
 s_axis   +----------+ filtered  +-----------+ peak, sum   +------------+
 -------->| fk_dm_   |--samples->| fk_dm_    |------------>| fk_dm_ctrl |<-- APB4
 I/Q      | front    |     |     | detect    |             | fk_dm_regs |
 samples  | RRC FIR  |     |     +-----------+             | states     |
          +----------+     |                               +-----+------+
                           |     +-----------+  chips      +-----v------+
                           +---->| fk_dm_    |------------>| fk_dm_     |
                                 | timing    |             | carrier    |
                                 | Farrow    |<--+     +---| NCO, derot.|
                                 +-----------+   |     |   +-----+------+
                                  loop errors    |     |         | chips
                                 +-----------+   |     |   +-----v------+
                                 | fk_dm_    |---+-----+   | fk_dm_corr |
                                 | decide    |<------------| FHT 64     |
                                 | CORDIC, / |    c(a)     +-----+------+
                                 +-----+-----+                   | c(a)
                                       | G                 +-----v------+  m_axis
                                       +------------------>| fk_dm_out  |-------->
                                                           | metrics,   | to gf64
                                                           | buffer     | decoder
                                                           +------------+
```

## Features

Decoder `fk_nbldpc`:

- Two builds from one source: gf32 (Z = 31, up to 30 x 4 circulants, L = 4,
  bit LLRs on a 128-bit stream) and gf64 (Z = 63, up to 16 x 4, L = 8, 64
  symbol metrics on a 384-bit stream). Decisions and a status word leave on a
  128-bit stream.
- Two code slots loaded over APB and selected per frame, with Imax and tau.
- Compressed CN messages (4L + Nb fields a row), two-stage two-minimum finder,
  recovery of the symbols outside the compressed set from entry L's per-lane
  value or, with an offset set per code slot (RECOVER), from I_L plus that
  offset, delta-domain LLR update, and termination after tau consecutive
  valid layers.
- Input buffering of the next frame during decoding, frame errors reported in
  order, and backpressure on both streams, with register slices at the output
  stream and the gf32 input.
- Bound checkers with concurrent assertions on every unit but the CN store
  and on the ports, and formal proofs of the hazard scoreboard, of frame order
  through the input buffer and the output, of a symbol's path from the input
  stream to its first-touch read, and of the output side's latency.

Burst demodulator `fk_demod`:

- One complex sample a clock on a 32-bit stream, bursts back to back, with
  the plan's impairments: any phase and timing, carrier offset up to 0.4 % of
  the chip rate, clock offset up to 100 ppm.
- RRC matched filter, sliding preamble correlator with a differential sum
  per sample phase, Farrow interpolators and timing NCO, carrier NCO, 64-point
  fast Hadamard transform, shared CORDIC and sequential divider, metrics
  scaled by G = min(A / sigma^2, 43 / A), and an output buffer with the
  truncation rule on overflow.
- APB registers for the burst length, code slot, repetition counts,
  threshold and loop gains, with status and counters.
- Every unit has a bound checker and a unit testbench, against the C model
  for all but the control unit. The top-level testbench compares every
  symbol, detection and beat with the model, and a chain testbench drives the
  demodulator into the gf64 decoder against both models. Formal proofs cover
  the output buffer and the burst control.

The decoder's specification is in `doc/`: the interface (`doc/interface.rst`),
the bit-exact decoding algorithm (`doc/algorithm.rst`), the microarchitecture
(`doc/microarchitecture.rst`), the design review (`doc/design_review.rst`)
and the verification plan and its figures (`doc/verification.rst`). The
demodulator's chapters are `doc/demod_interface.rst`,
`doc/demod_algorithm.rst` and `doc/demod_microarchitecture.rst`. Software
sees the blocks through `sw/fk_nbldpc_regs.h` and `sw/fk_demod_regs.h`.

## Commands

| Command | What it does |
| --- | --- |
| `make test VARIANT=gf32 SEED=11` | CN unit testbench, the top-level testbench with every layer compared with the C reference model over DPI, the tests `smoke`, `reset` and `resetwait` again on seeds 3, 6 and 23, and the model's self-tests |
| `make test-demod` | The demodulator model's self-test, its unit testbenches (against the model, but for the control unit) and its top-level tests against the model |
| `make test-demod-sweep` | The demodulator's top-level tests on seeds 1 to 20, each from its own random start state |
| `make test-chain` | The demodulator driving the gf64 decoder, with every beat and frame compared with the two models and every converged frame's syndrome checked |
| `make lint` | Verilator `-Wall` and slang on both decoder builds, with and without the bound checkers, and on the demodulator and its units with theirs, and a compile of the decoder's register header for each build |
| `make elab` | The synthesis tool's design lint on both decoder builds and the demodulator |
| `make coverage` | Line, branch and cover-point figures from the data of the `make test` runs of both decoder builds and of the demodulator's top-level tests and seed sweep |
| `make formal` | SymbiYosys proofs of the decoder's scoreboard, input frame order and input data path (both builds), output order and latency, and of the demodulator's output buffer and burst control, at small sizes |
| `make mutants` | The deliberate faults of `dv/mutants/table.rst`, thirty of the decoder and thirty-one of the demodulator, each against its test |
| `make sim-event VARIANT=gf32` | The top-level tests `smoke`, `stall` and `errframes` with every bound checker in the event-driven simulator |
| `make sim-event-dm` | The demodulator's output and control unit testbenches with their bound checkers in the event-driven simulator |
| `make synth` | Synthesis and timing of both decoder builds and of the demodulator at 96 MHz, slow corner. It fails when a build's worst setup slack after repair leaves less than the 1 ns layout margin |
| `make pnr` | Synthesis and layout of the reduced gf32 top, of each of the nine units of the reduced gf64 top one by one and of the whole demodulator at the slow and fast corners, the equivalence check of each routed netlist, `make gls` on both builds and `make gls-dm` |
| `make gls VARIANT=gf32` | The test `smoke` on the synthesized full netlist in the event-driven simulator, started from X, with the check that the control outputs are known in and after reset |
| `make gls-race` | A fall of `rst_n` swept across SHIFT and MULT writes on the synthesized sequencer registers, with slow-corner delays and timing checks, and the paths from `rst_n` to the code slot tables; not part of CI |
| `make gls-dm` | The demodulator's top-level test `random` on its synthesized netlist in the same way, its beats, write responses and register reads compared with the model |
| `make fer VARIANT=gf32 EBN0=3.0:0.25:4.5 FRAMES=20000` | The bit-exact C model on BPSK over AWGN beside a floating-point min-max decoder |
| `make rtlfer VARIANT=gf64 EBN0=3.5 FRAMES=300` | The RTL on noisy frames, with mismatches, iterations per frame and worst latency |
| `make dmfer EBN0=1.2:0.2:2.0 FRAMES=300` | The demodulator model followed by the gf64 decoder model on bursts with random offsets, beside the decoder on ideal metrics |
| `make dmrtlfer EBN0=1.4,1.6,1.8 FRAMES=6` | The demodulator driving the gf64 decoder in RTL on noisy bursts at random offsets, with missed bursts, frame errors, mismatches against both models, iterations a frame and worst latency |
| `python3 model/mkcode.py --q 32 --cols 30 --rows 4 -o codes/r087.json` | Builds a code table with galois (in `build/venv` after `make python-env`) |
| `make python-env` | Makes the Python environment in `build/venv` with the packages of `requirements.txt`. Every Python step of the makefiles runs in it, and a target that needs it makes it first |

`.ci/run` installs what it needs: missing tools from the distribution
(`python3-venv` where `python3` has no `venv` module) and the Python packages
into `build/venv`. It then checks the tools (`make check-tools`) and runs
lint, test (both builds), the demodulator's tests and their seed sweep, the
chain tests, elab, coverage, formal and mutants. The tools behind each step,
and their versions, are listed in
`tools/README.rst`. `make synth` and `make pnr` run outside CI.

The full builds are 2.1 M (gf32) and 3.0 M cells (gf64), too large for a
layout run, so `make pnr` lays out reduced builds from one configuration
(`syn/config.mk`) and one set of constraints (`syn/fk_nbldpc.sdc`). A reduced
build is the variant with NB_MAX = 4. It keeps the field, Z, L, the stream
widths, every pipeline stage and the logic of a lane, and has fewer VN lanes
and CN unit inputs. The whole gf32 top is laid out at that size, which places
every unit, the CN store with its SRAM macros among them. The reduced gf64
top is 820 k cells, so each unit of its unit table (Microarchitecture,
section Units) is laid out alone:

| Unit | Module | Layout |
| --- | --- | --- |
| Reset | `fk_reset_sync` | Three registers on a fixed die of 140 x 140 um, the smallest that the power ring takes (a core of 100 um and 20 um to the edge) |
| Sequencer | `fk_seq` | Whole |
| Descriptor pipeline | `fk_desc_pipe` | Whole |
| Ingest | `fk_ingest` | Whole, with its 48 SRAM macros, at 25 % utilization |
| CN message store | `fk_cn_store` | Whole, with its 7 SRAM macros |
| Variable-node lane | `fk_vn_lane` | One copy (LANE = 0) of the NB_MAX lanes |
| Check node | `fk_cn_unit` | Whole |
| LLR update | `fk_llr_update` | Whole, with the a posteriori banks in flops (647 k cells) |
| Termination and output | `fk_term_out` | Whole |

The C2V recovery is laid out inside the VN lane and the LLR update. The top
adds only the wiring between the units. A unit takes the released reset at
its `rst_n` port, which the port delays time like any other input. Only a
design that holds the reset synchronizer (the gf32 and gf64 tops and the
demodulator) has the false path on `rst_n`. The full builds' timing is
covered by `make synth`, whose estimate includes the wires and clock tree of
the full size. The demodulator, at 159 k cells, is laid out whole from the
same configuration and constraints.

## Measured results

Release 1.1 is the tag `v1.1`. Two runs were made on its commit, on a clean
clone: `.ci/run` with an empty HOME passed all fourteen steps in 58 minutes,
and `make pnr` as one command passed in 137 minutes (every layout met at both
corners with every net routed and no router violation, every routed netlist
proved equal to its RTL, and the gate-level tests of both decoder builds and
of the demodulator passed), both on a machine loaded by other runs. The
tables below give its figures where they are marked as of release 1.1. Since
the tag, the decoder keeps Q' at 7 bits
for the a posteriori update and takes new recovery offsets, and the
demodulator's threshold test uses a held energy and its marker test looks
one repetition ahead. The VN lane's recovery and the gf32 input slots were
then restructured for timing with no cycle changed, and tests were added
for short bursts, bursts after a stronger one, the marker test's bounds and
the demodulator's saturations. The code slot tables now take each write
one cycle after its access phase, from registers that reset cannot reach,
so that a reset at any instant leaves every entry old or new. The CN store
now registers its read data at the end of S0 from a read made one cycle
ahead, so that `make synth` keeps its layout margin on gf64, and `make pnr`
lays out every unit of the gf64 top; both passed on a clean clone of the
previous tree, whose decoder RTL this tree keeps unchanged. After every
received burst the demodulator now clears the detector's repetition sum
until both correlation windows of a product lie after the burst's last
chip, or at the end alone when the end lies inside the next preamble, so
that bursts sent back to back are received at every DET_REPS. On this tree
the demodulator's synthesis and its targets of `make pnr` were run again,
and the decoder's were not. Each table says which figures were measured
again on this tree.

### Decoder

Latency runs from the cycle the last input beat is accepted to the cycle the
first output beat is valid, with the sink ready, on the full codes
(`dv/tests/cases/*/full.json`, 30 x 4 and 16 x 4) at Imax = 8.

| Figure | gf32 | gf64 | Target |
| --- | --- | --- | --- |
| Worst latency, frames running all 8 iterations (`make test`, test `full8`) | 1,193 cycles | 2,115 cycles | 1,300 / 2,400 |
| Worst latency in any test at Imax 8 or less (`make test`, test `stall` for gf64) | 1,193 cycles | 2,163 cycles | 1,300 / 2,400 |
| Latency equal to the formula of the interface specification (`make test`) | every frame | every frame | every frame |
| Back-to-back frame period at Imax = 8 (`make test`, test `full8`) | 1,180 cycles, 378 Mb/s | 2,102 cycles, 276 Mb/s | 330 Mb/s (gf32) |
| gf64 at 16 x 2 (`make test-top VARIANT=gf64 TB_CODES=dv/tests/cases/gf64/m2 TESTS=full8`, release 1.0) | | 1,047 cycles worst latency, 1,034 cycles a frame, 561 Mb/s | |
| Top-level tests, every layer compared with the model (`make test-top`, SEED = 11, this tree) | 31 of 31 | 31 of 31 | |
| CN unit testbench against the model (`make test`, `test-cn`) | 8,282 checks | 8,282 checks | |
| `make rtlfer VARIANT=gf32` and `make rtlfer VARIANT=gf64`, default points, 200 frames each, full codes of the test cases (gf32 with its recovery offset of 2, gf64 on the release 1.0 RTL), not run again on this tree | 0 mismatches; FER 0.99, 0.265 and 0, 8.00, 6.29 and 3.38 iterations a frame at 3.5, 4.0 and 4.5 dB; worst latency 1,193 | 0 mismatches; FER 0.83, 0 and 0, 7.86, 4.05 and 3.00 iterations a frame at 1.0, 1.5 and 2.0 dB; worst latency 2,115 | |

The error-rate figures use `codes/r087.json` (gf32, 30 x 4) and
`codes/r075.json` (gf64, 16 x 4), Imax = 8 and tau = M, with the crossing of
FER 1e-2 interpolated on the logarithm of the FER between points. The
decoding-algorithm chapter splits the loss between compression and
fixed-point arithmetic (section Sources of the error-rate loss) and gives the
sweep that chose each code's recovery offset (section Recovery offset per
code). Since release 1.1 the variable-node step keeps Q' at 7 bits for the
update and clips it at 63 toward the check node only, which ended the failed
frames that finished with every decision wrong, and the offsets were chosen
again with it: 2 on the gf32 tables of 30 x 4 blocks and 1 on the gf64
tables of 16 x 4. The rows marked release 1.1 and the last three rows were
measured on the model of release 1.1, with Q' of 6 bits for the update.

| Figure | gf32 | gf64 | Target |
| --- | --- | --- | --- |
| Eb/N0 at FER 1e-2, fixed-point model of this tree with the tables' offsets (2 and 1) / floating point, 20,000 frames a point (`make fer VARIANT=gf32 EBN0=4.25,4.5 FRAMES=20000 FER_FLOAT=0`: 0.0224 and 0.0006; `make fer VARIANT=gf64 EBN0=1.25,1.375,1.5 FRAMES=20000 FER_FLOAT=0`: 0.02745, 0.00145 and 0.00025; floating point from `make fer VARIANT=gf32 EBN0=3.0:0.25:4.5 FRAMES=20000 FER_RECOVER=0` and `make fer VARIANT=gf64 EBN0=1.0:0.25:1.5 FRAMES=20000`, earlier runs on other frames) | 4.31 / 4.14 dB, gap 0.17 dB | 1.29 / 1.08 dB, gap 0.21 dB | gap of 0.2 dB or less |
| Release 1.1, Q' of 6 bits for the update, gf32 at offset 2 and gf64 at 0 (`make fer VARIANT=gf64 EBN0=1.0:0.25:1.5 FRAMES=20000`) | 4.32 dB, gap 0.18 dB | 1.43 dB, gap 0.35 dB | |
| Release 1.1, with no offset on gf32 (`FER_RECOVER=0`) and with an offset of 1 on gf64 (`make fer VARIANT=gf64 EBN0=1.25,1.5 FRAMES=20000 FER_RECOVER=1 FER_FLOAT=0`) | 4.39 dB, gap 0.25 dB | 1.37 dB, gap 0.29 dB | |
| Failed frames that end with over half of their decisions wrong, model of this tree, 2,000 frames a point (`make fer VARIANT=gf64 EBN0=1.0,1.25,1.5 FRAMES=2000 FER_FLOAT=0 FER_RUNAWAY=1` at offsets 0 and 1, `make fer VARIANT=gf32 EBN0=4.25,4.5 FRAMES=2000 FER_FLOAT=0 FER_RUNAWAY=1` at 0 and 2) | 0 of 185 failed frames (release 1.1 at offset 2: 2 frames with every decision wrong) | 0 of 3,167 (release 1.1 at offset 0: 16 of 1,975 with every decision wrong) | |
| Fixed point without compression, 20,000 frames (gf32) and 1,000 frames (gf64) a point (`make fer VARIANT=gf32 EBN0=4.0,4.25,4.5 FRAMES=20000 FER_FIXED_CN=exact`, `make fer VARIANT=gf64 EBN0=1.0,1.25,1.5 FRAMES=1000 FER_FIXED_CN=exact`) | 4.15 dB | 1.23 dB | |
| Floating point with the compression and recovery, same runs with `FER_FLOAT_CN=short` | 4.38 dB | between 1.25 and 1.5 dB | |
| Average iterations a frame at 4.25 dB, fixed point / floating point (20,000 frames) | 5.2 / 2.5 | | |

The fixed-point decoder counts iterations up to its terminating layer, which
at tau = M lies one iteration of valid layers past convergence. The
floating-point decoder stops at the end of the first iteration whose
decisions satisfy every check.

| Figure (`make synth`, slow corner, 96 MHz) | gf32 | gf64 | Target |
| --- | --- | --- | --- |
| Worst setup slack after repair, layout estimate, against the clock | +1.031 ns (release 1.1: +1.008 ns) | +1.023 ns (release 1.1: +1.007 ns) | 0 or more, with 1 ns left for layout |
| Worst setup slack before repair, netlist as written, with the 1 ns margin held back | -2.08 ns (input slots' first-touch read, `read_entry_s1` to `ingest_vn_llr_s2`) | -1.47 ns (VN lane S2, `first_s2` to `total_min_s3`) | |
| Critical path after repair | VN lane S2 (`first_s2` to `zref_s3`) | VN lane S2 (`first_s2` to `zref_s3`) | |
| Cells (registers), area | 2.19 M (369 k), 35.4 mm² | 3.07 M (565 k), 61.6 mm² | |
| Run time, peak memory | 269 s on 8 threads, 6.5 GB, on a loaded machine | 317 s on 8 threads, 9.7 GB, on a loaded machine | |

These synthesis runs were made on the decoder RTL of this tree, and `make
synth` passes on both builds and the demodulator. The CN store registers its
read data at the end of S0, so the old message's recovery in S1 starts from a
flop and not from the macros' access time of about 5.3 ns. The synthesis
constraints hold 1 ns of the period back as setup uncertainty, so that a path
that meets there keeps that much for layout. The tool spends any slack
beyond that margin on area, so each build ends a few hundredths of a
nanosecond past the margin, and a change anywhere in the design can move the
result of a path that it does not touch. With the margin held back, the next
paths are the VN lane's S2 at +0.02 to +0.06 ns, the gf32 input slots'
first-touch read at +0.06 ns and the APB read of the code slot tables at +0.10
ns (gf32) and +0.11 ns (gf64).

The layout runs of `make pnr` are at 96 MHz, with the slow (1.08 V, 125 C)
and fast (1.32 V, -55 C) corners on the extracted parasitics. Cells are
without fill and decap cells. Every figure of the decoder below comes from
one `make -j2 pnr` on a clean clone of the previous tree, whose decoder RTL,
constraints and layout scripts this tree keeps, beside other jobs, so its
run times are upper figures. It laid out every block in 44 minutes and stopped on the LLR
update's equivalence check, which the full disk left without an answer. A
plain `make pnr` in the same clone, with space freed, then ran that check
and the gate-level tests again and passed. The layout check also counts the
faults of the router's own wiring check of the final metal (opens, dead
ends, rings and joints). The CN store's registers have no reset, so its
report has no recovery or removal path.

| Figure (`make pnr`) | gf32 top, NB_MAX = 4 | Reset synchronizer `fk_reset_sync` | Sequencer `fk_seq` | Descriptor pipeline `fk_desc_pipe` | Input buffer `fk_ingest`, NB_MAX = 4 | CN store `fk_cn_store`, NB_MAX = 4 | Target |
| --- | --- | --- | --- | --- | --- | --- | --- |
| Cells (registers), SRAM macros | 353 k (52 k), 4 x 2P 256x32 | 15 (3), none | 23.3 k (3.9 k), none | 1.5 k (528), none | 49 k (2.8 k), 48 x 1P 64x64 | 3.8 k (201), 7 x 2P 256x32 | |
| Cell area, of which macros; die | 5.56 mm², 0.39 mm²; 3.15 x 3.15 mm | 260 um²; 0.14 x 0.14 mm | 0.35 mm²; 0.79 x 0.79 mm | 0.037 mm²; 0.26 x 0.26 mm | 2.97 mm², 2.42 mm²; 3.34 x 3.34 mm | 0.71 mm², 0.67 mm²; 1.16 x 1.16 mm | |
| Unrouted nets, router violations, wiring faults | 0, 0, 0 | 0, 0, 0 | 0, 0, 0 | 0, 0, 0 | 0, 0, 0 | 0, 0, 0 | 0, 0, 0 |
| Worst setup slack, slow / fast | +1.73 / +3.43 ns | +2.96 / +3.65 ns | +2.67 / +3.54 ns | +5.81 / +6.67 ns | +0.77 / +2.74 ns | +4.56 / +6.38 ns | 0 or more |
| Worst hold slack, slow / fast | +0.24 / +0.13 ns | +0.53 / +0.22 ns | +0.28 / +0.16 ns | +0.20 / +0.13 ns | +0.29 / +0.13 ns | +0.18 / +0.29 ns | 0 or more |
| Worst recovery / removal slack of the reset tree, slow / fast | +4.30 / +0.88, +7.87 / +0.37 ns | +6.87 / +0.64, +7.12 / +0.26 ns | +5.05 / +0.92, +6.38 / +0.64 ns | +7.11 / +0.63, +7.23 / +0.55 ns | +1.58 / +1.23, +5.00 / +0.70 ns | no path | 0 or more |
| Equivalence of the routed netlist with its RTL | proved, 1,398 compare points, in 113 s and 5.3 GB | proved, 2 compare points | proved, 3,387 compare points | proved, 264 compare points | proved, 15,160 compare points, 48 macros at their pins | proved, 2,356 compare points, 7 macros at their pins | proved |
| Flow run time, largest step's memory | 8 minutes, 3.1 GB | 37 s, 0.4 GB | 63 s, 0.5 GB | 42 s, 0.4 GB | 9 minutes, 1.8 GB | 140 s, 0.4 GB | |

| Figure (`make pnr`) | VN lane `fk_vn_lane` | CN unit `fk_cn_unit`, NB_MAX = 4 | LLR update `fk_llr_update`, NB_MAX = 4 | Termination and output `fk_term_out`, NB_MAX = 4 | Target |
| --- | --- | --- | --- | --- | --- |
| Cells (registers), SRAM macros | 31 k (1.75 k), none | 64 k (3.5 k), none | 647 k (122 k), none | 69 k (6.7 k), none | |
| Cell area; die | 0.35 mm²; 0.80 x 0.80 mm | 0.76 mm²; 1.19 x 1.19 mm | 10.78 mm²; 4.35 x 4.35 mm | 0.90 mm²; 1.25 x 1.25 mm | |
| Unrouted nets, router violations, wiring faults | 0, 0, 0 | 0, 0, 0 | 0, 0, 0 | 0, 0, 0 | 0, 0, 0 |
| Worst setup slack, slow / fast | +1.71 / +5.03 ns | +2.20 / +3.44 ns | +0.47 / +2.55 ns | +2.50 / +3.91 ns | 0 or more |
| Worst hold slack, slow / fast | +0.34 / +0.17 ns | +0.32 / +0.16 ns | +0.18 / +0.20 ns | +0.15 / +0.19 ns | 0 or more |
| Worst recovery / removal slack of the reset tree, slow / fast | +7.43 / +0.33, +7.37 / +0.41 ns | +7.35 / +0.41, +7.35 / +0.43 ns | +1.89 / +1.47, +5.22 / +0.80 ns | +3.35 / +1.53, +5.67 / +0.88 ns | 0 or more |
| Equivalence of the routed netlist with its RTL | proved, 838 compare points | proved, 234 compare points | proved, 3,650 compare points, in 286 s and 6.2 GB | proved, 162 compare points | proved |
| Flow run time, largest step's memory | 151 s, 0.5 GB | 268 s, 0.7 GB | 17 minutes, 5.9 GB | 101 s, 0.8 GB | |

The reset synchronizer's setup path runs from `rst_n` to `ports_open`, and
the LLR update's from its S8 descriptor input through the live-layer test to
the write-back observation output, both timed through the port delays.

| Figure (`make gls` within `make pnr`, SEED = 11, decoder RTL of this tree) | gf32, full netlist (2.19 M cells) | gf64, full netlist (3.07 M cells) | Target |
| --- | --- | --- | --- |
| Test `smoke` on the synthesized netlist, started from X | passed, 3,818 cycles; compile 22 s in 4.4 GB, run 37 s with the compile in 3.4 GB, on a loaded machine | passed, 7,256 cycles; compile 29 s in 6.3 GB, run 61 s with the compile in 4.4 GB, on a loaded machine | one top-level test |
| Control outputs known from the first clock edge to the first handshake | 5 edges in reset and 4 after release, all known | 5 edges in reset and 4 after release, all known | all known |

| Figure (`make gls-race`, SEED = 11, gf32 sequencer registers, RTL of this tree) | Result | Target |
| --- | --- | --- |
| Paths from `rst_n` to the data pins of the SHIFT and MULT registers | none of 10,500 (all 10,500 on the RTL before the posted write) | |
| Offsets of a fall of `rst_n` from -12 to 1 ns of the edge that ends a write's access phase, by 20 ps, failed | 651, 0 (17 failed on the RTL before the posted write) | every entry old or new (interface specification, section Reset) |

| Figure | gf32 | gf64 | Target |
| --- | --- | --- | --- |
| Line and branch coverage of the design (`make coverage`) | 98.6 % / 99.3 % (291 of 295 lines, 290 of 292 branches) | 98.6 % / 99.0 % (282 of 286, 299 of 302) | 90 % each |
| The same for the demodulator, from its top-level run and seed sweep, 630 runs (`make coverage`) | 100.0 % / 99.8 % (364 of 364 lines, 505 of 506 branches) | | 90 % each |
| Test-plan cover points hit (`make coverage`) | every point of the decoder, the three of the 7-bit Q' update path included; every point of the demodulator but the two listed gaps | | every point hit or listed |
| Formal proofs (`make formal`) | scoreboard, input frame order and output order and latency, all complete proofs at one small size; the whole run with the demodulator's proofs and the input buffer's data proofs (twelve runs, all passed) took 11 minutes in the `.ci/run` of this tree | | |
| Mutants (`make mutants`, rows m01 to m39, in the `.ci/run` of this tree) | 26 of 30 killed, 2 proved equivalent (m17, m24), 2 waived (m13, m36) | | at most 2 waived |
| `.ci/run` on a clean clone with an empty HOME, 8 cores | 27 minutes with `CI_JOBS=6` and the machine to itself, 14 of 14 steps passed | | 30 minutes |

The coverage, mutant and CI figures come from one `.ci/run` on a clean clone
of this tree before its last commit, which changes only the README. It ran
lint, elab, formal (twelve runs), both decoder builds with their tests (31
of 31 on each, the extra seeds, the CN unit and the model's self-tests), the
demodulator's tests and seed sweep (600 passed, no listed known issue), the
chain tests (6 of 6), coverage and every mutant row (55 killed, 6 survived
as listed), with `CI_JOBS=6`. The decoder builds took 19 and 20 minutes
beside the mutant builds and the demodulator's sweep, which set the run's
length.

### Burst demodulator

| Figure | Result | Target |
| --- | --- | --- |
| Model self-test (`make dm-model-test`): strong bursts at several offsets give the sent symbols, a burst at the operating point decodes through the gf64 decoder model, noise alone gives no beat, each inequality of the marker test decides alone at its bound | 41 passed, 0 failed, 1 listed known issue (the second operating-point burst, which the decoder loses at its offset of 1) | |
| Unit testbenches, against the model but for the control unit (`make test-demod`) | 0 mismatches: front end 21,515 filtered samples, detector 123,269 samples and 27 peaks (214 threshold tests decided by the held energy, 18 clears of the sum, 2 of them after an end inside a preamble, with 13,983 sums, 7 crossings and 7 peaks within 128 K_det samples after the cleared span), timing 8,629 strobes, carrier 8,960 chips (256 at the corners of the range, clamped by the derotator), correlator 3,042 checks (42 markers found in 104 tests, 90 of them at a bound of one inequality), decision 72,123 checks, output 1,448 checks, back end together 1,680 checks, control 1,626 checks | |
| Top-level tests, every symbol, detection and beat compared with the model (`make test-demod-sweep`, seed 7, the seed of `make test-demod-top`) | 30 of 30 passed | |
| The same on seeds 1 to 20 (`make test-demod-sweep`) | 600 passed, 0 failed, no listed known issue; 693,815 symbols, 20,195 detections (1,786 false) and 190,731 beats compared | |
| Short bursts back to back, each with its own carrier offset, clock offset and level, every beat checked against the symbols sent (`make test-demod-sweep`, tests `short_abut` and `short_abut_reps`, seeds 1 to 20) | every burst received whole, no beat at no burst, no symbol error: 48 bursts of 1 to 6 symbols a run at the reset values, and 32 of 1, 2, 3 and 6 symbols at PRE_REPS 33, DET_REPS 15, PULL_REPS 4, AMP_REPS 4 | |
| Near-noiseless bursts back to back at (DET_REPS, BURST_SYMS) = (2, 2), (4, 5), (5, 6) and (6, 7), PULL_REPS 6, AMP_REPS 8 and the least PRE_REPS, at the reset THRESH (`make test-demod-sweep`, test `abut_det_reps`, seeds 1 to 20) | all 504 bursts of a run received whole on every seed, BURSTS 504, no beat at no burst (before the clear after every received burst: 5 to 13 lost a seed, 184 in all, with 231 beats at no burst) | |
| ENABLE set inside a short burst's preamble with a second burst directly after it (`make test-demod-sweep`, test `enable_inside_abut`, 120 trials a seed, N = 1 to 4, seeds 1 to 20) | The second burst was received whole in all 1,533 trials in which the block left the first before the second's preamble repetition 14, which the test requires. Of the 119 trials that left it later, 7 received it, and of the 748 in which the first burst gave no beat (its detection ended false), 532 | |
| Latency of a beat that finds the output buffer empty, from the last input sample it needs (`make test-demod-sweep`) | 57 cycles on all 189,971 such beats, none early (80 more were later, behind pending beats) | 57 cycles, the specification's |
| Chain test, `fk_demod` into the gf64 decoder against both models (`make test-chain`, SEED = 11) | `op`, `strong`, `reset`, `backtoback`, `powerup` and `fer` (two bursts at 1.6 dB) passed, 0 mismatches on every link beat and output frame, every link beat 57 cycles after its last sample, 0 marker errors; worst latency from the link's `tlast` to the first output beat 1,081 cycles | |
| Chain on the model of release 1.1, random offsets, 20,000 bursts a point in four runs of 5,000 (`make dmfer EBN0=x FRAMES=5000 DMFER_SEED=s`, seeds 49 to 52 at 1.5 dB, 41 to 44 at 1.6 dB, 45 to 48 at 1.7 dB) | FER 4.38e-2, 9.75e-3 and 3.25e-3; FER 1e-2 at 1.60 dB against 1.43 dB for the decoder on ideal metrics (`make fer VARIANT=gf64`), a loss of 0.17 dB; 6, 3 and 3 bursts missed | loss of 1.0 dB or less at 20,000 bursts a point |
| Chain on the model of this tree, random offsets, 20,000 bursts a point in four runs of 5,000 (`make dmfer EBN0=x FRAMES=5000 DMFER_SEED=s`, seeds 73, 76, 79 and 82 at 1.4 dB, 71, 74, 77 and 80 at 1.5 dB, 72, 75, 78 and 81 at 1.6 dB) | FER 6.92e-2, 1.38e-2 and 3.55e-3; FER 1e-2 at 1.52 dB against 1.29 dB for the decoder on ideal metrics (`make fer VARIANT=gf64`, offset 1), a loss of 0.23 dB; 11, 5 and 5 bursts missed, all at the signal test; marker at a wrong repetition in 6, 5 and 2 bursts | loss of 1.0 dB or less at 20,000 bursts a point |
| Chain in RTL on noisy bursts at random offsets, six bursts a point (`make dmrtlfer`, SEED = 11, release 1.1) | 1.4 / 1.6 / 1.8 dB: 0 missed, 1 / 1 / 0 frame errors, 0 mismatches against either model, 7.00 / 4.67 / 3.50 iterations a frame, worst latency 2,151 / 2,151 / 1,214 cycles | |
| Missed bursts at 1.6 dB, 20,000 bursts (`make dmfer EBN0=1.6 FRAMES=20000 DMFER_SEED=31 DMFER_ARGS="--acquire 1"`, and seed 32 with `--corners 1`) | 1e-4 at random offsets, 5.5e-4 at the worst offsets, none by the marker timeout | at most 1e-3 |
| Missed bursts at 1.6 dB right after a burst 10 dB stronger, 20,000 bursts in four runs of 5,000 (`make dmfer EBN0=1.6 FRAMES=5000 DMFER_SEED=s DMFER_ARGS="--follow 10:0"`, seeds 64 to 67, and `DMFER_ARGS="--acquire 1 --follow 10:0 --corners 1"`, seeds 74 to 77) | 5.5e-4 at random offsets (chain FER 4.8e-3), 3.25e-3 at the worst offsets, all at the signal test; marker at a wrong repetition in 6 and 12 bursts | at most 1e-3 |
| Marker at a wrong repetition, 20,000 bursts, the same runs, 1.4 dB with seed 33, and 1.4 and 1.6 dB with seed 1 | 0, 6, 4, 3 and 4 bursts (release 1.1: 8, 22, 22, 19 and 14) | none (design-review row DM1) |
| False detections, noise alone at the default threshold (`make dmfer DMFER_SEED=2 DMFER_ARGS="--noise 200000000"`, with the held energy) | none in 6e8 samples (release 1.1: 1, no beat) | at most 1 in 1e7 |
| Formal proofs of the output buffer and the burst control (`make formal`) | complete proofs by k-induction at one small size | |
| Mutants (`make mutants`, rows m40 to m70, in the `.ci/run` of this tree) | 29 of 31 killed, 2 waived (m49 and m62) | at most 2 waived |

| Figure (`make synth`, slow corner, 96 MHz) | fk_demod | Target |
| --- | --- | --- |
| Worst setup slack after repair, layout estimate, against the clock | +1.20 ns (release 1.1: +1.23 ns) | 0 or more, with 1 ns left for layout |
| Worst setup slack before repair, with the 1 ns margin held back | -1.86 ns (timing interpolator, `window_s6` to `t1_part_s7`) | |
| Critical path after repair | the correlator's timing error sum (`term_negative_q` to `timing_sum_q`) | |
| Cells (registers), area, macros | 161 k (19.1 k), 4.20 mm², 20 x 2P 256x32 | |
| Run time on 8 threads, peak memory | 34 s on a loaded machine, 0.77 GB | |

| Figure (`make pnr`, 96 MHz) | fk_demod, whole | Target |
| --- | --- | --- |
| Cells (registers), SRAM macros | 181 k (19.1 k), 20 x 2P 256x32 | |
| Cell area, of which macros; die | 4.34 mm², 1.93 mm²; 2.81 x 2.81 mm | |
| Unrouted nets, router violations, wiring faults | 0, 0, 0 | 0, 0, 0 |
| Worst setup slack, slow / fast | +1.68 / +5.09 ns (slow: the detector's new squares, `cq_s9` to `cq_square_s10`) | 0 or more |
| Worst hold slack, slow / fast | +0.19 / +0.13 ns | 0 or more |
| Worst recovery / removal slack of the reset tree, slow / fast | +5.11 / +1.71, +8.22 / +0.71 ns | 0 or more |
| Equivalence of the routed netlist with its RTL | proved in two steps: the synthesized netlist against the RTL, 6,582 compare points, and the routed netlist against the synthesized one, 64,197 compare points, 20 macros at their pins | proved |
| Flow run time, largest step's memory | 6 minutes on a loaded machine, 1.7 GB; the equivalence steps 86 s and 8 s on 8 threads | |
| Test `random` on the synthesized netlist, started from X (`make gls-dm`, seed 7) | passed, 376,449 cycles, 79 s with a 2 s compile on a loaded machine, 0.5 GB; 1,953 beats compared | one top-level test |
| Control outputs known from the first clock edge to the first handshake (`make gls-dm`) | 4 edges in reset and 7 after release, all known | all known |

Every figure of the demodulator above was measured on the RTL and model of
this tree, except the rows marked release 1.1 and the model's runs without
`--follow` (the chain on the model, the missed bursts and marker errors
after noise, and the false detections on noise), which were not run again.
In those runs each burst follows a restart, and a burst of 1,008 symbols,
or one stopped at its first beat, has no clear of the sum after it. The
model's sixteen follow-on runs of the algorithm chapter were run again with
`--acquire 1` after the sum was cleared after every received burst, and
gave the same output but for seeds 72 and 73 (one marker error and one
missed burst fewer). The chain FER of seeds 64 to 67 comes from the chain
mode before that clear. The demodulator was laid out again for this tree
on its own (its targets of `make pnr`, with its two equivalence steps and
`make gls-dm`); the decoder's layouts were not run again.
Its layout synthesizes the decision and output units with their borders kept
(0.7 % more cells than the flat build of `make synth`), so that the
equivalence check can decide their products.

## Known issues

Each line gives the issue and its reason. Nothing listed here fails CI.

- `.ci/run` took 27 minutes on this tree with `CI_JOBS=6` and the machine
  to itself, within the half hour asked for, but with little room: 30
  minutes in a run of an earlier commit of this tree beside other jobs, 35
  on the tree before with a layout run's gate-level tests beside it, and
  about an hour when layouts or other runs share the machine (56 minutes in
  an earlier run). The decoder's two
  testbench builds and the two builds of its mutant copies take 14 to 40
  minutes each under such load, and the mutant builds may take up to an hour
  before the step fails.

Decoder:

- `make gls-race` runs on the sequencer registers' netlist before layout,
  without wires and with the internal reset unbuffered, so its race window
  (7.5 to 9.4 ns before the edge that ends the write's access phase) is not
  the laid-out top's. A metastable posted table write is settled at once by
  the testbench, so the settling time within the cycle is argued, not
  simulated.

- gf64 misses the error-rate target by 0.01 dB: with Q' of 7 bits for the
  update and its tables' offset of 1 it crosses FER 1e-2 at 1.29 dB against
  1.08 dB for the floating-point decoder, 20,000 frames a point (`make fer
  VARIANT=gf64 EBN0=1.25,1.375,1.5 FRAMES=20000 FER_FLOAT=0`). This is the
  third attempt at the figure (0.35 dB at release 1.1, 0.29 dB with an offset
  of 1 and Q' of 6 bits). The floating-point figure comes from an earlier run
  on other frames and was not run again. gf32 meets the target (4.31 against
  4.14 dB). The offsets were chosen from two points a code at 4,000 frames.
- With Q' of 7 bits for the update no failed frame of the full codes ended
  with over half of its decisions wrong (table above), but on the test code
  `dv/tests/cases/gf32/mid2.json` failed frames still end with every decision
  wrong at offsets 1, 2 and 4 (5 and 7 of 4,000 frames at 3.5 and 3.75 dB at
  offset 1), though not at its table's offset of 3 (`make fer
  FER_CODE=dv/tests/cases/gf32/mid2.json EBN0=3.5,3.75 FRAMES=4000
  FER_RECOVER=1 FER_FLOAT=0 FER_RUNAWAY=1`). At 1.0 dB the fixed-point gf64
  decoder leaves 152 (offset 0) and 316 (offset 1) failed frames of 2,000
  with more wrong decisions than the channel gave, where the floating-point
  decoder leaves none. The cause has not been analysed.
- The demodulator model's self-test case "Eb/N0 1.4 dB (operating point),
  second burst: decodes" is a listed known issue: at the gf64 tables' offset
  of 1 the decoder leaves 1 of the 1,008 decisions wrong, where offset 0
  decodes the burst. The chain FER at 1.4 dB is several percent, so one
  burst that fails there is expected.
- `make synth` keeps the 1 ns layout margin by 0.03 ns (gf32), 0.02 ns
  (gf64) and 0.21 ns (demodulator). The tool spends slack past the margin on
  area, so these small figures are what it leaves, but a change elsewhere can
  move them either way.
- The CN store's read ahead takes its address from the candidate's next
  state, so the stop input and the scoreboard reach the store macros'
  address pins through `issue`. The synthesis of the sequencer alone
  (reduced gf64, `make build/pnr/gf64/fk_seq/synth/summary.txt`) gives that
  path +0.048 ns with the layout margin held back. Advancing the address
  without the stop would take it off the path but was not made.
- Before the tool's repair the netlists miss by 2.08 ns (gf32, the input
  slots' first-touch read, whose one-hot select registers drive about 60
  loads each before repair) and 1.47 ns (gf64, the VN lane's S2). These are logic paths, not pure fan-out nets.
- The test `offsets` interleaves frames of two slots at different nonzero
  offsets. On this tree's RTL it was run on gf64 (seeds 1 to 5 and 11); on
  gf32 only against the model and RTL before Q' of 7 bits for the update
  (seeds 1 to 5), and in the CI run. Its noisy gf64 frames all run 8
  iterations, so no frame converges in it.
- `s_axis_tready` depends on `s_axis_tlast` in the same cycle, because a tlast
  beat must be refused while its frame cannot start. The ingest's own
  sequence counter still takes the input handshake into its carry chain
  (1.4 ns of slack before repair in a synthesis of the stream units alone).
- `make pnr` leaves about 35 GB under `build/pnr` (15 GB for the gf64 LLR
  update alone), and the equivalence check of the LLR update searches on
  disk. In a first run of this tree the disk filled, and that check ended
  with no answer, which fails the target. It proved the unit once the space
  was freed.
- Layout covers reduced builds and units only (four column blocks): the gf32
  top, and each unit of the gf64 top one by one. The full builds are not laid
  out, the gf64 units are not laid out together, so the wires between them
  are timed only by the port delays, and only the first of the VN lanes is
  laid out. The other lanes differ from it in the lane enable bit and z*
  symbol that they select and in the lane number of their recovery. The
  reduced gf64 CN unit has 4 inputs where
  the full one has 16 (a layout of the 16-input unit met once outside
  `make pnr`, at 40 % utilization). The layout checks are the router's own. The PDK's DRC
  and LVS decks have not been run on the GDS.
- The gf64 input buffer met setup only once repair was told to aim 0.3 ns
  past the clock (`SETUP_SLACK_MARGIN` in `syn/config.mk`). Before that it
  missed by 0.25 ns on the multiplier lookup of the metric store's W1 stage,
  over the long wires of its 3 mm die. Its routing has little room too: at
  30 % utilization it routed on the release 1.0 RTL and overflowed near its
  ports on this tree, whose code slots are three bits wider a slot, so it is
  now laid out at 25 %.
- Hold is positive but under the 0.2 ns that repair aims for at the fast
  corner on the gf32 top (+0.128 ns) and on the gf64 sequencer (+0.155 ns),
  descriptor pipeline (+0.130 ns), input buffer (+0.127 ns), VN lane
  (+0.166 ns), CN unit (+0.162 ns), LLR update (+0.196 ns) and termination
  and output unit (+0.185 ns), and at the slow corner on the gf64 descriptor
  pipeline (+0.196 ns), CN store (+0.177 ns), LLR update (+0.181 ns) and
  termination and output unit (+0.149 ns).
- The equivalence check proves each routed netlist, but a gate changed deep
  in the CN unit of a copy of the gf32 netlist ended as no answer (exit 2)
  after 30 to 40 minutes, not as a difference with a trace.
- The gate-level test runs one test (`smoke`) on each full netlist, with the
  port checker alone. Once the first handshake is made, an unknown value on
  a control output is not reported as such.
- The two-cycle scoreboard stall is hit on gf32 only by the test
  `unwritten`, whose never-written shifts come from the random start state,
  so that hit depends on the seed. No code of the gf32 test cases gives such
  a boundary.
- Mutant rows m13 and m36 are waived: each changes the reset value of an
  enable of registers that have no reset, and no port shows the difference
  (found by reading the code, not proved). Rows m17 and m24 are proved
  equivalent on the scaler alone.
- SEQ wrapping at 2^16 and the counters at 2^32 have no top-level test (the
  verification plan gives the reasons).
- The testbench checks that a held tlast beat is not accepted before its
  frame can start, not that it is accepted in exactly the cycle that the
  interface chapter gives, and it does not check that a frame not decoded
  has its status beat in cycle max(T_L + 5, S_p + 1). A probe outside the
  project compared both on 15 tests of each build at SEED = 11 (140 and 139
  tlast beats, 28 such frames on each) and found no difference. No test
  reads ERROR or BUSY in the cycle of a frame event, and no frame from a
  slot with never-written entries is given to the model, even when every
  entry it uses is in range.
- The formal proofs run at small sizes (GF(8), Z = 5, four lanes, and for
  the gf64 input buffer GF(64), Z = 3, up to three lanes). The input
  buffer's proofs follow a symbol from `s_axis_tdata` to the first-touch read
  on both builds, but on gf64 the row formed in W2 is cut free, so the metric
  store's arithmetic (maximum, subtraction, multiply by h) has no proof: its
  induction did not finish within minutes with either solver. The latency
  proof covers the output side only, and neither input proof covers a reset
  after the first cycle.
- The synthesis tool warns of a multiplexer in front of a register it takes
  for the first stage of a synchronizer, on both builds (the warning is named
  in `tools/README.rst`), and still does on this RTL. Earlier runs of the
  reduced gf32 build traced it to the port gate `ports_open` through
  `s_axis_tready`: it went away when the gate was tied high or left out of
  `s_axis_tready`. The tool does not name the register. A fall of `rst_n`
  reaches the registers behind the gate without a clock edge, which is safe
  for a register that reset clears and for one whose contents reset drops,
  but not for one that keeps its contents through reset. The code slot
  tables were the only such registers, and they had that fault
  (design-review row 55). On the full synthesized netlists of this RTL no
  path from `rst_n` reaches a data pin of a table register (10,500 pins on
  gf32 and 12,864 on gf64, a timing query with the clear arcs counted and
  no false path, run outside the make targets), so the warning cannot point
  at one of them. No other register without reset holds state that the
  specification keeps through reset (by reading `rtl/`, with a netlist query
  of the sequencer registers and of the demodulator).
- Area is 34.5 mm² (gf32) and 60.8 mm² (gf64), mostly flops of the
  a posteriori memory and input slots, which the microarchitecture keeps in
  flops so a read register can take a same-edge write.

Burst demodulator:

- A marker is still found at a wrong repetition in 0 to 3e-4 of bursts at
  1.4 and 1.6 dB (0 to 6 in 20,000, `make dmfer ... DMFER_ARGS="--acquire
  1"`), where design-review row DM1 asks for none. The marker test looks one
  repetition ahead. Most of the rest are one repetition off, where the first
  marker repetition comes out near zero. The rule takes payload symbol 0,
  despread by p, as zero on average, but its correlation with p depends on
  the symbol, so the rate is highest for symbol 36 (about 1.2e-3 in an
  idealised probe, row 49). A longer marker or more look-ahead would be
  needed.
- At K_a = 8 the signal test cannot hold both of its 1e-6 bounds: noise
  passes with 1.8e-7 (computed) but bursts at 1.4 dB fail with about 1.4e-4
  (2e-4 measured), because A / sigma spreads too widely over 8 repetitions.
  A first detection that fails the test loses its burst, since the next
  crossing comes too late for the marker.
- The missed-burst and marker counts at the worst offsets come from 20,000
  bursts in the acquisition-only mode, which stops each burst at its first
  payload beat.
- A burst that begins within 1,000 samples of the end of one 12 dB stronger
  is first detected 3 to 7 repetitions into its preamble rather than 2,
  because the threshold test's held energy still holds the stronger burst's
  (test `late_detect`, 240 bursts of 16 symbols at 0 to 2,000 samples, all
  received). A burst at 1.6 dB right after one 10 dB stronger is first
  detected 10 to 12 repetitions in. At random offsets 11 of 20,000 such bursts were missed
  (5.5e-4, within the target of 1e-3 but with an upper 95 % bound of 9.1e-4),
  and at the worst offsets 65 of 20,000 (3.25e-3), which misses the target:
  those were first detected 17 to 25 repetitions in, too late for the marker,
  for a reason not yet traced (`make dmfer EBN0=1.6 FRAMES=5000
  DMFER_ARGS="--acquire 1 --follow 10:0 --corners 1"`, seeds 74 to 77,
  design-review row 46). The marker is found at a wrong repetition in 12 of
  those 20,000 bursts. The follow-on mode draws the measured burst's level
  from 0.0625 to 0.079 of full scale, so that the stronger one stays within
  1/4, and gives the stronger burst 32 payload symbols.
- The detector's preamble test at a burst's end compares each correlation
  with half a preamble's at the energy, which holds the noise as well, so it
  has no margin left below a chip Ec/N0 of about -5 dB. An end inside the
  next burst's preamble that it misses (a burst detected too late for its
  marker) clears the sum for 251 samples, and that burst is crossed about
  two repetitions later than after a clear at the end alone. In a model
  probe outside the make targets with ENABLE set inside a short burst's
  preamble and a second burst right after it, the second burst was received
  in the same trials as with the earlier rule at 10 dB and 0 dB, but at
  -10 dB in 26 of the 58 trials whose first burst ended inside its
  preamble, against 35. `enable_inside_abut` runs at 10 dB.
- A right end that the preamble test takes for one inside a preamble clears
  the sum at the end alone, so at a small K_det the products that pair the
  next preamble's first repetition with the ended burst can cross with a
  wrong angle. In model probes outside the make targets this happened only
  at K_det 1 with N = 1 (112 of 3,600 ends, with no burst lost, since the
  sum there is the one product); none of about 119,000 other ends, noiseless,
  at 0 dB and -5 dB with K_det 2 and at -10 dB with K_det 8, was so taken.
- No test reaches the edges of the preamble test's window (an aligned
  sample 127 samples before the end, or the end sample itself). In a
  review, copies of the RTL with a window one sample short or without the
  end sample's own flag passed the detector's testbench. The testbench now
  compares the aligned flag of every sample, which does not reach these
  edges, and the copies were not run again.
- The end of a false detection does not clear the sum. In a probe outside
  the make targets with the earlier hold, a burst detected late that failed
  the signal test near its end left its marker in the sums, so that the next
  burst crossed 2 or 3 repetitions in with its frequency estimate off by
  more than 2,000 in 28 of 119 cases, though it was received every time.
- A false detection keeps the block busy for about 2,200 samples until the
  signal test rejects it. A burst whose preamble starts 100 samples after
  such a detection (made on noise at THRESH = 700 in test `late_detect`) is
  first detected 17 or 18 repetitions into its preamble and takes its marker
  one repetition late on 7 of 20 seeds; from 400 samples on it is received.
  The model does the same, so this is the algorithm's, and it breaks
  design-review row DM1 (row 39). In test `enable_inside_abut`, where a
  first burst is detected too late for its own marker, that detection ended
  false in 748 of 2,400 trials over seeds 1 to 20 (mostly by the marker
  timeout inside the second burst's preamble), and the second burst was
  then lost in 216 of them, with the clear of the sum as with the earlier
  hold (`make test-demod-sweep`). No chain test runs BURST_SYMS = 1 or 2,
  because the chain's bursts are codewords.
- `make dmrtlfer` comes from release 1.1, with the marker test of one
  repetition at a time, the threshold test on the energy alone and the
  decoder's Q' of 6 bits for the update. It was not run on this tree.
- At K_det = 1 and the default THRESH the detector can fire inside the first
  preamble repetition, the signal test fails, and the false detection lasts
  past most of the preamble, so the burst is lost (test `extremes`, 10 of 20
  seeds, in the model as in the RTL). The interface gives no threshold for
  each K_det. At K_det = 1 the sum is never cleared after a burst, and a
  model probe outside the make targets at PRE_REPS 13 with bursts of 1 to 4
  symbols back to back gave payloads that ended at no burst's end (116 in
  1,600 bursts). A model probe outside the make targets found that the
  default THRESH also fires on noise at K_det 2 and 3, with 617 and 164
  detections in 2e6 samples at level 1/8 (16 at K_det 4 and none at
  K_det 8), against the target of at most one in 1e7. At K_det 2 it lost
  43 of 96 first bursts after noise. Of bursts sent back to back at 10 dB
  in groups of eight, it lost 83 of 768 at K_det 2 and 22 of 1,024 at
  K_det 3 with the clear of the sum, and 85 and 22 with the earlier hold.
- The chain tests run two or three bursts a test and the full code once, and
  `make dmrtlfer` six bursts a point by default (a burst takes about 50 s of
  one core), so they show that the RTL matches the models on noisy bursts and
  not a rate, which comes from `make dmfer`. They do not cover
  the demodulator's overflow and truncation or its register rules (the
  top-level tests do), and its bursts back to back are 6 to 7 chips apart
  rather than with no gap at all.
- The counters at 2^32 have no top-level test: they can be neither written
  nor preset, and at 642 samples or more a detection the wrap takes over
  2.7e12 cycles. DM4 is checked through symbol spacing and the cycle of each
  symbol's results, not by each unit's busy cycles. OVERFLOWS is not read in
  the cycle it counts, and THRESH = 0 and BURST_SYMS = 1 have no burst.
- The demodulator's routed netlist is proved equal to its RTL through its
  synthesized netlist, in two steps, with the decision and output units kept
  apart in synthesis. Built flat, 314 compare points of the gain, CORDIC and
  noise-sum products were undecided after 3,600 s, and with the units kept
  apart the one-step check through the synthesis stages was stopped
  unfinished after 43 minutes. No fault has been planted in a demodulator
  netlist to show that either step reports it.
- Hold at the fast corner is +0.12 ns on the demodulator (a detector history
  macro's address pin), positive but under the 0.2 ns that repair aims for.
- The gate-level test of the demodulator compares its ports alone. The
  symbol and burst records, and the tests `back_to_back`, `requests` and
  `enable_at_end` that read inside the block, are not run on the netlist.
- Two cover points of the demodulator are listed gaps: ESTIMATE to SEARCH
  and ESTIMATE to IDLE, because the control leaves ESTIMATE before any early
  end of a burst can act. The clamps of the interpolator output, of the
  detector's rounded correlation and of the derotator's output cannot act
  from the block's ports (bounds in the verification plan, section
  Saturations), so they are excluded from coverage. The derotator's clamp is
  reached in the carrier unit's testbench. The lower bound of the carrier
  frequency word is reached by the test `freq_floor`, at a carrier offset of
  -1/128 of the chip rate, twice what the waveform allows.
- The formal proofs run at one small size (16 rows, four buffer slots, four
  chips a symbol, bursts of up to six symbols), with the symbol information
  and chip strobes from their harnesses. They prove no liveness of the
  output and no reset after the first cycle. `make formal` took 7.5 minutes
  on one core with the input buffer's data proofs.
- Mutant rows m49 and m62 are waived: each changes a reset value that, by
  reading the code, no port shows. No equivalence proof was tried.
- The demodulator departs from the plan in three places, which its chapters
  state: a burst whose first symbol finds the output buffer full emits
  nothing, the output buffer is one two-port 256 x 32 macro holding 16
  beats, and the detector's history takes 16 of its 20 macros.
- The demodulator's unit testbenches share their clock, reset release and
  waveform source, but the decision, back-end and front-end testbenches keep
  their own reset sequences, the timing and carrier testbenches each keep a
  copy of `gains_from`, and every unit testbench keeps its own watchdog and
  mismatch helpers. The CN unit's testbench keeps its own clock and reset.
  Both port checkers share one stream handshake module, but the unit
  checkers of the output units keep their own copies of the two
  properties. The two error-rate programs
  (`model/fer.c`, `model/fk_dm_fer.c`) share the parsing of their points and
  the loading of a code, but each keeps its own option loop and point loop,
  because the options they have in common take one line each and the loops
  differ in threads and columns. The model's self-tests fill a code's
  layer tables themselves, as `fk_fer_code` in `model/fk_fer.c` does. Some unit testbenches
  may hold a loop error's fields at their last value while its valid is low,
  as the carrier unit's did before a mutant showed it.
