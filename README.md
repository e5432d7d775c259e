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

## Features

- Two builds from one source: gf32 (Z = 31, up to 30 x 4 circulants, L = 4,
  bit LLRs on a 128-bit stream) and gf64 (Z = 63, up to 16 x 4, L = 8, 64
  symbol metrics on a 384-bit stream). Decisions and a status word leave on a
  128-bit stream.
- Two code slots loaded over APB and selected per frame, with Imax and tau.
- Compressed CN messages (4L + Nb fields a row), two-stage two-minimum finder,
  delta-domain LLR update, and termination after tau consecutive valid layers.
- Input buffering of the next frame during decoding, frame errors reported in
  order, and backpressure on both streams, with register slices at the output
  stream and the gf32 input.
- Bound checkers with concurrent assertions on every unit and on the ports,
  and formal proofs of the hazard scoreboard and of frame order.

The specification is in `doc/`: the interface (`doc/interface.rst`), the
bit-exact decoding algorithm (`doc/algorithm.rst`), the microarchitecture
(`doc/microarchitecture.rst`), the design review (`doc/design_review.rst`)
and the verification plan and its figures (`doc/verification.rst`).
Software sees the block through `sw/fk_nbldpc_regs.h`.

## Commands

| Command | What it does |
| --- | --- |
| `make test VARIANT=gf32 SEED=11` | CN unit testbench, the top-level testbench with every layer compared with the C reference model over DPI, and the model's self-tests |
| `make lint` | Verilator `-Wall` and slang on both builds, with and without the bound checkers |
| `make elab` | The synthesis tool's design lint on both builds |
| `make coverage` | Line, branch and cover-point figures from the data of the `make test` runs of both builds |
| `make formal` | SymbiYosys proofs of the scoreboard, input frame order and output order and latency, at a small size |
| `make mutants` | The thirty deliberate faults of `dv/mutants/table.rst`, each against its test |
| `make sim-event VARIANT=gf32` | Top-level tests with every bound checker in the event-driven simulator |
| `make synth` | Synthesis and timing of both builds at 96 MHz, slow corner |
| `make pnr` | Synthesis and layout of the reduced gf32 top and of the gf64 input buffer at the slow and fast corners, the equivalence check of each routed netlist, and `make gls` |
| `make gls VARIANT=gf32` | The test `smoke` on the synthesized full netlist in the event-driven simulator, started from X, with the check that the control outputs are known in and after reset |
| `make fer VARIANT=gf32 EBN0=3.0:0.25:4.5 FRAMES=20000` | The bit-exact C model on BPSK over AWGN beside a floating-point min-max decoder |
| `make rtlfer VARIANT=gf64 EBN0=3.5 FRAMES=300` | The RTL on noisy frames, with mismatches, iterations per frame and worst latency |
| `python3 model/mkcode.py --q 32 --cols 30 --rows 4 -o codes/r087.json` | Builds a code table with galois |

`.ci/run` installs what it needs, checks the tools (`make check-tools`) and
runs lint, test (both builds), elab, coverage, formal and mutants. The tools
behind each step, and their versions, are listed in `tools/README.rst`.
`make synth` and `make pnr` run outside CI.

The full builds are 2.1 M (gf32) and 3.0 M cells (gf64), too large for a
layout run, so `make pnr` lays out reduced builds from one configuration
(`syn/config.mk`) and one set of constraints (`syn/fk_nbldpc.sdc`). A reduced
build is the variant with NB_MAX = 4. It keeps the field, Z, L, the stream
widths, every pipeline stage and the logic of a lane, and has fewer VN lanes
and CN unit inputs. The whole gf32 top is laid out at that size, which places
every unit, the CN store with its SRAM macros among them. The reduced gf64
top is 820 k cells, so its input buffer (`fk_ingest` with its 48 SRAM macros)
is laid out alone, and its other units are the gf32 ones with other widths.
The full builds' timing is covered by `make synth`, whose estimate includes
the wires and clock tree of the full size.

## Measured results

Latency runs from the cycle the last input beat is accepted to the cycle the
first output beat is valid, with the sink ready, on the full codes
(`dv/tests/cases/*/full.json`, 30 x 4 and 16 x 4) at Imax = 8.

| Figure | gf32 | gf64 | Target |
| --- | --- | --- | --- |
| Worst latency, frames running all 8 iterations (`make test`, test `full8`) | 1,193 cycles | 2,115 cycles | 1,300 / 2,400 |
| Worst latency in any test at Imax 8 or less (`make test`, test `stall` for gf64) | 1,193 cycles | 2,163 cycles | 1,300 / 2,400 |
| Latency equal to the formula of the interface specification (`make test`) | every frame | every frame | every frame |
| Back-to-back frame period at Imax = 8 (`make test`, test `full8`) | 1,180 cycles, 378 Mb/s | 2,102 cycles, 276 Mb/s | 330 Mb/s (gf32) |
| gf64 at 16 x 2 (`make test-top VARIANT=gf64 TB_CODES=dv/tests/cases/gf64/m2 TESTS=full8`) | | 1,047 cycles worst latency, 1,034 cycles a frame, 561 Mb/s | |
| Top-level tests, every layer compared with the model (`make test`) | 24 of 24 | 24 of 24 | |
| CN unit testbench against the model (`make test`, `test-cn`) | 8,282 checks | 8,282 checks | |
| `make rtlfer VARIANT=gf32` and `make rtlfer VARIANT=gf64`, default points, 200 frames each, full codes of the test cases | 0 mismatches; FER 1.00, 0.63 and 0.005, 8.00, 7.30 and 3.75 iterations a frame at 3.5, 4.0 and 4.5 dB; worst latency 1,193 | 0 mismatches; FER 0.83, 0 and 0, 7.86, 4.05 and 3.00 iterations a frame at 1.0, 1.5 and 2.0 dB; worst latency 2,115 | |

The error-rate figures use `codes/r087.json` (gf32, 30 x 4) and
`codes/r075.json` (gf64, 16 x 4), Imax = 8 and tau = M, with the crossing of
FER 1e-2 interpolated on the logarithm of the FER between points.

| Figure | gf32 | gf64 | Target |
| --- | --- | --- | --- |
| Eb/N0 at FER 1e-2, fixed-point model / floating point, 20,000 frames a point (`make fer VARIANT=gf32 EBN0=3.0:0.25:4.5 FRAMES=20000`, `make fer VARIANT=gf64 EBN0=1.0:0.25:1.5 FRAMES=20000`) | 4.39 / 4.14 dB, gap 0.25 dB | 1.43 / 1.08 dB, gap 0.35 dB | gap of 0.2 dB or less |
| The same, 2,000 (gf32) and 1,000 (gf64) frames a point (`make fer VARIANT=gf32 EBN0=4.0:0.125:4.5 FRAMES=2000`, `make fer VARIANT=gf64 EBN0=1.0:0.25:1.5 FRAMES=1000`) | 4.40 / 4.15 dB, gap 0.25 dB | 1.47 / 1.10 dB, gap 0.37 dB | gap of 0.2 dB or less |
| Average iterations a frame at 4.25 dB, fixed point / floating point (20,000 frames) | 5.2 / 2.5 | | |

The fixed-point decoder counts iterations up to its terminating layer, which
at tau = M lies one iteration of valid layers past convergence. The
floating-point decoder stops at the end of the first iteration whose
decisions satisfy every check.

| Figure (`make synth`, slow corner, 96 MHz) | gf32 | gf64 | Target |
| --- | --- | --- | --- |
| Worst setup slack after repair, layout estimate, against the clock | +1.03 ns | +1.02 ns | 0 or more, with 1 ns left for layout |
| Worst setup slack before repair, netlist as written, with the 1 ns margin held back | -2.21 ns | -1.48 ns | |
| Critical path after repair | VN lane S2 (`first_s2` to `zref_s3`) | VN lane S3 (`total_min_s3` to `vn_cn_v2c_s4`) | |
| Cells (registers), area | 2.10 M (363 k), 34.5 mm² | 3.02 M (560 k), 60.8 mm² | |
| Run time on 2 threads, peak memory | 12 minutes, 5.1 GB | 16 minutes, 8.0 GB | |

The synthesis constraints hold 1 ns of the period back as setup uncertainty,
so that a path that meets there keeps that much for layout. The tool spends
any slack beyond that margin on area, so both builds end a few hundredths of
a nanosecond above it. The next paths after repair are as close: the VN
lane's S2 and S3 on both builds, the read of the old message into the gf64
lane's S1, and the first-touch read of the gf32 input slots (`read_slot_s1` to
`ingest_vn_llr_s2`). Before repair the worst paths are the VN lane's S2
(`first_s2` to `total_min_s3`) on gf32 and its S3 on gf64. These are logic
paths, not pure fan-out nets, and they meet only after the tool's repair.

The layout runs of `make pnr` are at 96 MHz, with the slow (1.08 V, 125 C)
and fast (1.32 V, -55 C) corners on the extracted parasitics. Cells are
without fill and decap cells.

| Figure (`make pnr`) | gf32 top, NB_MAX = 4 | gf64 input buffer `fk_ingest`, NB_MAX = 4 | Target |
| --- | --- | --- | --- |
| Cells (registers), SRAM macros | 350 k (50 k), 4 x 2P 256x32 | 51 k (2.8 k), 48 x 1P 64x64 | |
| Cell area, of which macros; die | 5.47 mm², 0.39 mm²; 3.08 x 3.08 mm | 3.00 mm², 2.42 mm²; 3.06 x 3.06 mm | |
| Unrouted nets, router violations | 0, 0 | 0, 0 | 0, 0 |
| Worst setup slack, slow / fast | +1.11 / +3.38 ns | +0.86 / +2.96 ns | 0 or more |
| Worst hold slack, slow / fast | +0.21 / +0.10 ns | +0.37 / +0.19 ns | 0 or more |
| Worst recovery / removal slack of the reset tree, slow / fast | +4.30 / +0.98, +7.92 / +0.40 ns | +1.98 / +1.07, +5.24 / +0.64 ns | 0 or more |
| Equivalence of the routed netlist with its RTL | proved, 1,398 compare points, 4 macros at their pins | proved, 15,160 compare points, 48 macros at their pins | proved |
| Flow run time, largest step's memory | 12 minutes, 3.0 GB | 7 minutes, 1.5 GB | |

The whole of `make -j2 pnr PNR_CORES=3` took 26 minutes on 8 cores, beside a
run of `.ci/run`, including the synthesis of the full gf32 build for
`make gls`.

| Figure (`make gls`, SEED = 11) | gf32, full netlist (2.08 M cells) | Target |
| --- | --- | --- |
| Test `smoke` on the synthesized netlist, started from X | passed, 3,810 cycles, 31 s with a 28 s compile | one top-level test |
| Control outputs known from the first clock edge to the first handshake | 5 edges in reset and 4 after release, all known | all known |

| Figure | gf32 | gf64 | Target |
| --- | --- | --- | --- |
| Line and branch coverage of the design (`make coverage`) | 98.6 % / 99.6 % | 98.6 % / 98.9 % | 90 % each |
| Test-plan cover points hit (`make coverage`) | all but one, listed in `doc/verification.rst` | | every point hit or listed |
| Formal proofs (`make formal`) | scoreboard, input frame order and output order and latency, all complete proofs at one small size | | |
| Mutants (`make mutants`) | 26 of 30 killed, 2 proved equivalent, 2 waived | | at most 2 waived |
| `.ci/run` on a clean clone, 8 cores | 41 minutes beside `make pnr` and a synthesis, all eleven steps passed | | 30 minutes |

## Known issues

Each line gives the issue and its reason. Nothing listed here fails CI.

- The fixed-point model misses the error-rate target. With 20,000 frames a
  point, gf32 crosses FER 1e-2 0.25 dB after the floating-point decoder (4.39
  against 4.14 dB, `make fer VARIANT=gf32 EBN0=3.0:0.25:4.5 FRAMES=20000`),
  and gf64 0.35 dB after it (1.43 against 1.08 dB, the same run at 1.0 to
  1.5 dB). The value outside the compressed set was tried as the paper's
  E_L, as entry L's value for each lane (kept), and as that value plus a
  constant. The channel scale, the width of Q', the rounding of the scale and
  E of two-deviation entries were swept too (the fixed-point choices section
  of the decoding-algorithm chapter). Only the gf32 channel scale of three
  times the bit LLR was kept, which narrowed the gf32 gap from 0.28 dB. The
  sweeps point to the compression of the messages to L entries as the limit.
- Both builds keep the 1 ns margin after repair, but because the synthesis
  tool trades the slack beyond it for area, `make synth` shows that the
  margin holds and not how much more the logic could give. The APB read of
  the code slot tables (`paddr` to `table_rdata_q`, a port path) is the
  closest path outside the decoding pipeline, and it moves with changes that
  do not touch it. With the margin held back, gf64 kept +0.18 ns on it before
  the a posteriori read moved to S1, -0.28 ns in a run of an intermediate
  state of that change (the a posteriori read and the lane's select moved,
  the update's D2N not yet), and +0.08 ns on the current RTL.
- Before the tool's repair the netlists miss by 2.21 ns (gf32, the VN lane's
  S2) and 1.48 ns (gf64, the VN lane's S3).
  These are logic paths, not pure fan-out nets.
- `s_axis_tready` depends on `s_axis_tlast` in the same cycle, because a tlast
  beat must be refused while its frame cannot start. The ingest's own
  sequence counter still takes the input handshake into its carry chain
  (1.4 ns of slack before repair in a synthesis of the stream units alone).
- Layout covers reduced builds only (four column blocks): the gf32 top and
  the gf64 input buffer alone. The full builds are not laid out, and the
  other gf64 units are laid out only as their gf32 versions. The layout
  checks are the router's own. The PDK's DRC and LVS decks have not been
  run on the GDS.
- The gf64 input buffer met setup only once repair was told to aim 0.3 ns
  past the clock (`SETUP_SLACK_MARGIN` in `syn/config.mk`). Before that it
  missed by 0.25 ns on the multiplier lookup of the metric store's W1 stage,
  over the long wires of its 3 mm die. A split of that lookup over the beat
  stage was tried in the RTL and not kept, because global routing then
  overflowed.
- Hold at the fast corner is +0.10 ns on the gf32 top (a CN store macro's
  address pin), positive but under the 0.2 ns that repair aims for.
- The equivalence check proves each routed netlist, but a gate changed deep
  in the CN unit of a copy of the gf32 netlist ended as no answer (exit 2)
  after 30 to 40 minutes, not as a difference with a trace. The check
  therefore fails on such a fault without showing where it is. A gate
  changed at the APB error output was found as a difference.
- The gate-level test runs one test (`smoke`) on the full gf32 netlist, with
  the port checker alone. No gf64 netlist has been simulated. Once the first
  handshake is made, an unknown value on a control output is not reported as
  such.
- `.ci/run` took 41 minutes against an aim of 30, on a machine that was also
  running the layout flow and a synthesis of the gf64 build. The four
  Verilator builds of the full design (two for the tests, two for the
  mutants) take 15 to 25 minutes each when run side by side.
- Mutant rows m13 and m36 are waived: each changes the reset value of an
  enable of registers that have no reset, and no port shows the difference
  (found by reading the code, not proved). Rows m17 and m24 are proved
  equivalent on the scaler alone. The proof on the whole bit store did not
  finish.
- The interface specification does not say whether a GEOM write in the cycle
  of a first beat on that slot changes that frame's beat count. No test
  covers it.
- SEQ wrapping at 2^16, the counters at 2^32, a frame decoded with
  unwritten SHIFT or MULT entries, gf64 codes with Mb = 3, and codes with Nb
  between 4 and the maximum have no top-level test (the verification plan
  gives the reasons).
- The cover point of a two-cycle scoreboard stall is not hit, because no code
  of the test cases has such a block-row boundary.
- The formal proofs run at one small size (GF(8), Z = 5, four lanes). The
  ingest proof checks the stored symbol against the store's write port, not
  against `s_axis_tdata`, no proof covers the gf64 metric store, and the
  latency proof covers the output side only.
- The synthesis tool warns (MAP-008) of a multiplexer in front of a register
  it takes for the first stage of a synchronizer, on both builds. The
  warning comes from the port gate `ports_open` through `s_axis_tready`. It
  goes away when the gate is tied high or left out of `s_axis_tready`, and
  it stays when the rst_n false path is removed from the constraints, when
  the gate register takes the synchronizer's output as its data, when
  `s_axis_tlast` is left out of `s_axis_tready`, and when the FRAMES_IN
  count or the input slot release is cut (runs of the reduced gf32 build).
  Asked to copy the registers of `fk_ingest`, the tool leaves `frame_q` and
  the other registers that the handshake loads single, for a reason that
  covers registers behind an untimed input. It seems to take `ports_open`,
  whose register falls only through its asynchronous clear, for such an
  input. The register that the warning is about has not been named. By
  reading the design, no hazard follows, because `ports_open` falls only
  with the internal reset, which clears the registers behind it at the same
  time, and rises on a clock edge.
- Area is 34.5 mm² (gf32) and 60.8 mm² (gf64), mostly flops of the
  a posteriori memory and input slots, which the microarchitecture keeps in
  flops so a read register can take a same-edge write.
